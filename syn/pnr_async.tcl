# Recovery and removal checks on every asynchronous clear, so that the release
# of rst_n is timed and repaired from the clock tree on. OpenROAD has them on
# by default, and we set them anyway so that no step depends on that. The
# worst recovery and removal paths go to the step's log.
sta::set_recovery_removal_checks_enabled 1
puts "Recovery and removal checks [expr {[sta::recovery_removal_checks_enabled] ? "on" : "off"}]"
report_checks -path_group asynchronous -path_delay max -digits 3
report_checks -path_group asynchronous -path_delay min -digits 3
