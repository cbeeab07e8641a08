// =============================================================================
// bba_detector_drop.sv : record drop mask and frame gate
// =============================================================================

module bba_detector_drop
  import bba_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input job_event_t ingress_drop_event_i,
    input job_flush_t sequencer_drop_flush_i,

    input  spectrum_t fft_drop_spectrum_i,
    output spectrum_t drop_power_spectrum_o,

    output logic [RecordCount-1:0] drop_records_o,
    output logic [RecordCount-1:0] drop_token_records_o
);

  // ===========================================================================
  // Drop mask
  // ===========================================================================
  // A record is dropped from the cycle of its flush, so the mask is bypassed
  // by the flush in that cycle.
  logic [RecordCount-1:0] mask_q;
  logic [RecordCount-1:0] flush_records;
  logic [RecordCount-1:0] start_records;

  for (genvar record = 0; record < RecordCount; record++) begin : g_record
    assign flush_records[record] = sequencer_drop_flush_i.valid
                                && (sequencer_drop_flush_i.record == RecordWidth'(record));
    assign start_records[record] = ingress_drop_event_i.start
                                && (ingress_drop_event_i.record == RecordWidth'(record));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q[record] <= 1'b0;
      end else if (flush_records[record]) begin
        mask_q[record] <= 1'b1;
      end else if (start_records[record]) begin
        mask_q[record] <= 1'b0;
      end
    end
  end

  assign drop_records_o = mask_q | flush_records;

  // ===========================================================================
  // Frame gate
  // ===========================================================================
  // Frames are kept or dropped whole, decided on their first point. A frame
  // under way when its record is flushed runs to its end, so every map word
  // read for it is written back and its row exponent follows its cells.
  spectrum_t                   spectrum;
  logic                        frame_keep;
  logic                        open_q;
  logic      [RecordWidth-1:0] open_record_q;

  assign spectrum = fft_drop_spectrum_i;

  always_comb begin
    if (spectrum.tag.frame_first) begin
      frame_keep = !drop_records_o[spectrum.tag.record];
    end else begin
      frame_keep = open_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      open_record_q <= '0;
    end else if (spectrum.valid && spectrum.tag.frame_first) begin
      open_q        <= frame_keep && !spectrum.tag.frame_last;
      open_record_q <= spectrum.tag.record;
    end else if (spectrum.valid && spectrum.tag.frame_last) begin
      open_q <= 1'b0;
    end
  end

  always_comb begin
    drop_power_spectrum_o       = spectrum;
    drop_power_spectrum_o.valid = spectrum.valid && frame_keep;
  end

  // Record of a kept frame whose later points are still to come
  for (genvar record = 0; record < RecordCount; record++) begin : g_open
    assign drop_token_records_o[record] = open_q && (open_record_q == RecordWidth'(record));
  end

  logic unused_event;
  assign unused_event = ^{ingress_drop_event_i.late, ingress_drop_event_i.last,
                          ingress_drop_event_i.stopped, ingress_drop_event_i.sample_index};

endmodule
