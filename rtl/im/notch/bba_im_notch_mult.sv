// =============================================================================
// bba_im_notch_mult.sv : shared pipelined four-lane 24 x 24 multiplier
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
      left_m0  <= notch_mult_request_i.left;
      right_m0 <= notch_mult_request_i.right;
    end
  end

  // ===========================================================================
  // Partial products
  // ===========================================================================
  // The right operand is split at bit 12, so each register stage holds one
  // 24 x 12 product per half and the 48-bit sum runs in the next cycle.
  typedef logic signed [PartialWidth-1:0] partial_t;

  logic                     valid_m1;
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
      high_m1 <= high_product;
      low_m1  <= low_product;
    end
  end

  // ===========================================================================
  // Products
  // ===========================================================================
  logic                     valid_m2;
  product_t [MultLanes-1:0] product_m2;
  product_t [MultLanes-1:0] product_sum;

  always_comb begin
    for (int unsigned lane = 0; lane < MultLanes; lane++) begin
      product_sum[lane] = (ProductWidth'(high_m1[lane]) <<< OperandSplit) + ProductWidth'(low_m1[lane]);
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
      product_m2 <= product_sum;
    end
  end

  assign mult_notch_result_o.valid   = valid_m2;
  assign mult_notch_result_o.product = product_m2;

endmodule
