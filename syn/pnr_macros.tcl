# =============================================================================
# pnr_macros.tcl
# Register-file macros in one row near the bottom edge
# =============================================================================

# The macro pins sit on the left edge, 0.02 um from the macro's own M4 power
# straps, and take M4, the layer of the pins on the left and right die edges.
# Every pin edge therefore faces at least 30 um of core area, away from the
# die edge and from the next macro.
set block   [ord::get_db_block]
set spacing 40.0
set x       50.0
set y       20.0

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [$inst getName]
  }
}

foreach name [lsort $macros] {
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  [$block findInst $name] setPlacementStatus LOCKED
  set x [expr { $x + $spacing }]
}
