// =============================================================================
// bba_im_agc_checker.sv : AGC gain form, limits and count assertions
// =============================================================================

// Checkers take whole structs and look at some of their fields. Their
// disable iff samples the reset that the design uses asynchronously.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
module bba_im_agc_checker
  import bba_im_pkg::*;
#(
    localparam int unsigned AgcCountWidth   = AgcWindowMax + 1,
    localparam int unsigned LevelCountWidth = AgcWindowMax + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input agc_cfg_t requant_agc_cfg_i,
    input logic     requant_agc_restart_i,
    input gain_t    requant_agc_gain_i,
    input logic     requant_agc_count_i,

    input gain_t                       gain_q,
    input gain_t                       stepped_s7,
    input logic  [  AgcCountWidth-1:0] samples_q,
    input logic  [LevelCountWidth-1:0] level_q,
    input logic                        valid_s7,
    input logic                        window_end_s7,

    input gain_t agc_requant_next_gain_o,
    input logic  agc_requant_limit_o,
    input logic  agc_requant_limit_event_o
);

  logic checker_rst_n;

  assign checker_rst_n = rst_ni;

  // Exact value of a gain, M x 2^(31 - G), for comparisons
  function automatic longint gain_value(input gain_t gain);
    return longint'(gain.mantissa) << (31 - int'(gain.shift));
  endfunction

  // ===========================================================================
  // Gain form and limits
  // ===========================================================================
  a_state_normalized :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) gain_q.mantissa[MantissaWidth-1])
  else $error("AGC gain mantissa 0x%h", gain_q.mantissa);

  a_window_end_normalized :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      window_end_s7 |-> agc_requant_next_gain_o.mantissa[MantissaWidth-1])
  else $error("AGC step left mantissa 0x%h", agc_requant_next_gain_o.mantissa);

  a_window_end_above_min :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) window_end_s7 |-> gain_value(
      agc_requant_next_gain_o
  ) >= gain_value(
      requant_agc_cfg_i.gain_min
  ))
  else $error("AGC gain below GAIN_MIN after a window end");

  // A minimum above the maximum wins, so the gain then sits at the minimum
  a_window_end_below_max :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) window_end_s7 |-> gain_value(
      agc_requant_next_gain_o
  ) <= gain_value(
      requant_agc_cfg_i.gain_max
  ) || agc_requant_next_gain_o == requant_agc_cfg_i.gain_min)
  else $error("AGC gain above GAIN_MAX after a window end");

  a_window_end_auto :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      window_end_s7 |-> valid_s7 && requant_agc_cfg_i.auto_gain)
  else $error("AGC window end outside automatic mode");

  a_gain_held_between_ends :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      valid_s7 && !window_end_s7 |-> agc_requant_next_gain_o == requant_agc_gain_i)
  else $error("AGC gain changed without a window end");

  a_manual_clears_limit :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      valid_s7 && !requant_agc_cfg_i.auto_gain |-> !agc_requant_limit_o)
  else $error("limit flag set in manual mode");

  a_event_sets_limit :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      agc_requant_limit_event_o |-> window_end_s7 && agc_requant_limit_o)
  else $error("limit event without a held window end");

  // ===========================================================================
  // Counts
  // ===========================================================================
  a_level_bounded :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      level_q <= LevelCountWidth'(samples_q) << 1)
  else $error("level count %0d above twice the sample count %0d", level_q, samples_q);

  a_window_bounded :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      samples_q < (AgcCountWidth'(1) << AgcWindowMax))
  else $error("AGC sample count %0d past the largest window", samples_q);

  // ===========================================================================
  // Cover points
  // ===========================================================================
  c_step_down :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n) window_end_s7 && gain_value(
      stepped_s7
  ) < gain_value(
      requant_agc_gain_i
  ));

  c_step_up :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n) window_end_s7 && gain_value(
      stepped_s7
  ) > gain_value(
      requant_agc_gain_i
  ));

  c_lowest_gain :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n)
      window_end_s7 && requant_agc_gain_i.shift == '1 && stepped_s7 == requant_agc_gain_i);

  c_held_at_max :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n)
      agc_requant_limit_event_o && agc_requant_next_gain_o == requant_agc_cfg_i.gain_max);

  c_held_at_min :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n)
      agc_requant_limit_event_o && agc_requant_next_gain_o == requant_agc_cfg_i.gain_min);

  c_restart :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n)
      requant_agc_count_i && requant_agc_restart_i && requant_agc_cfg_i.auto_gain);

endmodule
