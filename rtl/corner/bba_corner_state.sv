// =============================================================================
// bba_corner_state.sv : buffer ownership, descriptors and read order
// =============================================================================

module bba_corner_state
  import bba_pkg::*;
  import bba_corner_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input job_flush_t sequencer_state_flush_i,

    // Writer requests
    input logic                                writer_state_take_i,
    input logic         [BufferIndexWidth-1:0] writer_state_take_buffer_i,
    input logic         [     RecordWidth-1:0] writer_state_take_record_i,
    input logic                                writer_state_handoff_i,
    input logic         [BufferIndexWidth-1:0] writer_state_handoff_buffer_i,
    input buffer_desc_t                        writer_state_handoff_desc_i,
    input logic                                writer_state_return_i,
    input logic         [BufferIndexWidth-1:0] writer_state_return_buffer_i,

    // Reader requests
    input logic                        reader_state_release_i,
    input logic [BufferIndexWidth-1:0] reader_state_release_buffer_i,
    input logic                        reader_state_busy_i,
    input logic [BufferIndexWidth-1:0] reader_state_busy_buffer_i,

    // Ownership
    output logic                                state_writer_free_o,
    output logic         [BufferIndexWidth-1:0] state_writer_free_buffer_o,
    output logic                                state_reader_full_o,
    output logic         [BufferIndexWidth-1:0] state_reader_full_buffer_o,
    output buffer_desc_t                        state_reader_full_desc_o
);

  // ===========================================================================
  // Ownership and descriptors
  // ===========================================================================
  buffer_state_e [     BufferCount-1:0] state_q;
  buffer_desc_t  [     BufferCount-1:0] desc_q;
  logic          [BufferIndexWidth-1:0] last_handoff_q;

  for (genvar buffer = 0; buffer < BufferCount; buffer++) begin : g_buffer
    logic flush_free;
    logic buffer_freed;

    // A flush frees a full buffer of its job at once. The buffer the reader
    // is on is freed by the reader after the frame in progress.
    assign flush_free = sequencer_state_flush_i.valid && state_q[buffer] == BufferRead &&
                        desc_q[buffer].record == sequencer_state_flush_i.record &&
                        !(reader_state_busy_i && reader_state_busy_buffer_i == buffer);

    assign buffer_freed = writer_state_return_i && writer_state_return_buffer_i == buffer ||
                          reader_state_release_i && reader_state_release_buffer_i == buffer ||
                          flush_free;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[buffer] <= BufferFree;
      end else if (writer_state_take_i && writer_state_take_buffer_i == buffer) begin
        state_q[buffer] <= BufferWrite;
      end else if (writer_state_handoff_i && writer_state_handoff_buffer_i == buffer) begin
        state_q[buffer] <= BufferRead;
      end else if (buffer_freed) begin
        state_q[buffer] <= BufferFree;
      end
    end

    // The owner's record is kept from the take on. A flush matches it on full
    // buffers only, as the writer returns the buffer it holds by itself.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        desc_q[buffer] <= '0;
      end else if (writer_state_take_i && writer_state_take_buffer_i == buffer) begin
        desc_q[buffer].record <= writer_state_take_record_i;
      end else if (writer_state_handoff_i && writer_state_handoff_buffer_i == buffer) begin
        desc_q[buffer] <= writer_state_handoff_desc_i;
      end
    end

  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_handoff_q <= '0;
    end else if (writer_state_handoff_i) begin
      last_handoff_q <= writer_state_handoff_buffer_i;
    end
  end

  // ===========================================================================
  // Free buffer for the writer, lowest index first
  // ===========================================================================
  always_comb begin
    state_writer_free_o        = 1'b0;
    state_writer_free_buffer_o = '0;
    for (int unsigned buffer = BufferCount; buffer > 0; buffer--) begin
      if (state_q[buffer-1] == BufferFree) begin
        state_writer_free_o        = 1'b1;
        state_writer_free_buffer_o = BufferIndexWidth'(buffer - 1);
      end
    end
  end

  // ===========================================================================
  // Full buffer for the reader, oldest handoff first
  // ===========================================================================
  // With two buffers, the one not handed over last is the older whenever both
  // are full.
  logic [BufferIndexWidth-1:0] older_buffer;

  assign older_buffer = ~last_handoff_q;

  always_comb begin
    state_reader_full_o        = 1'b0;
    state_reader_full_buffer_o = '0;
    if (state_q[older_buffer] == BufferRead) begin
      state_reader_full_o        = 1'b1;
      state_reader_full_buffer_o = older_buffer;
    end else if (state_q[last_handoff_q] == BufferRead) begin
      state_reader_full_o        = 1'b1;
      state_reader_full_buffer_o = last_handoff_q;
    end
  end

  assign state_reader_full_desc_o = desc_q[state_reader_full_buffer_o];

endmodule
