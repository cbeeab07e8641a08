// =============================================================================
// bba_detector_scan.sv : running peak and cell sum
// =============================================================================

module bba_detector_scan
  import bba_pkg::*;
  import bba_detector_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input final_point_t accum_scan_final_i,

    output logic          [RecordWidth-1:0] scan_record_o,
    output logic                            scan_sweep_start_o,
    output scan_summary_t                   scan_sweep_summary_o
);

  localparam int unsigned HighWidth = SumWidth - CellWidth;

  final_point_t point;
  assign point = accum_scan_final_i;

  // ===========================================================================
  // Job fields and peak
  // ===========================================================================
  logic      [RecordWidth-1:0] record_q;
  logic                        l32_q;
  logic      [   ExpWidth-1:0] dwell_scale_q;
  map_cell_t                   peak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q      <= '0;
      l32_q         <= 1'b0;
      dwell_scale_q <= '0;
    end else if (point.valid && point.first) begin
      record_q      <= point.record;
      l32_q         <= point.l32;
      dwell_scale_q <= point.dwell_scale;
    end
  end

  // First maximum in scan order wins
  always_ff @(posedge clk_i) begin
    if (point.valid && (point.first || (point.value > peak_q.value))) begin
      peak_q.hyp      <= point.hyp;
      peak_q.position <= point.position;
      peak_q.value    <= point.value;
    end
  end

  // ===========================================================================
  // Sum
  // ===========================================================================
  // The carry out of the low part is added to the high part one cycle later,
  // so the sum is exact two cycles after the last point.
  logic [  CellWidth:0] sum_low_q;
  logic [HighWidth-1:0] sum_high_q;
  logic [CellWidth-1:0] sum_addend;

  assign sum_addend = point.valid ? point.value : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_low_q  <= '0;
      sum_high_q <= '0;
    end else if (point.valid && point.first) begin
      sum_low_q  <= (CellWidth + 1)'(point.value);
      sum_high_q <= '0;
    end else begin
      sum_low_q  <= (CellWidth + 1)'(sum_low_q[CellWidth-1:0]) + (CellWidth + 1)'(sum_addend);
      sum_high_q <= sum_high_q + HighWidth'(sum_low_q[CellWidth]);
    end
  end

  // ===========================================================================
  // Sweep start
  // ===========================================================================
  logic last_q1;
  logic last_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q1 <= 1'b0;
      last_q2 <= 1'b0;
    end else begin
      last_q1 <= point.valid && point.last;
      last_q2 <= last_q1;
    end
  end

  assign scan_record_o      = record_q;
  assign scan_sweep_start_o = last_q2;

  always_comb begin
    scan_sweep_summary_o.record      = record_q;
    scan_sweep_summary_o.l32         = l32_q;
    scan_sweep_summary_o.dwell_scale = dwell_scale_q;
    scan_sweep_summary_o.peak        = peak_q;
    scan_sweep_summary_o.sum         = {sum_high_q, sum_low_q[CellWidth-1:0]};
  end

endmodule
