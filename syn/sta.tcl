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
  # OpenSTA's reader takes no parameters on an instance, which Yosys writes
  # for the black-boxed part, so they are stripped from a copy of the netlist
  set netlist [open $::env(RESULTS_DIR)/1_2_yosys.v]
  set text [read $netlist]
  close $netlist
  regsub -all {#\(\s*(\.[A-Za-z_][A-Za-z0-9_]*\([^()]*\),?\s*)+\)} $text {} text
  set netlist [open $::env(RESULTS_DIR)/1_2_yosys_sta.v w]
  puts -nonewline $netlist $text
  close $netlist
  read_verilog $::env(RESULTS_DIR)/1_2_yosys_sta.v
  link_design $::env(DESIGN_NAME)
  read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc
}

# Port budgets from kg_top replace the SDC's generic input and output delays
source $::env(REPO_DIR)/syn/budgets.tcl
set budget_kind [apply_budgets $::env(DESIGN_NAME)]

# The reset net is not buffered before placement, so recovery and removal
# stay off here and only data pins are timed. rst_n still has its flop budget
# from the SDC, and the layouts time its release.
sta::set_recovery_removal_checks_enabled 0

set wns [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]
set report [open $::env(REPORTS_DIR)/sta.rpt w]
puts $report "design [current_design]"
puts $report "period [get_property [get_clocks clk] period]"
puts $report "budgets $budget_kind"
puts $report "wns $wns"
puts $report "tns $tns"
puts $report "failing_endpoints [sta::endpoint_violation_count max]"
puts $report "flops [llength [all_registers -edge_triggered]]"
puts $report "latches [llength [all_registers -level_sensitive]]"
close $report

report_checks -path_delay max -fields {fanout} -digits 3 >> $::env(REPORTS_DIR)/sta.rpt

# Latest arrival at every output, for the measured input budgets of the units
# it drives (syn/budgets.tcl)
report_checks -path_delay max -to [all_outputs] -format end -group_path_count 100000 \
  -digits 3 > $::env(REPORTS_DIR)/sta_outputs.rpt
