# =============================================================================
# bba_im_top.sdc : timing constraints of the front end
# =============================================================================

# =============================================================================
# Clock
# =============================================================================
# Times are in ps and loads in fF, as in the ASAP7 libraries. 392.832 MHz
# is 2,545.62 ps, taken 0.02 ps short.
set clock_period 2545.6

create_clock -name clk -period $clock_period [get_ports clk_i]

# Jitter only. Skew comes from the clock tree once layout builds it.
set_clock_uncertainty -setup 50.0 [get_clocks clk]
set_clock_uncertainty -hold  10.0 [get_clocks clk]

# =============================================================================
# Port budgets
# =============================================================================
# The ADC stream, APB and interrupt all run on the core clock. Logic outside
# the block takes 30% of the period on each side of a port. The minimum
# input delay holds the fastest outside clock-to-output. The minimum output
# delay is minus the receiver's hold time, so an output holds that long
# after the edge.
set input_delay_max  [expr {0.30 * $clock_period}]
set input_delay_min  50.0
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min -20.0

set input_ports [all_inputs -no_clocks]

set_input_delay  -clock clk -max $input_delay_max  $input_ports
set_input_delay  -clock clk -min $input_delay_min  $input_ports
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 4.0 [all_outputs]

# =============================================================================
# Reset network
# =============================================================================
# rst_ni is asynchronous and reaches the logic only through the two-flop
# synchronizer, so the port is never timed.
set_false_path -from [get_ports rst_ni]

# Before placement the synchronized reset is one unbuffered net to every
# asynchronous clear and to the gates that hold pready_o, pslverr_o and the
# output valid low in reset. Its recovery checks and its paths out of the
# synchronizer are left out until the clock tree step, where layout removes
# both exceptions with unset_path_exceptions and times and repairs the
# reset tree at both corners. A timing run after layout sets
# TIME_RESET_TREE=1 instead.
if {![info exists ::env(TIME_RESET_TREE)] || $::env(TIME_RESET_TREE) != 1} {
  set_false_path -to [all_registers -async_pins]

  # A unit built alone has no synchronizer
  set reset_sync [get_cells -quiet -hierarchical *u_reset_sync*]
  if {[llength $reset_sync] > 0} {
    set_false_path -from $reset_sync
  }
}
