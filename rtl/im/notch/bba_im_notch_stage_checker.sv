// =============================================================================
// bba_im_notch_stage_checker.sv : notch stage width and zero limit assertions
// =============================================================================

// verilator lint_off UNUSEDSIGNAL
module bba_im_notch_stage_checker
  import bba_im_pkg::*;
  import bba_im_notch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          run_i,
    input mult_result_t  mult_stage_result_i,
    input ratio_result_t ratio_stage_result_i,

    // Internal state
    input logic                               prepare,
    input logic         [WidthFieldWidth-1:0] width_b,
    input logic signed  [         AccWidth:0] rounding_re,
    input logic signed  [         AccWidth:0] rounding_im,
    input logic                               cascade,
    input logic                               squares_xy,
    input stage_value_t                       x,
    input logic                               shift,
    input logic                               power_sum,
    input logic                               limit,
    input logic                               decide,
    input logic                               predict,
    input logic signed  [         AccWidth:0] a_wide_re,
    input logic signed  [         AccWidth:0] a_wide_im,
    input logic signed  [         AccWidth:0] y_wide_re,
    input logic signed  [         AccWidth:0] y_wide_im,
    input logic                               engaged_q,
    input acc_value_t                         later_q,
    input zero_value_t                        zero_q,
    input product_sum_t [       MultSums-1:0] result_sum
);

  logic checker_rst_n;

  assign checker_rst_n = rst_ni;

  function automatic logic fits(logic signed [AccWidth:0] value, int unsigned width);
    logic signed [AccWidth:0] limit_high;
    limit_high = (AccWidth + 1)'(1) <<< (width - 1);
    return (value < limit_high) && (value >= -limit_high);
  endfunction

  function automatic logic predict_fits(logic signed [ProductSumWidth-1:0] sum);
    logic signed [ProductSumWidth-1:0] scaled;
    logic signed [ProductSumWidth-1:0] limit_high;
    scaled    = sum >>> PredictShift;
    limit_high = ProductSumWidth'(1) <<< (AccWidth - 1);
    return (scaled < limit_high) && (scaled >= -limit_high);
  endfunction

  // ===========================================================================
  // Widths of rnd(p, b), a, y, u and p
  // ===========================================================================
  a_take_width :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) prepare |-> fits(
      rounding_re >>> width_b, AccWidth
  ) && fits(
      rounding_im >>> width_b, AccWidth
  ));

  a_a_width :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) cascade |-> fits(
      a_wide_re, AccWidth
  ) && fits(
      a_wide_im, AccWidth
  ));

  a_y_width :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) cascade |-> fits(
      y_wide_re, StageWidth
  ) && fits(
      y_wide_im, StageWidth
  ));

  // The stage keeps only the low bits of u, so its full value is formed here
  logic signed [AccWidth:0] error_wide_re;
  logic signed [AccWidth:0] error_wide_im;

  assign error_wide_re = engaged_q ? y_wide_re - (AccWidth + 1)'(later_q.re) : y_wide_re;
  assign error_wide_im = engaged_q ? y_wide_im - (AccWidth + 1)'(later_q.im) : y_wide_im;

  a_error_width :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) cascade |-> fits(
      error_wide_re, StageWidth
  ) && fits(
      error_wide_im, StageWidth
  ));

  a_p_width :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) predict |-> predict_fits(
      result_sum[0]
  ) && predict_fits(
      result_sum[1]
  ));

  a_x_held :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) squares_xy |-> (x == $past(
      x, StepSquaresXy - StepCascade
  )));

  // ===========================================================================
  // Zero limit
  // ===========================================================================
  logic [ZeroPowerWidth-1:0] zero_power;

  assign zero_power = ZeroPowerWidth'(zero_q.re * zero_q.re) + ZeroPowerWidth'(zero_q.im * zero_q.im);

  a_zero_inside :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) zero_power <= ZeroPowerLimit);

  // ===========================================================================
  // Products arrive on the stage's own steps
  // ===========================================================================
  a_products_present :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      shift || power_sum || limit || predict |-> mult_stage_result_i.valid);

  a_ratio_present :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      decide |-> ratio_stage_result_i.valid);

  a_steps_in_sweep :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      cascade || shift || power_sum || limit || decide || predict |-> run_i);

endmodule
