// =============================================================================
// bba_trk_channel_code.sv : replica signs and aided code word
// =============================================================================

module bba_trk_channel_code
  import bba_trk_pkg::*;
  import bba_trk_channel_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        table_code_valid_i,
    input nco_state_t                  state_code_nco_i,
    input stage_cfg_t                  state_code_cfg_i,
    input logic signed [WordWidth-1:0] carrier_code_aid_i,

    output negate_t                 code_dump_negate_o,
    output logic    [WordWidth-1:0] code_dump_word_o
);

  localparam logic signed [CodeSumWidth-1:0] CodeWordLimit = CodeSumWidth'(CodeWordMax);

  // ===========================================================================
  // Valid chain
  // ===========================================================================
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s2 <= table_code_valid_i;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  // ===========================================================================
  // Stage 1: replica chips and the unaided code word
  // ===========================================================================
  nco_state_t                  nco;
  stage_cfg_t                  cfg;
  logic        [  WordWidth:0] early_sum;
  logic                        early_next;
  logic                        late_previous;
  logic                        prompt_chip;
  logic                        early_chip;
  logic                        late_chip;
  logic                        sec_chip;
  logic signed [BaseWidth-1:0] base;
  negate_t                     negate_s2;
  logic signed [BaseWidth-1:0] base_s2;

  assign nco = state_code_nco_i;
  assign cfg = state_code_cfg_i;

  assign early_sum = {1'b0, nco.late.frac} + {1'b0, cfg.spacing};
  assign early_next = early_sum[WordWidth];
  assign late_previous = nco.late.frac < cfg.spacing;

  assign prompt_chip = cfg.window[1];
  assign early_chip = early_next ? cfg.window[2] : cfg.window[1];
  assign late_chip = late_previous ? cfg.window[0] : cfg.window[1];
  assign sec_chip = cfg.sec_code[nco.late.sec_index];

  assign base = $signed(
      {2'b00, cfg.code_word}
  ) + BaseWidth'($signed(
      nco.slow.code_offset
  )) + BaseWidth'($signed(
      nco.slow.code_loop
  ));

  always_ff @(posedge clk_i) begin
    if (table_code_valid_i) begin
      negate_s2 <= '{
          early: early_chip ^ sec_chip,
          prompt: prompt_chip ^ sec_chip,
          late: late_chip ^ sec_chip
      };
      base_s2 <= base;
    end
  end

  // ===========================================================================
  // Stages 2 to 4: wait for the aiding term
  // ===========================================================================
  negate_t                     negate_s3;
  negate_t                     negate_s4;
  negate_t                     negate_s5;
  logic signed [BaseWidth-1:0] base_s3;
  logic signed [BaseWidth-1:0] base_s4;
  logic signed [BaseWidth-1:0] base_s5;

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      negate_s3 <= negate_s2;
      base_s3   <= base_s2;
    end
    if (valid_s3) begin
      negate_s4 <= negate_s3;
      base_s4   <= base_s3;
    end
    if (valid_s4) begin
      negate_s5 <= negate_s4;
      base_s5   <= base_s4;
    end
  end

  // ===========================================================================
  // Stage 5: aided code word, clamped to 0 to 2^30
  // ===========================================================================
  logic signed [CodeSumWidth-1:0] word_sum;
  logic        [   WordWidth-1:0] word;
  negate_t                        negate_s6;
  logic        [   WordWidth-1:0] word_s6;

  assign word_sum = CodeSumWidth'(base_s5) + CodeSumWidth'(carrier_code_aid_i);

  always_comb begin
    if (word_sum[CodeSumWidth-1]) begin
      word = '0;
    end else if (word_sum > CodeWordLimit) begin
      word = CodeWordMax;
    end else begin
      word = word_sum[WordWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s5) begin
      negate_s6 <= negate_s5;
      word_s6   <= word;
    end
  end

  assign code_dump_negate_o = negate_s6;
  assign code_dump_word_o   = word_s6;

  logic unused_state_bits;
  assign unused_state_bits = ^{
      nco.late.freq,
      nco.late.phase,
      nco.late.cycles,
      nco.late.chip,
      nco.late.epoch,
      nco.late.fresh,
      nco.late.sample_lost,
      nco.late.first_dump,
      nco.slow.rate,
      nco.slow.carrier_loop,
      cfg.ratio,
      cfg.length,
      cfg.sec_length,
      cfg.window[WindowChips-1],
      cfg.remainder
  };

endmodule
