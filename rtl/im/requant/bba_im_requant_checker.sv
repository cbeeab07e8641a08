// =============================================================================
// bba_im_requant_checker.sv : requantizer latency, range and value assertions
// =============================================================================

// Checkers take whole structs and look at some of their fields. Their
// disable iff samples the reset that the design uses asynchronously.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
module bba_im_requant_checker
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input notch_sample_t notch_requant_sample_i,
    input gain_t         entry_gain,
    input agc_cfg_t      entry_agc,
    input agc_cfg_t      sample_agc,

    input logic                          requant_port_valid_o,
    input logic        [OutputWidth-1:0] requant_port_i_o,
    input logic        [OutputWidth-1:0] requant_port_q_o,
    input out_sample_t                   requant_monitor_sample_o
);

  localparam int unsigned Steps = LatencyCycles - RequantEntryCycle;
  localparam int unsigned GapWidth = $clog2(SweepCycles + 1);
  localparam logic [OutputWidth-1:0] OutputMin = OutputWidth'(-OutputMax);

  typedef struct packed {
    logic signed [OutputWidth-1:0] i;
    logic signed [OutputWidth-1:0] q;
    logic [ClipCountWidth-1:0]     clips;
    logic [RqPowerWidth-1:0]       rq_power;
    tag_t                          tag;
    logic                          blank;
    logic                          suspended;
    logic                          suspension_start;
    logic [PowerWidth-1:0]         in_power;
    logic [StageCount-1:0]         engaged;
    logic [StageCount-1:0]         change;
  } expected_t;

  logic                          checker_rst_n;
  logic        [      Steps-1:0] entered_q;
  logic        [   GapWidth-1:0] gap_q;
  expected_t                     expected_q;
  expected_t                     entry_expected;
  expected_t                     seen;
  logic signed [OutputWidth-1:0] port_i;
  logic signed [OutputWidth-1:0] port_q;

  assign checker_rst_n = rst_ni;
  assign port_i = requant_port_i_o;
  assign port_q = requant_port_q_o;

  // ===========================================================================
  // Reference rounding
  // ===========================================================================
  typedef struct packed {
    logic signed [OutputWidth-1:0] value;
    logic                          clip;
  } part_t;

  // Sign of the product times the magnitude rounded half up, then saturated
  function automatic part_t requantize(input longint value, input gain_t gain);
    longint product;
    longint magnitude;
    longint rounded;
    part_t  part;
    product   = value * longint'(gain.mantissa);
    magnitude = (product < 0) ? -product : product;
    if (gain.shift == 0) begin
      rounded = magnitude;
    end else begin
      rounded = (magnitude + (longint'(1) << (gain.shift - 1))) >>> gain.shift;
    end
    part.clip = rounded > longint'(OutputMax);
    if (part.clip) begin
      rounded = longint'(OutputMax);
    end
    part.value = OutputWidth'((product < 0) ? -rounded : rounded);
    return part;
  endfunction

  part_t  entry_i;
  part_t  entry_q;
  longint value_i;
  longint value_q;

  assign value_i = longint'(notch_requant_sample_i.i);
  assign value_q = longint'(notch_requant_sample_i.q);
  assign entry_i = requantize(value_i, entry_gain);
  assign entry_q = requantize(value_q, entry_gain);

  always_comb begin
    entry_expected                  = '0;
    entry_expected.tag              = notch_requant_sample_i.tag;
    entry_expected.blank            = notch_requant_sample_i.blank;
    entry_expected.suspended        = notch_requant_sample_i.suspended;
    entry_expected.suspension_start = notch_requant_sample_i.suspension_start;
    entry_expected.in_power         = notch_requant_sample_i.power;
    entry_expected.engaged          = notch_requant_sample_i.engaged;
    entry_expected.change           = notch_requant_sample_i.change;
    if (!notch_requant_sample_i.blank) begin
      entry_expected.i        = entry_i.value;
      entry_expected.q        = entry_q.value;
      entry_expected.clips    = ClipCountWidth'(entry_i.clip) + ClipCountWidth'(entry_q.clip);
      entry_expected.rq_power = RqPowerWidth'(value_i * value_i + value_q * value_q);
    end
  end

  assign seen = '{
          i: port_i,
          q: port_q,
          clips: requant_monitor_sample_o.out_clips,
          rq_power: requant_monitor_sample_o.rq_power,
          tag: requant_monitor_sample_o.tag,
          blank: requant_monitor_sample_o.blank,
          suspended: requant_monitor_sample_o.suspended,
          suspension_start: requant_monitor_sample_o.suspension_start,
          in_power: requant_monitor_sample_o.in_power,
          engaged: requant_monitor_sample_o.engaged,
          change: requant_monitor_sample_o.change
      };

  // One sample per sweep, so the last entry is the one that leaves next
  always_ff @(posedge clk_i) begin
    if (notch_requant_sample_i.valid) begin
      expected_q <= entry_expected;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q <= '0;
      gap_q     <= GapWidth'(SweepCycles);
    end else begin
      entered_q <= {entered_q[Steps-2:0], notch_requant_sample_i.valid};
      if (notch_requant_sample_i.valid) begin
        gap_q <= '0;
      end else if (gap_q != GapWidth'(SweepCycles)) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Input spacing
  // ===========================================================================
  // The step registers hold one sample each for the whole sweep
  a_one_sample_per_sweep :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      notch_requant_sample_i.valid |-> gap_q >= GapWidth'(SweepCycles - 1))
  else $error("requantizer input %0d cycles after the previous one", gap_q + 1);

  // ===========================================================================
  // Settings of the sample's bank
  // ===========================================================================
  // The lockout keeps the bank of a sample in flight unchanged
  agc_cfg_t entry_agc_q;

  always_ff @(posedge clk_i) begin
    if (notch_requant_sample_i.valid) begin
      entry_agc_q <= entry_agc;
    end
  end

  a_settings_held :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      |entered_q[Steps-2:0] |-> sample_agc == entry_agc_q)
  else $error("AGC settings of the sample's bank changed while it was in flight");

  // ===========================================================================
  // Output timing and form
  // ===========================================================================
  a_output_latency :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      requant_port_valid_o == entered_q[Steps-1])
  else $error("output valid is not %0d cycles after the requantizer input", Steps);

  a_monitor_with_port :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      requant_monitor_sample_o.valid == requant_port_valid_o)
  else $error("monitor sample and port valid differ");

  a_output_range :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      requant_port_valid_o |-> requant_port_i_o != OutputMin - 1'b1 &&
      requant_port_q_o != OutputMin - 1'b1)
  else $error("output part of -8");

  a_zero_when_idle :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      !requant_port_valid_o |-> requant_port_i_o == '0 && requant_port_q_o == '0 &&
      requant_monitor_sample_o == '0)
  else $error("output not zero without a sample");

  // ===========================================================================
  // Output values
  // ===========================================================================
  a_output_value :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      requant_port_valid_o |-> seen == expected_q)
  else
    $error(
        "output (%0d, %0d) clips %0d, expected (%0d, %0d) clips %0d",
        port_i,
        port_q,
        seen.clips,
        expected_q.i,
        expected_q.q,
        expected_q.clips
    );

  a_out_power :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      requant_port_valid_o |-> int'(requant_monitor_sample_o.out_power) ==
      int'(port_i) * int'(port_i) + int'(port_q) * int'(port_q))
  else
    $error("output power %0d for (%0d, %0d)", requant_monitor_sample_o.out_power, port_i, port_q);

  a_blank_silent :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      requant_port_valid_o && requant_monitor_sample_o.blank |->
      !requant_monitor_sample_o.agc_limit_event)
  else $error("blanked sample ended an AGC window");

  a_gain_normalized :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      requant_port_valid_o |-> requant_monitor_sample_o.gain.mantissa[MantissaWidth-1])
  else $error("gain mantissa 0x%h after a sample", requant_monitor_sample_o.gain.mantissa);

endmodule
