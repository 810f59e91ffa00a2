# UNROUTED NETS
# The flow stops on an unrouted net without naming it or counting them, so
# every signal net with two or more pins and no wire is listed here first.
set unrouted_report $::env(REPORTS_DIR)/5_route_unrouted.rpt
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pin_count [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pin_count >= 2 && [$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
set channel [open $unrouted_report w]
puts $channel "unrouted nets [llength $unrouted]"
foreach name $unrouted {
  puts $channel "unrouted $name"
}
close $channel
