# PATHS OF EACH CORNER
# The flow's own reports give the worst slack over all corners together, so
# the worst setup and hold paths of each corner are written here, after
# global routing (5) and again at the end (6).
if {![info exists ::pnr_corner_stage]} {
  set ::pnr_corner_stage 6
}
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set path_report $::env(REPORTS_DIR)/${::pnr_corner_stage}_corner_${corner}_${delay}.rpt
    set channel [open $path_report w]
    puts $channel "corner $corner path_delay $delay"
    close $channel
    report_checks -scenes $corner -path_delay $delay -group_path_count 5 \
      -fields {slew cap fanout} -format full_clock_expanded >> $path_report
  }
}
