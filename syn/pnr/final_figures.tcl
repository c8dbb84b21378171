# figures for the pass check, on the extracted parasitics of the final stage
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format full_clock_expanded -fields {slew cap fanout} \
    -digits 1 > $::env(REPORTS_DIR)/pcr_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -format full_clock_expanded -fields {slew cap fanout} \
    -digits 1 > $::env(REPORTS_DIR)/pcr_hold_$corner.rpt
}

# placed cells without fill, taps and decaps, and nets with two or more pins but no wire
set block [ord::get_db_block]
set cells 0
set cell_area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master isEndCap] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  if {[string match DECAP* [$master getName]]} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight]}]
}
set unit [expr {double([$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]
set core_area [expr {[$core dx] / $unit * [$core dy] / $unit}]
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
set figures [open $::env(REPORTS_DIR)/pcr_figures.txt w]
puts $figures "cells $cells"
puts $figures "cell_area_um2 [format %.1f [expr {$cell_area / $unit / $unit}]]"
puts $figures "core_area_um2 [format %.1f $core_area]"
puts $figures "utilization [format %.4f [expr {$cell_area / $unit / $unit / $core_area}]]"
puts $figures "unrouted_nets $unrouted"
close $figures
