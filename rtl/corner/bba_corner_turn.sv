// =============================================================================
// bba_corner_turn.sv : corner-turn memory, ping-pong buffers and frame reader
// =============================================================================

module bba_corner_turn
  import bba_pkg::*;
  import bba_corner_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  dump_t      correlator_corner_dump_i,
    input  job_event_t ingress_corner_event_i,
    input  job_flush_t sequencer_corner_flush_i,
    output point_t     corner_fft_point_o,

    input  logic                   detector_corner_map_busy_i,
    output logic                   corner_detector_map_take_o,
    output logic [RecordWidth-1:0] corner_detector_map_record_o,

    output logic                   corner_sequencer_overrun_o,
    output logic [RecordWidth-1:0] corner_sequencer_overrun_record_o
);

  if (BufferCount != 2 || (1 << BufferIndexWidth) != BufferCount) begin : g_buffer_count_check
    $fatal(1, "bba_corner_turn: the read order is built for two buffers");
  end

  // ===========================================================================
  // Unit connections
  // ===========================================================================
  logic state_writer_free;
  logic [BufferIndexWidth-1:0] state_writer_free_buffer;
  logic state_reader_full;
  logic [BufferIndexWidth-1:0] state_reader_full_buffer;
  buffer_desc_t state_reader_full_desc;

  logic writer_state_take;
  logic [BufferIndexWidth-1:0] writer_state_take_buffer;
  logic [RecordWidth-1:0] writer_state_take_record;
  logic writer_state_handoff;
  logic [BufferIndexWidth-1:0] writer_state_handoff_buffer;
  buffer_desc_t writer_state_handoff_desc;
  logic writer_state_return;
  logic [BufferIndexWidth-1:0] writer_state_return_buffer;
  buffer_write_t writer_buffer_write;
  exponent_update_t writer_exponent_update;

  logic reader_state_release;
  logic [BufferIndexWidth-1:0] reader_state_release_buffer;
  logic reader_state_busy;
  logic [BufferIndexWidth-1:0] reader_state_busy_buffer;
  logic [BufferIndexWidth-1:0] reader_exponent_buffer;
  logic [HypWidth-1:0] reader_exponent_hyp;
  logic [ExpWidth-1:0] exponent_reader_value;
  buffer_read_t reader_buffer_read;

  logic [BufferCount-1:0][BlockCount-1:0][HalfCount-1:0][WordWidth-1:0] buffer_reader_rdata;

  // ===========================================================================
  // Buffer ownership
  // ===========================================================================
  bba_corner_state u_state (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .sequencer_state_flush_i      (sequencer_corner_flush_i),
      .writer_state_take_i          (writer_state_take),
      .writer_state_take_buffer_i   (writer_state_take_buffer),
      .writer_state_take_record_i   (writer_state_take_record),
      .writer_state_handoff_i       (writer_state_handoff),
      .writer_state_handoff_buffer_i(writer_state_handoff_buffer),
      .writer_state_handoff_desc_i  (writer_state_handoff_desc),
      .writer_state_return_i        (writer_state_return),
      .writer_state_return_buffer_i (writer_state_return_buffer),
      .reader_state_release_i       (reader_state_release),
      .reader_state_release_buffer_i(reader_state_release_buffer),
      .reader_state_busy_i          (reader_state_busy),
      .reader_state_busy_buffer_i   (reader_state_busy_buffer),
      .state_writer_free_o          (state_writer_free),
      .state_writer_free_buffer_o   (state_writer_free_buffer),
      .state_reader_full_o          (state_reader_full),
      .state_reader_full_buffer_o   (state_reader_full_buffer),
      .state_reader_full_desc_o     (state_reader_full_desc)
  );

  // ===========================================================================
  // Writer
  // ===========================================================================
  bba_corner_writer u_writer (
      .clk_i                            (clk_i),
      .rst_ni                           (rst_ni),
      .correlator_writer_dump_i         (correlator_corner_dump_i),
      .ingress_writer_event_i           (ingress_corner_event_i),
      .sequencer_writer_flush_i         (sequencer_corner_flush_i),
      .state_writer_free_i              (state_writer_free),
      .state_writer_free_buffer_i       (state_writer_free_buffer),
      .writer_state_take_o              (writer_state_take),
      .writer_state_take_buffer_o       (writer_state_take_buffer),
      .writer_state_take_record_o       (writer_state_take_record),
      .writer_state_handoff_o           (writer_state_handoff),
      .writer_state_handoff_buffer_o    (writer_state_handoff_buffer),
      .writer_state_handoff_desc_o      (writer_state_handoff_desc),
      .writer_state_return_o            (writer_state_return),
      .writer_state_return_buffer_o     (writer_state_return_buffer),
      .writer_buffer_write_o            (writer_buffer_write),
      .writer_exponent_update_o         (writer_exponent_update),
      .writer_sequencer_overrun_o       (corner_sequencer_overrun_o),
      .writer_sequencer_overrun_record_o(corner_sequencer_overrun_record_o)
  );

  // ===========================================================================
  // Block exponents
  // ===========================================================================
  bba_corner_exponents u_exponents (
      .clk_i                   (clk_i),
      .writer_exponent_update_i(writer_exponent_update),
      .reader_exponent_buffer_i(reader_exponent_buffer),
      .reader_exponent_hyp_i   (reader_exponent_hyp),
      .exponent_reader_value_o (exponent_reader_value)
  );

  // ===========================================================================
  // Buffer macros
  // ===========================================================================
  // Ownership keeps the writer and the reader on different buffers, and the
  // write wins should both ever address one macro.
  logic [BufferCount-1:0][BlockCount-1:0][HalfCount-1:0] ram_req;
  logic [BufferCount-1:0][BlockCount-1:0][HalfCount-1:0] ram_we;

  for (genvar buffer = 0; buffer < BufferCount; buffer++) begin : g_buffer
    for (genvar block = 0; block < BlockCount; block++) begin : g_block
      for (genvar half = 0; half < HalfCount; half++) begin : g_half
        logic                     write_hit;
        logic                     read_hit;
        logic [WordAddrWidth-1:0] ram_addr;

        assign write_hit = writer_buffer_write.valid &&
                           writer_buffer_write.buffer == buffer &&
                           writer_buffer_write.block == block;
        assign read_hit  = reader_buffer_read.valid &&
                           reader_buffer_read.buffer == buffer &&
                           reader_buffer_read.block == block &&
                           reader_buffer_read.half == half;

        assign ram_req[buffer][block][half] = write_hit || read_hit;
        assign ram_we[buffer][block][half] = write_hit;
        assign ram_addr = write_hit ? writer_buffer_write.addr : reader_buffer_read.addr;

        bba_ram_sp #(
            .Depth(WordDepth),
            .Width(WordWidth)
        ) u_ram (
            .clk_i  (clk_i),
            .req_i  (ram_req[buffer][block][half]),
            .we_i   (ram_we[buffer][block][half]),
            .addr_i (ram_addr),
            .wdata_i(writer_buffer_write.data[half]),
            .rdata_o(buffer_reader_rdata[buffer][block][half])
        );
      end
    end
  end

  // ===========================================================================
  // Reader
  // ===========================================================================
  bba_corner_reader u_reader (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .sequencer_reader_flush_i     (sequencer_corner_flush_i),
      .state_reader_full_i          (state_reader_full),
      .state_reader_full_buffer_i   (state_reader_full_buffer),
      .state_reader_full_desc_i     (state_reader_full_desc),
      .reader_state_release_o       (reader_state_release),
      .reader_state_release_buffer_o(reader_state_release_buffer),
      .reader_state_busy_o          (reader_state_busy),
      .reader_state_busy_buffer_o   (reader_state_busy_buffer),
      .reader_exponent_buffer_o     (reader_exponent_buffer),
      .reader_exponent_hyp_o        (reader_exponent_hyp),
      .exponent_reader_value_i      (exponent_reader_value),
      .reader_buffer_read_o         (reader_buffer_read),
      .buffer_reader_rdata_i        (buffer_reader_rdata),
      .detector_reader_map_busy_i   (detector_corner_map_busy_i),
      .reader_detector_map_take_o   (corner_detector_map_take_o),
      .reader_detector_map_record_o (corner_detector_map_record_o),
      .reader_fft_point_o           (corner_fft_point_o)
  );

endmodule
