// =============================================================================
// bba_trk_formal_records_view.sv : entries on their way and their invariants
// =============================================================================

// The helper assertions (h_*) make the record order and wait properties
// inductive. Each one is proved with the property that needs it. The view
// takes whole structs and looks at some of their fields.
// verilator lint_off UNUSEDSIGNAL
module bba_trk_formal_records_view
  import bba_trk_pkg::*;
  import bba_trk_loop_pkg::*;
  import bba_trk_formal_records_pkg::*;
#(
    parameter  int unsigned ChannelCount  = 3,
    parameter  int unsigned QueueDepth    = 8,
    localparam int unsigned PositionCount = PositionRam + QueueDepth,
    localparam int unsigned PtrWidth      = $clog2(QueueDepth),
    localparam int unsigned CountWidth    = $clog2(QueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Dump queue
    input logic                          head_valid_i,
    input queue_entry_t                  head_i,
    input logic                          spare_valid_i,
    input queue_entry_t                  spare_i,
    input logic                          read_pending_i,
    input queue_entry_t                  read_entry_i,
    input queue_entry_t [QueueDepth-1:0] words_i,
    input logic         [  PtrWidth-1:0] read_ptr_i,
    input logic         [  PtrWidth-1:0] write_ptr_i,
    input logic         [CountWidth-1:0] stored_i,
    input logic         [CountWidth-1:0] count_i,

    // Loop processor
    input logic                           loop_busy_i,
    input step_t                          loop_step_i,
    input logic    [    ChannelWidth-1:0] loop_channel_i,
    input logic    [SampleCountWidth-1:0] loop_sample_i,
    input logic                           slot_valid_i,
    input record_t                        slot_i,
    input update_t                        update_i,

    // Record unit
    input logic                             record_busy_i,
    input logic        [BeatIndexWidth-1:0] record_beat_i,
    input entry_kind_e                      record_kind_i,
    input logic        [  ChannelWidth-1:0] record_channel_i,
    input logic                             stopped_i,
    input logic        [  ChannelWidth-1:0] stopped_channel_i,

    // Harness bookkeeping
    input logic [ChannelCount-1:0][LabelWidth-1:0] push_label_i,
    input logic [ChannelCount-1:0][LabelWidth-1:0] record_label_i,
    input logic [ChannelCount-1:0][LabelWidth-1:0] stop_label_i,
    input logic [ChannelCount-1:0]                 dump_out_i,
    input logic [ChannelCount-1:0]                 stop_out_i,

    output position_t [PositionCount-1:0] positions_o,
    output logic      [    WaitWidth-1:0] loop_wait_o
);

  localparam int unsigned RankWidth = $clog2(PositionCount + 1);
  localparam logic [BeatIndexWidth-1:0] DumpLastBeat = BeatIndexWidth'(DumpBeats - 1);
  localparam logic [BeatIndexWidth-1:0] StoppedLastBeat = BeatIndexWidth'(StoppedBeats - 1);

  // ===========================================================================
  // Positions, oldest first
  // ===========================================================================
  position_t [PositionCount-1:0] positions;

  function automatic position_t from_entry(input logic valid, input queue_entry_t entry);
    return '{valid: valid, kind: entry.kind, channel: entry.channel, sample : entry.info.sample};
  endfunction

  always_comb begin
    positions[PositionSlot] = '{
        valid: slot_valid_i,
        kind: slot_i.kind,
        channel: slot_i.channel,
        sample : slot_i.sample
    };
    positions[PositionLoop] = '{
        valid: loop_busy_i,
        kind: EntryDump,
        channel: loop_channel_i,
        sample : loop_sample_i
    };
    positions[PositionHead] = from_entry(head_valid_i, head_i);
    positions[PositionSpare] = from_entry(spare_valid_i, spare_i);
    positions[PositionRead] = from_entry(read_pending_i, read_entry_i);
    for (int unsigned k = 0; k < QueueDepth; k++) begin
      logic [PtrWidth:0] index;
      index = (PtrWidth + 1)'(read_ptr_i) + (PtrWidth + 1)'(k);
      if (index >= (PtrWidth + 1)'(QueueDepth)) begin
        index = index - (PtrWidth + 1)'(QueueDepth);
      end
      positions[PositionRam+k] =
          from_entry(CountWidth'(k) < stored_i, words_i[index[PtrWidth-1:0]]);
    end
  end

  assign positions_o = positions;

  // ===========================================================================
  // Ranks and counts per channel
  // ===========================================================================
  logic [PositionCount-1:0][RankWidth-1:0] rank;
  logic [ ChannelCount-1:0][RankWidth-1:0] held;
  logic [ ChannelCount-1:0][RankWidth-1:0] dump_open;
  logic [ ChannelCount-1:0][RankWidth-1:0] stop_held;
  logic [ ChannelCount-1:0]                stop_done;

  always_comb begin
    for (int unsigned i = 0; i < PositionCount; i++) begin
      rank[i] = '0;
      for (int unsigned j = 0; j < i; j++) begin
        if (positions[j].valid && positions[j].channel == positions[i].channel) begin
          rank[i] = rank[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
      held[ch] = '0;
      dump_open[ch] = RankWidth'(update_i.valid && update_i.channel == ChannelWidth'(ch));
      stop_done[ch] = (record_busy_i && record_kind_i == EntryStopped &&
                       record_channel_i == ChannelWidth'(ch)) ||
          (stopped_i && stopped_channel_i == ChannelWidth'(ch));
      stop_held[ch] = RankWidth'(record_busy_i && record_kind_i == EntryStopped &&
                                 record_channel_i == ChannelWidth'(ch)) +
          RankWidth'(stopped_i && stopped_channel_i == ChannelWidth'(ch));
      for (int unsigned i = 0; i < PositionCount; i++) begin
        if (positions[i].valid && positions[i].channel == ChannelWidth'(ch)) begin
          held[ch] = held[ch] + 1'b1;
          if (positions[i].kind == EntryStopped) begin
            stop_held[ch] = stop_held[ch] + 1'b1;
          end else if (i != PositionSlot) begin
            dump_open[ch] = dump_open[ch] + 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Loop processor wait
  // ===========================================================================
  // Cycles until the loop processor can pop again
  logic [BeatIndexWidth-1:0] record_left;

  always_comb begin
    record_left = '0;
    if (record_busy_i) begin
      record_left = ((record_kind_i == EntryStopped) ? StoppedLastBeat : DumpLastBeat) -
          record_beat_i;
    end
  end

  always_comb begin
    loop_wait_o = '0;
    if (loop_busy_i) begin
      loop_wait_o = WaitWidth'(StepWrite + 2) - WaitWidth'(loop_step_i);
    end else if (slot_valid_i) begin
      loop_wait_o = WaitWidth'(record_left) + 1'b1;
    end
  end

  // ===========================================================================
  // Entries on their way
  // ===========================================================================
  for (genvar i = 0; i < PositionCount; i++) begin : g_position
    logic [LabelWidth-1:0] channel_next_label;
    logic [ RankWidth-1:0] channel_held;
    logic                  channel_stop_out;
    logic [LabelWidth-1:0] label;

    always_comb begin
      channel_next_label = '0;
      channel_held       = '0;
      channel_stop_out   = 1'b0;
      for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
        if (positions[i].channel == ChannelWidth'(ch)) begin
          channel_next_label = record_label_i[ch];
          channel_held       = held[ch];
          channel_stop_out   = stop_out_i[ch];
        end
      end
    end

    assign label = channel_next_label + LabelWidth'(rank[i]);

    h_position_channel :
    assert property (@(posedge clk_i)
        !rst_ni || !positions[i].valid || positions[i].channel < ChannelWidth'(ChannelCount));

    // Entries of a channel carry consecutive labels from its next record on
    h_position_label :
    assert property (@(posedge clk_i)
        !rst_ni || !positions[i].valid || positions[i].sample == SampleCountWidth'(label));

    h_position_stopped :
    assert property (@(posedge clk_i)
        !rst_ni || !positions[i].valid || positions[i].kind != EntryStopped ||
        (channel_stop_out && rank[i] == channel_held - 1'b1));
  end

  for (genvar ch = 0; ch < ChannelCount; ch++) begin : g_channel
    logic [LabelWidth-1:0] label_span;

    assign label_span = push_label_i[ch] - record_label_i[ch];

    h_channel_held :
    assert property (@(posedge clk_i) !rst_ni || held[ch] == RankWidth'(label_span));

    h_channel_dump_open :
    assert property (@(posedge clk_i) !rst_ni || dump_open[ch] == RankWidth'(dump_out_i[ch]));

    h_channel_stop_held :
    assert property (@(posedge clk_i) !rst_ni || stop_held[ch] == RankWidth'(stop_out_i[ch]));

    h_channel_stop_label :
    assert property (@(posedge clk_i)
        !rst_ni || !stop_out_i[ch] || stop_label_i[ch] == push_label_i[ch] - 1'b1);

    // A STOPPED record in the record unit is the last of its channel
    h_channel_stopped_alone :
    assert property (@(posedge clk_i) !rst_ni || !stop_done[ch] || held[ch] == '0);
  end

  // ===========================================================================
  // Unit state
  // ===========================================================================
  h_update_slot :
  assert property (@(posedge clk_i)
      !rst_ni || !update_i.valid ||
      (slot_valid_i && slot_i.kind == EntryDump && slot_i.channel == update_i.channel &&
       update_i.effective == slot_i.sample + UpdateDelay));

  h_loop_one :
  assert property (@(posedge clk_i) !rst_ni || !(loop_busy_i && slot_valid_i));

  h_loop_step :
  assert property (@(posedge clk_i) !rst_ni || !loop_busy_i || loop_step_i <= StepWrite);

  // The record unit finishes the record ahead of a popped dump before its write back
  h_loop_record :
  assert property (@(posedge clk_i)
      !rst_ni || !(loop_busy_i && record_busy_i) || step_t'(record_beat_i) > loop_step_i);

  h_record_beat :
  assert property (@(posedge clk_i)
      !rst_ni || !record_busy_i ||
      record_beat_i <= ((record_kind_i == EntryStopped) ? StoppedLastBeat : DumpLastBeat));

  h_queue_count :
  assert property (@(posedge clk_i)
      !rst_ni || count_i == CountWidth'(head_valid_i) + CountWidth'(spare_valid_i) +
      CountWidth'(read_pending_i) + stored_i);

  h_queue_stored :
  assert property (@(posedge clk_i)
      !rst_ni || (stored_i < CountWidth'(QueueDepth) &&
                  write_ptr_i - read_ptr_i == stored_i[PtrWidth-1:0]));

  h_queue_spare :
  assert property (@(posedge clk_i) !rst_ni || !spare_valid_i || head_valid_i);

  h_queue_held :
  assert property (@(posedge clk_i)
      !rst_ni || 2'(head_valid_i) + 2'(spare_valid_i) + 2'(read_pending_i) <= 2'd2);

endmodule
// verilator lint_on UNUSEDSIGNAL
