# Slack per corner after the final report

set corners_report $::env(REPORTS_DIR)/6_finish_corners.rpt
set paths_report $::env(REPORTS_DIR)/6_finish_paths.rpt
set corners_file [open $corners_report w]

# Report the worst setup and hold slack of each corner
foreach corner_name $::env(CORNERS) {
  set scene [sta::find_scene $corner_name]
  set setup_slack [sta::time_sta_ui [sta::worst_slack_scene $scene max]]
  set hold_slack [sta::time_sta_ui [sta::worst_slack_scene $scene min]]
  set line [format "corner %s setup worst slack %.2f ps hold worst slack %.2f ps" \
    $corner_name $setup_slack $hold_slack]
  puts $line
  puts $corners_file $line
}

# Report recovery and removal at the asynchronous pins of each corner
set async_pins [all_registers -async_pins]
foreach corner_name $::env(CORNERS) {
  set checks {}
  foreach delay {max min} {
    set paths [find_timing_paths -path_delay $delay -to $async_pins -scenes $corner_name]
    if { [llength $paths] == 0 } {
      lappend checks none
    } else {
      lappend checks [format "%.2f ps" [get_property [lindex $paths 0] slack]]
    }
  }
  set line [format "corner %s recovery worst slack %s removal worst slack %s" \
    $corner_name {*}$checks]
  puts $line
  puts $corners_file $line
}

# Report the clock insertion delay at the flops that the inputs reach
foreach corner_name $::env(CORNERS) {
  set delays {}
  foreach delay {max min} {
    set paths [find_timing_paths -path_delay $delay -from [all_inputs] \
      -to [all_registers -data_pins] -scenes $corner_name \
      -group_path_count 1000000 -endpoint_path_count 1]
    foreach path $paths {
      lappend delays [sta::time_sta_ui [$path target_clk_delay]]
    }
  }
  if { [llength $delays] == 0 } {
    set line "corner $corner_name insertion none"
  } else {
    set delays [lsort -real $delays]
    set line [format "corner %s insertion min %.2f ps median %.2f ps max %.2f ps" \
      $corner_name [lindex $delays 0] [lindex $delays [expr {[llength $delays] / 2}]] \
      [lindex $delays end]]
  }
  puts $line
  puts $corners_file $line
}

# Report whether every net is routed
if { [design_is_routed] } {
  set line "routed every net"
} else {
  set line "routed not every net"
}
puts $line
puts $corners_file $line
close $corners_file

# Write the worst paths of each corner, overall, from the inputs and to the outputs
close [open $paths_report w]
foreach corner_name $::env(CORNERS) {
  foreach delay {max min} {
    puts "corner $corner_name worst $delay path"
    report_checks -path_delay $delay -scenes $corner_name -fields {slew cap fanout} \
      -format full_clock_expanded >> $paths_report
    report_checks -path_delay $delay -scenes $corner_name -from [all_inputs] \
      -format full_clock_expanded >> $paths_report
    report_checks -path_delay $delay -scenes $corner_name -to [all_outputs] \
      -format full_clock_expanded >> $paths_report
  }
}
