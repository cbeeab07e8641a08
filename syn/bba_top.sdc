# =============================================================================
# bba_top.sdc : timing constraints of the acquisition engine
# =============================================================================

# =============================================================================
# Clock
# =============================================================================
# Times are in ps and loads in fF, the units of the ASAP7 cell libraries.
# 392.832 MHz is 2,545.62 ps, taken 0.02 ps short.
set clock_period 2545.6

create_clock -name clk -period $clock_period [get_ports clk_i]

# Jitter allowance only. Skew is timed from the clock tree once layout
# builds it.
set_clock_uncertainty -setup 50.0 [get_clocks clk]
set_clock_uncertainty -hold  10.0 [get_clocks clk]

# =============================================================================
# Port budgets
# =============================================================================
# Every port shares the core clock. The block is given 70% of the period on
# each side of a port, and the rest belongs to the logic outside it. The
# minimum input delay is the driver's shortest clock-to-output. An output
# must hold for the receiver's hold time after the edge, which is a minimum
# output delay of minus that time.
set input_delay_max  [expr {0.30 * $clock_period}]
set input_delay_min  50.0
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min -20.0

set input_ports [all_inputs -no_clocks]

set_input_delay  -clock clk -max $input_delay_max  $input_ports
set_input_delay  -clock clk -min $input_delay_min  $input_ports
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# Port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 4.0 [all_outputs]

# =============================================================================
# Reset network
# =============================================================================
# rst_ni asserts with no relation to the clock and is released through the
# two-flop synchronizer, so the port itself is never timed.
set_false_path -from [get_ports rst_ni]

# The synchronized reset is one unbuffered net to every asynchronous clear
# and to the few data gates that hold outputs low in reset, until placement
# builds its tree. Before that, its recovery checks and its paths from the
# synchronizer would report a wire that does not exist yet, so both are left
# out. The synchronizer's own flop-to-flop hop has no logic and goes with
# them. Layout takes both exceptions back with unset_path_exceptions at the
# start of its clock tree step, so the reset tree is timed and repaired at
# both corners from there to the final report. A timing run that reads this
# file after layout sets TIME_RESET_TREE=1 instead.
if {![info exists ::env(TIME_RESET_TREE)] || $::env(TIME_RESET_TREE) != 1} {
  set_false_path -to [all_registers -async_pins]

  # A unit built alone has no synchronizer
  set reset_sync [get_cells -quiet -hierarchical *u_reset_sync*]
  if {[llength $reset_sync] > 0} {
    set_false_path -from $reset_sync
  }
}
