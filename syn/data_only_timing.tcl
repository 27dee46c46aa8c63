# ==============================================================================
# data_only_timing.tcl : time data pins only before placement
# ==============================================================================

set ::sta_recovery_removal_checks_enabled 0
puts "Recovery and removal checks are off in this step"
