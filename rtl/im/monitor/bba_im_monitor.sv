// =============================================================================
// bba_im_monitor.sv : window sums, snapshot publication and live status
// =============================================================================

module bba_im_monitor
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input out_sample_t                      requant_monitor_sample_i,
    input logic            [PowerWidth-1:0] blanker_monitor_floor_i,
    input stage_snapshot_t [StageCount-1:0] notch_monitor_snapshot_i,
    input logic                             control_monitor_done_i,

    output snapshot_t                        monitor_control_snapshot_o,
    output monitor_events_t                  monitor_control_events_o,
    output live_status_t                     monitor_control_live_o,
    output logic            [CountWidth-1:0] monitor_control_missed_o
);

  // ===========================================================================
  // Window sums and counts
  // ===========================================================================
  typedef struct packed {
    logic [InPowerSumWidth-1:0] in_power;
    logic [RqPowerSumWidth-1:0] rq_power;
    logic [CountWidth-1:0]      out_power;
    logic [CountWidth-1:0]      blanked;
    logic [CountWidth-1:0]      pulses;
    logic [CountWidth-1:0]      suspensions;
    logic [CountWidth-1:0]      in_clips;
    logic [CountWidth-1:0]      out_clips;
    logic [CountWidth-1:0]      lost;
  } window_t;

  out_sample_t                   sample;
  logic                          window_end;
  logic                          publish;
  logic                          discard;
  logic                          pulse_start;

  window_t                       window_q;
  window_t                       next_window;
  logic         [CountWidth-1:0] index_q;
  logic                          previous_blank_q;
  logic         [CountWidth-1:0] missed_q;
  live_status_t                  live_q;
  snapshot_t                     snapshot_q;

  assign sample      = requant_monitor_sample_i;
  assign window_end  = sample.valid && sample.tag.window_last;
  assign publish     = window_end && !control_monitor_done_i;
  assign discard     = window_end && control_monitor_done_i;
  assign pulse_start = sample.blank && !previous_blank_q;

  // Every sum takes its sample in one add in the output cycle, so a publish
  // holds the window's last sample. The 64-bit sum adds 36 bits and only
  // carries into the rest, which fits the cycle.
  always_comb begin
    next_window.in_power    = window_q.in_power + InPowerSumWidth'(sample.in_power);
    next_window.rq_power    = window_q.rq_power + RqPowerSumWidth'(sample.rq_power);
    next_window.out_power   = window_q.out_power + CountWidth'(sample.out_power);
    next_window.blanked     = window_q.blanked + CountWidth'(sample.blank);
    next_window.pulses      = window_q.pulses + CountWidth'(pulse_start);
    next_window.suspensions = window_q.suspensions + CountWidth'(sample.suspension_start);
    next_window.in_clips    = window_q.in_clips + CountWidth'(sample.tag.clips);
    next_window.out_clips   = window_q.out_clips + CountWidth'(sample.out_clips);
    next_window.lost        = window_q.lost + CountWidth'(sample.tag.lost);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
    end else if (sample.valid) begin
      window_q <= window_end ? '0 : next_window;
    end
  end

  // The blank state of the previous sample carries across window ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_blank_q <= 1'b0;
    end else if (sample.valid) begin
      previous_blank_q <= sample.blank;
    end
  end

  // ===========================================================================
  // Window number and missed count
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (window_end) begin
      index_q <= index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      missed_q <= '0;
    end else if (discard) begin
      missed_q <= missed_q + 1'b1;
    end
  end

  // ===========================================================================
  // Snapshot
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_q <= '0;
    end else if (publish) begin
      snapshot_q.index       <= index_q;
      snapshot_q.in_power    <= next_window.in_power;
      snapshot_q.rq_power    <= next_window.rq_power;
      snapshot_q.out_power   <= next_window.out_power;
      snapshot_q.blanked     <= next_window.blanked;
      snapshot_q.pulses      <= next_window.pulses;
      snapshot_q.suspensions <= next_window.suspensions;
      snapshot_q.in_clips    <= next_window.in_clips;
      snapshot_q.out_clips   <= next_window.out_clips;
      snapshot_q.lost        <= next_window.lost;
      snapshot_q.floor_level <= blanker_monitor_floor_i;
      snapshot_q.gain        <= sample.gain;
      snapshot_q.stage       <= notch_monitor_snapshot_i;
    end
  end

  // ===========================================================================
  // Live status
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (sample.valid) begin
      live_q.suspended <= sample.suspended;
      live_q.agc_limit <= sample.agc_limit;
      live_q.engaged   <= sample.engaged;
    end
  end

  // ===========================================================================
  // Events of the output cycle
  // ===========================================================================
  always_comb begin
    monitor_control_events_o            = '0;
    monitor_control_events_o.published  = publish;
    monitor_control_events_o.missed     = discard;
    monitor_control_events_o.suspension = sample.valid && sample.suspension_start;
    monitor_control_events_o.change     = sample.valid ? sample.change : '0;
    monitor_control_events_o.agc_limit  = sample.valid && sample.agc_limit_event;
  end

  assign monitor_control_snapshot_o = snapshot_q;
  assign monitor_control_live_o     = live_q;
  assign monitor_control_missed_o   = missed_q;

endmodule
