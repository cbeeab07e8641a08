// =============================================================================
// bba_im_notch_mult.sv : shared pipelined complex multiplier
// =============================================================================

module bba_im_notch_mult
  import bba_im_pkg::*;
  import bba_im_notch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  mult_request_t notch_mult_request_i,
    output mult_result_t  mult_notch_result_o
);

  // ===========================================================================
  // Operand registers
  // ===========================================================================
  logic                     valid_m0;
  logic     [ MultSums-1:0] subtract_m0;
  logic                     round_m0;
  operand_t [MultLanes-1:0] left_m0;
  operand_t [MultLanes-1:0] right_m0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_m0 <= 1'b0;
    end else begin
      valid_m0 <= notch_mult_request_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (notch_mult_request_i.valid) begin
      subtract_m0 <= notch_mult_request_i.subtract;
      round_m0    <= notch_mult_request_i.round;
      left_m0     <= notch_mult_request_i.left;
      right_m0    <= notch_mult_request_i.right;
    end
  end

  // ===========================================================================
  // Partial products
  // ===========================================================================
  // The right operand is split at bit 12, so each lane holds two 24 x 12
  // products here and the additions run in the next cycle.
  typedef logic signed [PartialWidth-1:0] partial_t;

  logic                     valid_m1;
  logic     [ MultSums-1:0] subtract_m1;
  logic                     round_m1;
  partial_t [MultLanes-1:0] high_m1;
  partial_t [MultLanes-1:0] low_m1;
  partial_t [MultLanes-1:0] high_product;
  partial_t [MultLanes-1:0] low_product;

  always_comb begin
    for (int unsigned lane = 0; lane < MultLanes; lane++) begin
      high_product[lane] = $signed(left_m0[lane]) *
          $signed(right_m0[lane][OperandWidth-1:OperandSplit]);
      low_product[lane] = $signed(left_m0[lane]) *
          $signed({1'b0, right_m0[lane][OperandSplit-1:0]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_m1 <= 1'b0;
    end else begin
      valid_m1 <= valid_m0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_m0) begin
      subtract_m1 <= subtract_m0;
      round_m1    <= round_m0;
      high_m1     <= high_product;
      low_m1      <= low_product;
    end
  end

  // ===========================================================================
  // Lane pair sums
  // ===========================================================================
  localparam product_sum_t RoundHalf = product_sum_t'(1) <<< (PredictShift - 1);

  logic                         valid_m2;
  product_sum_t [MultLanes-1:0] lane_product;
  product_sum_t [ MultSums-1:0] pair_sum;
  product_sum_t [ MultSums-1:0] sum_m2;

  always_comb begin
    for (int unsigned lane = 0; lane < MultLanes; lane++) begin
      lane_product[lane] = (ProductSumWidth'(high_m1[lane]) <<< OperandSplit)
          + ProductSumWidth'(low_m1[lane]);
    end
    for (int unsigned pair = 0; pair < MultSums; pair++) begin
      pair_sum[pair] = lane_product[2*pair]
          + (subtract_m1[pair] ? -lane_product[2*pair+1] : lane_product[2*pair+1])
          + (round_m1 ? RoundHalf : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_m2 <= 1'b0;
    end else begin
      valid_m2 <= valid_m1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_m1) begin
      sum_m2 <= pair_sum;
    end
  end

  assign mult_notch_result_o.valid = valid_m2;
  assign mult_notch_result_o.sum   = sum_m2;

endmodule
