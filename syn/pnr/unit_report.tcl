# =============================================================================
# unit_report.tcl
# Per-corner slack, cells and routing summary of a unit
# =============================================================================

set block  [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/6_unit.rpt w]

# -----------------------------------------------------------------------------
# Cells, without fill, decap and tap cells
# -----------------------------------------------------------------------------
set cells  0
set macros 0
set area   0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name   [$master getName]
  if {[$master isFiller] || [regexp {_(fill|decap|antennanp)_} $name]} {
    continue
  }
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]]}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
puts $report [format "cells %d" $cells]
puts $report [format "macros %d" $macros]
puts $report [format "area %.1f" $area]

# -----------------------------------------------------------------------------
# Signal nets with two or more pins and no wire
# -----------------------------------------------------------------------------
set nets     0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report [format "nets %d" $nets]
puts $report [format "unrouted %d" $unrouted]

# -----------------------------------------------------------------------------
# Worst slack per corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup %.3f hold %.3f setup_tns %.3f hold_tns %.3f" $corner \
    [sta::worst_slack -max -scene $corner] [sta::worst_slack -min -scene $corner] \
    [sta::total_negative_slack -max -scene $corner] \
    [sta::total_negative_slack -min -scene $corner]]
}
close $report

# Worst paths per corner, for reading only
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -fields {slew cap fanout} -digits 3 \
    > $::env(REPORTS_DIR)/6_paths_${corner}_max.rpt
  report_checks -path_delay min -scenes $corner -fields {slew cap fanout} -digits 3 \
    > $::env(REPORTS_DIR)/6_paths_${corner}_min.rpt
}
