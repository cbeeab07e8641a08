// =============================================================================
// bba_trk_formal_samples.sv : sample order proof harness, ingress and channels
// =============================================================================

module bba_trk_formal_samples
  import bba_trk_pkg::*;
  import bba_trk_formal_samples_pkg::*;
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

  localparam int unsigned SignBit = SampleCountWidth - 1;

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
      (lead >= MinLead && lead[SignBit-:2] == 2'b00));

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
  // The window opens with the first kept sample whose number n has n - T >= 0
  // and closes with the stop command. Both compare numbers as the channel
  // does, so they agree with it however many samples are lost before T.
  logic                        command_here;
  logic                        start_here;
  logic                        stop_here;
  logic                        kept;
  logic                        opening;
  logic                        run_q;
  logic                        opened_q;
  logic                        closed_q;
  logic [SampleCountWidth-1:0] start_time_q;
  logic [SampleCountWidth-1:0] open_number_q;
  logic [SampleCountWidth-1:0] stop_count_q;
  logic [SampleCountWidth-1:0] start_distance;

  assign command_here = command_i.valid && command_i.channel == watch_channel;
  assign start_here = command_here && command_i.kind == CmdStart &&
      state[watch_channel] == ChanIdle;
  assign stop_here = command_here && command_i.kind == CmdStop &&
      (state[watch_channel] == ChanPending || state[watch_channel] == ChanRunning);
  assign kept = sample_valid_i && !lost;
  assign start_distance = count - start_time_q;
  assign opening = run_q && !opened_q && !closed_q && !start_here && !stop_here && kept &&
      !start_distance[SignBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q         <= 1'b0;
      opened_q      <= 1'b0;
      closed_q      <= 1'b0;
      start_time_q  <= '0;
      open_number_q <= '0;
      stop_count_q  <= '0;
    end else if (start_here) begin
      run_q        <= 1'b1;
      opened_q     <= 1'b0;
      closed_q     <= 1'b0;
      start_time_q <= command_i.time_stamp;
    end else begin
      if (opening) begin
        opened_q      <= 1'b1;
        open_number_q <= count;
      end
      if (stop_here) begin
        closed_q     <= 1'b1;
        stop_count_q <= command_i.time_stamp;
      end
    end
  end

  // ===========================================================================
  // Watched sample
  // ===========================================================================
  // Each arrival of the watched number starts a new watch, so the count may
  // wrap any number of times. A kept arrival is early (before the window),
  // inside or late (after the stop).
  watch_e                        watch_class;
  watch_e                        watch_q;
  logic                          watch_arrives;
  logic                          expected;
  logic                          taken_q;
  logic   [SampleCountWidth-1:0] count_distance;
  logic                          count_far;

  assign watch_arrives = sample_valid_i && count == watch_sample;

  always_comb begin
    if (lost) begin
      watch_class = WatchAbsent;
    end else if (!run_q || start_here) begin
      watch_class = WatchEarly;
    end else if (closed_q || stop_here) begin
      watch_class = WatchLate;
    end else if (opened_q || opening) begin
      watch_class = WatchInside;
    end else begin
      watch_class = WatchEarly;
    end
  end

  assign expected = watch_q == WatchInside;

  // Order is compared while the count lies within half its range after the
  // watched number's arrival
  assign count_distance = count - watch_sample - 1'b1;
  assign count_far = count_distance[SignBit];

  // ===========================================================================
  // Accumulate ops of the watched channel
  // ===========================================================================
  logic                        accumulate;
  logic [SampleCountWidth-1:0] distance;
  logic                        is_watched;
  logic                        after_watched;
  logic                        before_watched;

  assign accumulate     = op.accumulate && op.channel == watch_channel;
  assign distance       = op.info.sample - watch_sample;
  assign is_watched     = distance == '0;
  assign after_watched  = !distance[SignBit] && !is_watched;
  assign before_watched = distance[SignBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= WatchAbsent;
      taken_q <= 1'b0;
    end else if (watch_arrives) begin
      watch_q <= watch_class;
      taken_q <= 1'b0;
    end else if (start_here) begin
      watch_q <= (watch_q == WatchAbsent) ? WatchAbsent : WatchEarly;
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
  assert property (@(posedge clk_i) !rst_ni || !accumulate || !is_watched || expected);

  a_taken_once :
  assert property (@(posedge clk_i) !rst_ni || !accumulate || !is_watched || !taken_q);

  // In order, with no kept sample skipped
  a_no_skip :
  assert property (@(posedge clk_i)
      !rst_ni || !accumulate || !after_watched || !expected || taken_q);

  a_in_order :
  assert property (@(posedge clk_i)
      !rst_ni || !accumulate || !before_watched || !taken_q || count_far);

  // Nothing kept is left behind at the stop
  a_none_left :
  assert property (@(posedge clk_i)
      !rst_ni || !(op.stop && op.channel == watch_channel) || !expected || taken_q);

  c_watched_taken :
  cover property (@(posedge clk_i) rst_ni && accumulate && is_watched && !taken_q);

  // ===========================================================================
  // Helper invariants
  // ===========================================================================
  bba_trk_formal_samples_helpers #(
      .ChannelCount(ChannelCount)
  ) u_helpers (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .watch_channel_i(watch_channel),
      .watch_sample_i(watch_sample),
      .sample_valid_i(sample_valid_i),
      .fifo_push_i(u_ingress.u_input_fifo.push_accept),
      .lost_i(lost),
      .opening_i(opening),
      .stop_here_i(stop_here),
      .watch_arrives_i(watch_arrives),
      .count_i(count),
      .sweep_i(sweep),
      .fifo_count_i(u_ingress.u_input_fifo.count_q),
      .fifo_read_i(u_ingress.u_input_fifo.read_ptr_q),
      .fifo_write_i(u_ingress.u_input_fifo.write_ptr_q),
      .fifo_entries_i({
        u_ingress.u_input_fifo.entry_q[3],
        u_ingress.u_input_fifo.entry_q[2],
        u_ingress.u_input_fifo.entry_q[1],
        u_ingress.u_input_fifo.entry_q[0]
      }),
      .phase_i(u_channel.u_table.phase_q),
      .start_times_i(u_channel.u_table.start_time_q),
      .stop_times_i(u_channel.u_table.stop_time_q),
      .process_i({
        u_channel.u_dump.accumulate_s7,
        u_channel.u_dump.process_s6,
        u_channel.u_dump.process_s5,
        u_channel.u_dump.process_s4,
        u_channel.u_dump.process_s3,
        u_channel.u_dump.process_s2,
        u_channel.u_table.process_s1
      }),
      .stop_i({
        u_channel.u_dump.stop_s7,
        u_channel.u_dump.stop_s6,
        u_channel.u_dump.stop_s5,
        u_channel.u_dump.stop_s4,
        u_channel.u_dump.stop_s3,
        u_channel.u_dump.stop_s2,
        u_channel.u_table.stop_s1
      }),
      .channel_i({
        u_channel.u_dump.op_s7.channel,
        u_channel.u_dump.ctrl_s6.channel,
        u_channel.u_dump.ctrl_s5.channel,
        u_channel.u_dump.ctrl_s4.channel,
        u_channel.u_dump.ctrl_s3.channel,
        u_channel.u_dump.ctrl_s2.channel,
        u_channel.u_table.ctrl_s1.channel
      }),
      .number_i({
        u_channel.u_dump.op_s7.info.sample,
        u_channel.u_dump.ctrl_s6.number,
        u_channel.u_dump.ctrl_s5.number,
        u_channel.u_dump.ctrl_s4.number,
        u_channel.u_dump.ctrl_s3.number,
        u_channel.u_dump.ctrl_s2.number,
        u_channel.u_table.ctrl_s1.number
      }),
      .stop_out_i(stop_out_q[watch_channel]),
      .run_i(run_q),
      .opened_i(opened_q),
      .closed_i(closed_q),
      .start_time_i(start_time_q),
      .open_number_i(open_number_q),
      .stop_count_i(stop_count_q),
      .watch_i(watch_q),
      .taken_i(taken_q),
      .count_far_i(count_far)
  );

endmodule
