# Timing constraints

# Clock, 368.64 MHz in picoseconds
# The exact period is 2,712.67 ps. It is rounded down, so that every check is at
# least as strict as at the stated clock.
set clock_period 2712
create_clock -name clk -period $clock_period [get_ports clk]

# Clock insertion delay of a unit's flops after the clock tree, BC and WC
# The delay depends on the unit's die and macros, so each unit has its own pair,
# measured at the flops that the inputs reach in its own layout. A unit not
# listed takes the pair of pxo_dmrs, and make pnr fails when a pair lies outside
# the delays measured in the layout.
set insertion {
  pxo_dmrs {145 235}
  pxo_fram {290 492}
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

# Clock jitter
# Setup loses up to one period jitter of the clock source in every cycle. Hold
# compares two edges of the same cycle, which differ only by the jitter and noise
# that the tree adds between launch and capture. The clock source is not part of
# the block, so 50 ps of period jitter and 20 ps of edge jitter are assumed here.
set jitter_setup 50
set jitter_hold 20
foreach clock_name {clk clk_launch clk_capture} {
  set_clock_uncertainty -setup $jitter_setup [get_clocks $clock_name]
  set_clock_uncertainty -hold $jitter_hold [get_clocks $clock_name]
}

# Port budgets
# A path between two units leaves one through an output and enters the next
# through an input, and each side is given half of the period, so the two
# budgets add up to one period. Both external delays are therefore half of the
# period.
#
# A few outputs follow an input within the cycle (a ready decoded from the
# offered beat or request). Such a path may take 20% of the period, and the
# ports at either end of it, in the neighbouring units, are given 40% instead of
# half, so that the three parts still add up to one period. The table lists
# those end ports of every unit. The register window of pxo_ctl passes through
# two units within the cycle (a request decoded by the window's owner and its
# answer decoded again by pxo_ctl), which no split of one period into unit
# budgets can cover, so it is timed only with the whole design (make
# synth-pxo_top).
set through_ends {
  pxo_ctl {ctl_be_table ctl_dp_clear srch_ctl_slot_valid srch_ctl_slot}
  pxo_dmrs {dmrs_chest_valid dmrs_chest_beat dmrs_chest_ready dmrs_reb_rd_valid
    dmrs_reb_rd_pos dmrs_reb_rd_sc reb_dmrs_rd_ready}
  pxo_sss {srch_dmrs_rd_valid srch_dmrs_rd_pos srch_dmrs_rd_sc dmrs_srch_rd_ready
    srch_pss_run srch_trk_acq_valid srch_trk_hold trk_srch_load_open}
  pxo_fram {fram_ctl_slot_start}
  pxo_trk {trk_ctl_drift trk_ctl_dll_on}
  pxo_chest {chest_mmse_set chest_mmse_ready ctl_be_cfg}
  pxo_mmse {ctl_be_cfg}
  pxo_eq {eq_mmse_rd_half eq_mmse_rd_sc mmse_eq_rd_ready eq_reb_rd_valid eq_reb_rd_pos
    eq_reb_rd_sc reb_eq_rd_ready ctl_be_cfg}
}
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set reset_port [get_ports -quiet rst_n]
set port_half [expr {0.5 * $clock_period}]
set port_tight [expr {0.6 * $clock_period}]
set port_through [expr {0.2 * $clock_period}]

# Give the ports in bits another maximum external delay, inputs and outputs alike
proc set_external_max {bits delay} {
  set inputs {}
  set outputs {}
  foreach bit $bits {
    if {[get_property $bit direction] eq "input"} {
      lappend inputs $bit
    } else {
      lappend outputs $bit
    }
  }
  if {[llength $inputs] > 0} {
    set_input_delay -clock clk_launch -max $delay $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock clk_capture -max $delay $outputs
  }
}

set end_ports {}
if {[dict exists $through_ends [current_design]]} {
  foreach name [dict get $through_ends [current_design]] {
    set bits [get_ports -quiet [list $name "$name\\\[*\\\]"]]
    if {[llength $bits] == 0} {
      error "constraint.sdc: [current_design] has no port $name"
    }
    lappend end_ports {*}$bits
  }
}
set_input_delay -clock clk_launch -max $port_half $data_inputs
set_input_delay -clock clk_launch -min 20 $data_inputs
set_output_delay -clock clk_capture -max $port_half [all_outputs]
set_output_delay -clock clk_capture -min 20 [all_outputs]
set_external_max $end_ports $port_tight

# Limit a path from an input straight to an output to its 20%. The timer adds
# both external delays to such a path, so the limit is their sum plus the budget.
set_max_delay [expr {2 * $port_half + $port_through}] -from $data_inputs -to [all_outputs]

# Locked configuration
# pxo_ctl decodes ctl_carrier_cfg and ctl_fram_cfg from its CARRIER, F0_PHASE,
# SSB_CENTER and TIMING registers without a register in between, so the ports
# change only at the edge that ends a write to one of them. Those registers are
# locked while the datapath is enabled or busy, and the next APB access can set
# CTRL.ENABLE two edges after the write at the earliest. A unit uses no value that
# it took from the ports before the enable edge: a register that loads from them
# while disabled loads again at that edge, a register that loads from such a copy
# does so only while enabled, and the datapath pipelines carry no valid data until
# the first symbol, long after the enable. Every path through the ports is
# therefore given two cycles. a_config_change_cause and a_config_settled_at_enable
# in pxo_ctl_chk check the premise at pxo_ctl, and a_locked_stable checks that the
# ports hold while locked.
#
# The two cycles are split like the single cycle of the other ports between units:
# pxo_ctl gets one period from its registers to the ports, and the unit one period
# from the ports to its flops. A path from one of these ports straight to an output
# keeps the limit of a path through a unit (set_max_delay above, which ranks before
# this exception), and the one-period external delay leaves it no room, so a unit
# run fails on such a path. No unit has one.
if {[current_design] eq "pxo_top"} {
  set locked_config [get_pins -quiet {u_ctl/ctl_carrier_cfg[*] u_ctl/ctl_fram_cfg[*]}]
  if {[llength $locked_config] == 0} {
    error "constraint.sdc: pxo_top has no configuration pins on u_ctl"
  }
} else {
  set locked_config [get_ports -quiet {ctl_carrier_cfg ctl_carrier_cfg\[*\] ctl_fram_cfg ctl_fram_cfg\[*\]}]
  set_external_max $locked_config $clock_period
}
if {[llength $locked_config] > 0} {
  set_multicycle_path -setup 2 -through $locked_config
  set_multicycle_path -hold 1 -through $locked_config
}

# Neighbour cells
# Every input is driven by an output buffer of the neighbouring unit, and every
# output drives an input buffer of the neighbour and the wire to it, taken as
# 2 fF.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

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
