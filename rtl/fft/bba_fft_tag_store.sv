// =============================================================================
// bba_fft_tag_store.sv : FFT frame tag slots
// =============================================================================

module bba_fft_tag_store
  import bba_pkg::*;
  import bba_fft_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       point_valid_i,
    input  frame_tag_t point_tag_i,
    output point_tag_t point_tag_o,
    input  point_tag_t spectrum_tag_i,
    output frame_tag_t spectrum_tag_o
);

  frame_fields_t [TagSlotCount-1:0] slot_fields_q;
  logic          [TagSlotWidth-1:0] frame_slot_q;
  logic          [TagSlotWidth-1:0] point_slot;
  logic                             frame_start;

  // ===========================================================================
  // Slot of each input point
  // ===========================================================================
  assign frame_start = point_valid_i && (point_tag_i.point == '0);
  assign point_slot  = frame_start ? frame_slot_q + 1'b1 : frame_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_slot_q <= '0;
    end else if (frame_start) begin
      frame_slot_q <= point_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_start) begin
      slot_fields_q[point_slot] <= '{
          record: point_tag_i.record,
          hyp: point_tag_i.hyp,
          exponent: point_tag_i.exponent,
          dwell_scale: point_tag_i.dwell_scale,
          l32: point_tag_i.l32
      };
    end
  end

  always_comb begin
    point_tag_o.slot          = point_slot;
    point_tag_o.point         = point_tag_i.point;
    point_tag_o.frame_first   = point_tag_i.frame_first;
    point_tag_o.frame_last    = point_tag_i.frame_last;
    point_tag_o.segment_first = point_tag_i.segment_first;
    point_tag_o.segment_last  = point_tag_i.segment_last;
  end

  // ===========================================================================
  // Full tag of each output point
  // ===========================================================================
  frame_fields_t spectrum_fields;

  always_comb begin
    spectrum_fields              = slot_fields_q[spectrum_tag_i.slot];
    spectrum_tag_o.record        = spectrum_fields.record;
    spectrum_tag_o.hyp           = spectrum_fields.hyp;
    spectrum_tag_o.point         = spectrum_tag_i.point;
    spectrum_tag_o.exponent      = spectrum_fields.exponent;
    spectrum_tag_o.dwell_scale   = spectrum_fields.dwell_scale;
    spectrum_tag_o.l32           = spectrum_fields.l32;
    spectrum_tag_o.frame_first   = spectrum_tag_i.frame_first;
    spectrum_tag_o.frame_last    = spectrum_tag_i.frame_last;
    spectrum_tag_o.segment_first = spectrum_tag_i.segment_first;
    spectrum_tag_o.segment_last  = spectrum_tag_i.segment_last;
  end

endmodule
