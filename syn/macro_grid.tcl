# Whole-engine RAM macro rows

# Place the RAM macros in shelves across the core, in order of instance
# name so that the macros of one unit sit together, with the spare height
# spread as channels between the shelves for the standard cells. The
# hierarchical macro placer gave up on the dispatcher's cluster after 45
# minutes (MPL-0040), and a timing estimate needs only a plausible
# floorplan.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# collect macros by name
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

# fill shelves left to right
set shelves {}
set shelf {}
set shelf_width 0.0
set shelf_height 0.0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set width [expr {[$master getWidth] / double($dbu) + 2 * $halo_x}]
  set height [expr {[$master getHeight] / double($dbu) + 2 * $halo_y}]
  if {$shelf_width + $width > $core_ux - $core_lx && [llength $shelf] > 0} {
    lappend shelves [list $shelf_height $shelf]
    set shelf {}
    set shelf_width 0.0
    set shelf_height 0.0
  }
  lappend shelf [list [lindex $entry 0] $shelf_width]
  set shelf_width [expr {$shelf_width + $width}]
  set shelf_height [expr {max($shelf_height, $height)}]
}
if {[llength $shelf] > 0} {
  lappend shelves [list $shelf_height $shelf]
}

# spread the shelves over the core height
set used 0.0
foreach entry $shelves {
  set used [expr {$used + [lindex $entry 0]}]
}
set gap [expr {($core_uy - $core_ly - $used) / [llength $shelves]}]
if {$gap < 0} {
  utl::error FLW 1 "RAM macro shelves need [format %.1f $used] um of [expr {$core_uy - $core_ly}] um"
}
set y [expr {$core_ly + $gap / 2}]
foreach entry $shelves {
  lassign $entry height members
  foreach member $members {
    lassign $member name x
    place_macro -macro_name $name -location [list [expr {$core_lx + $x + $halo_x}] [expr {$y + $halo_y}]] \
      -orientation R0
  }
  set y [expr {$y + $height + $gap}]
}
puts "floorplan: [llength $macros] RAM macros in [llength $shelves] shelves, channels of [format %.1f $gap] um"

# Keep the hierarchical macro placer from moving them again.
rename rtl_macro_placer {}
proc rtl_macro_placer {args} {}
