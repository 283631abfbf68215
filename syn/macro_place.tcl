# Stack the RAM macros in columns at the left and right edges of the core.
# Every macro has its pins on its left edge on M4 and blocks M1 to M4 only, so
# signals can leave a column over the top on M5 and above. Left to the macro
# placer, the macros were strewn over the core with channels of one halo, and
# the router did not close the layout in them. Macros go widest first and then
# by name, so the arrays of one wrapper stay together.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set core_left [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]

set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    $inst setPlacementStatus PLACED
    lappend macros [list [$master getWidth] [$inst getName] $inst]
  }
}
set macros [lsort -index 1 $macros]
set macros [lsort -integer -decreasing -index 0 $macros]

# COLUMNS
# Macros fill columns bottom to top. The first half of the columns stands at
# the right edge and the rest at the left edge, each side filling toward the
# middle, so the macros of one array stay on one side. On the left they are
# mirrored, so their pins face the middle too. Columns stand a channel apart
# for the pins to escape, as one of twice the halo did not route.
set channel [expr {2 * $halo_x + 8.0}]
set columns {}
set column {}
set y [expr {$core_bottom + $halo_y}]
foreach entry $macros {
  set inst [lindex $entry 2]
  set height [expr {[[$inst getMaster] getHeight] / double($dbu)}]
  if {$y + $height + $halo_y > $core_top} {
    lappend columns $column
    set column {}
    set y [expr {$core_bottom + $halo_y}]
  }
  lappend column [list $inst $y]
  set y [expr {$y + $height + 2 * $halo_y}]
}
if {[llength $column] > 0} {
  lappend columns $column
}

set right_count [expr {([llength $columns] + 1) / 2}]
set edge(right) [expr {$core_right - $halo_x}]
set edge(left) [expr {$core_left + $halo_x}]
set index 0
foreach column $columns {
  set side [expr {$index < $right_count ? "right" : "left"}]
  set width 0.0
  foreach item $column {
    set width [expr {max($width, [[[lindex $item 0] getMaster] getWidth] / double($dbu))}]
  }
  foreach item $column {
    lassign $item inst y
    set macro_width [expr {[[$inst getMaster] getWidth] / double($dbu)}]
    if {$side eq "right"} {
      set x [expr {$edge(right) - $macro_width}]
      set orientation R0
    } else {
      set x $edge(left)
      set orientation MY
    }
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation -allow_overlap
    $inst setPlacementStatus FIRM
  }
  if {$side eq "right"} {
    set edge(right) [expr {$edge(right) - $width - $channel}]
  } else {
    set edge(left) [expr {$edge(left) + $width + $channel}]
  }
  if {$edge(left) >= $edge(right)} {
    error "macro columns do not fit in the core"
  }
  incr index
}
puts "Macro columns: [llength $macros] macros in [llength $columns] columns, cells between [format %.1f $edge(left)] and [format %.1f $edge(right)] um"
