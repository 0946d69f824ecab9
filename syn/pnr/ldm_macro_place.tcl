# Macro placement of the data memory

# Keep the fence of every unit
source [file join [file dirname [info script]] macro_place.tcl]

# Place each sub-bank's four byte columns side by side, eight sub-banks on
# each side of the die, the top and bottom ones between the side bands, so that the window sits between the columns in the
# middle and every issue register is a straight wire from it. The macros of
# the left side are mirrored, so that all pins face the middle. The macros are
# locked, and the macro placer then has none left to place.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

set columns 4
set groups_per_side 8
set edge_gap 12.0
set column_gap 4.0

# Find the macros by sub-bank and byte column
set macros [dict create]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  if {![regexp {g_subbank\\?\[(\d+)\\?\]\..*g_column\\?\[(\d+)\\?\]} [$inst getName] -> sb column]} {
    error "macro [$inst getName] has no sub-bank and column in its name"
  }
  dict set macros $sb $column $inst
}
set subbanks [dict size $macros]
if {$subbanks != 4 * $groups_per_side} {
  error "expected [expr {4 * $groups_per_side}] sub-banks of macros, found $subbanks"
}

set sample [dict get $macros 0 0]
set macro_w [expr {[[$sample getMaster] getWidth] / double($dbu)}]
set macro_h [expr {[[$sample getMaster] getHeight] / double($dbu)}]
set group_w [expr {$columns * $macro_w + ($columns - 1) * $column_gap}]

# Spread the groups of one side evenly along it
proc group_offsets {low high size count} {
  set spare [expr {($high - $low) - $count * $size}]
  set step [expr {$spare / ($count + 1)}]
  set offsets {}
  for {set index 0} {$index < $count} {incr index} {
    lappend offsets [expr {$low + $step * ($index + 1) + $size * $index}]
  }
  return $offsets
}

set y_offsets [group_offsets $core_ly $core_uy $macro_h $groups_per_side]
set band [expr {$edge_gap + $group_w + $edge_gap}]
set x_offsets [group_offsets [expr {$core_lx + $band}] [expr {$core_ux - $band}] $group_w $groups_per_side]

for {set sb 0} {$sb < $subbanks} {incr sb} {
  set side [expr {$sb / $groups_per_side}]
  set index [expr {$sb % $groups_per_side}]
  switch $side {
    0 {
      set x [expr {$core_lx + $edge_gap}]
      set y [lindex $y_offsets $index]
      set orient MY
    }
    1 {
      set x [lindex $x_offsets $index]
      set y [expr {$core_uy - $edge_gap - $macro_h}]
      set orient R0
    }
    2 {
      set x [expr {$core_ux - $edge_gap - $group_w}]
      set y [lindex $y_offsets [expr {$groups_per_side - 1 - $index}]]
      set orient R0
    }
    default {
      set x [lindex $x_offsets [expr {$groups_per_side - 1 - $index}]]
      set y [expr {$core_ly + $edge_gap}]
      set orient R0
    }
  }
  for {set column 0} {$column < $columns} {incr column} {
    set inst [dict get $macros $sb $column]
    set column_x [expr {$x + $column * ($macro_w + $column_gap)}]
    place_macro -macro_name [$inst getName] -location [list $column_x $y] -orientation $orient
    $inst setPlacementStatus LOCKED
  }
}
puts "Placed $subbanks sub-banks of $columns macros around the window"
