# Repair buffer limit of the flow's timing repairs, raised to
# REPAIR_BUFFER_PERCENT of the instances, for a unit whose hold margin needs
# more buffers than the resizer's default of 20 %
source $::env(REPO_DIR)/syn/pnr_async.tcl
if {![llength [info commands flow_repair_timing_helper]]} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper -max_buffer_percent $::env(REPAIR_BUFFER_PERCENT) {*}$args
  }
}
