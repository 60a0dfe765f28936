# Figures of the finished layout for the report reader, one "name value" line each

set out [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]

# Cells and macros
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if {$type eq "CORE"} {
    incr cells
  } elseif {$type eq "BLOCK"} {
    incr macros
  }
}
puts $out "cells $cells"
puts $out "macros $macros"

# Area and utilization
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "CORE_SPACER"} {
    set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  }
}
puts $out [format "area_um2 %.1f" $cell_area]
puts $out [format "utilization_pct %.1f" [expr {100.0 * $cell_area / $core_area}]]

# Worst slack per corner
# The scene queries answer in seconds, and the report gives picoseconds.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {kind min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $min_max]
    puts $out [format "%s_ws_%s %.1f" $kind $corner [expr {$slack * 1e12}]]
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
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
