// =============================================================================
// bba_detector.sv : power, noncoherent map, detector and report register
// =============================================================================

module bba_detector
  import bba_pkg::*;
  import bba_detector_pkg::*;
#(
    parameter bit NeighborhoodEnable = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input spectrum_t  fft_detector_spectrum_i,
    input job_event_t ingress_detector_event_i,
    input job_flush_t sequencer_detector_flush_i,

    input  logic                   corner_detector_map_take_i,
    input  logic [RecordWidth-1:0] corner_detector_map_record_i,
    output logic                   detector_corner_map_busy_o,

    output logic             [   RecordWidth-1:0] detector_sequencer_record_o,
    input  logic             [ThresholdWidth-1:0] sequencer_detector_threshold_i,
    output detector_result_t                      detector_sequencer_result_o,
    output logic                                  detector_sequencer_result_valid_o,
    input  logic                                  sequencer_detector_result_ready_i,

    output power_cell_t detector_power_check_o,
    output final_cell_t detector_final_check_o
);

  // ===========================================================================
  // Dropped records
  // ===========================================================================
  spectrum_t                   drop_power_spectrum;
  logic      [RecordCount-1:0] drop_records;
  logic      [RecordCount-1:0] drop_token_records;

  bba_detector_drop u_drop (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .ingress_drop_event_i  (ingress_detector_event_i),
      .sequencer_drop_flush_i(sequencer_detector_flush_i),
      .fft_drop_spectrum_i   (fft_detector_spectrum_i),
      .drop_power_spectrum_o (drop_power_spectrum),
      .drop_records_o        (drop_records),
      .drop_token_records_o  (drop_token_records)
  );

  // ===========================================================================
  // Power
  // ===========================================================================
  logic                          power_accum_lookahead_valid;
  frame_tag_t                    power_accum_lookahead_tag;
  power_cell_t                   power_accum_cell;
  logic        [RecordCount-1:0] power_token_records;

  bba_power u_power (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .fft_power_spectrum_i         (drop_power_spectrum),
      .power_accum_lookahead_valid_o(power_accum_lookahead_valid),
      .power_accum_lookahead_tag_o  (power_accum_lookahead_tag),
      .power_accum_cell_o           (power_accum_cell),
      .power_token_records_o        (power_token_records)
  );

  assign detector_power_check_o = power_accum_cell;

  // ===========================================================================
  // Noncoherent accumulation and map
  // ===========================================================================
  map_access_t                      accum_map_read;
  map_access_t                      accum_map_write;
  map_word_t                        accum_map_wdata;
  map_word_t    [    BankCount-1:0] map_rdata;
  logic                             sweep_map_req;
  logic         [BankAddrWidth-1:0] sweep_map_addr;
  logic         [     ExpWidth-1:0] accum_sweep_exponent;
  final_point_t                     accum_scan_final;
  logic         [  RecordCount-1:0] accum_token_records;

  bba_nc_accum u_nc_accum (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .power_accum_lookahead_valid_i(power_accum_lookahead_valid),
      .power_accum_lookahead_tag_i  (power_accum_lookahead_tag),
      .power_accum_cell_i           (power_accum_cell),
      .accum_map_read_o             (accum_map_read),
      .accum_map_write_o            (accum_map_write),
      .accum_map_wdata_o            (accum_map_wdata),
      .map_accum_rdata_i            (map_rdata),
      .sweep_accum_row_i            (sweep_map_addr[BankAddrWidth-1:1]),
      .accum_sweep_exponent_o       (accum_sweep_exponent),
      .accum_scan_final_o           (accum_scan_final),
      .accum_token_records_o        (accum_token_records)
  );

  bba_nc_map u_nc_map (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .accum_map_read_i (accum_map_read),
      .accum_map_write_i(accum_map_write),
      .accum_map_wdata_i(accum_map_wdata),
      .sweep_map_req_i  (sweep_map_req),
      .sweep_map_addr_i (sweep_map_addr),
      .map_rdata_o      (map_rdata)
  );

  always_comb begin
    detector_final_check_o.valid    = accum_scan_final.valid;
    detector_final_check_o.record   = accum_scan_final.record;
    detector_final_check_o.hyp      = accum_scan_final.hyp;
    detector_final_check_o.position = accum_scan_final.position;
    detector_final_check_o.value    = accum_scan_final.value;
  end

  // ===========================================================================
  // Running scan and sweep
  // ===========================================================================
  logic           scan_sweep_start;
  scan_summary_t  scan_sweep_summary;
  logic           sweep_start;
  logic           sweep_report_valid;
  scan_summary_t  sweep_report_summary;
  sweep_outcome_t sweep_report_outcome;
  logic           sweep_discard;
  logic           sweep_kept;
  logic           sweep_take;
  logic           report_load;

  bba_detector_scan u_scan (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .accum_scan_final_i  (accum_scan_final),
      .scan_record_o       (detector_sequencer_record_o),
      .scan_sweep_start_o  (scan_sweep_start),
      .scan_sweep_summary_o(scan_sweep_summary)
  );

  // A flush never names a job past its last sample. If one did, its frames
  // still to come are dropped and its sweep never starts or, when already
  // under way, runs to its end with the result discarded. The map is then
  // released as usual.
  assign sweep_start   = scan_sweep_start && !drop_records[detector_sequencer_record_o];
  assign sweep_discard = sweep_report_valid && drop_records[sweep_report_summary.record];
  assign sweep_kept    = sweep_report_valid && !sweep_discard;
  assign sweep_take    = report_load || sweep_discard;

  bba_detector_sweep #(
      .NeighborhoodEnable(NeighborhoodEnable)
  ) u_sweep (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .scan_sweep_start_i         (sweep_start),
      .scan_sweep_summary_i       (scan_sweep_summary),
      .sequencer_sweep_threshold_i(sequencer_detector_threshold_i),
      .sweep_map_req_o            (sweep_map_req),
      .sweep_map_addr_o           (sweep_map_addr),
      .map_sweep_rdata_i          (map_rdata),
      .accum_sweep_exponent_i     (accum_sweep_exponent),
      .sweep_report_valid_o       (sweep_report_valid),
      .sweep_report_summary_o     (sweep_report_summary),
      .sweep_report_outcome_o     (sweep_report_outcome),
      .report_sweep_take_i        (sweep_take)
  );

  // ===========================================================================
  // Report register
  // ===========================================================================
  bba_detector_report u_report (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .sweep_report_valid_i     (sweep_kept),
      .sweep_report_summary_i   (sweep_report_summary),
      .sweep_report_outcome_i   (sweep_report_outcome),
      .report_sweep_take_o      (report_load),
      .report_sequencer_result_o(detector_sequencer_result_o),
      .report_sequencer_valid_o (detector_sequencer_result_valid_o),
      .sequencer_report_ready_i (sequencer_detector_result_ready_i),
      .sequencer_report_flush_i (sequencer_detector_flush_i)
  );

  // ===========================================================================
  // Map token
  // ===========================================================================
  // The token is released when the job's result moves to the report register.
  // A flush of the holder releases it once the holder's last map write has
  // been issued, so that no late write lands on the next job's first segment.
  // Nothing else of the flushed job is cleared, because the next job's first
  // segment writes every map word and row exponent without reading them, and
  // the scan restarts on its first final value.
  logic                   map_busy_q;
  logic [RecordWidth-1:0] map_record_q;
  logic                   map_flushed_q;
  logic                   sweep_active_q;
  logic [RecordCount-1:0] map_token_records;
  logic                   map_drained;
  logic                   map_release;

  assign map_token_records = drop_token_records | power_token_records | accum_token_records;
  assign map_drained = !map_token_records[map_record_q] && !sweep_active_q;
  assign map_release = sweep_take || (map_flushed_q && map_drained);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b0;
    end else if (sweep_start) begin
      sweep_active_q <= 1'b1;
    end else if (sweep_take) begin
      sweep_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_busy_q    <= 1'b0;
      map_record_q  <= '0;
      map_flushed_q <= 1'b0;
    end else if (corner_detector_map_take_i) begin
      map_busy_q    <= 1'b1;
      map_record_q  <= corner_detector_map_record_i;
      map_flushed_q <= drop_records[corner_detector_map_record_i];
    end else if (map_release) begin
      map_busy_q    <= 1'b0;
      map_flushed_q <= 1'b0;
    end else if (map_busy_q && drop_records[map_record_q]) begin
      map_flushed_q <= 1'b1;
    end
  end

  assign detector_corner_map_busy_o = map_busy_q;

endmodule
