# Before the reset net is buffered: time data inputs only (reason in config.mk).
set_false_path -from [get_ports i_rst_n]
puts "lrx_top: reset port untimed until the end of this step"
