# lrx_top timing constraints, times in ps as in the ASAP7 Liberty

set clock_port_name i_clk
set clock_period 2778

create_clock -name i_clk -period $clock_period [get_ports $clock_port_name]
set_clock_uncertainty 50 [get_clocks i_clk]

# Port budgets
# The blocks around us register their side of every port, so we leave them 40 % of the
# period and hold a small minimum delay so that hold is checked at the ports too.
set input_delay_max [expr {0.40 * $clock_period}]
set input_delay_min [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.40 * $clock_period}]
set output_delay_min [expr {0.05 * $clock_period}]

set clock_port [get_ports $clock_port_name]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay -clock i_clk -max $input_delay_max $data_inputs
set_input_delay -clock i_clk -min $input_delay_min $data_inputs

# The reset comes from the station's reset synchronizer flop, which is placed at
# our edge. It gates the AXI valids, BREADY, PREADY and the interrupt so they are
# low from the first cycle of a reset, which makes it a port-to-port path, so we
# give it a smaller input budget than the other inputs.
set reset_delay_max [expr {0.15 * $clock_period}]
set_input_delay -clock i_clk -max $reset_delay_max [get_ports i_rst_n]
set_output_delay -clock i_clk -max $output_delay_max [all_outputs]
set_output_delay -clock i_clk -min $output_delay_min [all_outputs]
