# UNROUTED NETS
# The flow stops on an unrouted or open net without counting them, so the
# router's own check is run here first and every net that it names is listed.
set unrouted_report $::env(REPORTS_DIR)/5_route_unrouted.rpt
set routed [tee -variable routed_detail -quiet {design_is_routed -verbose}]
set unrouted {}
set details {}
set over_limit 0
foreach line [split [string trim $routed_detail] "\n"] {
  if {[regexp {\mNet (\S+)} $line -> name]} {
    if {$name ni $unrouted} {
      lappend unrouted $name
    }
  } elseif {[regexp -nocase {message limit} $line]} {
    set over_limit 1
  } elseif {$line ne ""} {
    lappend details $line
  }
}
set channel [open $unrouted_report w]
puts $channel "design routed $routed"
if {$over_limit} {
  puts $channel "unrouted nets over [llength $unrouted]"
} else {
  puts $channel "unrouted nets [llength $unrouted]"
}
foreach name $unrouted {
  puts $channel "unrouted $name"
}
foreach line $details {
  puts $channel "detail $line"
}
close $channel
