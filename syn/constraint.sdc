# Timing constraints

# Clock, 368.64 MHz in picoseconds
set clock_period 2713
create_clock -name clk -period $clock_period [get_ports clk]

# Budget 30% of the period outside the block on every data port
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $reset_port]
}
set_input_delay -clock clk -max [expr {0.3 * $clock_period}] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr {0.3 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The reset input is asynchronous and released through the synchronizer, so
# only the synchronized reset is timed.
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
