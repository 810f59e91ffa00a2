# UNROUTED NETS
# The flow stops on an unrouted net without counting them, so the router's
# own check is run here first and the nets that it names are listed.
set unrouted_report $::env(REPORTS_DIR)/5_route_unrouted.rpt
set routed [tee -variable routed_detail -quiet {design_is_routed -verbose}]
set unrouted {}
set over_limit 0
foreach line [split $routed_detail "\n"] {
  if {[regexp {ODB-0232\] Net (\S+) is not routed} $line -> name]} {
    lappend unrouted $name
  } elseif {[string match "*ODB-0232*message limit*" $line]} {
    set over_limit 1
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
foreach line [split [string trim $routed_detail] "\n"] {
  if {![string match "*ODB-0232*" $line]} {
    puts $channel "detail $line"
  }
}
close $channel
