# Setup and hold slack of the routed reduced block at each corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set wns [sta::worst_slack -corner $corner $min_max]
    set tns [sta::total_negative_slack -corner $corner $min_max]
    puts $report "$corner $check wns $wns tns $tns"
  }
}
close $report
