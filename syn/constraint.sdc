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

# clock uncertainty, drive and load as in the layout constraints
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold  20 [get_clocks clk]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 10 [all_outputs]

# The reset net is not buffered before placement, so its recovery and
# removal checks are left to layout. Data paths from the reset leave a
# register and are timed.
set_false_path -from [get_ports rst_ni] -to [all_registers -async_pins]
