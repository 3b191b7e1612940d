[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL lrx_fifo.sv lrx_fifo_formal.sv --top lrx_fifo_formal
prep -top lrx_fifo_formal

[files]
../rtl/common/lrx_fifo.sv
lrx_fifo_formal.sv
