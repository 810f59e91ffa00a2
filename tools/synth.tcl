# ARGUMENTS
# Words are name=value, and lib, list and param may repeat.
set top ""
set out ""
set sdc ""
set threads 1
set libs {}
set dont_use {}
set lists {}
set params {}
set blackboxes {}

foreach word $argv {
  set split_at [string first = $word]
  if {$split_at < 1} {
    puts stderr "synth: argument without a name: $word"
    exit 2
  }
  set key [string range $word 0 [expr {$split_at - 1}]]
  set value [string range $word [expr {$split_at + 1}] end]
  switch -- $key {
    top { set top $value }
    out { set out $value }
    sdc { set sdc $value }
    threads { set threads $value }
    lib { lappend libs $value }
    dont_use { lappend dont_use $value }
    list { lappend lists $value }
    param { lappend params $value }
    blackbox { lappend blackboxes $value }
    default {
      puts stderr "synth: unknown argument $key"
      exit 2
    }
  }
}

foreach {name value} [list top $top out $out sdc $sdc] {
  if {$value eq ""} {
    puts stderr "synth: missing $name="
    exit 2
  }
}
if {[llength $libs] == 0 || [llength $lists] == 0} {
  puts stderr "synth: needs at least one lib= and one list="
  exit 2
}

# FILE LISTS
# Lists hold source paths and nested -f lists, relative to the repository root.
proc read_list {path} {
  if {![file exists $path]} {
    puts stderr "synth: missing file list $path"
    exit 1
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set files {}
  set nested 0
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {$nested} {
        set files [concat $files [read_list $word]]
        set nested 0
      } elseif {$word eq "-f"} {
        set nested 1
      } elseif {[string index $word 0] in {- +}} {
        puts stderr "synth: option $word in $path is not understood here"
        exit 1
      } elseif {![file exists $word]} {
        puts stderr "synth: missing source $word (listed in $path)"
        exit 1
      } else {
        lappend files $word
      }
    }
  }
  return $files
}

set sources {}
foreach list_file $lists {
  set sources [concat $sources [read_list $list_file]]
}

# LIBRARIES
# The first library sets the time unit, so the standard cells (ps) must come
# ahead of the macros (ns).
foreach lib $libs {
  read_liberty $lib
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

# DESIGN
set read_options [list -top $top]
foreach param $params {
  lappend read_options -parameter $param
}
foreach module $blackboxes {
  lappend read_options -blackbox $module
}
read_rtl {*}$read_options {*}$sources

set_thread_count $threads
set_reset_inputs rst
set_design_rules -same_polarity
read_sdc $sdc

# BUILD
# The stages folder gives the equivalence checker the steps between source and gates
file mkdir $out
synthesize -removed $out/removed.txt -stages $out/stages

# REPORTS
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 20 > $out/paths.rpt
report_checks -path_count 100000 -format end > $out/endpoints.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_check_types > $out/checks.rpt

# WORST PATH OF EACH FAMILY
# Endpoints that differ only in bit indexes form one family, so a wide bus
# does not hide the next-worst logic.
set family_limit 25
set seen [dict create]
set channel [open $out/endpoints.rpt r]
set families {}
while {[gets $channel line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
    continue
  }
  set key "[regsub -all {\[[0-9]+\]} $start {[]}] [regsub -all {\[[0-9]+\]} $end {[]}]"
  if {[dict exists $seen $key]} {
    continue
  }
  dict set seen $key 1
  lappend families $end
  if {[llength $families] >= $family_limit} {
    break
  }
}
close $channel

set family_report $out/families.rpt
set channel [open $family_report w]
close $channel
foreach end $families {
  report_checks -to $end >> $family_report
}

write_netlist $out/netlist.v
