// =============================================================================
// bba_corner_writer.sv : dump writer, block exponents and buffer handoff
// =============================================================================

module bba_corner_writer
  import bba_pkg::*;
  import bba_corner_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dump_t correlator_writer_dump_i,

    // Job starts and flushes
    input job_event_t ingress_writer_event_i,
    input job_flush_t sequencer_writer_flush_i,

    // Ownership
    input  logic                                state_writer_free_i,
    input  logic         [BufferIndexWidth-1:0] state_writer_free_buffer_i,
    output logic                                writer_state_take_o,
    output logic         [BufferIndexWidth-1:0] writer_state_take_buffer_o,
    output logic         [     RecordWidth-1:0] writer_state_take_record_o,
    output logic                                writer_state_handoff_o,
    output logic         [BufferIndexWidth-1:0] writer_state_handoff_buffer_o,
    output buffer_desc_t                        writer_state_handoff_desc_o,
    output logic                                writer_state_return_o,
    output logic         [BufferIndexWidth-1:0] writer_state_return_buffer_o,

    // Buffer and exponent table writes
    output buffer_write_t    writer_buffer_write_o,
    output exponent_update_t writer_exponent_update_o,

    // Segment lost for want of a free buffer
    output logic                   writer_sequencer_overrun_o,
    output logic [RecordWidth-1:0] writer_sequencer_overrun_record_o
);

  // ===========================================================================
  // Flushed records
  // ===========================================================================
  dump_t                        dump;
  job_flush_t                   flush;
  logic                         dump_flushed;
  logic                         dump_live;
  logic       [RecordCount-1:0] record_flushed_q;

  assign dump  = correlator_writer_dump_i;
  assign flush = sequencer_writer_flush_i;

  for (genvar record = 0; record < RecordCount; record++) begin : g_record
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        record_flushed_q[record] <= 1'b0;
      end else if (flush.valid && flush.record == record) begin
        record_flushed_q[record] <= 1'b1;
      end else if (ingress_writer_event_i.start && ingress_writer_event_i.record == record) begin
        record_flushed_q[record] <= 1'b0;
      end
    end
  end

  // Dumps of a flushed job can trail the flush by up to one sweep
  assign dump_flushed = record_flushed_q[dump.record] || flush.valid && flush.record == dump.record;
  assign dump_live = dump.valid && !dump_flushed;

  // Only the start of an event is used
  logic unused_event;

  assign unused_event = ^{ingress_writer_event_i.late, ingress_writer_event_i.last,
                          ingress_writer_event_i.stopped, ingress_writer_event_i.sample_index};

  // ===========================================================================
  // Segment start and buffer take
  // ===========================================================================
  logic                                segment_start;
  logic                                segment_dropped;
  logic                                segment_accept;
  logic                                segment_overrun;
  logic                                owned_q;
  logic         [BufferIndexWidth-1:0] buffer_q;
  buffer_desc_t                        desc_q;
  logic                                drop_valid_q;
  logic         [     RecordWidth-1:0] drop_record_q;
  logic                                handoff;
  logic                                flush_owned;

  assign segment_start = dump_live && dump.slot == '0 && dump.dump == '0;

  // Once a job has lost a segment its later segments are dropped too
  assign segment_dropped = drop_valid_q && dump.record == drop_record_q && dump.segment != '0;

  // A segment that starts while the writer still owns a buffer restarts in
  // that buffer, because the unfinished segment can never complete.
  assign writer_state_take_o = segment_start && !owned_q && !segment_dropped && state_writer_free_i;
  assign writer_state_take_buffer_o = state_writer_free_buffer_i;
  assign writer_state_take_record_o = dump.record;
  assign segment_overrun = segment_start && !owned_q && !segment_dropped && !state_writer_free_i;
  assign segment_accept = writer_state_take_o || segment_start && owned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= 1'b0;
    end else if (writer_state_take_o) begin
      owned_q <= 1'b1;
    end else if (handoff || writer_state_return_o) begin
      owned_q <= 1'b0;
    end
  end

  // A flush of the owner's job returns the buffer to FREE. A segment of
  // another job that starts in the same cycle keeps it instead, as a restart.
  assign flush_owned                  = owned_q && flush.valid && flush.record == desc_q.record;
  assign writer_state_return_o        = flush_owned && !segment_start;
  assign writer_state_return_buffer_o = buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= '0;
    end else if (writer_state_take_o) begin
      buffer_q <= state_writer_free_buffer_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q <= '0;
    end else if (segment_accept) begin
      desc_q.record       <= dump.record;
      desc_q.segment      <= dump.segment;
      desc_q.l32          <= dump.l32;
      desc_q.segment_last <= dump.segment_last;
    end
  end

  // ===========================================================================
  // Overrun report
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_valid_q  <= 1'b0;
      drop_record_q <= '0;
    end else if (segment_overrun) begin
      drop_valid_q  <= 1'b1;
      drop_record_q <= dump.record;
    end else if (segment_start && !segment_dropped) begin
      drop_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writer_sequencer_overrun_o        <= 1'b0;
      writer_sequencer_overrun_record_o <= '0;
    end else begin
      writer_sequencer_overrun_o <= segment_overrun;
      if (segment_overrun) begin
        writer_sequencer_overrun_record_o <= dump.record;
      end
    end
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================
  logic                         write_valid_q;
  logic        [ SlotWidth-1:0] write_slot_q;
  logic        [PointWidth-1:0] write_dump_q;
  logic                         write_l32_q;
  dump_value_t [ LaneCount-1:0] write_lane_q;
  logic                         write_enable;
  logic                         write_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= dump_live;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= '0;
      write_dump_q <= '0;
      write_l32_q  <= 1'b0;
    end else if (dump_live) begin
      write_slot_q <= dump.slot;
      write_dump_q <= dump.dump;
      write_l32_q  <= dump.l32;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dump_live) begin
      write_lane_q <= dump.lane;
    end
  end

  assign write_enable = write_valid_q && owned_q;
  assign write_last   = write_slot_q == SlotWidth'(LastSlot) &&
                        write_dump_q == {write_l32_q, {(PointWidth - 1) {1'b1}}};

  // Word address is slot within the block, then dump
  assign writer_buffer_write_o.valid = write_enable;
  assign writer_buffer_write_o.buffer = buffer_q;
  assign writer_buffer_write_o.block = write_slot_q[SlotWidth-1-:BlockWidth];
  assign writer_buffer_write_o.addr = {write_slot_q[BlockSlotWidth-1:0], write_dump_q};
  assign writer_buffer_write_o.data = write_lane_q;

  // ===========================================================================
  // Exponent stage
  // ===========================================================================
  logic                               exponent_valid_q;
  logic                               exponent_last_q;
  logic [SlotWidth-1:0]               exponent_slot_q;
  logic                               exponent_first_q;
  logic [LaneCount-1:0][ExpWidth-1:0] exponent_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exponent_valid_q <= 1'b0;
      exponent_last_q  <= 1'b0;
    end else begin
      exponent_valid_q <= write_enable;
      exponent_last_q  <= write_enable && write_last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exponent_slot_q  <= '0;
      exponent_first_q <= 1'b0;
    end else if (write_enable) begin
      exponent_slot_q  <= write_slot_q;
      exponent_first_q <= write_dump_q == '0;
    end
  end

  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane_exponent
    always_ff @(posedge clk_i) begin
      if (write_enable) begin
        exponent_lane_q[lane] <= dump_exponent(write_lane_q[lane]);
      end
    end
  end

  assign writer_exponent_update_o.valid    = exponent_valid_q && owned_q;
  assign writer_exponent_update_o.buffer   = buffer_q;
  assign writer_exponent_update_o.slot     = exponent_slot_q;
  assign writer_exponent_update_o.first    = exponent_first_q;
  assign writer_exponent_update_o.exponent = exponent_lane_q;

  // ===========================================================================
  // Segment minimum and dwell scale
  // ===========================================================================
  logic [ExpWidth-1:0] slot_min_exponent;
  logic [ExpWidth-1:0] segment_min_q;
  logic [ExpWidth-1:0] segment_min_next;
  logic [ExpWidth-1:0] dwell_scale_q;
  logic [ExpWidth-1:0] dwell_scale_next;
  logic                segment_begin;

  always_comb begin
    slot_min_exponent = ExpWidth'(ExpMax);
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (exponent_lane_q[lane] < slot_min_exponent) begin
        slot_min_exponent = exponent_lane_q[lane];
      end
    end
  end

  assign segment_begin = exponent_first_q && exponent_slot_q == '0;
  assign segment_min_next = (segment_begin || slot_min_exponent < segment_min_q) ?
                            slot_min_exponent : segment_min_q;

  // The dwell scale restarts with segment 0 of each job
  assign dwell_scale_next = (desc_q.segment == '0 || segment_min_next < dwell_scale_q) ?
                            segment_min_next : dwell_scale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_min_q <= ExpWidth'(ExpMax);
    end else if (exponent_valid_q) begin
      segment_min_q <= segment_min_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dwell_scale_q <= ExpWidth'(ExpMax);
    end else if (handoff) begin
      dwell_scale_q <= dwell_scale_next;
    end
  end

  // ===========================================================================
  // Handoff after the last exponent update of the segment
  // ===========================================================================
  assign handoff                       = exponent_last_q && owned_q && !flush_owned;
  assign writer_state_handoff_o        = handoff;
  assign writer_state_handoff_buffer_o = buffer_q;

  always_comb begin
    writer_state_handoff_desc_o             = desc_q;
    writer_state_handoff_desc_o.dwell_scale = dwell_scale_next;
  end

endmodule
