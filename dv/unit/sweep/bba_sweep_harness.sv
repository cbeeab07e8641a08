// =============================================================================
// bba_sweep_harness.sv : sweep, scan and report around a loadable map
// =============================================================================

module bba_sweep_harness
  import bba_pkg::*;
  import bba_detector_pkg::*;
#(
    parameter bit NeighborhoodEnable = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     load_word_valid_i,
    input logic                     load_bank_i,
    input logic [BankAddrWidth-1:0] load_addr_i,
    input logic [    WordWidth-1:0] load_word_i,
    input logic                     load_exponent_valid_i,
    input logic [     HypWidth-1:0] load_row_i,
    input logic [     ExpWidth-1:0] load_exponent_i,

    input logic                   final_valid_i,
    input logic                   final_first_i,
    input logic                   final_last_i,
    input logic                   final_l32_i,
    input logic [   ExpWidth-1:0] final_dwell_scale_i,
    input logic [RecordWidth-1:0] final_record_i,
    input logic [   HypWidth-1:0] final_hyp_i,
    input logic [ PointWidth-1:0] final_position_i,
    input logic [  CellWidth-1:0] final_value_i,

    output logic [   RecordWidth-1:0] threshold_record_o,
    input  logic [ThresholdWidth-1:0] threshold_i,

    output logic                               result_valid_o,
    input  logic                               result_ready_i,
    output logic [            RecordWidth-1:0] result_record_o,
    output logic                               result_detect_o,
    output logic [               ExpWidth-1:0] result_dwell_scale_o,
    output logic [             CrossWidth-1:0] result_crossings_o,
    output logic [               HypWidth-1:0] result_peak_hyp_o,
    output logic [             PointWidth-1:0] result_peak_bin_o,
    output logic [              CellWidth-1:0] result_peak_value_o,
    output logic [               HypWidth-1:0] result_second_hyp_o,
    output logic [             PointWidth-1:0] result_second_bin_o,
    output logic [              CellWidth-1:0] result_second_value_o,
    output logic [               SumWidth-1:0] result_sum_o,
    output logic [              CellWidth-1:0] result_floor_o,
    output logic [NeighborCount*CellWidth-1:0] result_neighbor_o,
    output logic                               sweep_busy_o
);

  // ===========================================================================
  // Map, written through the accumulator's write port
  // ===========================================================================
  map_access_t                     load_access;
  map_word_t   [    BankCount-1:0] map_rdata;
  logic                            sweep_map_req;
  logic        [BankAddrWidth-1:0] sweep_map_addr;

  assign load_access.req  = load_word_valid_i;
  assign load_access.bank = load_bank_i;
  assign load_access.addr = load_addr_i;

  bba_nc_map u_nc_map (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .accum_map_read_i ('0),
      .accum_map_write_i(load_access),
      .accum_map_wdata_i(map_word_t'(load_word_i)),
      .sweep_map_req_i  (sweep_map_req),
      .sweep_map_addr_i (sweep_map_addr),
      .map_rdata_o      (map_rdata)
  );

  // Row exponents
  logic [ExpWidth-1:0] row_exponent_q[HypCount];
  logic [ExpWidth-1:0] sweep_exponent_q;

  always_ff @(posedge clk_i) begin
    if (load_exponent_valid_i) begin
      row_exponent_q[load_row_i] <= load_exponent_i;
    end
    sweep_exponent_q <= row_exponent_q[sweep_map_addr[BankAddrWidth-1:1]];
  end

  // ===========================================================================
  // Scan, sweep and report
  // ===========================================================================
  final_point_t     final_point;
  logic             scan_sweep_start;
  scan_summary_t    scan_sweep_summary;
  logic             sweep_report_valid;
  scan_summary_t    sweep_report_summary;
  sweep_outcome_t   sweep_report_outcome;
  logic             report_take;
  detector_result_t result;

  always_comb begin
    final_point.valid       = final_valid_i;
    final_point.first       = final_first_i;
    final_point.last        = final_last_i;
    final_point.l32         = final_l32_i;
    final_point.dwell_scale = final_dwell_scale_i;
    final_point.record      = final_record_i;
    final_point.hyp         = final_hyp_i;
    final_point.position    = final_position_i;
    final_point.value       = final_value_i;
  end

  bba_detector_scan u_scan (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .accum_scan_final_i  (final_point),
      .scan_record_o       (threshold_record_o),
      .scan_sweep_start_o  (scan_sweep_start),
      .scan_sweep_summary_o(scan_sweep_summary)
  );

  bba_detector_sweep #(
      .NeighborhoodEnable(NeighborhoodEnable)
  ) u_sweep (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .scan_sweep_start_i         (scan_sweep_start),
      .scan_sweep_summary_i       (scan_sweep_summary),
      .sequencer_sweep_threshold_i(threshold_i),
      .sweep_map_req_o            (sweep_map_req),
      .sweep_map_addr_o           (sweep_map_addr),
      .map_sweep_rdata_i          (map_rdata),
      .accum_sweep_exponent_i     (sweep_exponent_q),
      .sweep_report_valid_o       (sweep_report_valid),
      .sweep_report_summary_o     (sweep_report_summary),
      .sweep_report_outcome_o     (sweep_report_outcome),
      .report_sweep_take_i        (report_take)
  );

  bba_detector_report u_report (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .sweep_report_valid_i     (sweep_report_valid),
      .sweep_report_summary_i   (sweep_report_summary),
      .sweep_report_outcome_i   (sweep_report_outcome),
      .report_sweep_take_o      (report_take),
      .report_sequencer_result_o(result),
      .report_sequencer_valid_o (result_valid_o),
      .sequencer_report_ready_i (result_ready_i),
      .sequencer_report_flush_i ('0)
  );

  // ===========================================================================
  // Flat result
  // ===========================================================================
  assign result_record_o       = result.record;
  assign result_detect_o       = result.detect;
  assign result_dwell_scale_o  = result.dwell_scale;
  assign result_crossings_o    = result.crossings;
  assign result_peak_hyp_o     = result.peak.hyp;
  assign result_peak_bin_o     = result.peak.bin;
  assign result_peak_value_o   = result.peak.value;
  assign result_second_hyp_o   = result.second.hyp;
  assign result_second_bin_o   = result.second.bin;
  assign result_second_value_o = result.second.value;
  assign result_sum_o          = result.sum;
  assign result_floor_o        = result.floor_value;
  assign result_neighbor_o     = result.neighbor;
  assign sweep_busy_o          = sweep_map_req;

endmodule
