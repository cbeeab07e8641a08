// =============================================================================
// bba_corner_checker.sv : corner-turn ownership and frame assertions
// =============================================================================

module bba_corner_checker
  import bba_pkg::*;
  import bba_corner_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dump_t  dump_i,
    input point_t point_i,
    input logic   map_busy_i,
    input logic   map_take_i,

    input buffer_state_e [     BufferCount-1:0]                                state_i,
    input logic                                                                take_i,
    input logic          [BufferIndexWidth-1:0]                                take_buffer_i,
    input logic                                                                handoff_i,
    input logic          [BufferIndexWidth-1:0]                                handoff_buffer_i,
    input logic                                                                release_i,
    input logic          [BufferIndexWidth-1:0]                                release_buffer_i,
    input logic          [     BufferCount-1:0][BlockCount-1:0][HalfCount-1:0] ram_req_i,
    input logic          [     BufferCount-1:0][BlockCount-1:0][HalfCount-1:0] ram_we_i
);

  localparam int signed DumpLimit = DumpMax;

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
    assign buffer_written[buffer]  = |(ram_req_i[buffer] & ram_we_i[buffer]);
    assign buffer_read[buffer]     = |(ram_req_i[buffer] & ~ram_we_i[buffer]);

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
    point_i.valid && point_i.tag.frame_last && point_i.tag.hyp != HypWidth'(LastHyp) |=>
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

  a_take_with_first_point :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    map_take_i == (point_i.valid && point_i.tag.segment_first &&
                   point_i.tag.frame_first && point_i.tag.hyp == '0))
  else $error("map take not aligned with the first point of a job");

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
                           dump_i.segment_last, dump_i.l32, point_i.i, point_i.q};

  a_dump_in_range :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) dump_i.valid |-> dump_in_range)
  else $error("dump value -2048 from the correlator");

endmodule
