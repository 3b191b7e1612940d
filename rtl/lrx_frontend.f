pkg/lrx_pkg.sv
pkg/lrx_tables_pkg.sv
common/lrx_ram_sp.sv
frontend/lrx_tuner.sv
frontend/lrx_cic.sv
frontend/lrx_chan_filter.sv
frontend/lrx_frontend.sv
