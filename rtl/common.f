common/lrx_ram_sp.sv
common/lrx_ram_1r1w.sv
common/lrx_fifo.sv
common/lrx_cordic.sv
