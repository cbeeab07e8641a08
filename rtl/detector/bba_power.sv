// =============================================================================
// bba_power.sv : FFT output rounding and squared magnitude
// =============================================================================

module bba_power
  import bba_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input spectrum_t fft_power_spectrum_i,

    output logic        power_accum_lookahead_valid_o,
    output frame_tag_t  power_accum_lookahead_tag_o,
    output power_cell_t power_accum_cell_o,

    output logic [RecordCount-1:0] power_token_records_o
);

  localparam int unsigned HalfWidth = PowerInWidth / 2;
  localparam int unsigned HighWidth = PowerInWidth + HalfWidth;
  localparam int unsigned LowWidth = PowerInWidth + HalfWidth + 1;
  localparam int unsigned SquareWidth = PowerWidth + 2;
  localparam int unsigned RoundedWidth = FftWidth - 1;

  localparam logic signed [PowerInWidth-1:0] PowerInMax = {1'b0, {(PowerInWidth - 1) {1'b1}}};
  localparam logic signed [PowerInWidth-1:0] PowerInMin = {1'b1, {(PowerInWidth - 1) {1'b0}}};

  // ===========================================================================
  // Round to 16 bits
  // ===========================================================================
  function automatic logic signed [PowerInWidth-1:0] round_component(
      input logic signed [FftWidth-1:0] value);
    logic signed [RoundedWidth-1:0] shifted;
    shifted = RoundedWidth'(((FftWidth + 1)'(value) + (FftWidth + 1)'(2)) >>> 2);
    if (shifted > RoundedWidth'(PowerInMax)) return PowerInMax;
    if (shifted < RoundedWidth'(PowerInMin)) return PowerInMin;
    return shifted[PowerInWidth-1:0];
  endfunction

  logic                           round_valid_q1;
  logic signed [PowerInWidth-1:0] round_i_q1;
  logic signed [PowerInWidth-1:0] round_q_q1;
  frame_tag_t                     round_tag_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_valid_q1 <= 1'b0;
    end else begin
      round_valid_q1 <= fft_power_spectrum_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fft_power_spectrum_i.valid) begin
      round_i_q1   <= round_component(fft_power_spectrum_i.i);
      round_q_q1   <= round_component(fft_power_spectrum_i.q);
      round_tag_q1 <= fft_power_spectrum_i.tag;
    end
  end

  assign power_accum_lookahead_valid_o = round_valid_q1;
  assign power_accum_lookahead_tag_o   = round_tag_q1;

  // ===========================================================================
  // Partial products
  // ===========================================================================
  // Each square is split on the high and low byte of one factor, so the
  // multiply spans this stage and the sum below.
  logic                        product_valid_q2;
  logic signed [HighWidth-1:0] high_i_q2;
  logic signed [ LowWidth-1:0] low_i_q2;
  logic signed [HighWidth-1:0] high_q_q2;
  logic signed [ LowWidth-1:0] low_q_q2;
  frame_tag_t                  product_tag_q2;

  function automatic logic signed [HighWidth-1:0] high_product(
      input logic signed [PowerInWidth-1:0] value);
    logic signed [HalfWidth-1:0] high_byte;
    high_byte = value[PowerInWidth-1:HalfWidth];
    return HighWidth'(value) * HighWidth'(high_byte);
  endfunction

  function automatic logic signed [LowWidth-1:0] low_product(
      input logic signed [PowerInWidth-1:0] value);
    logic signed [HalfWidth:0] low_byte;
    low_byte = {1'b0, value[HalfWidth-1:0]};
    return LowWidth'(value) * LowWidth'(low_byte);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q2 <= 1'b0;
    end else begin
      product_valid_q2 <= round_valid_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (round_valid_q1) begin
      high_i_q2      <= high_product(round_i_q1);
      low_i_q2       <= low_product(round_i_q1);
      high_q_q2      <= high_product(round_q_q1);
      low_q_q2       <= low_product(round_q_q1);
      product_tag_q2 <= round_tag_q1;
    end
  end

  // ===========================================================================
  // Power and contribution
  // ===========================================================================
  logic signed [ SquareWidth-1:0] power_sum;
  logic        [ContribWidth-1:0] contrib;
  logic                           cell_valid_q3;
  logic        [ContribWidth-1:0] cell_contrib_q3;
  frame_tag_t                     cell_tag_q3;

  always_comb begin
    power_sum = (SquareWidth'(high_i_q2) <<< HalfWidth) + SquareWidth'(low_i_q2)
              + (SquareWidth'(high_q_q2) <<< HalfWidth) + SquareWidth'(low_q_q2);

    // Only two full-scale negative components reach 2^31
    if (power_sum[PowerWidth-1]) begin
      contrib = '1;
    end else begin
      contrib = power_sum[PowerWidth-2:ContribShift];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_valid_q3 <= 1'b0;
    end else begin
      cell_valid_q3 <= product_valid_q2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_valid_q2) begin
      cell_contrib_q3 <= contrib;
      cell_tag_q3     <= product_tag_q2;
    end
  end

  always_comb begin
    power_accum_cell_o.valid   = cell_valid_q3;
    power_accum_cell_o.contrib = cell_contrib_q3;
    power_accum_cell_o.tag     = cell_tag_q3;
  end

  // ===========================================================================
  // Records in flight
  // ===========================================================================
  for (genvar record = 0; record < RecordCount; record++) begin : g_record
    assign power_token_records_o[record] =
        (round_valid_q1 && (round_tag_q1.record == RecordWidth'(record)))
        || (product_valid_q2 && (product_tag_q2.record == RecordWidth'(record)))
        || (cell_valid_q3 && (cell_tag_q3.record == RecordWidth'(record)));
  end

  logic unused_power_sum;
  assign unused_power_sum = ^{power_sum[SquareWidth-1:PowerWidth], power_sum[ContribShift-1:0]};

endmodule
