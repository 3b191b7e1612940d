# lrx_job_queue at its full size
read_slang -DFORMAL ../rtl/pkg/lrx_pkg.sv ../rtl/common/lrx_fifo.sv ../rtl/backend/lrx_job_queue.sv lrx_job_queue_formal.sv --top lrx_job_queue_formal
prep -top lrx_job_queue_formal
memory_map
opt -fast
