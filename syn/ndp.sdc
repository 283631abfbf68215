# Times are in picoseconds, the unit of the cell libraries.

# CLOCK
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT BUDGETS
set in_max [expr {0.3 * $clk_period}]
set in_min 50
set out_max [expr {0.3 * $clk_period}]
set out_min 20

# rst_n gets no input delay, so its paths stay untimed until the reset tree is
# buffered in layout. Before placement it fans out unbuffered to every register.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]

set_input_delay -clock clk -max $in_max $data_inputs
set_input_delay -clock clk -min $in_min $data_inputs
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
