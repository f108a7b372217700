# Timing of one synthesized unit at the slow corner before placement
foreach lib $::env(SLOW_LIB_FILES) {
  read_liberty $lib
}
# A unit with a black-boxed part has no layout database, because every
# instance there needs a LEF view, so OpenSTA alone reads its netlist and
# leaves the part's pins untimed
if {[llength [info commands read_db]]} {
  read_db $::env(RESULTS_DIR)/1_synth.odb
  read_sdc $::env(RESULTS_DIR)/1_synth.sdc
} else {
  read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
  link_design $::env(DESIGN_NAME)
  read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc
}

# Resets are not buffered yet, so recovery and removal stay off and only
# data pins are timed
sta::set_recovery_removal_checks_enabled 0

set wns [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]
set report [open $::env(REPORTS_DIR)/sta.rpt w]
puts $report "design [current_design]"
puts $report "period [get_property [get_clocks clk] period]"
puts $report "wns $wns"
puts $report "tns $tns"
puts $report "failing_endpoints [sta::endpoint_violation_count max]"
puts $report "flops [llength [all_registers -edge_triggered]]"
puts $report "latches [llength [all_registers -level_sensitive]]"
close $report

report_checks -path_delay max -fields {fanout} -digits 3 >> $::env(REPORTS_DIR)/sta.rpt
