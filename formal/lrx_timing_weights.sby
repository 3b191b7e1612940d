[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL lrx_pkg.sv lrx_fifo.sv lrx_payload_ram_free.sv lrx_timing_estimator_free.sv lrx_farrow.sv lrx_timing_power.sv lrx_timing.sv lrx_timing_weights_formal.sv --top lrx_timing_weights_formal
cutpoint a:anyseq
prep -top lrx_timing_weights_formal
memory_map
opt -fast
flatten
opt_clean

[files]
../rtl/pkg/lrx_pkg.sv
../rtl/common/lrx_fifo.sv
lrx_payload_ram_free.sv
lrx_timing_estimator_free.sv
../rtl/backend/lrx_farrow.sv
../rtl/backend/lrx_timing_power.sv
../rtl/backend/lrx_timing.sv
lrx_timing_weights_formal.sv
