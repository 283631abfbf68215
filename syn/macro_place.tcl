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

set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    $inst setPlacementStatus PLACED
    lappend macros [list [$master getWidth] [$inst getName] $inst]
  }
}
set macros [lsort -index 1 $macros]

# PIN STRIPS
# The register-file views (fakeregfile_*) start their M4 obstruction 0.1 um in
# from the pin edge, where their M4 supply rails end 48 nm from the pins. The
# router dropped vias on the pins and jogged in that strip against the rail
# ends, which left thousands of faults per column. The obstruction of such a
# view is extended to its pin edge, as the fakeram views have it, so the pins
# are reached on M4 from outside the macro.
set m4 [[[ord::get_db] getTech] findLayer M4]
set masters [dict create]
foreach entry $macros {
  dict set masters [[lindex $entry 2] getMaster] 1
}
foreach master [dict keys $masters] {
  set strip_end [$master getWidth]
  set strip_top 0
  foreach box [$master getObstructions] {
    if {[$box getTechLayer] eq $m4} {
      set strip_end [expr {min($strip_end, [$box xMin])}]
      set strip_top [expr {max($strip_top, [$box yMax])}]
    }
  }
  if {$strip_end > 0 && $strip_top > 0} {
    odb::dbBox_create $master $m4 0 0 $strip_end $strip_top
    puts "Pin strip of [$master getName] covered on M4 up to [format %.3f [expr {$strip_end / double($dbu)}]] um"
  }
}

# PIN TRACKS
# A macro's pins are only a track wide, so each column is put where its pins
# lie on the M4 tracks and their edge on an M5 track. Off the tracks, the
# router met end-of-line and spacing faults at every pin.
set tech [[ord::get_db] getTech]
lassign [[$block findTrackGrid [$tech findLayer M4]] getGridPatternY 0] y_origin y_count y_step
lassign [[$block findTrackGrid [$tech findLayer M5]] getGridPatternX 0] x_origin x_count x_step

proc pin_center {master} {
  foreach term [$master getMTerms] {
    if {[$term getSigType] ne "SIGNAL"} {
      continue
    }
    foreach pin [$term getMPins] {
      foreach box [$pin getGeometry] {
        return [list [expr {([$box xMin] + [$box xMax]) / 2}] [expr {([$box yMin] + [$box yMax]) / 2}]]
      }
    }
  }
  return {0 0}
}

# The first value from value up that leaves offset on the grid of origin and step.
proc on_grid {value offset origin step} {
  set remainder [expr {($value + $offset - $origin) % $step}]
  if {$remainder == 0} {
    return $value
  }
  return [expr {$value + $step - $remainder}]
}
set macros [lsort -integer -decreasing -index 0 $macros]

# COLUMNS
# Macros fill columns bottom to top. The first half of the columns stands at
# the right edge and the rest at the left edge, each side filling toward the
# middle, so the macros of one array stay on one side. On the left they are
# mirrored, so their pins face the middle too. Columns stand a channel apart
# for the pins to escape, as one of twice the halo did not route.
set halo_x_dbu [expr {round($halo_x * $dbu)}]
set halo_y_dbu [expr {round($halo_y * $dbu)}]
set channel [expr {2 * $halo_x_dbu + round(8.0 * $dbu)}]
set columns {}
set column {}
set y [expr {[$core yMin] + $halo_y_dbu}]
foreach entry $macros {
  set inst [lindex $entry 2]
  set master [$inst getMaster]
  lassign [pin_center $master] pin_x pin_y
  set y [on_grid $y $pin_y $y_origin $y_step]
  if {$y + [$master getHeight] + $halo_y_dbu > [$core yMax]} {
    lappend columns $column
    set column {}
    set y [on_grid [expr {[$core yMin] + $halo_y_dbu}] $pin_y $y_origin $y_step]
  }
  lappend column [list $inst $y]
  set y [expr {$y + [$master getHeight] + 2 * $halo_y_dbu}]
}
if {[llength $column] > 0} {
  lappend columns $column
}

set right_count [expr {([llength $columns] + 1) / 2}]
set edge(right) [expr {[$core xMax] - $halo_x_dbu}]
set edge(left) [expr {[$core xMin] + $halo_x_dbu}]
set index 0
foreach column $columns {
  set side [expr {$index < $right_count ? "right" : "left"}]
  set width 0
  foreach item $column {
    set width [expr {max($width, [[[lindex $item 0] getMaster] getWidth])}]
  }
  foreach item $column {
    lassign $item inst y
    set master [$inst getMaster]
    set macro_width [$master getWidth]
    lassign [pin_center $master] pin_x pin_y
    if {$side eq "right"} {
      set x [on_grid [expr {$edge(right) - $macro_width - $x_step}] $pin_x $x_origin $x_step]
      $inst setOrient R0
    } else {
      set x [on_grid $edge(left) [expr {$macro_width - $pin_x}] $x_origin $x_step]
      $inst setOrient MY
    }
    $inst setLocation $x $y
    $inst setPlacementStatus FIRM
  }
  if {$side eq "right"} {
    set edge(right) [expr {$edge(right) - $width - $x_step - $channel}]
  } else {
    set edge(left) [expr {$edge(left) + $width + $x_step + $channel}]
  }
  if {$edge(left) >= $edge(right)} {
    error "macro columns do not fit in the core"
  }
  incr index
}
puts "Macro columns: [llength $macros] macros in [llength $columns] columns, cells between [format %.1f [expr {$edge(left) / double($dbu)}]] and [format %.1f [expr {$edge(right) / double($dbu)}]] um"
