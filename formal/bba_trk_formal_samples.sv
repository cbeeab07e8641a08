// =============================================================================
// bba_trk_formal_samples.sv : sample order proof harness, ingress and channels
// =============================================================================

module bba_trk_formal_samples
  import bba_trk_pkg::*;
#(
    parameter int unsigned ChannelCount = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Sample port
    input logic                   sample_valid_i,
    input logic [SampleWidth-1:0] sample_i_i,
    input logic [SampleWidth-1:0] sample_q_i,

    // Control side
    input command_t                   command_i,
    input chan_cfg_t [ChannelMax-1:0] cfg_i,
    input run_cfg_t  [ChannelMax-1:0] run_i,
    input slot_cfg_t [ SlotCount-1:0] slots_i,
    input logic      [ WordWidth-1:0] if_word_i,

    // Code store, loop and record side
    input fetch_rsp_t                    fetch_i,
    input update_t                       update_i,
    input logic                          stopped_i,
    input logic       [ChannelWidth-1:0] stopped_channel_i,

    // Watched channel and sample
    input logic [    ChannelWidth-1:0] watch_channel_i,
    input logic [SampleCountWidth-1:0] watch_sample_i
);

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  // verilator lint_off PROCASSINIT
  logic first_cycle_q = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  a_reset_first :
  assume property (@(posedge clk_i) !first_cycle_q || !rst_ni);

  // ===========================================================================
  // Ingress and channel pipeline
  // ===========================================================================
  sweep_t                                                  sweep;
  logic        [SampleCountWidth-1:0]                      count;
  logic                                                    lost;
  fetch_req_t                                              fetch;
  corr_op_t                                                op;
  chan_state_e [      ChannelMax-1:0]                      state;
  logic        [      ChannelMax-1:0][GenerationWidth-1:0] generation;
  logic                                                    error;

  bba_trk_ingress u_ingress (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .sample_valid_i         (sample_valid_i),
      .sample_i_i             (sample_i_i),
      .sample_q_i             (sample_q_i),
      .ingress_channel_sweep_o(sweep),
      .ingress_control_count_o(count),
      .ingress_control_lost_o (lost)
  );

  bba_trk_channel #(
      .ChannelCount(ChannelCount)
  ) u_channel (
      .clk_i                           (clk_i),
      .rst_ni                          (rst_ni),
      .ingress_channel_sweep_i         (sweep),
      .control_channel_command_i       (command_i),
      .control_channel_cfg_i           (cfg_i),
      .control_channel_run_i           (run_i),
      .control_channel_slots_i         (slots_i),
      .control_channel_if_word_i       (if_word_i),
      .channel_store_fetch_o           (fetch),
      .store_channel_fetch_i           (fetch_i),
      .channel_corr_op_o               (op),
      .loop_channel_update_i           (update_i),
      .record_channel_stopped_i        (stopped_i),
      .record_channel_stopped_channel_i(stopped_channel_i),
      .channel_control_state_o         (state),
      .channel_control_generation_o    (generation),
      .channel_control_error_o         (error)
  );

  logic unused_outputs;
  assign unused_outputs = ^{fetch, generation, error};

  // ===========================================================================
  // Control side
  // ===========================================================================
  // Commands name existing channels, and a stop carries the count of its own
  // cycle. A start leads the count by 8 to 2^30 - 1 samples. A lead near
  // 2^31 would let a sample still in the input FIFO compare as past T.
  logic [SampleCountWidth-1:0] lead;

  assign lead = command_i.time_stamp - count;

  a_command_channel :
  assume property (@(posedge clk_i)
      !command_i.valid || command_i.channel < ChannelWidth'(ChannelCount));

  a_start_lead :
  assume property (@(posedge clk_i)
      !command_i.valid || command_i.kind != CmdStart ||
      (lead >= SampleCountWidth'(MinLead) && lead[SampleCountWidth-1-:2] == 2'b00));

  a_stop_time :
  assume property (@(posedge clk_i)
      !command_i.valid || command_i.kind != CmdStop || command_i.time_stamp == count);

  a_command_kind :
  assume property (@(posedge clk_i) !command_i.valid || command_i.kind != 2'd3);

  // The record unit reports a STOPPED record only after its STOPPED op
  logic [ChannelCount-1:0] stop_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_out_q <= '0;
    end else begin
      for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
        if (op.stop && op.channel == ChannelWidth'(ch)) begin
          stop_out_q[ch] <= 1'b1;
        end else if (stopped_i && stopped_channel_i == ChannelWidth'(ch)) begin
          stop_out_q[ch] <= 1'b0;
        end
      end
    end
  end

  a_stopped_after_op :
  assume property (@(posedge clk_i)
      !stopped_i || (stopped_channel_i < ChannelWidth'(ChannelCount) &&
      stop_out_q[stopped_channel_i]));

  // ===========================================================================
  // Watched channel and sample
  // ===========================================================================
  // Both are chosen freely once, so the proof covers every channel and every
  // sample number.
  logic [    ChannelWidth-1:0] watch_channel;
  logic [SampleCountWidth-1:0] watch_sample;

  assign watch_channel = watch_channel_i;
  assign watch_sample  = watch_sample_i;

  a_watch_channel_stable :
  assume property (@(posedge clk_i) first_cycle_q || watch_channel_i == $past(watch_channel_i));

  a_watch_sample_stable :
  assume property (@(posedge clk_i) first_cycle_q || watch_sample_i == $past(watch_sample_i));

  a_watch_channel_range :
  assume property (@(posedge clk_i) watch_channel_i < ChannelWidth'(ChannelCount));

  // ===========================================================================
  // Run window of the watched channel
  // ===========================================================================
  // The window opens with the arrival of sample T and closes with the stop
  // command, so no comparison of sample numbers is needed.
  logic                        command_here;
  logic                        start_here;
  logic                        stop_here;
  logic                        start_arrives;
  logic                        run_q;
  logic                        opened_q;
  logic                        closed_q;
  logic [SampleCountWidth-1:0] start_time_q;
  logic                        opened;

  assign command_here = command_i.valid && command_i.channel == watch_channel;
  assign start_here    = command_here && command_i.kind == CmdStart &&
      state[watch_channel] == ChanIdle;
  assign stop_here     = command_here && command_i.kind == CmdStop &&
      (state[watch_channel] == ChanPending || state[watch_channel] == ChanRunning);
  assign start_arrives = run_q && sample_valid_i && $signed(count - start_time_q) >= 0;
  assign opened = opened_q || start_arrives;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      opened_q     <= 1'b0;
      closed_q     <= 1'b0;
      start_time_q <= '0;
    end else if (start_here) begin
      run_q        <= 1'b1;
      opened_q     <= 1'b0;
      closed_q     <= 1'b0;
      start_time_q <= command_i.time_stamp;
    end else begin
      if (start_arrives) begin
        opened_q <= 1'b1;
      end
      if (stop_here) begin
        closed_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Watched sample
  // ===========================================================================
  logic watch_arrives;
  logic arrived_q;
  logic inside_q;
  logic expected_q;
  logic taken_q;

  assign watch_arrives = sample_valid_i && count == watch_sample;

  logic arrived_lost_q;

  // The loss pulse comes with the arrival, and is taken with it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q      <= 1'b0;
      arrived_lost_q <= 1'b0;
      inside_q       <= 1'b0;
      expected_q     <= 1'b0;
    end else begin
      arrived_q      <= watch_arrives;
      arrived_lost_q <= lost;
      if (start_here) begin
        inside_q   <= 1'b0;
        expected_q <= 1'b0;
      end else begin
        // A sample in the cycle of the stop is numbered C, so it is outside
        if (watch_arrives) begin
          inside_q <= run_q && opened && !closed_q && !stop_here;
        end
        if (arrived_q && inside_q && !arrived_lost_q) begin
          expected_q <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Accumulate ops of the watched channel
  // ===========================================================================
  logic                        accumulate;
  logic [SampleCountWidth-1:0] distance;
  logic                        is_watched;
  logic                        after_watched;

  assign accumulate    = op.accumulate && op.channel == watch_channel;
  assign distance      = op.info.sample - watch_sample;
  assign is_watched    = distance == '0;
  assign after_watched = !distance[SampleCountWidth-1] && !is_watched;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
    end else if (start_here) begin
      taken_q <= 1'b0;
    end else if (accumulate && is_watched) begin
      taken_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Only a kept sample of the window, and that once
  a_taken_expected :
  assert property (@(posedge clk_i) !rst_ni || !accumulate || !is_watched || expected_q);

  a_taken_once :
  assert property (@(posedge clk_i) !rst_ni || !accumulate || !is_watched || !taken_q);

  // In order, with no kept sample skipped
  a_no_skip :
  assert property (@(posedge clk_i)
      !rst_ni || !accumulate || !after_watched || !expected_q || taken_q);

  a_in_order :
  assert property (@(posedge clk_i)
      !rst_ni || !accumulate || !distance[SampleCountWidth-1] || !taken_q);

  // Nothing kept is left behind at the stop
  a_none_left :
  assert property (@(posedge clk_i)
      !rst_ni || !(op.stop && op.channel == watch_channel) || !expected_q || taken_q);

  c_watched_taken :
  cover property (@(posedge clk_i) rst_ni && accumulate && is_watched && taken_q == 1'b0);

endmodule
