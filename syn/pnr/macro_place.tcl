# Fence for the macro placer

# Keep every macro its halo away from the core edge. The placer otherwise
# pushes macros onto the edge, and the power grid step then found no room for
# the straps of one such macro's supply pins.
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set core [[ord::get_db_block] getCoreArea]
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
set ::env(RTLMP_FENCE_LX) [expr {[$core xMin] / double($dbu) + $halo_x}]
set ::env(RTLMP_FENCE_LY) [expr {[$core yMin] / double($dbu) + $halo_y}]
set ::env(RTLMP_FENCE_UX) [expr {[$core xMax] / double($dbu) - $halo_x}]
set ::env(RTLMP_FENCE_UY) [expr {[$core yMax] / double($dbu) - $halo_y}]
puts "Macro fence $::env(RTLMP_FENCE_LX) $::env(RTLMP_FENCE_LY) $::env(RTLMP_FENCE_UX) $::env(RTLMP_FENCE_UY)"
