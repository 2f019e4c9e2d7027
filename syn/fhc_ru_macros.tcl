# =============================================================================
# fhc_ru_macros.tcl : RU register files in columns along the die sides
# =============================================================================

# Sources 0 and 1 stand in a column along the left side and sources 2 and 3
# along the right, four macros a source, stacked in column order. Each macro
# has its back to the die edge and its pin edge facing the core.

set block [ord::get_db_block]
set tech  [[ord::get_db] getTech]

# The router's way into these pins depends on where the M5 and M3 tracks
# fall across them. With an M5 track across a pin, or an M3 track just
# inside its outer edge, the router drops a via on or beside the pin whose
# M4 shapes come within spacing of the macro's own M4 straps, which start
# 24 nm behind the pins, and it cannot clear those faults. Each column is
# therefore set so that the first M5 and M3 tracks inside its pin edge lie
# at the depths below, in nm, which routed clean. The M5 track then lies
# 2 nm past the pins' inner end.
set sides {
  left  MY {0 1} 26 29
  right R0 {2 3} 26 23
}

# Least gap between macros stacked in a column, in um
set min_gap 0.5

# The placer does not run on fixed macros, so the halo of MACRO_PLACE_HALO is
# laid here as a soft blockage in front of each pin edge alone
set halo [lindex $::env(MACRO_PLACE_HALO) 0]

# =============================================================================
# Track grids
# =============================================================================

# First track and pitch of a layer along one axis, in database units
proc fhc_track_pattern {block tech layer axis} {
  set grid [$block findTrackGrid [$tech findLayer $layer]]
  if {$axis eq "x"} {
    set tracks [$grid getGridX]
  } else {
    set tracks [$grid getGridY]
  }
  set first [lindex $tracks 0]
  return [list $first [expr {[lindex $tracks 1] - $first}]]
}

set grids [dict create \
  m4 [fhc_track_pattern $block $tech M4 y] \
  m5 [fhc_track_pattern $block $tech M5 x] \
  m3 [fhc_track_pattern $block $tech M3 x]]

proc fhc_modulo {value pitch} {
  return [expr {(($value % $pitch) + $pitch) % $pitch}]
}

# Depth of the first track inside a pin edge, which faces +x in the left
# column and -x in the right
proc fhc_track_depth {edge side grid} {
  lassign $grid first pitch
  if {$side eq "left"} {
    return [fhc_modulo [expr {$edge - $first}] $pitch]
  }
  return [fhc_modulo [expr {$first - $edge}] $pitch]
}

# =============================================================================
# Macros by source and column
# =============================================================================

set macros [dict create]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  if {![regexp {g_source\\?\[(\d+)\\?\]\..*g_column_128\\?\[(\d+)\\?\]\.u_macro$} \
          [$inst getName] -> source column]} {
    error "fhc_ru_macros.tcl: macro [$inst getName] is not a source FIFO column"
  }
  dict set macros $source $column $inst
}

set master [[lindex [dict values [dict get $macros 0]] 0] getMaster]
set width  [$master getWidth]
set height [$master getHeight]

# =============================================================================
# Column slots
# =============================================================================

set core  [$block getCoreArea]
set units [$block getDbUnitsPerMicron]

set per_column 0
foreach {side orient sources m5_depth m3_depth} $sides {
  set count 0
  foreach source $sources {
    incr count [dict size [dict get $macros $source]]
  }
  set per_column [expr {max($per_column, $count)}]
}

set slot [expr {[$core dy] / $per_column}]
if {$slot - $height < $min_gap * $units} {
  error "fhc_ru_macros.tcl: core height [expr {[$core dy] / double($units)}] um\
    holds no $per_column macros of [expr {$height / double($units)}] um in a column"
}

# =============================================================================
# Placement
# =============================================================================

# A macro is placed once to read where its pins fall, then moved onto the
# grids: every pin centre on an M4 track, and the M5 and M3 tracks at their
# depths. The move is under 0.15 um, and away from the die edge.
proc fhc_place_on_grid {inst orient side x y grids depths units} {
  set name [$inst getName]
  place_macro -macro_name $name -orientation $orient -exact \
    -location [list [expr {$x / double($units)}] [expr {$y / double($units)}]]
  set pin [[$inst findITerm {rdata_out[0]}] getBBox]

  lassign [dict get $grids m4] m4_first m4_pitch
  set y_move [fhc_modulo [expr {$m4_first - ([$pin yMin] + [$pin yMax]) / 2}] $m4_pitch]
  if {$y_move > $m4_pitch / 2} {
    incr y_move -$m4_pitch
  }

  set m5_pitch [lindex [dict get $grids m5] 1]
  set m3_pitch [lindex [dict get $grids m3] 1]
  if {$side eq "left"} {
    set edge [$pin xMax]
    set step 1
  } else {
    set edge [$pin xMin]
    set step -1
  }
  set x_move 0
  while {[fhc_track_depth [expr {$edge + $x_move}] $side [dict get $grids m5]] != [lindex $depths 0]
         || [fhc_track_depth [expr {$edge + $x_move}] $side [dict get $grids m3]] != [lindex $depths 1]} {
    incr x_move $step
    if {abs($x_move) >= $m5_pitch * $m3_pitch} {
      error "fhc_ru_macros.tcl: no place for $name puts its tracks at depths $depths"
    }
  }

  $inst setPlacementStatus PLACED
  place_macro -macro_name $name -orientation $orient -exact \
    -location [list [expr {($x + $x_move) / double($units)}] \
                    [expr {($y + $y_move) / double($units)}]]
}

proc fhc_pin_halo {block inst side width} {
  set box [$inst getBBox]
  if {$side eq "left"} {
    set x0 [$box xMax]
    set x1 [expr {[$box xMax] + $width}]
  } else {
    set x0 [expr {[$box xMin] - $width}]
    set x1 [$box xMin]
  }
  [odb::dbBlockage_create $block $x0 [$box yMin] $x1 [$box yMax] $inst] setSoft
}

foreach {side orient sources m5_depth m3_depth} $sides {
  if {$side eq "left"} {
    set x [$core xMin]
  } else {
    set x [expr {[$core xMax] - $width}]
  }
  set depths [list [expr {$m5_depth * $units / 1000}] [expr {$m3_depth * $units / 1000}]]

  set index 0
  foreach source $sources {
    foreach column [lsort -integer [dict keys [dict get $macros $source]]] {
      set y [expr {[$core yMin] + $index * $slot + ($slot - $height) / 2}]
      set inst [dict get $macros $source $column]
      fhc_place_on_grid $inst $orient $side $x $y $grids $depths $units
      fhc_pin_halo $block $inst $side [expr {round($halo * $units)}]
      incr index
    }
  }
}
