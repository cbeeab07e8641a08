// =============================================================================
// bba_correlator.sv : 16 x 24 integrate-and-dump correlator bank
// =============================================================================

module bba_correlator
  import bba_pkg::*;
#(
    parameter bit SecondaryEnable = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input sweep_t     ingress_correlator_sweep_i,
    input code_bits_t window_correlator_bits_i,

    output dump_t correlator_corner_dump_o
);

  typedef struct packed {
    logic signed [AccWidth-1:0] i;
    logic signed [AccWidth-1:0] q;
  } acc_value_t;

  localparam logic signed [DumpWidth-1:0] DumpPeak = DumpWidth'(DumpMax);
  localparam logic signed [AccWidth-1:0] AccPeak = AccWidth'(DumpMax);
  localparam logic signed [AccWidth-1:0] AccFloor = -AccWidth'(DumpMax);

  logic                                          sweep_valid_q;
  sweep_t                                        sweep_q;
  logic                                          unused_sweep_valid;
  acc_value_t  [   LaneCount-1:0]                acc_base;
  acc_value_t  [   SlotCount-1:0][LaneCount-1:0] acc_q;
  acc_value_t  [   LaneCount-1:0]                acc_sum;
  logic signed [    AccWidth-1:0]                round_bias;
  logic signed [    AccWidth-1:0]                sample_i;
  logic signed [    AccWidth-1:0]                sample_q;

  logic                                          dump_valid_q;
  logic        [   SlotWidth-1:0]                dump_slot_q;
  logic        [ RecordWidth-1:0]                dump_record_q;
  logic        [  PointWidth-1:0]                dump_index_q;
  logic        [SegmentWidth-1:0]                dump_segment_q;
  logic                                          dump_segment_last_q;
  logic                                          dump_l32_q;
  logic        [  ShiftWidth-1:0]                dump_shift_q;
  acc_value_t  [   LaneCount-1:0]                dump_sum_q;
  logic        [   LaneCount-1:0]                dump_negate_q;
  logic                                          out_valid_q;
  logic        [   SlotWidth-1:0]                out_slot_q;
  logic        [ RecordWidth-1:0]                out_record_q;
  logic        [  PointWidth-1:0]                out_index_q;
  logic        [SegmentWidth-1:0]                out_segment_q;
  logic                                          out_segment_last_q;
  logic                                          out_l32_q;
  dump_value_t [   LaneCount-1:0]                out_lane_q;

  // ===========================================================================
  // Sweep register, aligned with the code bits
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_valid_q <= 1'b0;
    end else begin
      sweep_valid_q <= ingress_correlator_sweep_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ingress_correlator_sweep_i.valid) begin
      sweep_q <= ingress_correlator_sweep_i;
    end
  end

  assign unused_sweep_valid = sweep_q.valid ^ sweep_q.job_first ^ sweep_q.job_last;

  // ===========================================================================
  // Accumulate, one slot of 16 lanes per cycle
  // ===========================================================================
  // The rounding offset of the dump enters with the first sample, so the
  // dump needs no adder of its own. A full sum of 511 x 32 plus the offset
  // still fits the accumulator.
  always_comb begin
    case (sweep_q.shift)
      2'd1:    round_bias = AccWidth'(1);
      2'd2:    round_bias = AccWidth'(2);
      2'd3:    round_bias = AccWidth'(4);
      default: round_bias = '0;
    endcase
  end

  assign sample_i = AccWidth'(sweep_q.i);
  assign sample_q = AccWidth'(sweep_q.q);

  // Chip 1 subtracts, as the complement plus a carry in
  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      acc_base[lane] = sweep_q.dump_first ? {round_bias, round_bias} : acc_q[0][lane];
      if (window_correlator_bits_i.code[lane]) begin
        acc_sum[lane].i = acc_base[lane].i + ~sample_i + 1'b1;
        acc_sum[lane].q = acc_base[lane].q + ~sample_q + 1'b1;
      end else begin
        acc_sum[lane].i = acc_base[lane].i + sample_i;
        acc_sum[lane].q = acc_base[lane].q + sample_q;
      end
    end
  end

  // The bank rotates by one slot per sweep cycle, so slot s is always at the
  // head when the sweep is in slot s.
  always_ff @(posedge clk_i) begin
    if (sweep_valid_q) begin
      acc_q <= {acc_sum, acc_q[SlotCount-1:1]};
    end
  end

  // ===========================================================================
  // Dump capture
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_valid_q <= 1'b0;
    end else begin
      dump_valid_q <= sweep_valid_q && sweep_q.dump_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sweep_valid_q && sweep_q.dump_last) begin
      dump_slot_q <= sweep_q.slot;
      dump_record_q <= sweep_q.record;
      dump_index_q <= sweep_q.dump;
      dump_segment_q <= sweep_q.segment;
      dump_segment_last_q <= sweep_q.segment_last;
      dump_l32_q <= sweep_q.l32;
      dump_shift_q <= sweep_q.shift;
      dump_sum_q <= acc_sum;
      dump_negate_q <= (SecondaryEnable && sweep_q.sec_wipe) ? window_correlator_bits_i.sec : '0;
    end
  end

  // ===========================================================================
  // Shift, saturate and wipe
  // ===========================================================================
  function automatic logic signed [DumpWidth-1:0] dump_round(
      input logic signed [AccWidth-1:0] biased, input logic [ShiftWidth-1:0] shift,
      input logic negate);
    logic signed [ AccWidth-1:0] shifted;
    logic signed [DumpWidth-1:0] limited;
    shifted = biased >>> shift;
    if (shifted > AccPeak) begin
      limited = DumpPeak;
    end else if (shifted < AccFloor) begin
      limited = -DumpPeak;
    end else begin
      limited = shifted[DumpWidth-1:0];
    end
    return negate ? -limited : limited;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q        <= 1'b0;
      out_slot_q         <= '0;
      out_record_q       <= '0;
      out_index_q        <= '0;
      out_segment_q      <= '0;
      out_segment_last_q <= 1'b0;
      out_l32_q          <= 1'b0;
    end else begin
      out_valid_q <= dump_valid_q;
      if (dump_valid_q) begin
        out_slot_q         <= dump_slot_q;
        out_record_q       <= dump_record_q;
        out_index_q        <= dump_index_q;
        out_segment_q      <= dump_segment_q;
        out_segment_last_q <= dump_segment_last_q;
        out_l32_q          <= dump_l32_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dump_valid_q) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        out_lane_q[lane].i <= dump_round(dump_sum_q[lane].i, dump_shift_q, dump_negate_q[lane]);
        out_lane_q[lane].q <= dump_round(dump_sum_q[lane].q, dump_shift_q, dump_negate_q[lane]);
      end
    end
  end

  always_comb begin
    correlator_corner_dump_o.valid        = out_valid_q;
    correlator_corner_dump_o.slot         = out_slot_q;
    correlator_corner_dump_o.lane         = out_lane_q;
    correlator_corner_dump_o.record       = out_record_q;
    correlator_corner_dump_o.dump         = out_index_q;
    correlator_corner_dump_o.segment      = out_segment_q;
    correlator_corner_dump_o.segment_last = out_segment_last_q;
    correlator_corner_dump_o.l32          = out_l32_q;
  end

endmodule
