// =============================================================================
// bba_trk_formal_records.sv : records and update timing proof harness
// =============================================================================

module bba_trk_formal_records
  import bba_trk_pkg::*;
  import bba_trk_loop_pkg::*;
  import bba_trk_formal_records_pkg::*;
#(
    parameter int unsigned ChannelCount = 3,
    parameter int unsigned QueueDepth   = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Channel pipeline side
    input logic                            push_i,
    input logic                            push_stopped_i,
    input logic         [ChannelWidth-1:0] push_channel_i,
    input queue_entry_t                    push_entry_i,

    input profile_t [ProfileCount-1:0]               profiles_i,
    input logic     [  ChannelMax-1:0][TagWidth-1:0] tags_i,
    input logic                                      m_axis_tready_i,

    // Watched push and watched pop
    input logic watch_i,
    input logic watch_pop_i
);

  localparam int unsigned OutstandingWidth = 4;
  localparam int unsigned AgeWidth = 10;
  localparam int unsigned BeatCountWidth = 4;
  localparam int unsigned LatencyWidth = 6;
  localparam int unsigned PositionCount = PositionRam + QueueDepth;
  localparam int unsigned RemainingWidth = AgeWidth + 1;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  // Every channel may have one dump and one STOPPED entry ahead in the queue
  localparam int unsigned UpdateBound =
      ChannelCount * (DumpService + StoppedService) + UpdateLatency;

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
  // Dump queue, loop processor and record unit
  // ===========================================================================
  queue_entry_t                        entry;
  logic                                queue_valid;
  queue_entry_t                        queue_entry;
  logic                                loop_ready;
  update_t                             update;
  logic                                record_valid;
  record_t                             record;
  logic                                record_ready;
  lock_status_t [      ChannelMax-1:0] status;
  logic         [      ChannelMax-1:0] change;
  logic                                stopped;
  logic         [    ChannelWidth-1:0] stopped_channel;
  logic                                m_axis_tvalid;
  logic         [       BeatWidth-1:0] m_axis_tdata;
  logic                                m_axis_tlast;
  logic         [RecordCountWidth-1:0] beats;
  logic                                dropped;
  logic         [ QueueCountWidth-1:0] queue_count;

  bba_ram_fifo #(
      .Depth(QueueDepth),
      .Width($bits(queue_entry_t))
  ) u_dump_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .push_data_i(entry),
      .pop_valid_o(queue_valid),
      .pop_data_o (queue_entry),
      .pop_ready_i(loop_ready),
      .count_o    (queue_count)
  );

  bba_trk_loop u_loop (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .corr_loop_valid_i      (queue_valid),
      .corr_loop_entry_i      (queue_entry),
      .loop_corr_ready_o      (loop_ready),
      .control_loop_profiles_i(profiles_i),
      .loop_channel_update_o  (update),
      .loop_record_valid_o    (record_valid),
      .loop_record_record_o   (record),
      .record_loop_ready_i    (record_ready),
      .loop_control_status_o  (status),
      .loop_control_change_o  (change)
  );

  bba_trk_record #(
      .ChannelCount(ChannelCount)
  ) u_record (
      .clk_i                           (clk_i),
      .rst_ni                          (rst_ni),
      .loop_record_valid_i             (record_valid),
      .loop_record_record_i            (record),
      .record_loop_ready_o             (record_ready),
      .control_record_tags_i           (tags_i),
      .record_channel_stopped_o        (stopped),
      .record_channel_stopped_channel_o(stopped_channel),
      .m_axis_tvalid_o                 (m_axis_tvalid),
      .m_axis_tready_i                 (m_axis_tready_i),
      .m_axis_tdata_o                  (m_axis_tdata),
      .m_axis_tlast_o                  (m_axis_tlast),
      .record_control_beats_o          (beats),
      .record_control_dropped_o        (dropped)
  );

  logic unused_outputs;
  assign unused_outputs = ^{status, change, m_axis_tvalid, m_axis_tdata, m_axis_tlast, beats};

  // ===========================================================================
  // Entry labels
  // ===========================================================================
  // Each channel numbers its entries in the sample field, which the queue,
  // the loop processor and the record unit carry unchanged.
  logic [ChannelCount-1:0][LabelWidth-1:0] push_label_q;
  logic [  LabelWidth-1:0]                 push_label;

  always_comb begin
    push_label = '0;
    for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
      if (push_channel_i == ChannelWidth'(ch)) begin
        push_label = push_label_q[ch];
      end
    end
  end

  always_comb begin
    entry             = push_entry_i;
    entry.kind        = push_stopped_i ? EntryStopped : EntryDump;
    entry.channel     = push_channel_i;
    entry.info.sample = SampleCountWidth'(push_label);
  end

  // ===========================================================================
  // Channel pipeline contract
  // ===========================================================================
  // A channel has at most one dump and one STOPPED entry on their way, and
  // after its STOPPED entry pushes nothing until the STOPPED record is done.
  logic [ChannelCount-1:0] dump_out_q;
  logic [ChannelCount-1:0] stop_out_q;
  logic                    push_dump_out;
  logic                    push_stop_out;

  always_comb begin
    push_dump_out = 1'b0;
    push_stop_out = 1'b0;
    for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
      if (push_channel_i == ChannelWidth'(ch)) begin
        push_dump_out = dump_out_q[ch];
        push_stop_out = stop_out_q[ch];
      end
    end
  end

  a_push_channel :
  assume property (@(posedge clk_i) !push_i || push_channel_i < ChannelWidth'(ChannelCount));

  a_push_one_dump :
  assume property (@(posedge clk_i) !push_i || push_stopped_i || !push_dump_out);

  a_push_after_stop :
  assume property (@(posedge clk_i) !push_i || !push_stop_out);

  a_push_no_reset :
  assume property (@(posedge clk_i) rst_ni || !push_i);

  // A dump is out from its push until its update, a STOPPED entry until its
  // record is done.
  logic                    update_here;
  logic [ChannelWidth-1:0] update_channel;

  assign update_here    = update.valid;
  assign update_channel = update.channel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_label_q <= '0;
      dump_out_q   <= '0;
      stop_out_q   <= '0;
    end else begin
      for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
        if (push_i && push_channel_i == ChannelWidth'(ch)) begin
          push_label_q[ch] <= push_label_q[ch] + 1'b1;
        end
        if (push_i && !push_stopped_i && push_channel_i == ChannelWidth'(ch)) begin
          dump_out_q[ch] <= 1'b1;
        end else if (update_here && update_channel == ChannelWidth'(ch)) begin
          dump_out_q[ch] <= 1'b0;
        end
        if (push_i && push_stopped_i && push_channel_i == ChannelWidth'(ch)) begin
          stop_out_q[ch] <= 1'b1;
        end else if (stopped && stopped_channel == ChannelWidth'(ch)) begin
          stop_out_q[ch] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Records in order
  // ===========================================================================
  logic                                    accept;
  logic [ChannelCount-1:0][LabelWidth-1:0] record_label_q;
  logic [ChannelCount-1:0][LabelWidth-1:0] stop_label_q;
  logic [  LabelWidth-1:0]                 expected_label;
  logic [  LabelWidth-1:0]                 stop_label;
  logic                                    stop_expected;

  assign accept = record_valid && record_ready;

  always_comb begin
    expected_label = '0;
    stop_label     = '0;
    stop_expected  = 1'b0;
    for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
      if (record.channel == ChannelWidth'(ch)) begin
        expected_label = record_label_q[ch];
        stop_label     = stop_label_q[ch];
        stop_expected  = stop_out_q[ch];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_label_q <= '0;
      stop_label_q   <= '0;
    end else begin
      for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
        if (accept && record.channel == ChannelWidth'(ch)) begin
          record_label_q[ch] <= record_label_q[ch] + 1'b1;
        end
        if (push_i && push_stopped_i && push_channel_i == ChannelWidth'(ch)) begin
          stop_label_q[ch] <= push_label_q[ch];
        end
      end
    end
  end

  a_record_channel :
  assert property (@(posedge clk_i)
      !rst_ni || !accept || record.channel < ChannelWidth'(ChannelCount));

  a_record_in_order :
  assert property (@(posedge clk_i)
      !rst_ni || !accept || record.sample == SampleCountWidth'(expected_label));

  // The STOPPED record is the one of the STOPPED entry, so it comes last
  a_stopped_is_last :
  assert property (@(posedge clk_i)
      !rst_ni || !accept ||
      (record.kind == EntryStopped) == (stop_expected && expected_label == stop_label));

  // ===========================================================================
  // One outcome per record
  // ===========================================================================
  // Every accepted record ends in its last beat written or in one drop
  // pulse, never both and never neither.
  logic                        write_beat;
  logic                        write_last;
  logic [OutstandingWidth-1:0] open_q;
  logic [  BeatCountWidth-1:0] written_q;
  logic [  BeatCountWidth-1:0] record_beats;
  logic [        AgeWidth-1:0] open_age_q;

  assign write_beat = u_record.push;
  assign write_last = u_record.push && u_record.last_beat;
  assign record_beats = (u_record.record_q.kind == EntryStopped) ?
      BeatCountWidth'(StoppedBeats) : BeatCountWidth'(DumpBeats);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= '0;
      written_q  <= '0;
      open_age_q <= '0;
    end else begin
      open_q <= open_q + OutstandingWidth'(accept) - OutstandingWidth'(write_last) -
          OutstandingWidth'(dropped);
      if (accept) begin
        written_q <= '0;
      end else if (write_beat) begin
        written_q <= written_q + 1'b1;
      end
      if (accept || open_q == '0) begin
        open_age_q <= '0;
      end else if (open_age_q != '1) begin
        open_age_q <= open_age_q + 1'b1;
      end
    end
  end

  a_outcome_not_extra :
  assert property (@(posedge clk_i)
      !rst_ni || OutstandingWidth'(write_last) + OutstandingWidth'(dropped) <= open_q);

  a_outcome_one_open :
  assert property (@(posedge clk_i) !rst_ni || open_q <= OutstandingWidth'(2));

  a_outcome_in_time :
  assert property (@(posedge clk_i) !rst_ni || open_age_q <= AgeWidth'(RecordWait));

  a_written_whole :
  assert property (@(posedge clk_i) !rst_ni || !write_last || written_q == record_beats - 1'b1);

  // ===========================================================================
  // Entries on their way
  // ===========================================================================
  position_t    [PositionCount-1:0] positions;
  logic         [    WaitWidth-1:0] loop_wait;

  queue_entry_t [   QueueDepth-1:0] queue_words;

  for (genvar k = 0; k < QueueDepth; k++) begin : g_word
    assign queue_words[k] = u_dump_queue.u_ram.g_flops.mem_q[k];
  end

  bba_trk_formal_records_view #(
      .ChannelCount(ChannelCount),
      .QueueDepth  (QueueDepth)
  ) u_view (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .head_valid_i     (u_dump_queue.head_valid_q),
      .head_i           (u_dump_queue.head_q),
      .spare_valid_i    (u_dump_queue.spare_valid_q),
      .spare_i          (u_dump_queue.spare_q),
      .read_pending_i   (u_dump_queue.read_pending_q),
      .read_entry_i     (u_dump_queue.read_data),
      .words_i          (queue_words),
      .read_ptr_i       (u_dump_queue.read_ptr_q),
      .write_ptr_i      (u_dump_queue.write_ptr_q),
      .stored_i         (u_dump_queue.stored_q),
      .count_i          (queue_count),
      .loop_busy_i      (u_loop.busy_q),
      .loop_step_i      (u_loop.step_q),
      .loop_channel_i   (u_loop.entry_q.channel),
      .loop_sample_i    (u_loop.entry_q.info.sample),
      .slot_valid_i     (record_valid),
      .slot_i           (record),
      .update_i         (update),
      .record_busy_i    (u_record.busy_q),
      .record_beat_i    (u_record.beat_q),
      .record_kind_i    (u_record.record_q.kind),
      .record_channel_i (u_record.record_q.channel),
      .stopped_i        (stopped),
      .stopped_channel_i(stopped_channel),
      .push_label_i     (push_label_q),
      .record_label_i   (record_label_q),
      .stop_label_i     (stop_label_q),
      .dump_out_i       (dump_out_q),
      .stop_out_i       (stop_out_q),
      .positions_o      (positions),
      .loop_wait_o      (loop_wait)
  );

  // ===========================================================================
  // Update latency
  // ===========================================================================
  // One popped dump, picked freely, is watched until its update
  logic                        pop_dump;
  logic                        latency_q;
  logic                        latency_done_q;
  logic [    ChannelWidth-1:0] latency_channel_q;
  logic [SampleCountWidth-1:0] latency_sample_q;
  logic [    LatencyWidth-1:0] latency_age_q;
  logic                        latency_update;

  assign pop_dump = queue_valid && loop_ready && queue_entry.kind == EntryDump;
  assign latency_update = update.valid && update.channel == latency_channel_q &&
      update.effective == latency_sample_q + UpdateDelay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_q         <= 1'b0;
      latency_done_q    <= 1'b0;
      latency_channel_q <= '0;
      latency_sample_q  <= '0;
      latency_age_q     <= '0;
    end else begin
      if (pop_dump && watch_pop_i && !latency_q) begin
        latency_q         <= 1'b1;
        latency_channel_q <= queue_entry.channel;
        latency_sample_q  <= queue_entry.info.sample;
      end
      if (latency_q && !latency_done_q) begin
        if (latency_age_q != '1) begin
          latency_age_q <= latency_age_q + 1'b1;
        end
        if (latency_update) begin
          latency_done_q <= 1'b1;
        end
      end
    end
  end

  // The update comes exactly UpdateLatency cycles after the pop, never earlier
  a_update_latency :
  assert property (@(posedge clk_i)
      !rst_ni || !latency_q || latency_done_q ||
      (latency_update ? latency_age_q == LatencyWidth'(UpdateLatency - 1) :
                        latency_age_q < LatencyWidth'(UpdateLatency - 1)));

  h_latency_idle :
  assert property (@(posedge clk_i)
      !rst_ni || latency_q || (!latency_done_q && latency_age_q == '0));

  h_latency_loop :
  assert property (@(posedge clk_i)
      !rst_ni || !latency_q || latency_done_q ||
      latency_age_q == LatencyWidth'(UpdateLatency - 1) ||
      (u_loop.busy_q && LatencyWidth'(u_loop.step_q) == latency_age_q &&
       u_loop.entry_q.channel == latency_channel_q &&
       u_loop.entry_q.info.sample == latency_sample_q));

  h_latency_write :
  assert property (@(posedge clk_i)
      !rst_ni || !latency_q || latency_done_q ||
      latency_age_q != LatencyWidth'(UpdateLatency - 1) || latency_update);

  // ===========================================================================
  // Wait bound
  // ===========================================================================
  // One pushed entry, picked freely, is watched from its push to its update
  // (dump) or to the acceptance of its record (STOPPED).
  logic                    watch_now;
  logic                    watched_q;
  logic                    watched_done_q;
  logic                    watched_stopped_q;
  logic [ChannelWidth-1:0] watched_channel_q;
  logic [  LabelWidth-1:0] watched_label_q;
  logic [    AgeWidth-1:0] watched_age_q;
  logic                    watched_update;
  logic                    watched_record;

  assign watch_now = push_i && watch_i && !watched_q;
  assign watched_update = update.valid && update.channel == watched_channel_q &&
      update.effective == SampleCountWidth'(watched_label_q) + UpdateDelay;
  assign watched_record = accept && record.channel == watched_channel_q &&
      record.sample == SampleCountWidth'(watched_label_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q         <= 1'b0;
      watched_done_q    <= 1'b0;
      watched_stopped_q <= 1'b0;
      watched_channel_q <= '0;
      watched_label_q   <= '0;
      watched_age_q     <= '0;
    end else begin
      if (watch_now) begin
        watched_q         <= 1'b1;
        watched_stopped_q <= push_stopped_i;
        watched_channel_q <= push_channel_i;
        watched_label_q   <= push_label;
      end
      if (watched_q && !watched_done_q) begin
        if (watched_age_q != '1) begin
          watched_age_q <= watched_age_q + 1'b1;
        end
        if (watched_stopped_q ? watched_record : watched_update) begin
          watched_done_q <= 1'b1;
        end
      end
    end
  end

  a_update_bound :
  assert property (@(posedge clk_i)
      !rst_ni || !watched_q || watched_stopped_q || watched_done_q ||
      watched_age_q < AgeWidth'(UpdateBound));

  a_stopped_bound :
  assert property (@(posedge clk_i)
      !rst_ni || !watched_q || !watched_stopped_q || watched_done_q ||
      watched_age_q < AgeWidth'(UpdateBound));

  // No update for a channel without a dump on its way
  logic update_dump_out;

  always_comb begin
    update_dump_out = 1'b0;
    for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
      if (update.channel == ChannelWidth'(ch)) begin
        update_dump_out = dump_out_q[ch];
      end
    end
  end

  a_update_expected :
  assert property (@(posedge clk_i) !rst_ni || !update.valid || update_dump_out);

  // Cycles left until the watched entry is done, at most. An entry still in
  // the queue waits for the one in service, for every entry ahead of it and
  // for the queue to present the first of them.
  logic [RemainingWidth-1:0] remaining;
  logic                      located;

  always_comb begin
    logic [RemainingWidth-1:0] ahead;
    logic [RemainingWidth-1:0] pipe;
    logic [RemainingWidth-1:0] own;

    ahead = '0;
    pipe = positions[PositionHead].valid ? '0 :
        positions[PositionRead].valid ? RemainingWidth'(1) : RemainingWidth'(QueuePipe);
    own = watched_stopped_q ? RemainingWidth'(RecordWait) : RemainingWidth'(UpdateLatency);
    remaining = '0;
    located = 1'b0;

    if (!watched_stopped_q && watched_update) begin
      located = 1'b1;
    end

    for (int unsigned i = 0; i < PositionCount; i++) begin
      logic here;

      here = positions[i].valid && positions[i].channel == watched_channel_q &&
          positions[i].sample == SampleCountWidth'(watched_label_q) &&
          positions[i].kind == (watched_stopped_q ? EntryStopped : EntryDump);

      if (i == PositionSlot) begin
        if (here && watched_stopped_q) begin
          located   = 1'b1;
          remaining = RemainingWidth'(loop_wait) - 1'b1;
        end
      end else if (i == PositionLoop) begin
        if (here) begin
          located   = 1'b1;
          remaining = RemainingWidth'(StepWrite + 1) - RemainingWidth'(u_loop.step_q);
        end
      end else begin
        if (here && !located) begin
          located   = 1'b1;
          remaining = pipe + ahead + RemainingWidth'(loop_wait) + own;
        end
        if (positions[i].valid) begin
          ahead = ahead + ((positions[i].kind == EntryStopped) ? RemainingWidth'(StoppedCost) :
                                                                 RemainingWidth'(DumpCost));
        end
      end
    end
  end

  h_wait_idle :
  assert property (@(posedge clk_i)
      !rst_ni || watched_q || (!watched_done_q && watched_age_q == '0));

  h_wait_located :
  assert property (@(posedge clk_i) !rst_ni || !watched_q || watched_done_q || located);

  h_wait_remaining :
  assert property (@(posedge clk_i)
      !rst_ni || !watched_q || watched_done_q ||
      RemainingWidth'(watched_age_q) + remaining < RemainingWidth'(UpdateBound));

  c_watched_update :
  cover property (@(posedge clk_i) rst_ni && watched_q && !watched_stopped_q && watched_update);

endmodule
