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

# Parent clock insertion
# The port delays are measured from the clock at our clock port, while our own tree
# reaches our registers some 500 ps later. The parent's registers on the other side
# of each port hang on the parent's balanced tree and see a similar insertion, so we
# move every port budget by 400 ps, a little less than our own insertion. Inputs then
# arrive later by that much, which spares hold buffers on every input path, and
# outputs are captured later by that much, which gives our side of each output the
# same 400 ps. Both shifts come from the one assumption and cancel on a port-to-port
# path, whose budget is the period less both port budgets whatever the parent's
# insertion is. Dropping only the output shift would take 400 ps from those paths
# for no reason. The clock period and uncertainty stay as they are.
set parent_insertion 400
set input_delay_max [expr {$input_delay_max + $parent_insertion}]
set input_delay_min [expr {$input_delay_min + $parent_insertion}]
set output_delay_max [expr {$output_delay_max - $parent_insertion}]
set output_delay_min [expr {$output_delay_min - $parent_insertion}]

# Port drive and load
# A small RVT buffer drives each input and each output sees 3 fF, a few register
# inputs and a short wire. The cell is named without its library, so the timer finds
# it in the slow Liberty, which is read first, and takes the fast Liberty's cell of
# the same name at BC rather than timing the fast corner with a slow driver.
set input_driver BUFx2_ASAP7_75t_R
set output_load 3

set clock_port [get_ports $clock_port_name]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay -clock i_clk -max $input_delay_max $data_inputs
set_input_delay -clock i_clk -min $input_delay_min $data_inputs

# The reset comes from the station's reset synchronizer flop, which is placed at
# our edge. It gates the AXI valids, BREADY, PREADY and the interrupt so they are
# low from the first cycle of a reset, which makes it a port-to-port path, so we
# give it a smaller input budget than the other inputs.
set reset_delay_max [expr {0.15 * $clock_period + $parent_insertion}]
set_input_delay -clock i_clk -max $reset_delay_max [get_ports i_rst_n]
set_output_delay -clock i_clk -max $output_delay_max [all_outputs]
set_output_delay -clock i_clk -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell $input_driver -from_pin A -pin Y $data_inputs
set_load $output_load [all_outputs]
