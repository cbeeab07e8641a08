// =============================================================================
// bba_im_notch_ratio.sv : engagement ratio products and compares
// =============================================================================

module bba_im_notch_ratio
  import bba_im_pkg::*;
  import bba_im_notch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  ratio_request_t notch_ratio_request_i,
    output ratio_result_t  ratio_notch_result_o
);

  localparam int unsigned HalfWidth = AvgWidth / 2;
  localparam int unsigned HalfProductWidth = HalfWidth + RatioWidth;
  localparam int unsigned CompareSplit = RatioProductWidth / 2;

  // ===========================================================================
  // Operand registers
  // ===========================================================================
  logic                  valid_r0;
  logic [  AvgWidth-1:0] avg_x_r0;
  logic [  AvgWidth-1:0] avg_y_r0;
  logic [RatioWidth-1:0] ratio_r0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_r0 <= 1'b0;
    end else begin
      valid_r0 <= notch_ratio_request_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (notch_ratio_request_i.valid) begin
      avg_x_r0 <= notch_ratio_request_i.avg_x;
      avg_y_r0 <= notch_ratio_request_i.avg_y;
      ratio_r0 <= notch_ratio_request_i.ratio;
    end
  end

  // ===========================================================================
  // Half products
  // ===========================================================================
  logic                        valid_r1;
  logic [        AvgWidth-1:0] avg_x_r1;
  logic [HalfProductWidth-1:0] high_r1;
  logic [HalfProductWidth-1:0] low_r1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_r1 <= 1'b0;
    end else begin
      valid_r1 <= valid_r0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_r0) begin
      avg_x_r1 <= avg_x_r0;
      high_r1  <= avg_y_r0[AvgWidth-1:HalfWidth] * ratio_r0;
      low_r1   <= avg_y_r0[HalfWidth-1:0] * ratio_r0;
    end
  end

  // ===========================================================================
  // Product and target
  // ===========================================================================
  logic                         valid_r2;
  logic [RatioProductWidth-1:0] scaled_r2;
  logic [RatioProductWidth-1:0] target_r2;
  logic [ HalfProductWidth-1:0] scaled_high;

  assign scaled_high = high_r1 + HalfProductWidth'(low_r1[HalfProductWidth-1:HalfWidth]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_r2 <= 1'b0;
    end else begin
      valid_r2 <= valid_r1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_r1) begin
      scaled_r2 <= {scaled_high, low_r1[HalfWidth-1:0]};
      target_r2 <= RatioProductWidth'({avg_x_r1, RatioFracWidth'(0)});
    end
  end

  // ===========================================================================
  // Split compare
  // ===========================================================================
  logic valid_r3;
  logic high_above_r3;
  logic high_below_r3;
  logic low_above_r3;
  logic low_below_r3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_r3 <= 1'b0;
    end else begin
      valid_r3 <= valid_r2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_r2) begin
      high_above_r3 <= target_r2[RatioProductWidth-1:CompareSplit]
          > scaled_r2[RatioProductWidth-1:CompareSplit];
      high_below_r3 <= target_r2[RatioProductWidth-1:CompareSplit]
          < scaled_r2[RatioProductWidth-1:CompareSplit];
      low_above_r3 <= target_r2[CompareSplit-1:0] > scaled_r2[CompareSplit-1:0];
      low_below_r3 <= target_r2[CompareSplit-1:0] < scaled_r2[CompareSplit-1:0];
    end
  end

  assign ratio_notch_result_o.valid = valid_r3;
  assign ratio_notch_result_o.above = high_above_r3 || (!high_below_r3 && low_above_r3);
  assign ratio_notch_result_o.below = high_below_r3 || (!high_above_r3 && low_below_r3);

endmodule
