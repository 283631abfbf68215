# gatesyn script of `make synth`: the large build with RAM macros, flat, at the
# clock of the SDC. Arguments: build or time, top, output folder, SDC, then the
# file lists. Under time the netlist of an earlier build is read and timed again.
lassign $argv mode top out_dir sdc_file
set file_lists [lrange $argv 4 end]
set units {u_parse u_pbuf u_flow u_tcp u_disp u_scan u_act u_regs u_axi_arb}

set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM

# LIBRARIES
# Standard cells first, as they set the time unit (ps); the RAM macros last.
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}
set macro_libs [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]]
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs
read_liberty {*}$macro_libs

# SOURCES AND BUILD
set sources {}
set defines {}
foreach list_file $file_lists {
  set handle [open $list_file]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line]} {
      continue
    }
    if {[regexp {^\+define\+(.*)$} $line -> name]} {
      lappend defines $name
    } else {
      lappend sources $line
    }
  }
  close $handle
}
set define_args {}
foreach name $defines {
  lappend define_args -define $name
}
set_thread_count 8
if {$mode eq "time"} {
  read_verilog $out_dir/$top.v
  link_design -as_written $top
  read_sdc $sdc_file
} else {
  read_rtl -top $top {*}$define_args {*}$sources
  # Units stay modules so that the estimate gives the latest paths of each.
  set_keep_hierarchy ndp_parse ndp_pbuf ndp_flow ndp_tcp ndp_disp ndp_scan ndp_act ndp_regs
  read_sdc $sdc_file
  synthesize -stages $out_dir/stages
  write_netlist $out_dir/$top.v
  report_results
  report_estimate -path_count 4
  report_memories
}

# RESULTS
report_design_area
report_cell_usage
report_checks -path_count 1000000 -format end -as_given
foreach unit $units {
  puts "Unit $unit"
  report_checks -path_count 1 -as_given -to [get_pins $unit*/*]
}

# DFA LOOP
# Table row clock-to-output, class select and next row address, in every copy.
puts "Loop dfa"
report_checks -path_count 1 -as_given -from [get_pins u_scan*u_rows*/clk] -to [get_pins u_scan*u_rows*/addr_in*]
