// =============================================================================
// bba_corner_pkg.sv : corner-turn buffer geometry and descriptor
// =============================================================================

package bba_corner_pkg;

  import bba_pkg::*;

  // ===========================================================================
  // Buffer geometry
  // ===========================================================================
  localparam int unsigned BufferIndexWidth = 1;
  localparam int unsigned LaneIndexWidth = 4;
  localparam int unsigned HalfCount = 2;
  localparam int unsigned HalfLanes = LaneCount / HalfCount;
  localparam int unsigned HalfLaneWidth = 3;
  localparam int unsigned BlockCount = 3;
  localparam int unsigned BlockWidth = 2;
  localparam int unsigned BlockSlotWidth = 3;
  localparam int unsigned WordDepth = 256;
  localparam int unsigned WordAddrWidth = 8;
  localparam int unsigned DumpValueWidth = 2 * DumpWidth;
  localparam int unsigned WordWidth = HalfLanes * DumpValueWidth;
  localparam int unsigned MagnitudeWidth = DumpWidth - 1;
  localparam int unsigned LastHyp = HypCount - 1;
  localparam int unsigned LastSlot = SlotCount - 1;

  // ===========================================================================
  // Descriptor handed from the writer to the reader with a full buffer
  // ===========================================================================
  typedef struct packed {
    logic [RecordWidth-1:0]  record;
    logic [SegmentWidth-1:0] segment;
    logic                    l32;
    logic                    segment_last;
    logic [ExpWidth-1:0]     dwell_scale;
  } buffer_desc_t;

  // ===========================================================================
  // Write port, one slot of one dump into both lane halves
  // ===========================================================================
  typedef struct packed {
    logic                                valid;
    logic [BufferIndexWidth-1:0]         buffer;
    logic [BlockWidth-1:0]               block;
    logic [WordAddrWidth-1:0]            addr;
    logic [HalfCount-1:0][WordWidth-1:0] data;
  } buffer_write_t;

  // Read port, one word of one lane half
  typedef struct packed {
    logic                        valid;
    logic [BufferIndexWidth-1:0] buffer;
    logic [BlockWidth-1:0]       block;
    logic                        half;
    logic [WordAddrWidth-1:0]    addr;
  } buffer_read_t;

  // Exponent table update, one slot row of 16 hypotheses
  typedef struct packed {
    logic                               valid;
    logic [BufferIndexWidth-1:0]        buffer;
    logic [SlotWidth-1:0]               slot;
    logic                               first;
    logic [LaneCount-1:0][ExpWidth-1:0] exponent;
  } exponent_update_t;

  // Leading zeros of the larger component magnitude, 11 for a zero dump
  function automatic logic [ExpWidth-1:0] dump_exponent(input dump_value_t value);
    logic [MagnitudeWidth-1:0] magnitude_i;
    logic [MagnitudeWidth-1:0] magnitude_q;
    logic [MagnitudeWidth-1:0] magnitude_or;
    logic [      ExpWidth-1:0] exponent;
    magnitude_i  = MagnitudeWidth'(value.i[DumpWidth-1] ? -value.i : value.i);
    magnitude_q  = MagnitudeWidth'(value.q[DumpWidth-1] ? -value.q : value.q);
    magnitude_or = magnitude_i | magnitude_q;
    exponent     = ExpWidth'(ExpMax);
    for (int unsigned bit_index = 0; bit_index < MagnitudeWidth; bit_index++) begin
      if (magnitude_or[bit_index]) begin
        exponent = ExpWidth'(MagnitudeWidth - 1 - bit_index);
      end
    end
    return exponent;
  endfunction

endpackage
