// =============================================================================
// bba_im_agc.sv : AGC state, level count and gain steps
// =============================================================================

module bba_im_agc
  import bba_im_pkg::*;
#(
    localparam int unsigned PartCount = 2,
    localparam int unsigned RoundedWidth = OutputWidth - 1
) (
    input logic clk_i,
    input logic rst_ni,

    input agc_cfg_t                                   requant_agc_cfg_i,
    input logic                                       requant_agc_restart_i,
    input logic                                       requant_agc_blank_i,
    input gain_t                                      requant_agc_gain_i,
    input logic                                       requant_agc_count_i,
    input logic                                       requant_agc_update_i,
    input logic     [PartCount-1:0][RoundedWidth-1:0] requant_agc_magnitude_i,

    output gain_t agc_requant_gain_o,
    output gain_t agc_requant_next_gain_o,
    output logic  agc_requant_limit_o,
    output logic  agc_requant_limit_event_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================
  localparam int unsigned AgcCountWidth = AgcWindowMax + 1;
  localparam int unsigned LevelCountWidth = AgcWindowMax + 2;
  localparam int unsigned CompareWidth = LevelCountWidth + TargetWidth;
  localparam int unsigned GainKeyWidth = GainShiftWidth + MantissaWidth;
  localparam logic [MantissaWidth-1:0] MantissaLow = {1'b1, {(MantissaWidth - 1) {1'b0}}};
  localparam logic [MantissaWidth-1:0] MantissaHigh = '1;
  localparam logic [GainShiftWidth-1:0] ShiftLast = '1;

  gain_t                       gain_q;
  logic  [  AgcCountWidth-1:0] samples_q;
  logic  [LevelCountWidth-1:0] level_q;
  logic                        limit_q;

  logic  [  AgcCountWidth-1:0] base_samples;
  logic  [LevelCountWidth-1:0] base_level;
  logic  [  AgcCountWidth-1:0] next_samples;
  logic  [LevelCountWidth-1:0] next_level;
  logic  [  AgcCountWidth-1:0] window_length;
  logic  [                1:0] level_hits;
  logic                        counted;
  logic                        window_end;

  logic                        window_end_s6;
  logic  [LevelCountWidth-1:0] level_s6;

  logic  [   CompareWidth-1:0] level_scaled;
  logic  [   CompareWidth-1:0] target_scaled;
  logic  [  MantissaWidth-1:0] decrement;
  logic  [  MantissaWidth-1:0] lowered;
  logic  [    MantissaWidth:0] raised;
  gain_t                       down_gain;
  gain_t                       up_gain;
  gain_t                       stepped_gain;

  logic                        window_end_s7;
  gain_t                       stepped_s7;

  logic                        above_max;
  logic                        below_min;
  logic                        max_below_min;
  logic                        limited;
  gain_t                       clamped_gain;
  gain_t                       next_gain;
  logic                        next_limit;

  // Gains stay normalized (mantissa bit 15 set), so their order is the order
  // of the shift, inverted, followed by the mantissa.
  function automatic logic [GainKeyWidth-1:0] gain_key(input gain_t gain);
    return {~gain.shift, gain.mantissa};
  endfunction

  // ===========================================================================
  // Level and sample counts
  // ===========================================================================
  always_comb begin
    base_samples = requant_agc_restart_i ? '0 : samples_q;
    base_level   = requant_agc_restart_i ? '0 : level_q;
    level_hits   = '0;
    for (int unsigned part = 0; part < PartCount; part++) begin
      level_hits += 2'(requant_agc_magnitude_i[part] >= requant_agc_cfg_i.level);
    end
    next_samples  = base_samples + 1'b1;
    next_level    = base_level + LevelCountWidth'(level_hits);
    window_length = AgcCountWidth'(1) << requant_agc_cfg_i.window;
    counted       = requant_agc_cfg_i.auto_gain && !requant_agc_blank_i;
    window_end    = counted && next_samples >= window_length;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      samples_q <= '0;
      level_q   <= '0;
    end else if (requant_agc_count_i) begin
      if (!requant_agc_cfg_i.auto_gain || window_end) begin
        samples_q <= '0;
        level_q   <= '0;
      end else if (requant_agc_blank_i) begin
        samples_q <= base_samples;
        level_q   <= base_level;
      end else begin
        samples_q <= next_samples;
        level_q   <= next_level;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_end_s6 <= 1'b0;
    end else begin
      window_end_s6 <= requant_agc_count_i && window_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (requant_agc_count_i) begin
      level_s6 <= next_level;
    end
  end

  // ===========================================================================
  // Step towards the target
  // ===========================================================================
  assign level_scaled  = {level_s6, TargetWidth'(0)};
  assign target_scaled = CompareWidth'(requant_agc_cfg_i.target) << (requant_agc_cfg_i.window + 1);
  assign decrement     = requant_agc_gain_i.mantissa >> requant_agc_cfg_i.step;
  assign lowered       = requant_agc_gain_i.mantissa - decrement;
  assign raised        = {1'b0, requant_agc_gain_i.mantissa} + {1'b0, decrement};

  // Renormalize, or stop at the ends of the shift range
  always_comb begin
    down_gain = '{mantissa: lowered, shift: requant_agc_gain_i.shift};
    if (!lowered[MantissaWidth-1]) begin
      if (requant_agc_gain_i.shift == ShiftLast) begin
        down_gain = '{mantissa: MantissaLow, shift: ShiftLast};
      end else begin
        down_gain = '{
            mantissa: {lowered[MantissaWidth-2:0], 1'b0},
            shift: requant_agc_gain_i.shift + 1'b1
        };
      end
    end

    up_gain = '{mantissa: raised[MantissaWidth-1:0], shift: requant_agc_gain_i.shift};
    if (raised[MantissaWidth]) begin
      if (requant_agc_gain_i.shift == '0) begin
        up_gain = '{mantissa: MantissaHigh, shift: '0};
      end else begin
        up_gain = '{mantissa: raised[MantissaWidth:1], shift: requant_agc_gain_i.shift - 1'b1};
      end
    end

    if (level_scaled > target_scaled) begin
      stepped_gain = down_gain;
    end else if (level_scaled < target_scaled) begin
      stepped_gain = up_gain;
    end else begin
      stepped_gain = requant_agc_gain_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_end_s7 <= 1'b0;
    end else begin
      window_end_s7 <= window_end_s6;
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_end_s6) begin
      stepped_s7 <= stepped_gain;
    end
  end

  // ===========================================================================
  // Limits
  // ===========================================================================
  // The maximum applies first, so a minimum above the maximum wins
  assign above_max = gain_key(stepped_s7) > gain_key(requant_agc_cfg_i.gain_max);
  assign below_min = gain_key(stepped_s7) < gain_key(requant_agc_cfg_i.gain_min);
  assign max_below_min = gain_key(
      requant_agc_cfg_i.gain_max
  ) < gain_key(
      requant_agc_cfg_i.gain_min
  );
  assign limited = above_max || below_min;

  always_comb begin
    clamped_gain = stepped_s7;
    if (above_max) begin
      clamped_gain = max_below_min ? requant_agc_cfg_i.gain_min : requant_agc_cfg_i.gain_max;
    end else if (below_min) begin
      clamped_gain = requant_agc_cfg_i.gain_min;
    end
  end

  // ===========================================================================
  // State after the sample
  // ===========================================================================
  always_comb begin
    next_gain  = requant_agc_gain_i;
    next_limit = requant_agc_restart_i ? 1'b0 : limit_q;
    if (!requant_agc_cfg_i.auto_gain) begin
      next_limit = 1'b0;
    end else if (window_end_s7) begin
      next_gain  = clamped_gain;
      next_limit = limited;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q  <= GainReset;
      limit_q <= 1'b0;
    end else if (requant_agc_update_i) begin
      gain_q  <= next_gain;
      limit_q <= next_limit;
    end
  end

  assign agc_requant_gain_o        = gain_q;
  assign agc_requant_next_gain_o   = next_gain;
  assign agc_requant_limit_o       = next_limit;
  assign agc_requant_limit_event_o = window_end_s7 && limited;

  logic unused_inputs;
  assign unused_inputs = ^requant_agc_cfg_i.gain;

endmodule
