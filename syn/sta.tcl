# Static timing of a synthesized netlist

set out $::env(PXO_OUT)
set top $::env(PXO_TOP)

# Read the slow-corner cells, the macros and every netlist of the design
foreach lib [glob $::env(PXO_LIB_DIR)/*.lib] {
  read_liberty $lib
}
foreach lib $::env(PXO_MACRO_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(PXO_NETLISTS) {
  read_verilog $netlist
}
link_design $top

# Time the ports against the clock edge and leave every reset untimed. The clock
# has no tree and the reset nets have no buffers before placement.
set pxo_pre_placement 1
read_sdc syn/constraint.sdc

# Time data pins only. The reset nets are not buffered before placement, so recovery
# and removal at the asynchronous set and clear pins are left to the layout.
set sta_recovery_removal_checks_enabled 0

# The synchronized reset of the top level has no buffer tree before placement either,
# so its paths into the units are left to the layout, as the unit runs leave their
# reset ports.
set reset_drivers [get_pins -quiet -of_objects [get_nets -quiet rst_sync_n] -filter "direction == output"]
if {[llength $reset_drivers] > 0} {
  set_false_path -through $reset_drivers
}

# Check that every register is clocked
if {[check_setup -verbose -no_clock -multiple_clock -loops -generated_clocks]} {
  puts "check setup clean"
} else {
  puts "check setup failed"
}

# List the endpoints left without a constraint. An output driven only from the
# false-path reset input (pready of pxo_ctl) is one, so the list does not fail the run.
check_setup -verbose -unconstrained_endpoints

# Write the worst paths in full and the failing endpoints as a list
report_checks -path_delay max -group_path_count 5 -digits 1 > $out/timing.txt
report_checks -path_delay min -group_path_count 1 -digits 1 >> $out/timing.txt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 -unique_paths_to_endpoint \
  -slack_max 0 -format summary -digits 1 > $out/failing.txt

# Print the totals that the make target checks
report_wns -digits 1
report_tns -digits 1
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
