# Post-route timing of one unit at both corners, with the named paths of each unit.
# NDP_TIMING_STAGE=5_1_grt times a run that stopped in detailed routing on its
# global routes instead, into a report of its own.
source $::env(SCRIPTS_DIR)/load.tcl
if {[info exists ::env(NDP_TIMING_STAGE)] && $::env(NDP_TIMING_STAGE) eq "5_1_grt"} {
  load_design 5_1_grt.odb 5_1_grt.sdc
  estimate_parasitics -global_routing
  set report_name 7_global_route_timing.txt
} else {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set report_name 7_post_route.txt
}

# NAMED PATHS
# Each entry is a label, the start cells and the end cells, as patterns of flat
# instance names, or of pins where the pattern holds a slash. An empty end takes
# every end of the start cells.
set named_paths {
  ndp_tcp {
    {tcp_check u_tcp.s2_op* u_tcp.s3_chk*}
  }
  ndp_pbuf {
    {free_head_to_walk_link u_pbuf.u_alloc.head* u_pbuf.u_alloc.u_walk_link.*}
  }
  ndp_parse {
    {header_walk u_parse.u_hdr.d6_walk* {}}
    {home_walk u_parse.u_hdr.u_home.state* {}}
  }
  ndp_flow {
    {mshr_state u_flow.*u_mshr*state_q* u_flow.*u_mshr*state_q*}
  }
  ndp_disp {
    {hold_decision u_disp.u_ooo.s2_dir* u_disp.u_ooo.dir_purge*}
  }
  ndp_act {
    {rst_end_fifo u_act.u_rst.u_ends.*rd_ptr* u_act.u_rst.seq_*_q*}
  }
  ndp_scan {
    {dfa_loop u_scan.*u_rows.* u_scan.*u_rows.*/addr_in*}
    {queue_head u_scan.*u_jobs.head_ptr* u_scan.*block_point*}
  }
  ndp_regs {
    {timestamp u_regs.timestamp* u_regs.timestamp*}
  }
  ndp_axi_arb {
    {read_skid u_axi_arb.r_skid_valid* {}}
  }
}

set report [open $::env(REPORTS_DIR)/$report_name w]

proc emit {line} {
  puts $::report $line
  puts $line
}

# Cells between the start and the end of a path, counted by instance.
proc path_depth {path_end} {
  set names {}
  foreach point [get_property $path_end points] {
    set name [get_full_name [get_property $point pin]]
    lappend names [string range $name 0 [string last / $name]-1]
  }
  set ends [list [lindex $names 0] [lindex $names end]]
  set cells {}
  foreach name [lrange $names 1 end-1] {
    if {$name ne "" && $name ni $ends} {
      lappend cells $name
    }
  }
  return [llength [lsort -unique $cells]]
}

proc emit_path {label corner check path_end} {
  set slack [get_property $path_end slack]
  set from [get_full_name [get_property $path_end startpoint]]
  set to [get_full_name [get_property $path_end endpoint]]
  emit "path $label $corner $check slack $slack depth [path_depth $path_end] from $from to $to"
}

# The path of lowest slack among those found, which come one a path group.
proc worst_of {path_ends} {
  set worst [lindex $path_ends 0]
  foreach path_end $path_ends {
    if {[get_property $path_end slack] < [get_property $worst slack]} {
      set worst $path_end
    }
  }
  return $worst
}

# ROUTED NETS
# Signal and clock nets with two or more pins, counted with and without wires.
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET SCAN}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
emit "nets routed $routed unrouted $unrouted"

# WORST PATHS
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if {[llength $ends] == 0} {
      emit "path worst $corner $check missing"
      continue
    }
    emit_path worst $corner $check [worst_of $ends]
  }
}

# PATHS BY NAME
set design $::env(DESIGN_NICKNAME)
if {![dict exists $named_paths $design]} {
  emit "named $design missing"
}
foreach entry [dict get $named_paths $design] {
  lassign $entry label from_pattern to_pattern
  set from_cells [get_cells -quiet $from_pattern]
  set arguments [list -from $from_cells]
  if {[string first / $to_pattern] >= 0} {
    set to_cells [get_pins -quiet $to_pattern]
    lappend arguments -to $to_cells
  } elseif {$to_pattern ne ""} {
    set to_cells [get_cells -quiet $to_pattern]
    lappend arguments -to $to_cells
  } else {
    set to_cells {}
  }
  emit "named $label from [llength $from_cells] cells to [llength $to_cells] cells"
  if {[llength $from_cells] == 0 || ($to_pattern ne "" && [llength $to_cells] == 0)} {
    emit "path $label WC setup missing"
    continue
  }
  foreach corner {WC BC} {
    set ends [find_timing_paths -path_delay max -corner $corner -group_path_count 1 {*}$arguments]
    if {[llength $ends] == 0} {
      emit "path $label $corner setup missing"
    } else {
      emit_path $label $corner setup [worst_of $ends]
    }
  }
}

# FULL REPORTS
foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -format full_clock_expanded -fields {fanout cap slew}
  report_checks -path_delay min -corner $corner -format full_clock_expanded
}
emit "end"
close $report
