// =============================================================================
// bba_trk_top_checker.sv : port, framing and record order assertions
// =============================================================================

module bba_trk_top_checker
  import bba_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic psel_i,
    input logic penable_i,
    input logic pready_o,
    input logic pslverr_o,

    input logic                 m_axis_tvalid_o,
    input logic                 m_axis_tready_i,
    input logic [BeatWidth-1:0] m_axis_tdata_o,
    input logic                 m_axis_tlast_o,

    input logic irq_o,
    input logic channel_control_error
);

  localparam int unsigned BeatCountWidth = 4;

  // ===========================================================================
  // Outputs in reset
  // ===========================================================================
  // Checked from the second edge of a reset, because a start state that
  // begins in reset without an edge on rst_ni is cleared only by the first.
  logic reset_seen_q;

  always_ff @(posedge clk_i) begin
    reset_seen_q <= !rst_ni;
  end

  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_seen_q |->
      !pready_o && !pslverr_o && !m_axis_tvalid_o && !m_axis_tlast_o && !irq_o);

  // ===========================================================================
  // APB and stream handshakes
  // ===========================================================================
  a_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o && psel_i && penable_i);

  a_last_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axis_tlast_o |-> m_axis_tvalid_o);

  a_stream_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && !m_axis_tready_i |=>
      m_axis_tvalid_o && $stable(
      m_axis_tdata_o
  ) && $stable(
      m_axis_tlast_o
  ));

  a_no_internal_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !channel_control_error);

  // ===========================================================================
  // Record framing
  // ===========================================================================
  logic                             beat_taken;
  logic                             in_record_q;
  logic        [BeatCountWidth-1:0] beats_left_q;
  logic        [BeatCountWidth-1:0] header_beats;
  logic        [              15:0] header_code;
  entry_kind_e                      header_kind;

  assign beat_taken   = m_axis_tvalid_o && m_axis_tready_i;
  assign header_code  = m_axis_tdata_o[63:48];
  assign header_beats = m_axis_tdata_o[47:44];
  assign header_kind  = entry_kind_e'(m_axis_tdata_o[40]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_record_q  <= 1'b0;
      beats_left_q <= '0;
    end else if (beat_taken) begin
      if (!in_record_q) begin
        in_record_q  <= !m_axis_tlast_o;
        beats_left_q <= header_beats - 1'b1;
      end else begin
        in_record_q  <= !m_axis_tlast_o;
        beats_left_q <= beats_left_q - 1'b1;
      end
    end
  end

  a_header_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_taken && !in_record_q |-> header_code == StartCode && !m_axis_tlast_o);

  a_header_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_taken && !in_record_q |->
      (header_kind == EntryDump) ? header_beats == BeatCountWidth'(DumpBeats)
                                 : header_beats == BeatCountWidth'(StoppedBeats));

  a_last_on_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_taken && in_record_q |-> m_axis_tlast_o == (beats_left_q == BeatCountWidth'(1)));

endmodule
