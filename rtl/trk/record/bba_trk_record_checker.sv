// =============================================================================
// bba_trk_record_checker.sv : record stream, framing and drop assertions
// =============================================================================

// Checkers take whole structs and look at some of their fields. Their
// disable iff samples the reset that the design uses asynchronously.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
module bba_trk_record_checker
  import bba_trk_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         loop_record_valid_i,
    input record_t                                      loop_record_record_i,
    input logic                                         record_loop_ready_o,
    input logic    [      ChannelMax-1:0][TagWidth-1:0] control_record_tags_i,
    input logic                                         record_channel_stopped_o,
    input logic    [    ChannelWidth-1:0]               record_channel_stopped_channel_o,
    input logic                                         m_axis_tvalid_o,
    input logic                                         m_axis_tready_i,
    input logic    [       BeatWidth-1:0]               m_axis_tdata_o,
    input logic                                         m_axis_tlast_o,
    input logic    [RecordCountWidth-1:0]               record_control_beats_o,
    input logic                                         record_control_dropped_o
);

  localparam int unsigned ReadyWait = 10;
  localparam int unsigned StopPulseWait = DumpBeats + 1;

  logic checker_rst_n;
  logic accept;
  logic transfer;

  assign checker_rst_n = rst_ni;
  assign accept = loop_record_valid_i && record_loop_ready_o;
  assign transfer = m_axis_tvalid_o && m_axis_tready_i;

  // ===========================================================================
  // Record input
  // ===========================================================================
  a_record_held :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      loop_record_valid_i && !record_loop_ready_o
      |=> loop_record_valid_i && $stable(
      loop_record_record_i
  ))
  else $error("record changed while waiting");

  a_record_channel_exists :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      loop_record_valid_i |-> 32'(loop_record_record_i.channel) < ChannelCount)
  else $error("record for channel %0d", loop_record_record_i.channel);

  a_ready_again :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      accept |-> ##[1:ReadyWait] record_loop_ready_o)
  else $error("not ready again within %0d cycles", ReadyWait);

  // ===========================================================================
  // AXI4-Stream rules
  // ===========================================================================
  a_tvalid_held :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o)
  else $error("TVALID dropped before TREADY");

  a_tdata_stable :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      m_axis_tvalid_o && !m_axis_tready_i |=> $stable(
      m_axis_tdata_o
  ) && $stable(
      m_axis_tlast_o
  ))
  else $error("beat changed while waiting");

  a_tlast_low_when_idle :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) !m_axis_tvalid_o |-> !m_axis_tlast_o)
  else $error("TLAST high without TVALID");

  // Checked from the second edge of a reset, because a start state that
  // begins in reset without an edge on rst_ni is cleared only by the first.
  logic reset_seen_q;

  always_ff @(posedge clk_i) begin
    reset_seen_q <= !rst_ni;
  end

  a_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_seen_q |-> !m_axis_tvalid_o && !m_axis_tlast_o)
  else $error("stream active in reset");

  // ===========================================================================
  // Framing
  // ===========================================================================
  int unsigned frame_index_q;
  int unsigned frame_beats_q;
  int unsigned frame_beats;
  logic        frame_header;

  assign frame_header = frame_index_q == 0;
  assign frame_beats  = frame_header ? int'(m_axis_tdata_o[47:44]) : frame_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_index_q <= 0;
      frame_beats_q <= 0;
    end else if (transfer) begin
      frame_beats_q <= frame_beats;
      frame_index_q <= m_axis_tlast_o ? 0 : frame_index_q + 1;
    end
  end

  a_header_start_code :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      transfer && frame_header |-> m_axis_tdata_o[63:48] == StartCode)
  else $error("record does not begin with the start code");

  a_header_beats :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      transfer && frame_header
      |-> (m_axis_tdata_o[43:40] == 4'd0 && frame_beats == DumpBeats)
          || (m_axis_tdata_o[43:40] == 4'd1 && frame_beats == StoppedBeats))
  else $error("header kind and beat count disagree");

  a_tlast_on_last_beat :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      transfer |-> m_axis_tlast_o == (frame_index_q + 1 == frame_beats))
  else $error("TLAST on beat %0d of %0d", frame_index_q, frame_beats);

  // ===========================================================================
  // Reference records
  // ===========================================================================
  logic        [BeatWidth-1:0] expected_beats_q[           $];
  logic        [BeatWidth-1:0] expected_beat;
  logic                        expected_any;
  int unsigned                 expected_stops_q[           $];
  int unsigned                 ref_fill_q;
  int unsigned                 ref_sequence_q  [ChannelCount];
  int unsigned                 ref_generation_q[ChannelCount];
  int unsigned                 ref_drops_q     [ChannelCount];
  logic                        ref_fits;
  int unsigned                 ref_beats;
  int unsigned                 in_channel;

  assign in_channel = 32'(loop_record_record_i.channel);
  assign ref_beats  = (loop_record_record_i.kind == EntryStopped) ? StoppedBeats : DumpBeats;
  assign ref_fits   = ref_fill_q + ref_beats <= RecordFifoBeats;

  function automatic logic [31:0] widen(input logic signed [AccWidth-1:0] sum);
    return 32'(sum);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    record_t                     in;
    logic        [BeatWidth-1:0] beat            [DumpBeats];
    int unsigned                 sequence_number;
    int unsigned                 fill;
    if (!rst_ni) begin
      expected_beats_q.delete();
      expected_stops_q.delete();
      ref_fill_q <= 0;
      for (int channel = 0; channel < ChannelCount; channel++) begin
        ref_sequence_q[channel]   <= 0;
        ref_generation_q[channel] <= 0;
        ref_drops_q[channel]      <= 0;
      end
    end else begin
      fill = ref_fill_q;
      if (transfer && expected_beats_q.size() != 0) begin
        void'(expected_beats_q.pop_front());
        fill = fill - 1;
      end
      if (record_channel_stopped_o && expected_stops_q.size() != 0) begin
        void'(expected_stops_q.pop_front());
      end
      if (accept && in_channel < ChannelCount) begin
        in = loop_record_record_i;
        sequence_number = (ref_generation_q[in_channel] == 32'(in.generation))
            ? ref_sequence_q[in_channel] : 0;
        ref_sequence_q[in_channel]   <= (sequence_number + 1) % 256;
        ref_generation_q[in_channel] <= 32'(in.generation);
        if (in.kind == EntryStopped) begin
          expected_stops_q.push_back(in_channel);
        end
        if (ref_fits) begin
          ref_drops_q[in_channel] <= 0;
          fill = fill + ref_beats;
          for (int index = 0; index < DumpBeats; index++) begin
            beat[index] = '0;
          end
          beat[0][63:48] = StartCode;
          beat[0][47:44] = 4'(ref_beats);
          beat[0][43:40] = (in.kind == EntryStopped) ? 4'd1 : 4'd0;
          beat[0][36:32] = in.channel;
          beat[0][31:24] = 8'(sequence_number);
          beat[0][23:16] = in.generation;
          beat[0][15:0]  = control_record_tags_i[in_channel];
          if (in.kind == EntryStopped) begin
            beat[1][31:0]  = in.sample;
            beat[1][39:32] = 8'(ref_drops_q[in_channel]);
          end else begin
            beat[1]        = {in.epoch, in.sample};
            beat[2]        = {widen(in.sums[0].q), widen(in.sums[0].i)};
            beat[3]        = {widen(in.sums[1].q), widen(in.sums[1].i)};
            beat[4]        = {widen(in.sums[2].q), widen(in.sums[2].i)};
            beat[5][15:0]  = in.pll;
            beat[5][31:16] = in.fll;
            beat[5][47:32] = in.dll;
            beat[5][48]    = in.saturated[0];
            beat[5][49]    = in.saturated[1];
            beat[5][50]    = in.saturated[2];
            beat[5][51]    = in.sample_lost;
            beat[5][52]    = in.status.stage;
            beat[5][53]    = in.status.phase_lock;
            beat[5][54]    = in.status.freq_lock;
            beat[5][55]    = in.status.signal_lost;
            beat[5][56]    = in.fll_valid;
            beat[5][57]    = in.carrier_open;
            beat[5][58]    = in.code_open;
            beat[5][63:59] = in.n;
            beat[6]        = {in.lock_power, in.lock_diff};
            beat[7][15:0]  = in.lock_freq;
            beat[7][23:16] = 8'(ref_drops_q[in_channel]);
            beat[7][28:24] = in.sec_index;
            beat[7][63:32] = in.code_loop;
            beat[8]        = {in.cycles, in.phase};
            beat[9]        = {in.carrier_loop, in.frac};
          end
          for (int index = 0; index < int'(ref_beats); index++) begin
            expected_beats_q.push_back(beat[index]);
          end
        end else if (ref_drops_q[in_channel] < 255) begin
          ref_drops_q[in_channel] <= ref_drops_q[in_channel] + 1;
        end
      end
      ref_fill_q <= fill;
    end
  end

  always_comb begin
    expected_any  = expected_beats_q.size() != 0;
    expected_beat = '0;
    if (expected_any) begin
      expected_beat = expected_beats_q[0];
    end
  end

  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      transfer |-> expected_any && m_axis_tdata_o == expected_beat)
  else $error("beat %h, expected %h", m_axis_tdata_o, expected_beat);

  a_dropped_pulse :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      accept && !ref_fits |=> record_control_dropped_o)
  else $error("drop not reported");

  a_no_false_drop :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      !(accept && !ref_fits) |=> !record_control_dropped_o)
  else $error("drop reported for a record that fits");

  a_stop_pulse_expected :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      record_channel_stopped_o |-> expected_stops_q.size() != 0
          && 32'(record_channel_stopped_channel_o) == expected_stops_q[0])
  else $error("stop pulse for channel %0d not expected", record_channel_stopped_channel_o);

  a_stop_pulse_arrives :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      accept && loop_record_record_i.kind == EntryStopped
      |-> ##[1:StopPulseWait] record_channel_stopped_o)
  else $error("STOPPED record gave no stop pulse");

  a_beats_reported :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      32'(record_control_beats_o) <= ref_fill_q)
  else $error("beat count above the records written");

endmodule
