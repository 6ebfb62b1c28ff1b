# =============================================================================
# pnr_macros.tcl
# Register-file macros in two columns facing the core
# =============================================================================

# The macro pins are 24 nm deep on the M4 edge of the macro, and the macro's
# own M4 power straps begin 72 nm further in, the spacing that wide M4 metal
# needs. The M4 pad of a via from M5 is 46 nm long, so a via on a pin's centre
# ends 11 nm inside the macro and breaks that spacing. Each macro is
# therefore placed with its pins on M4 tracks and with an M5 track where the
# pad of a via ends flush with the inner end of the pins. The next M5 track
# inward then lies too far in for its via to reach a pin at all. The origin
# also sits on a row boundary.

set block [ord::get_db_block]
set tech  [ord::get_db_tech]
set dbu   [$block getDbUnitsPerMicron]

set halo 2.0
if { [info exists ::env(MACRO_ROWS_HALO_X)] } {
  set halo $::env(MACRO_ROWS_HALO_X)
}
set edge_gap [expr { round($halo * $dbu) }]

# =============================================================================
# Grids
# =============================================================================

set core [$block getCoreArea]
set core_x0 [$core xMin]
set core_y0 [$core yMin]
set core_x1 [$core xMax]
set core_y1 [$core yMax]

set row  [lindex [$block getRows] 0]
set site [$row getSite]
set row_height [$site getHeight]

proc pattern {grid axis} {
  if { $axis eq "x" } {
    lassign [$grid getGridPatternX 0] origin count step
  } else {
    lassign [$grid getGridPatternY 0] origin count step
  }
  return [list $origin $step]
}

# =============================================================================
# Pin edge of the macro master
# =============================================================================

set names {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend names [$inst getName]
  }
}
if { [llength $names] == 0 } {
  return
}
set macros {}
foreach name [lsort -dictionary $names] {
  lappend macros [$block findInst $name]
}

# Every macro has the same master, with its signal pins on the left edge.
set master [[lindex $macros 0] getMaster]
set width  [$master getWidth]
set height [$master getHeight]
set pin_layer ""
set pin_y0 ""
set pin_depth 0
foreach mterm [$master getMTerms] {
  if { [$mterm getSigType] in {POWER GROUND} } {
    continue
  }
  foreach mpin [$mterm getMPins] {
    foreach box [$mpin getGeometry] {
      set pin_layer [$box getTechLayer]
      set pin_depth [expr { max($pin_depth, [$box xMax]) }]
      set centre [expr { ([$box yMin] + [$box yMax]) / 2 }]
      if { $pin_y0 eq "" || $centre < $pin_y0 } {
        set pin_y0 $centre
      }
    }
  }
}

set via_layer [[$pin_layer getUpperLayer] getUpperLayer]
lassign [pattern [$block findTrackGrid $pin_layer] y] pin_track_origin pin_track_step
lassign [pattern [$block findTrackGrid $via_layer] x] via_track_origin via_track_step

# Half length of the pin-layer pad of the default via up from the pins
set pad_half ""
foreach via [$tech getVias] {
  if { [$via getBottomLayer] ne $pin_layer || [$via getTopLayer] ne $via_layer } {
    continue
  }
  foreach box [$via getBoxes] {
    if { [$box getTechLayer] eq $pin_layer } {
      set pad_half [expr { ([$box xMax] - [$box xMin]) / 2 }]
    }
  }
  if { [$via isDefault] } {
    break
  }
}
if { $pad_half eq "" } {
  error "pnr_macros.tcl: no via from [$pin_layer getName] to [$via_layer getName]"
}

# =============================================================================
# Legal origins
# =============================================================================

proc on_grid {value origin step} {
  return [expr { (($value - $origin) % $step + $step) % $step == 0 }]
}

proc gcd {a b} {
  while { $b != 0 } {
    lassign [list $b [expr { $a % $b }]] a b
  }
  return $a
}

# Lowest row boundary at or above y that puts the pins on their tracks
proc snap_y {y} {
  global core_y0 row_height pin_y0 pin_track_origin pin_track_step
  set y [expr { $core_y0 + (($y - $core_y0 + $row_height - 1) / $row_height) * $row_height }]
  for {set step 0} {$step < $pin_track_step} {incr step} {
    if { [on_grid [expr { $y + $pin_y0 }] $pin_track_origin $pin_track_step] } {
      return $y
    }
    incr y $row_height
  }
  error "pnr_macros.tcl: no row boundary puts the macro pins on tracks"
}

# Nearest x at or beyond x, in direction dir, that puts an M5 track where a
# via pad ends flush with the inner end of the pins. Edge is the offset of the
# outer pin edge from x and inward is +1 where the macro lies to the right of
# its pins, -1 where it lies to the left. No site grid is kept in x, because
# no site pitch fits the track phases of both the mirrored and the unmirrored
# macro.
proc snap_x {x dir edge inward} {
  global via_track_origin via_track_step pad_half pin_depth
  set track [expr { $x + $edge + $inward * ($pin_depth - $pad_half) }]
  set offset [expr { (($track - $via_track_origin) % $via_track_step + $via_track_step) % $via_track_step }]
  if { $offset == 0 } {
    return $x
  }
  if { $dir > 0 } {
    return [expr { $x + $via_track_step - $offset }]
  }
  return [expr { $x - $offset }]
}

# =============================================================================
# Placement
# =============================================================================

# The first half of the macros forms the left column, mirrored so that the
# pins face right, and the rest the right column with the pins facing left.
# The back of each column keeps one halo from the core edge.
set count      [llength $macros]
set left_count [expr { ($count + 1) / 2 }]
set left_x     [snap_x [expr { $core_x0 + $edge_gap }] 1 $width -1]
set right_x    [snap_x [expr { $core_x1 - $edge_gap - $width }] -1 0 1]

# Each column is spread over the core height at a pitch that keeps every
# origin on the grid of snap_y.
set lattice [expr { $row_height * $pin_track_step / [gcd $row_height $pin_track_step] }]

proc column_y {per_column} {
  global core_y0 core_y1 height lattice
  set room [expr { $core_y1 - $core_y0 - $height }]
  set pitch [expr { $per_column > 1 ? ($room / ($per_column - 1) / $lattice) * $lattice : 0 }]
  set span [expr { $pitch * ($per_column - 1) + $height }]
  set first [snap_y [expr { $core_y0 + ($core_y1 - $core_y0 - $span) / 2 - $lattice / 2 }]]
  if { $pitch < $height || $first + $span > $core_y1 } {
    error "pnr_macros.tcl: $per_column macros do not fit in one column of the core"
  }
  set ys {}
  for {set index 0} {$index < $per_column} {incr index} {
    lappend ys [expr { $first + $index * $pitch }]
  }
  return $ys
}
set left_y  [column_y $left_count]
set right_y [column_y [expr { $count - $left_count }]]

set index 0
foreach inst $macros {
  if { $index < $left_count } {
    set x $left_x
    set y [lindex $left_y $index]
    set orient MY
  } else {
    set x $right_x
    set y [lindex $right_y [expr { $index - $left_count }]]
    set orient R0
  }
  place_macro -macro_name [$inst getName] \
    -location [list [expr { double($x) / $dbu }] [expr { double($y) / $dbu }]] \
    -orientation $orient -exact
  $inst setPlacementStatus LOCKED
  puts [format "pnr_macros.tcl: %s at %.3f %.3f %s" [$inst getName] \
    [expr { double($x) / $dbu }] [expr { double($y) / $dbu }] $orient]
  incr index
}
