// =============================================================================
// bba_corner_checker.sv : corner-turn ownership and frame assertions
// =============================================================================

module bba_corner_checker
  import bba_pkg::*;
  import bba_corner_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dump_t                        dump_i,
    input job_event_t                   event_i,
    input job_flush_t                   flush_i,
    input point_t                       point_i,
    input logic                         map_busy_i,
    input logic                         map_take_i,
    input logic       [RecordWidth-1:0] map_record_i,

    input buffer_state_e    [     BufferCount-1:0]                                state_i,
    input buffer_desc_t     [     BufferCount-1:0]                                desc_i,
    input logic                                                                   take_i,
    input logic             [BufferIndexWidth-1:0]                                take_buffer_i,
    input logic             [     RecordWidth-1:0]                                take_record_i,
    input logic                                                                   handoff_i,
    input logic             [BufferIndexWidth-1:0]                                handoff_buffer_i,
    input buffer_desc_t                                                           handoff_desc_i,
    input logic                                                                   return_i,
    input logic             [BufferIndexWidth-1:0]                                return_buffer_i,
    input logic                                                                   release_i,
    input logic             [BufferIndexWidth-1:0]                                release_buffer_i,
    input logic                                                                   owned_i,
    input logic             [BufferIndexWidth-1:0]                                owned_buffer_i,
    input logic             [     RecordWidth-1:0]                                owned_record_i,
    input logic                                                                   busy_i,
    input logic             [BufferIndexWidth-1:0]                                busy_buffer_i,
    input logic             [     RecordWidth-1:0]                                busy_record_i,
    input logic             [     BufferCount-1:0][BlockCount-1:0][HalfCount-1:0] ram_req_i,
    input logic             [     BufferCount-1:0][BlockCount-1:0][HalfCount-1:0] ram_we_i,
    input exponent_update_t                                                       exponent_update_i
);

  localparam int signed DumpLimit = DumpMax;

  // Request to point output in the reader
  localparam int unsigned ReaderLatency = 2;


  logic checker_rst_n;

  assign checker_rst_n = rst_ni;

  // ===========================================================================
  // Ownership
  // ===========================================================================
  logic [BufferCount-1:0] buffer_in_write;
  logic [BufferCount-1:0] buffer_written;
  logic [BufferCount-1:0] buffer_read;

  for (genvar buffer = 0; buffer < BufferCount; buffer++) begin : g_buffer
    assign buffer_in_write[buffer] = state_i[buffer] == BufferWrite;
    assign buffer_written[buffer]  = |(ram_req_i[buffer] & ram_we_i[buffer]) ||
        exponent_update_i.valid && exponent_update_i.buffer == BufferIndexWidth'(buffer);
    assign buffer_read[buffer] = |(ram_req_i[buffer] & ~ram_we_i[buffer]);

    a_written_in_write :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      buffer_written[buffer] |-> state_i[buffer] == BufferWrite)
    else $error("buffer %0d written while not in WRITE", buffer);

    a_read_in_read :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      buffer_read[buffer] |-> state_i[buffer] == BufferRead)
    else $error("buffer %0d read while not in READ", buffer);

    a_not_written_and_read :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      !(buffer_written[buffer] && buffer_read[buffer]))
    else $error("buffer %0d written and read in one cycle", buffer);
  end

  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) $countones(buffer_in_write) <= 1)
  else $error("more than one buffer in WRITE");

  // Exclusive ownership again as one clocked expression over the state
  // vector, the only assertion form the formal flow reads
  logic ownership_exclusive;

  always_comb begin
    ownership_exclusive = $countones(buffer_in_write) <= 1;
    for (int unsigned buffer = 0; buffer < BufferCount; buffer++) begin
      ownership_exclusive &= state_i[buffer] == BufferFree || state_i[buffer] == BufferWrite ||
                             state_i[buffer] == BufferRead;
      ownership_exclusive &= !buffer_written[buffer] || state_i[buffer] == BufferWrite;
      ownership_exclusive &= !buffer_read[buffer] || state_i[buffer] == BufferRead;
      ownership_exclusive &= (state_i[buffer] == BufferWrite) ==
                             (owned_i && owned_buffer_i == BufferIndexWidth'(buffer));
      ownership_exclusive &= !(busy_i && busy_buffer_i == BufferIndexWidth'(buffer)) ||
                             state_i[buffer] == BufferRead;
    end
  end

  a_ownership_exclusive :
  // An unknown reset before the first reset edge counts as reset, because the
  // state is unknown there too.
  assert property (@(posedge clk_i) $isunknown(
      checker_rst_n
  ) || !checker_rst_n || ownership_exclusive)
  else $error("buffer ownership not exclusive");

  a_take_free :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    take_i |-> state_i[take_buffer_i] == BufferFree)
  else $error("writer took a buffer that is not FREE");

  a_handoff_written :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    handoff_i |-> state_i[handoff_buffer_i] == BufferWrite)
  else $error("handoff of a buffer that is not in WRITE");

  a_release_read :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    release_i |-> state_i[release_buffer_i] == BufferRead)
  else $error("release of a buffer that is not in READ");

  a_return_written :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    return_i |-> state_i[return_buffer_i] == BufferWrite)
  else $error("return of a buffer that is not in WRITE");

  // ===========================================================================
  // Buffer lifetime
  // ===========================================================================
  logic [BufferCount-1:0] buffer_leaves_write;

  for (genvar buffer = 0; buffer < BufferCount; buffer++) begin : g_lifetime
    assign buffer_leaves_write[buffer] =
        handoff_i && handoff_buffer_i == BufferIndexWidth'(buffer) ||
        return_i && return_buffer_i == BufferIndexWidth'(buffer);

    // A reset also ends the wait, in place of a disable
    a_taken_is_freed :
    assert property (@(posedge clk_i)
      checker_rst_n && take_i && take_buffer_i == BufferIndexWidth'(buffer) |=>
        s_eventually (!checker_rst_n || buffer_leaves_write[buffer]))
    else $error("buffer %0d taken and never handed over or returned", buffer);
  end

  // ===========================================================================
  // Flushed records
  // ===========================================================================
  logic [RecordCount-1:0] record_dropped_q;
  logic [RecordCount-1:0] record_dropped_delay_q[ReaderLatency];
  logic [RecordCount-1:0] record_flush;
  logic [RecordCount-1:0] record_dropped;

  for (genvar record = 0; record < RecordCount; record++) begin : g_record
    assign record_flush[record] = flush_i.valid && flush_i.record == RecordWidth'(record);

    always_ff @(posedge clk_i or negedge checker_rst_n) begin
      if (!checker_rst_n) begin
        record_dropped_q[record] <= 1'b0;
      end else if (record_flush[record]) begin
        record_dropped_q[record] <= 1'b1;
      end else if (event_i.start && event_i.record == RecordWidth'(record)) begin
        record_dropped_q[record] <= 1'b0;
      end
    end
  end

  assign record_dropped = record_dropped_q | record_flush;

  // Flushed records as the point output sees them
  always_ff @(posedge clk_i or negedge checker_rst_n) begin
    if (!checker_rst_n) begin
      record_dropped_delay_q <= '{default: '0};
    end else begin
      record_dropped_delay_q[0] <= record_dropped_q;
      for (int unsigned stage = 1; stage < ReaderLatency; stage++) begin
        record_dropped_delay_q[stage] <= record_dropped_delay_q[stage-1];
      end
    end
  end

  a_flush_not_with_start :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    flush_i.valid && event_i.start |-> flush_i.record != event_i.record)
  else $error("flush and start of record %0d in one cycle", flush_i.record);

  a_no_take_flushed :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    take_i |-> !record_dropped[take_record_i])
  else $error("buffer taken for flushed record %0d", take_record_i);

  a_no_handoff_flushed :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    handoff_i |-> !record_dropped[handoff_desc_i.record])
  else $error("buffer handed over for flushed record %0d", handoff_desc_i.record);

  a_writer_lets_go :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    owned_i |-> !record_dropped_q[owned_record_i])
  else $error("writer holds a buffer of flushed record %0d", owned_record_i);

  for (genvar buffer = 0; buffer < BufferCount; buffer++) begin : g_flushed
    a_full_buffer_freed :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      state_i[buffer] == BufferRead && record_dropped_q[desc_i[buffer].record] |->
        busy_i && busy_buffer_i == BufferIndexWidth'(buffer))
    else $error("buffer %0d of flushed record %0d not freed", buffer, desc_i[buffer].record);
  end

  a_reader_lets_go :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    busy_i && record_dropped_q[busy_record_i] |-> ##[0:LMax-1] release_i)
  else $error("reader still on flushed record %0d after a frame", busy_record_i);

  a_no_frame_after_flush :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    point_i.valid && point_i.tag.frame_first |->
      !record_dropped_delay_q[ReaderLatency-1][point_i.tag.record])
  else $error("frame of flushed record %0d after the flush", point_i.tag.record);

  // ===========================================================================
  // Frames
  // ===========================================================================
  logic [PointWidth-1:0] last_point;

  assign last_point = {point_i.tag.l32, {(PointWidth - 1) {1'b1}}};

  a_frame_starts_at_zero :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    point_i.valid && point_i.tag.frame_first |-> point_i.tag.point == '0)
  else $error("frame starts at point %0d", point_i.tag.point);

  a_frame_last_marker :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    point_i.valid |-> point_i.tag.frame_last == (point_i.tag.point == last_point))
  else $error("frame_last does not match point %0d", point_i.tag.point);

  a_frame_continues :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    point_i.valid && !point_i.tag.frame_last |=>
      point_i.valid && !point_i.tag.frame_first &&
      point_i.tag.hyp == $past(
      point_i.tag.hyp
  ) && point_i.tag.record == $past(
      point_i.tag.record
  ) && point_i.tag.l32 == $past(
      point_i.tag.l32
  ) && point_i.tag.exponent == $past(
      point_i.tag.exponent
  ) && point_i.tag.point == $past(
      point_i.tag.point
  ) + 1'b1)
  else $error("point missing inside the frame of hypothesis %0d", $past(point_i.tag.hyp));

  a_frame_opens :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    point_i.valid && !point_i.tag.frame_first |-> $past(
      point_i.valid && !point_i.tag.frame_last
  ))
  else $error("frame of hypothesis %0d has no first point", point_i.tag.hyp);

  a_hypothesis_order :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    point_i.valid && point_i.tag.frame_last && point_i.tag.hyp != HypWidth'(LastHyp) &&
    !record_dropped[point_i.tag.record] |=>
      point_i.valid && point_i.tag.frame_first &&
      point_i.tag.hyp == $past(
      point_i.tag.hyp
  ) + 1'b1)
  else $error("frame after hypothesis %0d out of order", $past(point_i.tag.hyp));

  a_segment_opens_at_zero :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    point_i.valid && point_i.tag.frame_first && point_i.tag.hyp == '0 |->
      !$past(
      point_i.valid
  ) || $past(
      point_i.tag.frame_last && point_i.tag.hyp == HypWidth'(LastHyp)
  ))
  else $error("segment starts inside another segment");

  a_exponent_range :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    point_i.valid |-> point_i.tag.exponent <= ExpWidth'(ExpMax))
  else $error("exponent %0d out of range", point_i.tag.exponent);

  a_dwell_scale_bound :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    point_i.valid && point_i.tag.segment_last |-> point_i.tag.dwell_scale <= point_i.tag.exponent)
  else $error("dwell scale above the frame exponent");

  // ===========================================================================
  // Map token
  // ===========================================================================
  a_take_when_free :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) map_take_i |-> !map_busy_i)
  else $error("map taken while busy");

  logic job_first_point;

  assign job_first_point = point_i.valid && point_i.tag.segment_first &&
                           point_i.tag.frame_first && point_i.tag.hyp == '0;

  a_take_with_first_point :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    map_take_i |-> job_first_point && map_record_i == point_i.tag.record)
  else $error("map take not aligned with the first point of a job");

  // A job flushed after its first read sends that frame without the take
  a_first_point_takes :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    job_first_point && !record_dropped[point_i.tag.record] |-> map_take_i)
  else $error("first point of record %0d without the map take", point_i.tag.record);

  a_no_map_take_flushed :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    map_take_i |-> !record_dropped_q[map_record_i])
  else $error("map taken for flushed record %0d", map_record_i);

  // ===========================================================================
  // Correlator input
  // ===========================================================================
  logic dump_in_range;

  always_comb begin
    dump_in_range = 1'b1;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (int'(dump_i.lane[lane].i) < -DumpLimit || int'(dump_i.lane[lane].q) < -DumpLimit) begin
        dump_in_range = 1'b0;
      end
    end
  end

  // Fields that no property reads
  logic unused_fields;

  assign unused_fields = ^{dump_i.slot, dump_i.record, dump_i.dump, dump_i.segment,
                           dump_i.segment_last, dump_i.l32, point_i.i, point_i.q, event_i.late,
                           event_i.last, event_i.stopped, event_i.sample_index, desc_i,
                           handoff_desc_i, exponent_update_i.slot, exponent_update_i.first,
                           exponent_update_i.exponent};

  a_dump_in_range :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) dump_i.valid |-> dump_in_range)
  else $error("dump value -2048 from the correlator");

endmodule
