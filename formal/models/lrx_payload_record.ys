# lrx_payload on channels 0 and 1 after the fixed opening of 19 tokens
read_slang -DFORMAL ../rtl/pkg/lrx_pkg.sv ../rtl/common/lrx_fifo.sv lrx_payload_ram_free.sv ../rtl/backend/lrx_rs_decoder_pkg.sv ../rtl/backend/lrx_payload_pkg.sv ../rtl/backend/lrx_job_queue.sv ../rtl/backend/lrx_payload_erasure.sv ../rtl/backend/lrx_payload_drain.sv ../rtl/backend/lrx_payload.sv lrx_payload_formal.sv --top lrx_payload_formal -G CHANNEL_BITS=1 -G PREFIX=19
cutpoint a:anyseq
prep -top lrx_payload_formal
memory_map
opt -fast
flatten
opt -full
splitcells
splitnets -driver
opt_clean
