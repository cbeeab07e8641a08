// =============================================================================
// bba_im_requant.sv : gain, rounding and saturation to 4 bits
// =============================================================================

module bba_im_requant
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input notch_sample_t       notch_requant_sample_i,
    input bank_t         [1:0] control_units_banks_i,

    output logic                          requant_port_valid_o,
    output logic        [OutputWidth-1:0] requant_port_i_o,
    output logic        [OutputWidth-1:0] requant_port_q_o,
    output out_sample_t                   requant_monitor_sample_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int unsigned PartCount = 2;
  localparam int unsigned MagnitudeWidth = StageWidth;
  localparam int unsigned DigitWidth = MantissaWidth / 2;
  localparam int unsigned PartialWidth = MagnitudeWidth + DigitWidth;
  localparam int unsigned ProductWidth = MagnitudeWidth + MantissaWidth - 1;
  localparam int unsigned ScaledWidth = ProductWidth + 1;
  localparam int unsigned SquareWidth = 2 * StageWidth;
  localparam int unsigned RoundedWidth = OutputWidth - 1;
  localparam int unsigned RoundedSquareWidth = 2 * RoundedWidth;
  localparam logic [RoundedWidth-1:0] RoundedMax = RoundedWidth'(OutputMax);
  localparam int unsigned TruncatedWidth = RoundedWidth + 1;
  localparam logic [TruncatedWidth-1:0] ClipThreshold = TruncatedWidth'(2 * OutputMax + 1);

  // The steps are written out below, seven of them and the port register.
  // The front end latency counts them as RequantSteps.
  if (RequantSteps != 8) begin : g_steps_mismatch
    $error("requantizer has 8 steps, RequantSteps is %0d", RequantSteps);
  end

  // Side values of the sample in flight
  typedef struct packed {
    tag_t                  tag;
    logic                  blank;
    logic                  suspended;
    logic                  suspension_start;
    logic [PowerWidth-1:0] in_power;
    logic [StageCount-1:0] engaged;
    logic [StageCount-1:0] change;
    gain_t                 gain;
  } held_t;

  agc_cfg_t                                                 entry_agc;
  gain_t                                                    entry_gain;
  agc_cfg_t                                                 sample_agc;

  logic                                                     valid_s1;
  logic                                                     valid_s2;
  logic                                                     valid_s3;
  logic                                                     valid_s4;
  logic                                                     valid_s5;
  logic                                                     valid_s6;
  logic                                                     valid_s7;

  held_t                                                    held_q;
  logic        [     PartCount-1:0][        StageWidth-1:0] value_s1;
  logic        [     PartCount-1:0][    MagnitudeWidth-1:0] magnitude_s2;
  logic        [     PartCount-1:0]                         negative_s2;
  logic        [     PartCount-1:0][       SquareWidth-1:0] square_s2;
  logic        [     PartCount-1:0][      PartialWidth-1:0] partial_low_s3;
  logic        [     PartCount-1:0][      PartialWidth-1:0] partial_high_s3;
  logic        [  RqPowerWidth-1:0]                         rq_power_s3;
  logic        [     PartCount-1:0][      ProductWidth-1:0] product_s4;
  logic        [     PartCount-1:0][      RoundedWidth-1:0] rounded_s5;
  logic        [     PartCount-1:0]                         clip_s5;
  logic        [     PartCount-1:0][RoundedSquareWidth-1:0] rounded_square;
  logic        [     PartCount-1:0][       OutputWidth-1:0] output_s6;
  logic        [ OutPowerWidth-1:0]                         out_power_s6;
  logic        [ClipCountWidth-1:0]                         out_clips_s6;

  gain_t                                                    agc_requant_gain;
  gain_t                                                    agc_requant_next_gain;
  logic                                                     agc_requant_limit;
  logic                                                     agc_requant_limit_event;

  out_sample_t                                              monitor_sample;
  logic                                                     port_valid_q;
  logic        [   OutputWidth-1:0]                         port_i_q;
  logic        [   OutputWidth-1:0]                         port_q_q;

  // ===========================================================================
  // Gain select and entry register
  // ===========================================================================
  // An AGC restart or manual mode takes the bank's gain directly, which is
  // also the value that the AGC state takes from this sample on.
  assign entry_agc = control_units_banks_i[notch_requant_sample_i.tag.bank].agc;
  assign entry_gain = (entry_agc.auto_gain && !notch_requant_sample_i.tag.restart.agc) ?
      agc_requant_gain : entry_agc.gain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else begin
      valid_s1 <= notch_requant_sample_i.valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
    end
  end

  // Step registers load once per sample and hold for the whole sweep, so
  // later steps read the side values and signs where they were loaded.
  always_ff @(posedge clk_i) begin
    if (notch_requant_sample_i.valid) begin
      held_q.tag              <= notch_requant_sample_i.tag;
      held_q.blank            <= notch_requant_sample_i.blank;
      held_q.suspended        <= notch_requant_sample_i.suspended;
      held_q.suspension_start <= notch_requant_sample_i.suspension_start;
      held_q.in_power         <= notch_requant_sample_i.power;
      held_q.engaged          <= notch_requant_sample_i.engaged;
      held_q.change           <= notch_requant_sample_i.change;
      held_q.gain             <= entry_gain;
      value_s1[0]             <= notch_requant_sample_i.blank ? '0 : notch_requant_sample_i.i;
      value_s1[1]             <= notch_requant_sample_i.blank ? '0 : notch_requant_sample_i.q;
    end
  end

  assign sample_agc = control_units_banks_i[held_q.tag.bank].agc;

  // ===========================================================================
  // Magnitude, product and rounding per part
  // ===========================================================================
  for (genvar part = 0; part < PartCount; part++) begin : g_part
    logic signed [  StageWidth-1:0] value;
    logic signed [ SquareWidth-1:0] square;
    logic        [ ScaledWidth-1:0] scaled;
    logic        [ ScaledWidth-1:0] shifted;
    logic        [RoundedWidth-1:0] rounded;
    logic                           clip;

    assign value  = value_s1[part];
    assign square = value * value;

    // Magnitude and square
    always_ff @(posedge clk_i) begin
      if (valid_s1) begin
        negative_s2[part] <= value[StageWidth-1];
        magnitude_s2[part] <= value[StageWidth-1] ? -value : value;
        square_s2[part] <= square;
      end
    end

    // The 18 x 16 product is formed from two 18 x 8 partial products, added
    // in the next step, to keep each step under one 16 x 16 multiply.
    always_ff @(posedge clk_i) begin
      if (valid_s2) begin
        partial_low_s3[part] <= magnitude_s2[part] * held_q.gain.mantissa[DigitWidth-1:0];
        partial_high_s3[part] <= magnitude_s2[part] *
            held_q.gain.mantissa[MantissaWidth-1:DigitWidth];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_s3) begin
        product_s4[part] <= ProductWidth'(partial_low_s3[part]) +
            (ProductWidth'(partial_high_s3[part]) << DigitWidth);
      end
    end

    // Half away from zero on the magnitude: with t = 2|r| / 2^G rounded
    // down, the rounded magnitude is t / 2 plus the last bit of t, and it
    // exceeds 7 exactly when t is 15 or more.
    assign scaled = {product_s4[part], 1'b0};
    assign shifted = scaled >> held_q.gain.shift;
    assign clip = (|shifted[ScaledWidth-1:TruncatedWidth]) ||
        (shifted[TruncatedWidth-1:0] == ClipThreshold);
    assign rounded = shifted[TruncatedWidth-1:1] + RoundedWidth'(shifted[0]);

    always_ff @(posedge clk_i) begin
      if (valid_s4) begin
        clip_s5[part]    <= clip;
        rounded_s5[part] <= clip ? RoundedMax : rounded;
      end
    end

    assign rounded_square[part] = rounded_s5[part] * rounded_s5[part];

    // Sign
    always_ff @(posedge clk_i) begin
      if (valid_s5) begin
        output_s6[part] <= negative_s2[part] ? -OutputWidth'(rounded_s5[part]) :
            OutputWidth'(rounded_s5[part]);
      end
    end
  end

  // ===========================================================================
  // Power sums of the sample
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      rq_power_s3 <= square_s2[0] + square_s2[1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s5) begin
      out_power_s6 <= OutPowerWidth'(rounded_square[0]) + OutPowerWidth'(rounded_square[1]);
      out_clips_s6 <= ClipCountWidth'(clip_s5[0]) + ClipCountWidth'(clip_s5[1]);
    end
  end

  // ===========================================================================
  // AGC
  // ===========================================================================
  bba_im_agc u_agc (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .requant_agc_cfg_i        (sample_agc),
      .requant_agc_restart_i    (held_q.tag.restart.agc),
      .requant_agc_blank_i      (held_q.blank),
      .requant_agc_gain_i       (held_q.gain),
      .requant_agc_count_i      (valid_s5),
      .requant_agc_update_i     (valid_s7),
      .requant_agc_magnitude_i  (rounded_s5),
      .agc_requant_gain_o       (agc_requant_gain),
      .agc_requant_next_gain_o  (agc_requant_next_gain),
      .agc_requant_limit_o      (agc_requant_limit),
      .agc_requant_limit_event_o(agc_requant_limit_event)
  );

  // ===========================================================================
  // Output registers
  // ===========================================================================
  // A blanked sample was zeroed at entry, so its parts, clips and powers are
  // already zero here.
  always_comb begin
    monitor_sample                  = '0;
    monitor_sample.valid            = 1'b1;
    monitor_sample.tag              = held_q.tag;
    monitor_sample.blank            = held_q.blank;
    monitor_sample.suspended        = held_q.suspended;
    monitor_sample.suspension_start = held_q.suspension_start;
    monitor_sample.in_power         = held_q.in_power;
    monitor_sample.rq_power         = rq_power_s3;
    monitor_sample.out_power        = out_power_s6;
    monitor_sample.out_clips        = out_clips_s6;
    monitor_sample.engaged          = held_q.engaged;
    monitor_sample.change           = held_q.change;
    monitor_sample.agc_limit        = agc_requant_limit;
    monitor_sample.agc_limit_event  = agc_requant_limit_event;
    monitor_sample.gain             = agc_requant_next_gain;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q             <= 1'b0;
      port_i_q                 <= '0;
      port_q_q                 <= '0;
      requant_monitor_sample_o <= '0;
    end else if (valid_s7 || port_valid_q) begin
      port_valid_q             <= valid_s7;
      port_i_q                 <= valid_s7 ? output_s6[0] : '0;
      port_q_q                 <= valid_s7 ? output_s6[1] : '0;
      requant_monitor_sample_o <= valid_s7 ? monitor_sample : '0;
    end
  end

  // The reset also gates the port, so that a start state that begins in
  // reset shows a quiet port before the first edge clears the flops.
  assign requant_port_valid_o = rst_ni && port_valid_q;
  assign requant_port_i_o     = rst_ni ? port_i_q : '0;
  assign requant_port_q_o     = rst_ni ? port_q_q : '0;

  logic unused_inputs;
  assign unused_inputs = ^{
      control_units_banks_i[0].blank,
      control_units_banks_i[0].notch,
      control_units_banks_i[0].mon_window,
      control_units_banks_i[1].blank,
      control_units_banks_i[1].notch,
      control_units_banks_i[1].mon_window,
      entry_agc.window,
      entry_agc.step,
      entry_agc.level,
      entry_agc.target,
      entry_agc.gain_min,
      entry_agc.gain_max
  };

endmodule
