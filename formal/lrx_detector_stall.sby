[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL lrx_pkg.sv lrx_tables_pkg.sv lrx_cordic.sv lrx_detector_rotor.sv lrx_detector_scale.sv lrx_detector.sv lrx_detector_stall_formal.sv --top lrx_detector_stall_formal
prep -top lrx_detector_stall_formal
memory_map
opt -fast
flatten
opt_clean

[files]
../rtl/pkg/lrx_pkg.sv
../rtl/pkg/lrx_tables_pkg.sv
../rtl/common/lrx_cordic.sv
../rtl/backend/lrx_detector_rotor.sv
../rtl/backend/lrx_detector_scale.sv
../rtl/backend/lrx_detector.sv
lrx_detector_stall_formal.sv
