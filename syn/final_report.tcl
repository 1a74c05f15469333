# Worst setup and hold slack of the finished layout at each corner
set path $::env(REPORTS_DIR)/6_finish_corners.rpt
file delete $path
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set channel [open $path a]
    puts $channel "corner $corner $delay"
    close $channel
    report_checks -path_delay $delay -corner $corner -format slack_only >> $path
  }
}
