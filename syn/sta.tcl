# Static timing of the synthesized netlist

set out $::env(PXO_OUT)
set top $::env(PXO_TOP)

foreach lib [glob $::env(PXO_LIB_DIR)/*.lib] {
  read_liberty $lib
}
foreach lib $::env(PXO_MACRO_LIBS) {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
read_sdc syn/constraint.sdc

# Report the worst paths and the totals
report_checks -path_delay max -group_path_count 5 -digits 1 > $out/timing.txt
report_checks -path_delay min -group_path_count 1 -digits 1 >> $out/timing.txt
report_wns -digits 1
report_tns -digits 1
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
