pkg/lrx_pkg.sv
pkg/lrx_tables_pkg.sv
pkg/lrx_regs_pkg.sv
common/lrx_ram_sp.sv
common/lrx_ram_1r1w.sv
common/lrx_fifo.sv
common/lrx_cordic.sv
frontend/lrx_frontend.sv
backend/lrx_backend.sv
top/lrx_regs.sv
top/lrx_top.sv
