# Both copies of the frame sync with every flip-flop turned into a state
# input and a next-state output, and the station-time RAM macro cut out (its
# read data becomes an input shared by the copies, its port inputs outputs)

read_slang --top lrx_frame_sync --blackboxed-module fakeram_256x64 rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/common/lrx_ram_sp.sv rtl/common/lrx_cordic.sv rtl/macros/fakeram_256x64.sv rtl/backend/lrx_frame_sync_correlator.sv rtl/backend/lrx_frame_sync_rotor.sv rtl/backend/lrx_frame_sync_remap.sv rtl/backend/lrx_frame_sync_header.sv rtl/backend/lrx_frame_sync.sv
rename lrx_frame_sync frame_sync_gold
design -stash gold
read_slang --top lrx_frame_sync --blackboxed-module fakeram_256x64 rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/common/lrx_ram_sp.sv rtl/common/lrx_cordic.sv rtl/macros/fakeram_256x64.sv rtl/backend/lrx_frame_sync_correlator.sv rtl/backend/lrx_frame_sync_rotor.sv rtl/backend/lrx_frame_sync_remap.sv rtl/backend/lrx_frame_sync_header.sv build/mutants_equiv/src/M29/lrx_frame_sync.sv
rename lrx_frame_sync frame_sync_gate
design -stash gate
design -copy-from gold -as frame_sync_gold frame_sync_gold
design -copy-from gate -as frame_sync_gate frame_sync_gate

memory_map
opt_clean
expose -input w:u_ring.gen_macro.macro_rdata
expose w:u_ring.gen_macro.macro_addr w:u_ring.gen_macro.macro_wdata w:u_ring.i_en w:u_ring.i_we
delete t:fakeram_256x64
async2sync
dffunmap
expose -dff -evert-dff
opt_clean
select -assert-none t:$*dff* t:$mem*
write_rtlil build/mutants_equiv/M29/everted.il

# Ports only, for the miter generator
blackbox frame_sync_gold frame_sync_gate
write_json build/mutants_equiv/M29/ports.json
