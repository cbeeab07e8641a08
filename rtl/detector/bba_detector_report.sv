// =============================================================================
// bba_detector_report.sv : detector report register
// =============================================================================

module bba_detector_report
  import bba_pkg::*;
  import bba_detector_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic           sweep_report_valid_i,
    input  scan_summary_t  sweep_report_summary_i,
    input  sweep_outcome_t sweep_report_outcome_i,
    output logic           report_sweep_take_o,

    output detector_result_t report_sequencer_result_o,
    output logic             report_sequencer_valid_o,
    input  logic             sequencer_report_ready_i,

    input job_flush_t sequencer_report_flush_i
);

  detector_result_t result;
  detector_result_t result_q;
  logic             result_valid_q;
  logic             load;
  logic             flush;

  assign load = sweep_report_valid_i && (!result_valid_q || sequencer_report_ready_i);

  // A flush never names a job with a result. If one did, the result is
  // dropped, because the sequencer would never take it and every later sweep
  // would wait for the register.
  assign flush = result_valid_q && sequencer_report_flush_i.valid
              && (sequencer_report_flush_i.record == result_q.record);

  // ===========================================================================
  // Result fields
  // ===========================================================================
  always_comb begin
    result.record = sweep_report_summary_i.record;
    result.detect = sweep_report_outcome_i.detect;
    result.dwell_scale = sweep_report_summary_i.dwell_scale;
    result.crossings = sweep_report_outcome_i.crossings;
    result.peak.hyp = sweep_report_summary_i.peak.hyp;
    result.peak.bin = bit_reverse(sweep_report_summary_i.peak.position, sweep_report_summary_i.l32);
    result.peak.value = sweep_report_summary_i.peak.value;
    result.second.hyp = sweep_report_outcome_i.second.hyp;
    result.second.bin =
        bit_reverse(sweep_report_outcome_i.second.position, sweep_report_summary_i.l32);
    result.second.value = sweep_report_outcome_i.second.value;
    result.sum = sweep_report_summary_i.sum;
    result.floor_value = sweep_report_outcome_i.floor_value;
    result.neighbor = sweep_report_outcome_i.neighbor;
  end

  // ===========================================================================
  // Register
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else if (load) begin
      result_valid_q <= 1'b1;
    end else if (sequencer_report_ready_i || flush) begin
      result_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      result_q <= result;
    end
  end

  assign report_sweep_take_o       = load;
  assign report_sequencer_result_o = result_q;
  assign report_sequencer_valid_o  = result_valid_q;

endmodule
