// =============================================================================
// bba_trk_formal_sva.sv : tracking proof properties as concurrent assertions
// =============================================================================

module bba_trk_formal_sva
  import bba_trk_pkg::*;
  import bba_trk_loop_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                sample_valid_i,
    input logic         [SampleCountWidth-1:0] count_i,
    input logic                                lost_i,
    input command_t                            command_i,
    input chan_state_e  [      ChannelMax-1:0] state_i,
    input corr_op_t                            op_i,
    input logic                                push_i,
    input queue_entry_t                        push_entry_i,
    input logic                                pop_i,
    input queue_entry_t                        pop_entry_i,
    input update_t                             update_i,
    input logic                                record_valid_i,
    input record_t                             record_i,
    input logic                                record_ready_i,
    input logic                                write_last_i,
    input logic                                dropped_i,
    input logic                                error_i
);

  // Kept samples can trail the count by up to 120 numbers while many are lost.
  // The window looks back half its size, so 256 keeps a newer expected sample
  // from aliasing onto an older index.
  localparam int unsigned WindowSamples = 256;
  localparam int unsigned WindowWidth = $clog2(WindowSamples);
  localparam int unsigned UpdateLatency = int'(StepWrite) + 2;
  localparam int unsigned RecordWait = DumpBeats + 1;
  localparam int unsigned DumpService = UpdateLatency + 1;
  localparam int unsigned StoppedService = RecordWait + 2;
  localparam int unsigned UpdateBound =
      ChannelCount * (DumpService + StoppedService) + UpdateLatency;
  localparam int unsigned WaitWidth = $clog2(UpdateBound + 1);

  // ===========================================================================
  // Kept samples of each run window
  // ===========================================================================
  // A sample is expected by a channel when it arrives after sample T and
  // before the stop, and it stays expected unless it is lost.
  logic [ChannelCount-1:0]                       run_q;
  logic [ChannelCount-1:0]                       opened_q;
  logic [ChannelCount-1:0]                       closed_q;
  logic [ChannelCount-1:0][SampleCountWidth-1:0] start_time_q;
  logic [ChannelCount-1:0][   WindowSamples-1:0] expected_q;
  logic [ChannelCount-1:0]                       inside_q;
  logic [ WindowWidth-1:0]                       arrived_index_q;
  logic                                          arrived_q;
  logic                                          arrived_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q           <= '0;
      opened_q        <= '0;
      closed_q        <= '0;
      start_time_q    <= '0;
      expected_q      <= '0;
      inside_q        <= '0;
      arrived_q       <= 1'b0;
      arrived_lost_q  <= 1'b0;
      arrived_index_q <= '0;
    end else begin
      arrived_q       <= sample_valid_i;
      arrived_lost_q  <= lost_i;
      arrived_index_q <= count_i[WindowWidth-1:0];
      for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
        logic command_here;
        logic opened;
        logic stop_now;

        command_here = command_i.valid && command_i.channel == ChannelWidth'(ch);
        stop_now = command_here && command_i.kind == CmdStop &&
            (state_i[ch] == ChanPending || state_i[ch] == ChanRunning);
        // The first sample at or after T opens the window, T itself when it is kept
        opened = opened_q[ch] ||
            (run_q[ch] && sample_valid_i && $signed(count_i - start_time_q[ch]) >= 0);

        if (command_here && command_i.kind == CmdStart && state_i[ch] == ChanIdle) begin
          run_q[ch]        <= 1'b1;
          opened_q[ch]     <= 1'b0;
          closed_q[ch]     <= 1'b0;
          start_time_q[ch] <= command_i.time_stamp;
          expected_q[ch]   <= '0;
          inside_q[ch]     <= 1'b0;
        end else begin
          opened_q[ch] <= opened;
          // A sample in the cycle of the stop is numbered C, so it is outside
          if (stop_now) begin
            closed_q[ch] <= 1'b1;
          end
          if (sample_valid_i) begin
            inside_q[ch] <= run_q[ch] && opened && !closed_q[ch] && !stop_now;
          end
          if (arrived_q && inside_q[ch] && !arrived_lost_q) begin
            expected_q[ch][arrived_index_q] <= 1'b1;
          end
          if (op_i.accumulate && op_i.channel == ChannelWidth'(ch)) begin
            expected_q[ch][op_i.info.sample[WindowWidth-1:0]] <= 1'b0;
          end
        end
      end
    end
  end

  // Expected samples older than the one taken
  function automatic logic older_expected(input logic [WindowSamples-1:0] expected,
                                          input logic [WindowWidth-1:0] index);
    logic found;
    found = 1'b0;
    for (int unsigned back = 1; back < WindowSamples / 2; back++) begin
      found |= expected[index-WindowWidth'(back)];
    end
    return found;
  endfunction

  for (genvar ch = 0; ch < ChannelCount; ch++) begin : g_channel
    logic                   accumulate;
    logic                   stop;
    logic [WindowWidth-1:0] index;

    assign accumulate = op_i.accumulate && op_i.channel == ChannelWidth'(ch);
    assign stop       = op_i.stop && op_i.channel == ChannelWidth'(ch);
    assign index      = op_i.info.sample[WindowWidth-1:0];

    // Once, only if kept and inside the window
    a_taken_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni) accumulate |-> expected_q[ch][index]);

    // In order, no kept sample skipped
    a_no_skip :
    assert property (@(posedge clk_i) disable iff (!rst_ni) accumulate |-> !older_expected(
        expected_q[ch], index
    ));

    a_none_left :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stop |-> expected_q[ch] == '0);
  end

  // ===========================================================================
  // One record per entry, in order
  // ===========================================================================
  // Entries of each channel, as the channel pipeline sends them
  localparam int unsigned PendingMax = 2;

  typedef struct packed {
    entry_kind_e                         kind;
    logic [SampleCountWidth-1:0] sample;
  } expect_t;

  expect_t [ChannelCount-1:0][PendingMax-1:0] pending_q;
  logic    [ChannelCount-1:0][           1:0] pending_count_q;
  logic                                       accept;
  logic    [             3:0]                 open_q;

  assign accept = record_valid_i && record_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= '0;
      pending_count_q <= '0;
    end else begin
      for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
        logic    push;
        logic    take;
        expect_t item;

        push = (op_i.dump || op_i.stop) && op_i.channel == ChannelWidth'(ch);
        take = accept && record_i.channel == ChannelWidth'(ch);
        item = '{kind: op_i.stop ? EntryStopped : EntryDump, sample : op_i.info.sample};

        if (take) begin
          pending_q[ch][0] <= pending_q[ch][1];
        end
        if (push) begin
          pending_q[ch][pending_count_q[ch]-2'(take)] <= item;
        end
        pending_count_q[ch] <= pending_count_q[ch] + 2'(push) - 2'(take);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 4'(accept) - 4'(write_last_i) - 4'(dropped_i);
    end
  end

  a_record_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> record_i.channel < ChannelWidth'(ChannelCount) &&
      pending_count_q[record_i.channel] != '0 &&
      pending_q[record_i.channel][0].kind == record_i.kind &&
      pending_q[record_i.channel][0].sample == record_i.sample);

  a_outcome_not_extra :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      4'(write_last_i) + 4'(dropped_i) <= open_q);

  a_outcome_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> ##[1:RecordWait] (write_last_i || dropped_i));

  // ===========================================================================
  // Loop updates in time
  // ===========================================================================
  a_update_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_i && pop_entry_i.kind == EntryDump |->
      ##UpdateLatency update_i.valid && update_i.channel == $past(
      pop_entry_i.channel, UpdateLatency
  ) && update_i.effective == $past(
      pop_entry_i.info.sample, UpdateLatency
  ) + UpdateDelay);

  // Each channel has one dump waiting for its update and one STOPPED entry
  // waiting for its record, and each is done within UpdateBound of its push.
  logic [ChannelCount-1:0]                       dump_open_q;
  logic [ChannelCount-1:0][SampleCountWidth-1:0] dump_sample_q;
  logic [ChannelCount-1:0][       WaitWidth-1:0] dump_age_q;
  logic [ChannelCount-1:0]                       stop_open_q;
  logic [ChannelCount-1:0][       WaitWidth-1:0] stop_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_open_q   <= '0;
      dump_sample_q <= '0;
      dump_age_q    <= '0;
      stop_open_q   <= '0;
      stop_age_q    <= '0;
    end else begin
      for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
        logic push_here;
        logic update_here;
        logic record_here;

        push_here = push_i && push_entry_i.channel == ChannelWidth'(ch);
        update_here = update_i.valid && update_i.channel == ChannelWidth'(ch);
        record_here = accept && record_i.channel == ChannelWidth'(ch) &&
            record_i.kind == EntryStopped;

        if (push_here && push_entry_i.kind == EntryDump) begin
          dump_open_q[ch]   <= 1'b1;
          dump_sample_q[ch] <= push_entry_i.info.sample;
          dump_age_q[ch]    <= '0;
        end else if (update_here) begin
          dump_open_q[ch] <= 1'b0;
        end else if (dump_open_q[ch] && dump_age_q[ch] != '1) begin
          dump_age_q[ch] <= dump_age_q[ch] + 1'b1;
        end

        if (push_here && push_entry_i.kind == EntryStopped) begin
          stop_open_q[ch] <= 1'b1;
          stop_age_q[ch]  <= '0;
        end else if (record_here) begin
          stop_open_q[ch] <= 1'b0;
        end else if (stop_open_q[ch] && stop_age_q[ch] != '1) begin
          stop_age_q[ch] <= stop_age_q[ch] + 1'b1;
        end
      end
    end
  end

  for (genvar ch = 0; ch < ChannelCount; ch++) begin : g_wait
    logic push_dump;
    logic push_stopped;
    logic update_here;

    assign push_dump = push_i && push_entry_i.channel == ChannelWidth'(ch) &&
        push_entry_i.kind == EntryDump;
    assign push_stopped = push_i && push_entry_i.channel == ChannelWidth'(ch) &&
        push_entry_i.kind == EntryStopped;
    assign update_here = update_i.valid && update_i.channel == ChannelWidth'(ch);

    // The pushes that the wait bound counts on
    a_dump_one_open :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push_dump |-> !dump_open_q[ch]);

    a_push_after_stopped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        push_dump || push_stopped |-> !stop_open_q[ch]);

    a_update_of_dump :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        update_here |-> dump_open_q[ch] &&
        update_i.effective == dump_sample_q[ch] + UpdateDelay);

    a_update_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dump_open_q[ch] |-> dump_age_q[ch] < WaitWidth'(UpdateBound));

    a_stopped_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stop_open_q[ch] |-> stop_age_q[ch] < WaitWidth'(UpdateBound));
  end

  // Fields the properties do not read
  logic unused_fields;
  assign unused_fields = ^{command_i, op_i, push_entry_i, pop_entry_i, update_i, record_i};

  a_update_before_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !error_i);

endmodule
