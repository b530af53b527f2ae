# CLOCK
set clock_period 3003
create_clock -name clk -period $clock_period [get_ports clk]

# PORT DELAYS
# Every budget is a fraction of the period, so that a layout block's ports
# are budgeted as the top's are. A block's neighbour at the top is assumed
# to spend the same share on its side of the port.
set input_max [expr {0.20 * $clock_period}]
set input_min [expr {0.02 * $clock_period}]
set output_max [expr {0.20 * $clock_period}]
set output_min [expr {0.00 * $clock_period}]
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET
# rst_n is asserted asynchronously and released by a synchronizer outside
# the block. Its net stays unbuffered through synthesis and placement, so its
# recovery and removal are left untimed until then. syn/pnr/cts.tcl
# removes this false path at the start of CTS.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
