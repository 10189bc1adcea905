# Timing constraints

# Clock, 368.64 MHz in picoseconds
set clock_period 2713
create_clock -name clk -period $clock_period [get_ports clk]

# Clock insertion delay of a unit's flops after the clock tree, BC and WC
# The delay depends on the unit's die and macros, so each unit has its own pair,
# measured at the flops that the inputs reach in its own layout. A unit not
# listed takes the pair of pxo_dmrs, and make pnr fails when a pair lies outside
# the delays measured in the layout.
set insertion {
  pxo_dmrs {180 330}
  pxo_fram {480 680}
}
set unit_insertion [dict get $insertion pxo_dmrs]
if {[dict exists $insertion [current_design]]} {
  set unit_insertion [dict get $insertion [current_design]]
}
lassign $unit_insertion insertion_bc insertion_wc

# The synthesis timing run sets pxo_pre_placement before it reads this file.
set pre_placement [expr {[info exists ::pxo_pre_placement] && $::pxo_pre_placement}]

# The flops that drive a unit's inputs and take its outputs sit in other units of
# the whole design and see about the same clock insertion delay as the unit's own
# flops. The ports are therefore timed against two virtual clocks that carry that
# delay as source latency, which is kept after the clock tree is built (a latency
# without -source is dropped then). A single SDC serves both corners, so each
# check takes the delay of the corner at which it is critical: setup the WC delay
# and hold the BC delay. clk_launch starts the input paths (latest edge for setup,
# earliest for hold) and clk_capture ends the output paths (its early latency is
# the one setup uses, its late latency the one hold uses).
create_clock -name clk_launch -period $clock_period
create_clock -name clk_capture -period $clock_period
if {!$pre_placement} {
  set_clock_latency -source -max $insertion_wc [get_clocks clk_launch]
  set_clock_latency -source -min $insertion_bc [get_clocks clk_launch]
  set_clock_latency -source -min $insertion_wc [get_clocks clk_capture]
  set_clock_latency -source -max $insertion_bc [get_clocks clk_capture]

  # Give the ideal clock the BC delay until the tree is built, so that hold on the
  # ports is neither repaired nor hidden during placement. Setup on the ports is
  # off by the difference of the corners until then. The flow drops this latency
  # when it propagates the clock after the tree is built.
  set_clock_latency $insertion_bc [get_clocks clk]
}

# Budget 30% of the period outside the unit on every port
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set reset_port [get_ports -quiet rst_n]
set_input_delay -clock clk_launch -max [expr {0.3 * $clock_period}] $data_inputs
set_input_delay -clock clk_launch -min 20 $data_inputs
set_output_delay -clock clk_capture -max [expr {0.3 * $clock_period}] [all_outputs]
set_output_delay -clock clk_capture -min 20 [all_outputs]

# The reset input of pxo_top is asynchronous and released through the
# synchronizer, so only the synchronized reset is timed. A unit's rst_n comes
# from that synchronizer, so it keeps the port budgets above and its recovery and
# removal are checked at every flop in the layout. Before placement the reset nets
# have no buffer tree, so the synthesis timing run leaves every reset untimed.
if {[llength $reset_port] > 0} {
  if {$pre_placement || [current_design] eq "pxo_top"} {
    set_false_path -from $reset_port
  }
}
