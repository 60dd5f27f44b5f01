# =============================================================================
# macro_place.tcl
# SRAM macros in two rows around the cell band
# =============================================================================

set block  [ord::get_db_block]
set gap    $::env(PNR_MACRO_GAP)
set inset  $::env(PNR_MACRO_INSET)
set core   [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]
set core_t [ord::dbu_to_microns [$core yMax]]

# Macros in name order, so columns of one RAM stay side by side
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
set macros  [lsort -dictionary $macros]
set count   [llength $macros]
set columns [expr {($count + 1) / 2}]
if {$count != $::env(PNR_MACRO_COUNT)} {
  error "expected $::env(PNR_MACRO_COUNT) macros, found $count"
}

# Top row pins down, bottom row mirrored so its pins face up
set index 0
foreach name $macros {
  set master [[$block findInst $name] getMaster]
  set width  [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
  set column [expr {$index % $columns}]
  set x [expr {$core_x + $inset + $column * ($width + $gap)}]
  if {$index < $columns} {
    place_macro -macro_name $name -location [list $x [expr {$core_t - $inset - $height}]] \
      -orientation R0
  } else {
    place_macro -macro_name $name -location [list $x [expr {$core_y + $inset}]] \
      -orientation MX
  }
  incr index
}
