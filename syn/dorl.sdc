set clock_period 1739
set input_max [expr {0.25 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.25 * $clock_period}]
set output_min -50

create_clock -name clk -period $clock_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# rst_ni of the whole design is asserted asynchronously and released through dorl_rst_sync, so
# that port has no timing relation to clk_i. A block's rst_ni comes from the synchronizer and is
# timed like any other input.
if {[llength [get_cells -quiet -hierarchical u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
}
