// =============================================================================
// bba_detector_threshold.sv : threshold product, crossing limit and floor
// =============================================================================

module bba_detector_threshold
  import bba_pkg::*;
  import bba_detector_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                      sweep_threshold_start_i,
    input logic [ThresholdWidth-1:0] sweep_threshold_mult_i,
    input logic [      SumWidth-1:0] sweep_threshold_sum_i,
    input logic                      sweep_threshold_l32_i,
    input logic [     CellWidth-1:0] sweep_threshold_peak_i,

    output logic                  threshold_sweep_ready_o,
    output logic [LimitWidth-1:0] threshold_sweep_limit_o,
    output logic                  threshold_sweep_detect_o,
    output logic [ CellWidth-1:0] threshold_sweep_floor_o
);

  localparam int unsigned TopPartWidth = SumWidth - 2 * PartWidth;
  localparam int unsigned PartProdWidth = ThresholdWidth + PartWidth;
  localparam int unsigned MidWidth = ThresholdWidth + 2 * PartWidth;
  localparam int unsigned MeanLowWidth = PartWidth;
  localparam int unsigned MeanHighWidth = MeanWidth - PartWidth;
  localparam int unsigned ThirdLowWidth = ThirdWidth + MeanLowWidth;
  localparam int unsigned ThirdHiWidth = ThirdWidth + MeanHighWidth;
  localparam int unsigned ThirdSumWidth = ThirdWidth + MeanWidth;

  // ===========================================================================
  // Operands
  // ===========================================================================
  logic                      valid_q1;
  logic [ThresholdWidth-1:0] mult_q1;
  logic [      SumWidth-1:0] sum_q1;
  logic                      l32_q1;
  logic [     CellWidth-1:0] peak_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= sweep_threshold_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sweep_threshold_start_i) begin
      mult_q1 <= sweep_threshold_mult_i;
      sum_q1  <= sweep_threshold_sum_i;
      l32_q1  <= sweep_threshold_l32_i;
      peak_q1 <= sweep_threshold_peak_i;
    end
  end

  // ===========================================================================
  // Partial products
  // ===========================================================================
  // The sum is cut into 13-bit parts, and the mean into two parts multiplied
  // by the rounded-up reciprocal of 3.
  logic [    MeanWidth-1:0] mean;
  logic                     valid_q2;
  logic [PartProdWidth-1:0] part_low_q2;
  logic [PartProdWidth-1:0] part_mid_q2;
  logic [PartProdWidth-1:0] part_top_q2;
  logic [ThirdLowWidth-1:0] third_low_q2;
  logic [ ThirdHiWidth-1:0] third_high_q2;
  logic [  TripleWidth-1:0] peak_triple_q2;
  logic                     l32_q2;

  assign mean = l32_q1 ? MeanWidth'(sum_q1 >> (CellCountShift + 1))
                       : MeanWidth'(sum_q1 >> CellCountShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q2 <= 1'b0;
    end else begin
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q1) begin
      part_low_q2    <= PartProdWidth'(mult_q1) * PartProdWidth'(sum_q1[PartWidth-1:0]);
      part_mid_q2    <= PartProdWidth'(mult_q1) * PartProdWidth'(sum_q1[2*PartWidth-1:PartWidth]);
      part_top_q2    <= PartProdWidth'(mult_q1) * PartProdWidth'(sum_q1[SumWidth-1-:TopPartWidth]);
      third_low_q2   <= ThirdLowWidth'(mean[MeanLowWidth-1:0]) * ThirdLowWidth'(Third);
      third_high_q2  <= ThirdHiWidth'(mean[MeanWidth-1:MeanLowWidth]) * ThirdHiWidth'(Third);
      peak_triple_q2 <= TripleWidth'(peak_q1) + (TripleWidth'(peak_q1) << 1);
      l32_q2         <= l32_q1;
    end
  end

  // ===========================================================================
  // Sums
  // ===========================================================================
  logic                     valid_q3;
  logic [     MidWidth-1:0] product_mid_q3;
  logic [PartProdWidth-1:0] part_top_q3;
  logic [    CellWidth-1:0] floor_q3;
  logic [  TripleWidth-1:0] peak_triple_q3;
  logic                     l32_q3;
  logic [ThirdSumWidth-1:0] third_sum;

  assign third_sum = ThirdSumWidth'(third_low_q2) + (ThirdSumWidth'(third_high_q2) << MeanLowWidth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q3 <= 1'b0;
    end else begin
      valid_q3 <= valid_q2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q2) begin
      product_mid_q3 <= MidWidth'(part_low_q2) + (MidWidth'(part_mid_q2) << PartWidth);
      part_top_q3    <= part_top_q2;
      floor_q3       <= CellWidth'(third_sum >> ThirdShift);
      peak_triple_q3 <= peak_triple_q2;
      l32_q3         <= l32_q2;
    end
  end

  logic                    valid_q4;
  logic [ProductWidth-1:0] product_q4;
  logic [   CellWidth-1:0] floor_q4;
  logic [ TripleWidth-1:0] peak_triple_q4;
  logic                    l32_q4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q4 <= 1'b0;
    end else begin
      valid_q4 <= valid_q3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q3) begin
      product_q4 <= ProductWidth'(product_mid_q3) + (ProductWidth'(part_top_q3) << (2 * PartWidth));
      floor_q4 <= floor_q3;
      peak_triple_q4 <= peak_triple_q3;
      l32_q4 <= l32_q3;
    end
  end

  // ===========================================================================
  // Crossing limit
  // ===========================================================================
  // f x 3 x 2^k > product exactly when 3 f > (product >> k), so the sweep
  // compares 3 f against the shifted product.
  logic [LimitWidth-1:0] limit;
  logic                  valid_q5;
  logic [LimitWidth-1:0] limit_q5;
  logic                  detect_q5;
  logic [ CellWidth-1:0] floor_q5;

  assign limit = l32_q4 ? LimitWidth'(product_q4 >> (CellCountShift16 + 1))
                        : LimitWidth'(product_q4 >> CellCountShift16);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q5 <= 1'b0;
    end else begin
      valid_q5 <= valid_q4;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q4) begin
      limit_q5  <= limit;
      detect_q5 <= LimitWidth'(peak_triple_q4) > limit;
      floor_q5  <= floor_q4;
    end
  end

  assign threshold_sweep_ready_o  = valid_q5;
  assign threshold_sweep_limit_o  = limit_q5;
  assign threshold_sweep_detect_o = detect_q5;
  assign threshold_sweep_floor_o  = floor_q5;

endmodule
