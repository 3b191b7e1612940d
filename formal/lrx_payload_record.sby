[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 36

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL lrx_pkg.sv lrx_fifo.sv lrx_payload_ram_free.sv lrx_rs_decoder_pkg.sv lrx_payload_pkg.sv lrx_job_queue.sv lrx_payload_erasure.sv lrx_payload_drain.sv lrx_payload.sv lrx_payload_formal.sv --top lrx_payload_formal -G CHANNEL_BITS=1 -G PREFIX=19
cutpoint a:anyseq
prep -top lrx_payload_formal
memory_map
opt -fast
flatten
opt -full
splitcells
splitnets -driver
opt_clean

[files]
../rtl/pkg/lrx_pkg.sv
../rtl/common/lrx_fifo.sv
lrx_payload_ram_free.sv
../rtl/backend/lrx_rs_decoder_pkg.sv
../rtl/backend/lrx_payload_pkg.sv
../rtl/backend/lrx_job_queue.sv
../rtl/backend/lrx_payload_erasure.sv
../rtl/backend/lrx_payload_drain.sv
../rtl/backend/lrx_payload.sv
lrx_payload_formal.sv
