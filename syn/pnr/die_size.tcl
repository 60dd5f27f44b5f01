# =============================================================================
# die_size.tcl
# Square die from cell area or pin count
# =============================================================================

set block  [ord::get_db_block]
set margin $::env(CORE_MARGIN)
set pitch  $::env(PNR_PIN_EDGE)

# Cell area and pins of the synthesized netlist
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]]}]
}
set pins [llength [$block getBTerms]]

# A unit with many ports for its logic gets a die with enough edge for its
# pins, to avoid pin congestion at the die edge.
set core_by_area [expr {sqrt($area / ($::env(CORE_UTILIZATION) / 100.0))}]
set core_by_pins [expr {$pins * $pitch / 4.0 - 2 * $margin}]
set core [expr {int(ceil(max($core_by_area, $core_by_pins)))}]
set die  [expr {$core + 2 * $margin}]
if {$core_by_pins > $core_by_area} {
  set rule "pins"
} else {
  set rule "cell area"
}
puts [format "die %d um by %s, %d pins, %.0f um2 of cells" $die $rule $pins $area]

set ::env(CORE_UTILIZATION) ""
set ::env(DIE_AREA)  [list 0 0 $die $die]
set ::env(CORE_AREA) [list $margin $margin [expr {$die - $margin}] [expr {$die - $margin}]]
