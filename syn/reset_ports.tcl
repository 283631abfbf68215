# Every path from rst_n to an output port has its first gate moved from deep
# in the reset tree onto the net of the reset input's own buffer, where it sees
# the same polarity, as the tree's delay leaves such a path short of its budget.

proc is_repeater {instance} {
  return [regexp {^(BUF|INV|HB)} [[$instance getMaster] getName]]
}

set block [ord::get_db_block]
set reset_term [$block findBTerm rst_n]
set root_net ""
set input_buffer ""
if {$reset_term ne "NULL"} {
  set port_loads [[$reset_term getNet] getITerms]
  if {[llength $port_loads] == 1} {
    set input_buffer [[lindex $port_loads 0] getInst]
    if {[regexp {^BUF} [[$input_buffer getMaster] getName]]} {
      foreach iterm [$input_buffer getITerms] {
        if {[$iterm isOutputSignal]} {
          set root_net [$iterm getNet]
        }
      }
    }
  }
}

if {$root_net eq ""} {
  puts "reset ports: no buffered reset input, nothing moved"
} else {
  set moved 0
  foreach out [all_outputs] {
    set ends [find_timing_paths -from [get_ports rst_n] -to $out -path_delay max]
    if {[llength $ends] == 0} {
      continue
    }

    # FIRST GATE
    # Walk the input pins of the path past the reset input's buffer, counting
    # the inverters of the tree, up to the first pin of a gate.
    set inversions 0
    set sink ""
    set points [get_property [lindex $ends 0] points]
    foreach point [lrange $points 1 end] {
      set pin [get_property $point pin]
      if {[get_property $pin direction] ne "input"} {
        continue
      }
      set iterm [sta::sta_to_db_pin $pin]
      if {$iterm eq "NULL" || $iterm eq ""} {
        break
      }
      set instance [$iterm getInst]
      if {$instance eq $input_buffer} {
        continue
      }
      if {[is_repeater $instance]} {
        if {[string match INV* [[$instance getMaster] getName]]} {
          incr inversions
        }
        continue
      }
      set sink $iterm
      break
    }

    if {$sink eq "" || $inversions % 2 != 0} {
      puts "reset ports: [get_full_name $out] left in place"
      continue
    }
    if {[$sink getNet] ne $root_net} {
      $sink disconnect
      $sink connect $root_net
      incr moved
      puts "reset ports: [[$sink getInst] getName]/[[$sink getMTerm] getName] of [get_full_name $out] moved ahead of the tree"
    }
  }
  puts "reset ports: $moved gates moved"
}
