[tasks]
prove

[options]
vcd_sim on
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL lrx_pkg.sv lrx_fifo.sv lrx_job_queue.sv lrx_job_queue_formal.sv --top lrx_job_queue_formal
prep -top lrx_job_queue_formal
memory_map
opt -fast

[files]
../rtl/pkg/lrx_pkg.sv
../rtl/common/lrx_fifo.sv
../rtl/backend/lrx_job_queue.sv
lrx_job_queue_formal.sv
