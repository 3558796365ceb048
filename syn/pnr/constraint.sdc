# ============================================================================
# constraint.sdc : unit layout clock and port budgets, 400 MHz
# ============================================================================

create_clock -name clk -period 2500 [get_ports clk_i]

# ============================================================================
# Clock uncertainty, drive and load
# ============================================================================

# clk_i comes from the PLL that also feeds the phase interpolators, with at
# most 40 ps of period jitter (Interface Specification, section 1). Setup
# takes the jitter and a 20 ps margin for on-chip variation. Launch and
# capture of a hold check share one edge, so the jitter drops out there and
# the margin stays.
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold  20 [get_clocks clk]

# Every input is driven through a BUFx2 cell, the end of the wire from the
# driving register. Every output drives 10 fF, about 55 um of signal wire at
# the platform's 0.173 fF/um and the D pin of the register at its end, the
# wire that the output budget of its class allows for.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 10 [all_outputs]

# ============================================================================
# Port budgets
# ============================================================================

# Budgets are in ps against the ideal clock at clk_i. No clock latency is
# added to the port delays, so a minimum delay stands for a neighbouring
# register with no clock tree in front of it and errs on the safe side for
# hold.
#
# class     in max  in min  out max  out min
set budget {
  reset     500     20      -        -
  boundary  500     20      500      -20
  fanout    500     20      500      -20
  link      500     20      500      -20
  window    1500    20      1000     -20
}

# reset
#   in max  500  output register of the reset synchronizer at the top level
#                plus the wire to this unit, the same share as a link input
#   in min   20  the synchronizer flop switching at the fast corner with no
#                wire in between, held against removal
#
# boundary (ports of the block: converters, PCS streams, APB, rate and mode
# pins, interrupt)
#   in max  500  clock-to-output and wire of the register outside the block
#                that drives the port, one fifth of the period
#   in min   20  the fastest ASAP7 flop switching at the fast corner with no
#                wire in between
#   out max 500  wire to the register outside the block and its setup time,
#                one fifth of the period
#   out min -20  hold time of that register with no wire in between
#
# fanout (strobe and rate control, configuration, adaptation controls and
# commands, each driven by one register and sent to every unit)
#   in max  500  the driving register in dk_timing, dk_regs or dk_super and
#                the buffer tree across the block, one fifth of the period
#   in min   20  a sink next to the driver, no buffer in between
#   out max 500  the same buffer tree seen from the driving side
#   out min -20  hold time of the nearest sink
#
# link (every other port, from a unit output register to the input
# register of a neighbour)
#   in max  500  clock-to-output of the neighbour's register and the wire
#                between the units
#   in min   20  the fastest flop at the fast corner with no wire in between
#   out max 500  wire to the neighbour and its setup time
#   out min -20  hold time of the neighbour's register

# window (the FFE error window flag, from the slicer flag register through
# the flag OR of the taps part into the update and adjoint parts, with no
# register between the parts)
#   in max  1500 the slicer register and wire into the FFE (500) and the
#                OR in the taps part (1000), the update and adjoint parts
#                keep 1000
#   in min   20  the slicer flop at the fast corner with no gate in between
#   out max 1000 wire into the update or adjoint part and its logic to the
#                product tag register, the taps part keeps 1000 after its
#                500 input
#   out min -20  hold time of the product tag register of either part

set port_class {
  reset     {rst_ni}
  boundary  {adc_valid_i adc_data_i tx_valid_i tx_ready_o tx_idx_i
             ld_valid_i ld_ready_o ld_pair_i ld_tap_i ld_coef_i ld_last_i
             rate_i mode_i master_i fr_ack_i fr_req_o full_retrain_o
             psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i
             prdata_o pready_o pslverr_o dac_valid_o dac_data_o phase_o
             ex_valid_o ex_ready_i ex_pair_o ex_tap_o ex_coef_o ex_last_o
             irq_o}
  fanout    {ctrl_i ctrl_o cfg_i cfg_o rec_cfg_i rec_cfg_o adapt_i adapt_o
             pair_i freeze_i cmd_i ckpt_cmd_o inject_i ckpt_inject_o}
  window    {window_o err_window_flag_i}
}

# ============================================================================
# Apply, one class per port
# ============================================================================

# A port that no class names is a link. Every input and output gets both
# delays of its class, and a class without the delays it needs stops here.
set class_of [dict create]
foreach {class names} $port_class {
  foreach name $names {
    dict set class_of $name $class
  }
}

foreach {class in_max in_min out_max out_min} $budget {
  set inputs  {}
  set outputs {}
  foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} base
    set port_of link
    if {[dict exists $class_of $base]} {
      set port_of [dict get $class_of $base]
    }
    if {$port_of ne $class} {
      continue
    }
    if {[get_property $port direction] eq "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }

  if {[llength $inputs] > 0} {
    set_input_delay  -max $in_max  -clock clk $inputs
    set_input_delay  -min $in_min  -clock clk $inputs
  }
  if {[llength $outputs] > 0} {
    if {$out_max eq "-"} {
      error "constraint.sdc: class $class has no output budget"
    }
    set_output_delay -max $out_max -clock clk $outputs
    set_output_delay -min $out_min -clock clk $outputs
  }
}
