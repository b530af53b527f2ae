# CLOCK
set clock_period 3003
create_clock -name clk -period $clock_period [get_ports clk]

# PORT DELAYS
set io_max [expr {0.2 * $clock_period}]
set input_min 60
set output_min 0
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET
# rst_n is asserted asynchronously and released by a synchronizer outside
# the block, and its net stays unbuffered until the reset tree is built.
# Its recovery and removal are therefore left untimed here.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
