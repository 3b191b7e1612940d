[tasks]
prove

[options]
prove: mode prove
prove: depth 3

[engines]
smtbmc bitwuzla

# The payload side is assumed to take a token at least every third cycle.
# The next mode and the decision's tokens are cut to free values, so a
# decision in the control stage may open or close its channel and push zero
# to two tokens as it likes. That only widens what the unit can do, and it
# keeps the header decision out of the proof.
[script]
read_slang -DFORMAL -DPACED lrx_pkg.sv lrx_tables_pkg.sv lrx_ram_sp.sv lrx_cordic.sv fakeram_256x64.sv lrx_frame_sync_rotor.sv lrx_frame_sync_remap.sv lrx_frame_sync_header.sv lrx_frame_sync_correlator.sv lrx_frame_sync.sv lrx_frame_sync_hold_formal.sv --top lrx_frame_sync_hold_formal
prep -top lrx_frame_sync_hold_formal
flatten
cutpoint w:u_fs.mode_nxt w:u_fs.token_first_valid w:u_fs.token_second_valid
memory_map
opt -fast
opt_clean

[files]
../rtl/pkg/lrx_pkg.sv
../rtl/pkg/lrx_tables_pkg.sv
../rtl/common/lrx_ram_sp.sv
../rtl/common/lrx_cordic.sv
../rtl/macros/fakeram_256x64.sv
../rtl/backend/lrx_frame_sync_rotor.sv
../rtl/backend/lrx_frame_sync_remap.sv
../rtl/backend/lrx_frame_sync_header.sv
../rtl/backend/lrx_frame_sync_correlator.sv
../rtl/backend/lrx_frame_sync.sv
lrx_frame_sync_hold_formal.sv
