# ============================================================================
# constraint.sdc : unit clock and port delays, 400 MHz
# ============================================================================

set clk_period 2500
set in_max     500
set in_min     50
set out_max    500
set out_min    50

create_clock -name clk -period $clk_period [get_ports clk_i]

set_input_delay  -max $in_max  -clock clk [all_inputs -no_clocks]
set_input_delay  -min $in_min  -clock clk [all_inputs -no_clocks]
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# the synchronized reset is not buffered before placement
set_false_path -from [get_ports rst_ni]
