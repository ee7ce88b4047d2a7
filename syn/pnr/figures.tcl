# Layout figures of the unit

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set physical_only [find_physical_only_masters]

# Count cells and their area, leaving out fill and tap cells
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Write one figure a line
set handle [open $::env(REPORTS_DIR)/tdm_figures.txt w]
puts $handle "cells $cells"
puts $handle [format "area %.1f" $area]
puts $handle [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]
foreach corner $::env(CORNERS) {
  puts $handle [format "setup %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $handle [format "hold %s %.1f" $corner [worst_slack -min -corner $corner]]
}
puts $handle "unrouted $unrouted"
close $handle
puts "layout: figures written to $::env(REPORTS_DIR)/tdm_figures.txt"
