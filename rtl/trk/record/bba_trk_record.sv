// =============================================================================
// bba_trk_record.sv : record beats, drops, sequence numbers and stream
// =============================================================================

module bba_trk_record
  import bba_trk_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    loop_record_valid_i,
    input  record_t loop_record_record_i,
    output logic    record_loop_ready_o,

    input logic [ChannelMax-1:0][TagWidth-1:0] control_record_tags_i,

    output logic                    record_channel_stopped_o,
    output logic [ChannelWidth-1:0] record_channel_stopped_channel_o,

    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [BeatWidth-1:0] m_axis_tdata_o,
    output logic                 m_axis_tlast_o,

    output logic [RecordCountWidth-1:0] record_control_beats_o,
    output logic                        record_control_dropped_o
);

  // ===========================================================================
  // Beat layout
  // ===========================================================================
  localparam int unsigned BeatIndexWidth = 4;
  localparam int unsigned FieldWidth = 4;
  localparam int unsigned SumWidth = 32;
  localparam int unsigned FillWidth = RecordCountWidth + 1;
  localparam logic [FieldWidth-1:0] DumpBeatCount = FieldWidth'(DumpBeats);
  localparam logic [FieldWidth-1:0] StoppedBeatCount = FieldWidth'(StoppedBeats);
  localparam logic [DropWidth-1:0] DropMax = '1;

  typedef enum logic [BeatIndexWidth-1:0] {
    BeatHeader   = 4'd0,
    BeatSample   = 4'd1,
    BeatEarly    = 4'd2,
    BeatPrompt   = 4'd3,
    BeatLate     = 4'd4,
    BeatFlags    = 4'd5,
    BeatLock     = 4'd6,
    BeatCodeLoop = 4'd7,
    BeatPhase    = 4'd8,
    BeatCarrier  = 4'd9
  } beat_e;

  typedef struct packed {
    logic [15:0]                start_code;
    logic [FieldWidth-1:0]      beats;
    logic [FieldWidth-1:0]      kind;
    logic [2:0]                 reserved;
    logic [ChannelWidth-1:0]    channel;
    logic [SequenceWidth-1:0]   sequence_number;
    logic [GenerationWidth-1:0] generation;
    logic [TagWidth-1:0]        tag;
  } header_beat_t;

  typedef struct packed {
    logic [23:0]                         reserved;
    logic [DropWidth-1:0]                drops;
    logic [SampleCountWidth-1:0] sample;
  } stopped_beat_t;

  typedef struct packed {
    logic [NWidth-1:0]           n;
    logic                        code_open;
    logic                        carrier_open;
    logic                        fll_valid;
    logic                        signal_lost;
    logic                        freq_lock;
    logic                        phase_lock;
    logic                        stage;
    logic                        sample_lost;
    logic [CorrCount-1:0]        saturated;
    logic signed [DiscWidth-1:0] dll;
    logic signed [DiscWidth-1:0] fll;
    logic signed [DiscWidth-1:0] pll;
  } flags_beat_t;

  typedef struct packed {
    logic [WordWidth-1:0]     code_loop;
    logic [2:0]               reserved;
    logic [SecIndexWidth-1:0] sec_index;
    logic [DropWidth-1:0]     drops;
    logic [15:0]              lock_freq;
  } code_loop_beat_t;

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic                                   accept;
  logic                                   busy_q;
  logic            [  BeatIndexWidth-1:0] beat_q;
  logic                                   last_beat;
  logic                                   keep_q;
  record_t                                record_q;
  logic            [        TagWidth-1:0] tag_q;
  logic            [   SequenceWidth-1:0] sequence_number_q;
  logic            [       DropWidth-1:0] record_drops_q;

  logic            [    ChannelWidth-1:0] in_channel;
  logic            [      FieldWidth-1:0] in_beats;
  logic            [       FillWidth-1:0] fill_after;
  logic                                   in_fits;
  logic            [   SequenceWidth-1:0] in_sequence;
  logic            [       DropWidth-1:0] in_drops_next;
  logic            [ GenerationWidth-1:0] in_last_generation;
  logic            [   SequenceWidth-1:0] in_next_sequence;
  logic            [       DropWidth-1:0] in_drops;
  logic            [        TagWidth-1:0] in_tag;

  logic            [   SequenceWidth-1:0] next_sequence_q    [ChannelCount];
  logic            [ GenerationWidth-1:0] last_generation_q  [ChannelCount];
  logic            [       DropWidth-1:0] drops_q            [ChannelCount];

  logic                                   push;
  logic            [       BeatWidth-1:0] push_data;
  logic            [RecordCountWidth-1:0] fifo_beats;
  logic                                   fifo_last;
  header_beat_t                           header_beat;
  stopped_beat_t                          stopped_beat;
  flags_beat_t                            flags_beat;
  code_loop_beat_t                        code_loop_beat;

  logic                                   stopped_q;
  logic            [    ChannelWidth-1:0] stopped_channel_q;
  logic                                   dropped_q;

  // ===========================================================================
  // Acceptance and fit
  // ===========================================================================
  assign last_beat = busy_q
      && (beat_q == ((record_q.kind == EntryStopped) ? BeatIndexWidth'(StoppedBeats - 1)
                                                     : BeatIndexWidth'(DumpBeats - 1)));
  assign record_loop_ready_o = !busy_q || last_beat;
  assign accept = loop_record_valid_i && record_loop_ready_o;

  assign in_channel = loop_record_record_i.channel;
  assign in_beats = (loop_record_record_i.kind == EntryStopped) ? StoppedBeatCount : DumpBeatCount;

  // The last beat of the previous record may be written in this cycle
  assign fill_after = FillWidth'(fifo_beats) + FillWidth'(push) + FillWidth'(in_beats);
  assign in_fits = fill_after <= FillWidth'(RecordFifoBeats);

  // ===========================================================================
  // Per-channel sequence and drops
  // ===========================================================================
  // Decoded read, so a channel past ChannelCount reads as zero
  always_comb begin
    in_last_generation = '0;
    in_next_sequence   = '0;
    in_drops           = '0;
    in_tag             = '0;
    for (int unsigned channel = 0; channel < ChannelCount; channel++) begin
      if (in_channel == ChannelWidth'(channel)) begin
        in_last_generation = last_generation_q[channel];
        in_next_sequence   = next_sequence_q[channel];
        in_drops           = drops_q[channel];
        in_tag             = control_record_tags_i[channel];
      end
    end
  end

  // A record of a new generation starts the sequence again at 0. The reset
  // value never matches a new run, because the first start after reset is
  // generation 1 and every run leaves at least its STOPPED record here.
  assign in_sequence = (in_last_generation == loop_record_record_i.generation)
      ? in_next_sequence : '0;

  assign in_drops_next = in_fits ? '0 : (in_drops == DropMax) ? DropMax : in_drops + 1'b1;

  for (genvar channel = 0; channel < ChannelCount; channel++) begin : g_channel
    logic channel_write;

    assign channel_write = accept && (in_channel == ChannelWidth'(channel));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_sequence_q[channel]   <= '0;
        last_generation_q[channel] <= '0;
        drops_q[channel]           <= '0;
      end else if (channel_write) begin
        next_sequence_q[channel]   <= in_sequence + 1'b1;
        last_generation_q[channel] <= loop_record_record_i.generation;
        drops_q[channel]           <= in_drops_next;
      end
    end
  end

  // ===========================================================================
  // Record register and beat count
  // ===========================================================================
  // A dropped record still takes its beat cycles, without writing, so every
  // record ends on its own last beat and two stop pulses never meet.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      beat_q <= '0;
      keep_q <= 1'b0;
    end else if (accept) begin
      busy_q <= 1'b1;
      beat_q <= '0;
      keep_q <= in_fits;
    end else if (last_beat) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      record_q          <= loop_record_record_i;
      tag_q             <= in_tag;
      sequence_number_q <= in_sequence;
      record_drops_q    <= in_drops;
    end
  end

  // ===========================================================================
  // Beats
  // ===========================================================================
  always_comb begin
    header_beat.start_code = StartCode;
    header_beat.beats = (record_q.kind == EntryStopped) ? StoppedBeatCount : DumpBeatCount;
    header_beat.kind = FieldWidth'(record_q.kind);
    header_beat.reserved = '0;
    header_beat.channel = record_q.channel;
    header_beat.sequence_number = sequence_number_q;
    header_beat.generation = record_q.generation;
    header_beat.tag = tag_q;

    stopped_beat.reserved = '0;
    stopped_beat.drops = record_drops_q;
    stopped_beat.sample = record_q.sample;

    flags_beat.n = record_q.n;
    flags_beat.code_open = record_q.code_open;
    flags_beat.carrier_open = record_q.carrier_open;
    flags_beat.fll_valid = record_q.fll_valid;
    flags_beat.signal_lost = record_q.status.signal_lost;
    flags_beat.freq_lock = record_q.status.freq_lock;
    flags_beat.phase_lock = record_q.status.phase_lock;
    flags_beat.stage = record_q.status.stage;
    flags_beat.sample_lost = record_q.sample_lost;
    flags_beat.saturated = record_q.saturated;
    flags_beat.dll = record_q.dll;
    flags_beat.fll = record_q.fll;
    flags_beat.pll = record_q.pll;

    code_loop_beat.code_loop = record_q.code_loop;
    code_loop_beat.reserved = '0;
    code_loop_beat.sec_index = record_q.sec_index;
    code_loop_beat.drops = record_drops_q;
    code_loop_beat.lock_freq = record_q.lock_freq;
  end

  function automatic logic [BeatWidth-1:0] sum_pair(input sum_t sum);
    return {SumWidth'(sum.q), SumWidth'(sum.i)};
  endfunction

  always_comb begin
    case (beat_e'(beat_q))
      BeatHeader:   push_data = header_beat;
      BeatSample: begin
        if (record_q.kind == EntryStopped) begin
          push_data = stopped_beat;
        end else begin
          push_data = {record_q.epoch, record_q.sample};
        end
      end
      BeatEarly:    push_data = sum_pair(record_q.sums[0]);
      BeatPrompt:   push_data = sum_pair(record_q.sums[1]);
      BeatLate:     push_data = sum_pair(record_q.sums[2]);
      BeatFlags:    push_data = flags_beat;
      BeatLock:     push_data = {record_q.lock_power, record_q.lock_diff};
      BeatCodeLoop: push_data = code_loop_beat;
      BeatPhase:    push_data = {record_q.cycles, record_q.phase};
      BeatCarrier:  push_data = {record_q.carrier_loop, record_q.frac};
      default:      push_data = '0;
    endcase
  end

  assign push = busy_q && keep_q;

  // ===========================================================================
  // Record FIFO
  // ===========================================================================
  // The last flag rides beside the beat in flops, so the beats fill whole
  // 64-bit macro tiles
  bba_ram_fifo #(
      .Depth    (RecordFifoBeats),
      .Width    (BeatWidth + 1),
      .FlagWidth(1)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push),
      .push_data_i({last_beat, push_data}),
      .pop_valid_o(m_axis_tvalid_o),
      .pop_data_o ({fifo_last, m_axis_tdata_o}),
      .pop_ready_i(m_axis_tready_i),
      .count_o    (fifo_beats)
  );

  assign m_axis_tlast_o = m_axis_tvalid_o && fifo_last;

  assign record_control_beats_o = fifo_beats;

  // ===========================================================================
  // Stop and drop pulses
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
      dropped_q <= 1'b0;
    end else begin
      stopped_q <= last_beat && (record_q.kind == EntryStopped);
      dropped_q <= accept && !in_fits;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_channel_q <= '0;
    end else if (last_beat && (record_q.kind == EntryStopped)) begin
      stopped_channel_q <= record_q.channel;
    end
  end

  assign record_channel_stopped_o         = stopped_q;
  assign record_channel_stopped_channel_o = stopped_channel_q;
  assign record_control_dropped_o         = dropped_q;

endmodule
