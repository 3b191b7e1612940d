# Give the reset port its delays back before the step writes its constraints.
unset_path_exceptions -from [get_ports i_rst_n]
puts "lrx_top: reset port timed again"
