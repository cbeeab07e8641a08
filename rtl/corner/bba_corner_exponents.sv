// =============================================================================
// bba_corner_exponents.sv : block exponent tables of both buffers
// =============================================================================

module bba_corner_exponents
  import bba_pkg::*;
  import bba_corner_pkg::*;
(
    input logic clk_i,

    input exponent_update_t writer_exponent_update_i,

    input  logic [BufferIndexWidth-1:0] reader_exponent_buffer_i,
    input  logic [        HypWidth-1:0] reader_exponent_hyp_i,
    output logic [        ExpWidth-1:0] exponent_reader_value_o
);

  // ===========================================================================
  // Tables, one row of 16 hypotheses per slot
  // ===========================================================================
  typedef logic [LaneCount-1:0][ExpWidth-1:0] exponent_row_t;

  exponent_row_t    [SlotCount-1:0] table_q     [BufferCount];
  exponent_row_t                    row_current;
  exponent_row_t                    row_next;
  exponent_update_t                 update;

  assign update = writer_exponent_update_i;

  // Slots 24 to 31 do not exist, so the row is picked by compare
  always_comb begin
    row_current = '0;
    for (int unsigned slot = 0; slot < SlotCount; slot++) begin
      if (update.slot == SlotWidth'(slot)) begin
        row_current = table_q[update.buffer][slot];
      end
    end
  end

  // Smallest exponent over the segment's dumps, taken fresh on dump 0
  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
    assign row_next[lane] = (update.first || update.exponent[lane] < row_current[lane]) ?
                            update.exponent[lane] : row_current[lane];
  end

  always_ff @(posedge clk_i) begin
    if (update.valid) begin
      table_q[update.buffer][update.slot] <= row_next;
    end
  end

  // ===========================================================================
  // Lookup for the reader
  // ===========================================================================
  logic          [SlotWidth-1:0] read_slot;
  exponent_row_t                 read_row;

  assign read_slot = reader_exponent_hyp_i[HypWidth-1-:SlotWidth];

  always_comb begin
    read_row = '0;
    for (int unsigned slot = 0; slot < SlotCount; slot++) begin
      if (read_slot == SlotWidth'(slot)) begin
        read_row = table_q[reader_exponent_buffer_i][slot];
      end
    end
  end

  assign exponent_reader_value_o = read_row[reader_exponent_hyp_i[LaneIndexWidth-1:0]];

endmodule
