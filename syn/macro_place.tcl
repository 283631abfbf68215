# Stack the RAM macros in columns at the left and right edges of the core.
# Every macro has its pins on its left edge on M4 and blocks M1 to M4 only, so
# the columns stand apart by twice the halo and signals leave them over the top
# on M5 and above. Left to the macro placer, the macros were strewn over the core
# with channels of one halo, and the router did not close the layout in them.
# Macros go widest first and then by name, so the arrays of one wrapper stay
# together.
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
# Columns go in turn to the right and the left edge and fill toward the middle.
# On the left the macros are mirrored, so their pins face the middle too.
set edge(right) [expr {$core_right - $halo_x}]
set edge(left) [expr {$core_left + $halo_x}]
set side right
set column_width 0.0
set y [expr {$core_bottom + $halo_y}]
foreach entry $macros {
  lassign $entry width name inst
  set master [$inst getMaster]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  if {$y + $height + $halo_y > $core_top} {
    if {$side eq "right"} {
      set edge(right) [expr {$edge(right) - $column_width - 2 * $halo_x}]
      set side left
    } else {
      set edge(left) [expr {$edge(left) + $column_width + 2 * $halo_x}]
      set side right
    }
    set column_width 0.0
    set y [expr {$core_bottom + $halo_y}]
  }
  if {$side eq "right"} {
    set x [expr {$edge(right) - $width}]
    set orientation R0
  } else {
    set x $edge(left)
    set orientation MY
  }
  if {$x < $edge(left) || $x + $width > $edge(right)} {
    error "macro columns do not fit in the core at $name"
  }
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation -allow_overlap
  $inst setPlacementStatus FIRM
  set y [expr {$y + $height + 2 * $halo_y}]
  set column_width [expr {max($column_width, $width)}]
}
puts "Macro columns: [llength $macros] macros, cells between [format %.1f $edge(left)] and [format %.1f $edge(right)] um"
