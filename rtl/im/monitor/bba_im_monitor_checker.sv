// =============================================================================
// bba_im_monitor_checker.sv : window, publication and snapshot assertions
// =============================================================================

// Checkers take whole structs and look at some of their fields. Their
// disable iff samples the reset that the design uses asynchronously.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
module bba_im_monitor_checker
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input out_sample_t                      requant_monitor_sample_i,
    input logic            [PowerWidth-1:0] blanker_monitor_floor_i,
    input stage_snapshot_t [StageCount-1:0] notch_monitor_snapshot_i,
    input logic                             control_monitor_done_i,

    input snapshot_t                        monitor_control_snapshot_o,
    input monitor_events_t                  monitor_control_events_o,
    input live_status_t                     monitor_control_live_o,
    input logic            [CountWidth-1:0] monitor_control_missed_o
);

  logic checker_rst_n;
  logic window_end;

  assign checker_rst_n = rst_ni;
  assign window_end = requant_monitor_sample_i.valid && requant_monitor_sample_i.tag.window_last;

  // ===========================================================================
  // Reference sums
  // ===========================================================================
  // Kept as whole numbers and cut to the register widths only on compare
  longint    in_power_q;
  longint    rq_power_q;
  longint    out_power_q;
  longint    blanked_q;
  longint    pulses_q;
  longint    suspensions_q;
  longint    in_clips_q;
  longint    out_clips_q;
  longint    lost_q;
  longint    index_q;
  logic      previous_blank_q;
  snapshot_t expected;
  snapshot_t expected_q;

  always_comb begin
    out_sample_t sample;
    sample               = requant_monitor_sample_i;
    expected             = '0;
    expected.index       = CountWidth'(index_q);
    expected.in_power    = InPowerSumWidth'(in_power_q + longint'(sample.in_power));
    expected.rq_power    = rq_power_q + longint'(sample.rq_power);
    expected.out_power   = CountWidth'(out_power_q + longint'(sample.out_power));
    expected.blanked     = CountWidth'(blanked_q + longint'(sample.blank));
    expected.pulses      = CountWidth'(pulses_q + longint'(sample.blank && !previous_blank_q));
    expected.suspensions = CountWidth'(suspensions_q + longint'(sample.suspension_start));
    expected.in_clips    = CountWidth'(in_clips_q + longint'(sample.tag.clips));
    expected.out_clips   = CountWidth'(out_clips_q + longint'(sample.out_clips));
    expected.lost        = CountWidth'(lost_q + longint'(sample.tag.lost));
    expected.floor_level = blanker_monitor_floor_i;
    expected.gain        = sample.gain;
    expected.stage       = notch_monitor_snapshot_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_power_q       <= 0;
      rq_power_q       <= 0;
      out_power_q      <= 0;
      blanked_q        <= 0;
      pulses_q         <= 0;
      suspensions_q    <= 0;
      in_clips_q       <= 0;
      out_clips_q      <= 0;
      lost_q           <= 0;
      index_q          <= 0;
      previous_blank_q <= 1'b0;
      expected_q       <= '0;
    end else if (requant_monitor_sample_i.valid) begin
      previous_blank_q <= requant_monitor_sample_i.blank;
      if (window_end) begin
        in_power_q    <= 0;
        rq_power_q    <= 0;
        out_power_q   <= 0;
        blanked_q     <= 0;
        pulses_q      <= 0;
        suspensions_q <= 0;
        in_clips_q    <= 0;
        out_clips_q   <= 0;
        lost_q        <= 0;
        index_q       <= index_q + 1;
        if (!control_monitor_done_i) begin
          expected_q <= expected;
        end
      end else begin
        in_power_q    <= longint'(expected.in_power);
        rq_power_q    <= longint'(expected.rq_power);
        out_power_q   <= longint'(expected.out_power);
        blanked_q     <= longint'(expected.blanked);
        pulses_q      <= longint'(expected.pulses);
        suspensions_q <= longint'(expected.suspensions);
        in_clips_q    <= longint'(expected.in_clips);
        out_clips_q   <= longint'(expected.out_clips);
        lost_q        <= longint'(expected.lost);
      end
    end
  end

  // ===========================================================================
  // Window ends
  // ===========================================================================
  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      window_end |-> monitor_control_events_o.published != monitor_control_events_o.missed)
  else
    $error(
        "window end with publish %0b and miss %0b",
        monitor_control_events_o.published,
        monitor_control_events_o.missed
    );

  a_outcome_at_end :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      !window_end |-> !monitor_control_events_o.published && !monitor_control_events_o.missed)
  else $error("publish or miss without a window end");

  a_publish_when_read :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      monitor_control_events_o.published |-> !control_monitor_done_i)
  else $error("published over an unread window");

  a_missed_count :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      1'b1 |=> monitor_control_missed_o ==
      $past(
      monitor_control_missed_o
  ) + CountWidth'($past(
      monitor_control_events_o.missed
  )))
  else $error("missed count %0d", monitor_control_missed_o);

  // ===========================================================================
  // Snapshot
  // ===========================================================================
  a_snapshot_stable :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      !monitor_control_events_o.published |=> $stable(
      monitor_control_snapshot_o
  ))
  else $error("snapshot changed without a publish");

  a_snapshot_value :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      monitor_control_snapshot_o == expected_q)
  else
    $error(
        "snapshot of window %0d differs from the reference sums", monitor_control_snapshot_o.index
    );

  // ===========================================================================
  // Events and live status
  // ===========================================================================
  a_events_with_sample :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      !requant_monitor_sample_i.valid |-> monitor_control_events_o == '0)
  else $error("event without an output sample");

  a_events_decoded :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      requant_monitor_sample_i.valid |->
      monitor_control_events_o.suspension == requant_monitor_sample_i.suspension_start &&
      monitor_control_events_o.change == requant_monitor_sample_i.change &&
      monitor_control_events_o.agc_limit == requant_monitor_sample_i.agc_limit_event)
  else $error("events differ from the output sample");

  a_live_follows :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      requant_monitor_sample_i.valid |=>
      monitor_control_live_o.suspended == $past(
      requant_monitor_sample_i.suspended
  ) && monitor_control_live_o.agc_limit == $past(
      requant_monitor_sample_i.agc_limit
  ) && monitor_control_live_o.engaged == $past(
      requant_monitor_sample_i.engaged
  ))
  else $error("live status differs from the last output sample");

  a_live_held :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      !requant_monitor_sample_i.valid |=> $stable(
      monitor_control_live_o
  ))
  else $error("live status changed without an output sample");

  // ===========================================================================
  // Cover points
  // ===========================================================================
  c_published :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n) monitor_control_events_o.published);

  c_missed :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n) monitor_control_events_o.missed);

  // A pulse that runs on across a window end is not counted again
  logic window_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_first_q <= 1'b0;
    end else if (requant_monitor_sample_i.valid) begin
      window_first_q <= window_end;
    end
  end

  c_pulse_across_end :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n)
      requant_monitor_sample_i.valid && window_first_q && requant_monitor_sample_i.blank &&
      previous_blank_q);

endmodule
