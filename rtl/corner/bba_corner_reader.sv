// =============================================================================
// bba_corner_reader.sv : frame reader from full buffers to the FFT
// =============================================================================

module bba_corner_reader
  import bba_pkg::*;
  import bba_corner_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input job_flush_t sequencer_reader_flush_i,

    // Ownership
    input  logic                                state_reader_full_i,
    input  logic         [BufferIndexWidth-1:0] state_reader_full_buffer_i,
    input  buffer_desc_t                        state_reader_full_desc_i,
    output logic                                reader_state_release_o,
    output logic         [BufferIndexWidth-1:0] reader_state_release_buffer_o,
    output logic                                reader_state_busy_o,
    output logic         [BufferIndexWidth-1:0] reader_state_busy_buffer_o,

    // Exponent lookup
    output logic [BufferIndexWidth-1:0] reader_exponent_buffer_o,
    output logic [        HypWidth-1:0] reader_exponent_hyp_o,
    input  logic [        ExpWidth-1:0] exponent_reader_value_i,

    // Buffer macros
    output buffer_read_t reader_buffer_read_o,
    input  logic [BufferCount-1:0][BlockCount-1:0][HalfCount-1:0][WordWidth-1:0] buffer_reader_rdata_i,

    // Map token and frames
    input  logic                     detector_reader_map_busy_i,
    output logic                     reader_detector_map_take_o,
    output logic   [RecordWidth-1:0] reader_detector_map_record_o,
    output point_t                   reader_fft_point_o
);

  // ===========================================================================
  // Buffer selection
  // ===========================================================================
  logic                                active_q;
  logic         [BufferIndexWidth-1:0] buffer_q;
  buffer_desc_t                        desc_q;
  logic                                take_q;
  logic         [        HypWidth-1:0] hyp_q;
  logic         [      PointWidth-1:0] point_q;
  logic                                abandon_q;
  logic                                start;
  logic                                frame_last;
  logic                                buffer_done;
  job_flush_t                          flush;
  logic                                flush_full;
  logic                                flush_active;

  assign flush = sequencer_reader_flush_i;

  // A full buffer of a flushed job is freed by the state, not started
  assign flush_full = flush.valid && flush.record == state_reader_full_desc_i.record;
  assign flush_active = active_q && flush.valid && flush.record == desc_q.record;

  // The first buffer of a job waits for the map token
  assign start = !active_q && state_reader_full_i && !flush_full &&
                 (state_reader_full_desc_i.segment != '0 || !detector_reader_map_busy_i);
  assign frame_last = point_q == {desc_q.l32, {(PointWidth - 1) {1'b1}}};

  // A flushed buffer ends with the frame in progress, because the FFT takes
  // whole frames only
  assign buffer_done = active_q && frame_last &&
                       (hyp_q == HypWidth'(LastHyp) || abandon_q || flush_active);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
    end else if (buffer_done) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abandon_q <= 1'b0;
    end else if (buffer_done) begin
      abandon_q <= 1'b0;
    end else if (flush_active) begin
      abandon_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= '0;
      desc_q   <= '0;
    end else if (start) begin
      buffer_q <= state_reader_full_buffer_i;
      desc_q   <= state_reader_full_desc_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
    end else if (start) begin
      take_q <= state_reader_full_desc_i.segment == '0;
    end else if (active_q) begin
      take_q <= 1'b0;
    end
  end

  // The buffer is freed as its last word is requested. The writer cannot
  // write it until two cycles later, after that word has left the macro.
  assign reader_state_release_o        = buffer_done;
  assign reader_state_release_buffer_o = buffer_q;
  assign reader_state_busy_o           = active_q;
  assign reader_state_busy_buffer_o    = buffer_q;

  // ===========================================================================
  // Frame counters
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_q <= '0;
    end else if (start) begin
      point_q <= '0;
    end else if (active_q) begin
      point_q <= frame_last ? '0 : point_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hyp_q <= '0;
    end else if (start) begin
      hyp_q <= '0;
    end else if (active_q && frame_last) begin
      hyp_q <= hyp_q + 1'b1;
    end
  end

  // ===========================================================================
  // Read request
  // ===========================================================================
  // Hypothesis 16 slot + lane sits in block slot / 8, half lane / 8, at word
  // (slot mod 8) x 32 + point.
  logic [     SlotWidth-1:0] hyp_slot;
  logic [LaneIndexWidth-1:0] hyp_lane;

  assign hyp_slot                    = hyp_q[HypWidth-1-:SlotWidth];
  assign hyp_lane                    = hyp_q[LaneIndexWidth-1:0];

  assign reader_buffer_read_o.valid  = active_q;
  assign reader_buffer_read_o.buffer = buffer_q;
  assign reader_buffer_read_o.block  = hyp_slot[SlotWidth-1-:BlockWidth];
  assign reader_buffer_read_o.half   = hyp_lane[LaneIndexWidth-1];
  assign reader_buffer_read_o.addr   = {hyp_slot[BlockSlotWidth-1:0], point_q};

  assign reader_exponent_buffer_o    = buffer_q;
  assign reader_exponent_hyp_o       = hyp_q;

  // ===========================================================================
  // Macro output stage
  // ===========================================================================
  logic                              data_valid_q;
  logic                              data_take_q;
  logic       [BufferIndexWidth-1:0] data_buffer_q;
  logic       [      BlockWidth-1:0] data_block_q;
  logic                              data_half_q;
  logic       [   HalfLaneWidth-1:0] data_lane_q;
  frame_tag_t                        data_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_take_q  <= 1'b0;
    end else begin
      data_valid_q <= active_q;
      data_take_q  <= active_q && take_q && !flush_active;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_buffer_q <= '0;
      data_block_q  <= '0;
      data_half_q   <= 1'b0;
      data_lane_q   <= '0;
      data_tag_q    <= '0;
    end else if (active_q) begin
      data_buffer_q            <= reader_buffer_read_o.buffer;
      data_block_q             <= reader_buffer_read_o.block;
      data_half_q              <= reader_buffer_read_o.half;
      data_lane_q              <= hyp_lane[HalfLaneWidth-1:0];
      data_tag_q.record        <= desc_q.record;
      data_tag_q.hyp           <= hyp_q;
      data_tag_q.point         <= point_q;
      data_tag_q.exponent      <= exponent_reader_value_i;
      data_tag_q.dwell_scale   <= desc_q.segment_last ? desc_q.dwell_scale : '0;
      data_tag_q.l32           <= desc_q.l32;
      data_tag_q.frame_first   <= point_q == '0;
      data_tag_q.frame_last    <= frame_last;
      data_tag_q.segment_first <= desc_q.segment == '0;
      data_tag_q.segment_last  <= desc_q.segment_last;
    end
  end

  // ===========================================================================
  // Lane extraction and point output
  // ===========================================================================
  logic        [WordWidth-1:0] data_word;
  dump_value_t                 data_value;

  // Block 3 does not exist, so the block is picked by compare
  always_comb begin
    data_word = '0;
    for (int unsigned block = 0; block < BlockCount; block++) begin
      if (data_block_q == BlockWidth'(block)) begin
        data_word = buffer_reader_rdata_i[data_buffer_q][block][data_half_q];
      end
    end
  end

  assign data_value = data_word[data_lane_q*DumpValueWidth+:DumpValueWidth];

  // A job flushed after its first read still sends that frame, without the
  // map take, so that the detector never sees a take after the flush.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reader_fft_point_o.valid   <= 1'b0;
      reader_detector_map_take_o <= 1'b0;
    end else begin
      reader_fft_point_o.valid <= data_valid_q;
      reader_detector_map_take_o <= data_take_q &&
                                    !(flush.valid && flush.record == data_tag_q.record);
    end
  end

  assign reader_detector_map_record_o = reader_fft_point_o.tag.record;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reader_fft_point_o.i   <= '0;
      reader_fft_point_o.q   <= '0;
      reader_fft_point_o.tag <= '0;
    end else if (data_valid_q) begin
      reader_fft_point_o.i   <= data_value.i;
      reader_fft_point_o.q   <= data_value.q;
      reader_fft_point_o.tag <= data_tag_q;
    end
  end

endmodule
