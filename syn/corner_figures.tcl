# Worst slack per corner and unrouted nets
# The flow reports only the worst slack over both corners and no count of unrouted nets.

set out [open $::env(REPORTS_DIR)/6_corner_figures.rpt w]

# Worst slack per corner
foreach corner $::env(CORNERS) {
  foreach {kind min_max} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $min_max -corner $corner -sort_by_slack] 0]
    if {$path eq ""} {
      error "no $kind path at corner $corner"
    }
    puts $out [format "%s_%s %s" $kind $corner [sta::format_time [$path slack] 1]]
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"
close $out
