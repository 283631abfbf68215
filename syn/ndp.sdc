# Times are in picoseconds, the unit of the cell libraries.

# CLOCKS
# Port delays refer to a virtual clock of the same period. When a unit is laid
# out alone, the layout gives it the latency of the unit's own tree, because the
# neighbouring units launch and capture behind a tree like it. Against the ideal
# clock, every input would need about a tree's delay of hold buffers.
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name clk_io -period $clk_period
set_clock_uncertainty 50 [get_clocks {clk clk_io}]

# PORT BUDGETS
set in_max [expr {0.3 * $clk_period}]
set in_min 50
set out_max [expr {0.3 * $clk_period}]
set out_min 20

# rst_n gets its delays only once placement has buffered the reset tree, when
# the layout reads this file again with NDP_RESET_TIMED set (reset_timing.tcl).
# Before placement it fans out unbuffered to every register.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
if {![info exists ::env(NDP_RESET_TIMED)]} {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]
}

set_input_delay -clock clk_io -max $in_max $data_inputs
set_input_delay -clock clk_io -min $in_min $data_inputs
set_output_delay -clock clk_io -max $out_max [all_outputs]
set_output_delay -clock clk_io -min $out_min [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
