// =============================================================================
// bba_im_notch_average.sv : two-cycle exponential power average update
// =============================================================================

module bba_im_notch_average
  import bba_im_pkg::*;
#(
    parameter int unsigned Width       = AvgWidth,
    parameter int unsigned SquareWidth = StagePowerWidth
) (
    input logic clk_i,

    input  logic                       stage_average_start_i,
    input  logic [          Width-1:0] stage_average_old_i,
    input  logic [    SquareWidth-1:0] stage_average_power_i,
    input  logic [ShiftFieldWidth-1:0] stage_average_shift_i,
    output logic [          Width-1:0] average_stage_new_o
);

  localparam int unsigned LowWidth = Width / 2;
  localparam int unsigned HighWidth = Width - LowWidth;
  localparam int unsigned LowSumWidth = LowWidth + 2;

  // ===========================================================================
  // Terms
  // ===========================================================================
  // A + fdiv(P 2^16 - A, 2^t) is summed as A + P 2^(16-t) + ~(A >> t) + c,
  // with c set when the low t bits of A are zero. P 2^16 is a multiple of
  // 2^t, so the three terms and the carry give the floor exactly.
  logic [Width-1:0] gain;
  logic [Width-1:0] decay;
  logic [Width-1:0] low_mask;
  logic             carry_in;

  assign gain     = Width'(stage_average_power_i) << (ShiftFieldWidth'(AvgFracWidth) - stage_average_shift_i);
  assign decay = ~(stage_average_old_i >> stage_average_shift_i);
  assign low_mask = ~({Width{1'b1}} << stage_average_shift_i);
  assign carry_in = (stage_average_old_i & low_mask) == '0;

  // ===========================================================================
  // Low half
  // ===========================================================================
  logic [LowSumWidth-1:0] low_sum;
  logic [   LowWidth-1:0] low_q;
  logic [            1:0] carry_q;
  logic [  HighWidth-1:0] average_high_q;
  logic [  HighWidth-1:0] gain_high_q;
  logic [  HighWidth-1:0] decay_high_q;

  assign low_sum = LowSumWidth'(stage_average_old_i[LowWidth-1:0]) + LowSumWidth'(gain[LowWidth-1:0])
      + LowSumWidth'(decay[LowWidth-1:0]) + LowSumWidth'(carry_in);

  always_ff @(posedge clk_i) begin
    if (stage_average_start_i) begin
      low_q          <= low_sum[LowWidth-1:0];
      carry_q        <= low_sum[LowSumWidth-1:LowWidth];
      average_high_q <= stage_average_old_i[Width-1:LowWidth];
      gain_high_q    <= gain[Width-1:LowWidth];
      decay_high_q   <= decay[Width-1:LowWidth];
    end
  end

  // ===========================================================================
  // High half
  // ===========================================================================
  logic [HighWidth-1:0] high_sum;

  assign high_sum = average_high_q + gain_high_q + decay_high_q + HighWidth'(carry_q);
  assign average_stage_new_o = {high_sum, low_q};

endmodule
