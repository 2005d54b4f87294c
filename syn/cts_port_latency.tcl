# The flow's own repair after clock tree synthesis is switched off
# (SKIP_CTS_REPAIR_TIMING) and run here instead, so that every hold and setup
# repair sees the insertion delays of this tree at the ports rather than the
# figures of an earlier layout in the SDC. The early figure is the fast
# corner's smallest and the late figure the slow corner's largest, as in the
# SDC.
source [file join [file dirname [info script]] clock_tree.tcl]

# INSERTION DELAYS
estimate_parasitics -placement
set insertion_slow [hb_clock_insertion slow]
set insertion_fast [hb_clock_insertion fast]
puts [format "clock insertion slow %s %s fast %s %s" {*}$insertion_slow {*}$insertion_fast]

# PORT CLOCK
set_clock_latency -source -early [lindex $insertion_fast 0] [get_clocks clk_port]
set_clock_latency -source -late [lindex $insertion_slow 1] [get_clocks clk_port]

# REPAIR
repair_timing_helper
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after repair: $msg"
}
check_placement -verbose
report_worst_slack -max
report_worst_slack -min
