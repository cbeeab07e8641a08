// =============================================================================
// bba_detector_sweep.sv : final map sweep for crossings and second peak
// =============================================================================

module bba_detector_sweep
  import bba_pkg::*;
  import bba_detector_pkg::*;
#(
    parameter bit NeighborhoodEnable = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                               scan_sweep_start_i,
    input scan_summary_t                      scan_sweep_summary_i,
    input logic          [ThresholdWidth-1:0] sequencer_sweep_threshold_i,

    output logic                          sweep_map_req_o,
    output logic      [BankAddrWidth-1:0] sweep_map_addr_o,
    input  map_word_t [    BankCount-1:0] map_sweep_rdata_i,
    input  logic      [     ExpWidth-1:0] accum_sweep_exponent_i,

    output logic           sweep_report_valid_o,
    output scan_summary_t  sweep_report_summary_o,
    output sweep_outcome_t sweep_report_outcome_o,
    input  logic           report_sweep_take_i
);

  localparam int unsigned CountWidth = HypWidth + 1;
  localparam int unsigned PositionCount = 1 << PointWidth;
  localparam int unsigned PopWidth = SweepLaneWidth + 1;
  localparam int unsigned NearSpan = 3;
  localparam logic [CountWidth-1:0] LastCount16 = CountWidth'(HypCount - 1);
  localparam logic [CountWidth-1:0] LastCount32 = CountWidth'(2 * HypCount - 1);

  // ===========================================================================
  // Control
  // ===========================================================================
  typedef enum logic [2:0] {
    SweepIdle    = 3'd0,
    SweepPrepare = 3'd1,
    SweepRead    = 3'd2,
    SweepDrain   = 3'd3,
    SweepHold    = 3'd4
  } sweep_state_e;

  sweep_state_e                   state_q;
  logic          [CountWidth-1:0] count_q;
  scan_summary_t                  summary_q;
  logic                           read_last;
  logic                           pipeline_busy;

  logic                           threshold_ready;
  logic          [LimitWidth-1:0] threshold_limit;
  logic                           threshold_detect;
  logic          [ CellWidth-1:0] threshold_floor;

  assign read_last = (count_q == (summary_q.l32 ? LastCount32 : LastCount16));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SweepIdle;
      count_q <= '0;
    end else begin
      case (state_q)
        SweepIdle: begin
          if (scan_sweep_start_i) begin
            state_q <= SweepPrepare;
          end
        end
        SweepPrepare: begin
          count_q <= '0;
          if (threshold_ready) begin
            state_q <= SweepRead;
          end
        end
        SweepRead: begin
          count_q <= count_q + 1'b1;
          if (read_last) begin
            state_q <= SweepDrain;
          end
        end
        SweepDrain: begin
          if (!pipeline_busy) begin
            state_q <= SweepHold;
          end
        end
        SweepHold: begin
          if (report_sweep_take_i) begin
            state_q <= SweepIdle;
          end
        end
        default: state_q <= SweepIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == SweepIdle) && scan_sweep_start_i) begin
      summary_q <= scan_sweep_summary_i;
    end
  end

  // ===========================================================================
  // Threshold
  // ===========================================================================
  bba_detector_threshold u_threshold (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .sweep_threshold_start_i ((state_q == SweepIdle) && scan_sweep_start_i),
      .sweep_threshold_mult_i  (sequencer_sweep_threshold_i),
      .sweep_threshold_sum_i   (scan_sweep_summary_i.sum),
      .sweep_threshold_l32_i   (scan_sweep_summary_i.l32),
      .sweep_threshold_peak_i  (scan_sweep_summary_i.peak.value),
      .threshold_sweep_ready_o (threshold_ready),
      .threshold_sweep_limit_o (threshold_limit),
      .threshold_sweep_detect_o(threshold_detect),
      .threshold_sweep_floor_o (threshold_floor)
  );

  // ===========================================================================
  // Peak neighborhood
  // ===========================================================================
  logic [       HypWidth:0]                 peak_hyp_wide;
  logic [   PointWidth-1:0]                 peak_bin;
  logic [     NearSpan-1:0][PointWidth-1:0] near_position;
  logic [     NearSpan-1:0][    HypWidth:0] near_hyp_q;
  logic [PositionCount-1:0]                 near_mask_q;
  logic                                     limit_over_q;
  logic [  TripleWidth-1:0]                 limit_low_q;

  assign peak_hyp_wide = {1'b0, summary_q.peak.hyp};
  assign peak_bin      = bit_reverse(summary_q.peak.position, summary_q.l32);

  always_comb begin
    for (int unsigned offset = 0; offset < NearSpan; offset++) begin
      logic [PointWidth-1:0] bin;
      bin = peak_bin + PointWidth'(offset) - PointWidth'(1);
      if (!summary_q.l32) begin
        bin[PointWidth-1] = 1'b0;
      end
      near_position[offset] = bit_reverse(bin, summary_q.l32);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == SweepPrepare) begin
      near_mask_q <= '0;
      for (int unsigned offset = 0; offset < NearSpan; offset++) begin
        near_hyp_q[offset]                 <= peak_hyp_wide + (HypWidth + 1)'(offset) - 1'b1;
        near_mask_q[near_position[offset]] <= 1'b1;
      end
      limit_over_q <= |threshold_limit[LimitWidth-1:TripleWidth];
      limit_low_q  <= threshold_limit[TripleWidth-1:0];
    end
  end

  // ===========================================================================
  // Map read
  // ===========================================================================
  logic                read_half;
  logic [HypWidth-1:0] read_row;

  assign read_row = summary_q.l32 ? count_q[CountWidth-1:1] : count_q[HypWidth-1:0];
  assign read_half = summary_q.l32 && count_q[0];

  assign sweep_map_req_o = (state_q == SweepRead);
  assign sweep_map_addr_o = {read_row, read_half};

  logic                read_valid_q1;
  logic [HypWidth-1:0] read_row_q1;
  logic                read_half_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q1 <= 1'b0;
    end else begin
      read_valid_q1 <= sweep_map_req_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sweep_map_req_o) begin
      read_row_q1  <= read_row;
      read_half_q1 <= read_half;
    end
  end

  // ===========================================================================
  // Capture
  // ===========================================================================
  logic                        read_valid_q2;
  logic         [HypWidth-1:0] read_row_q2;
  logic                        read_half_q2;
  sweep_cells_t                cells_q2;
  logic         [ExpWidth-1:0] shift_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q2 <= 1'b0;
    end else begin
      read_valid_q2 <= read_valid_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q1) begin
      read_row_q2  <= read_row_q1;
      read_half_q2 <= read_half_q1;
      cells_q2     <= {map_sweep_rdata_i[1], map_sweep_rdata_i[0]};
      shift_q2     <= accum_sweep_exponent_i - summary_q.dwell_scale;
    end
  end

  // ===========================================================================
  // Alignment to the dwell scale
  // ===========================================================================
  logic                        read_valid_q3;
  logic         [HypWidth-1:0] read_row_q3;
  logic                        read_half_q3;
  sweep_cells_t                final_q3;
  logic         [NearSpan-1:0] near_row_q3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q3 <= 1'b0;
    end else begin
      read_valid_q3 <= read_valid_q2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q2) begin
      read_row_q3  <= read_row_q2;
      read_half_q3 <= read_half_q2;
      for (int unsigned index = 0; index < SweepCells; index++) begin
        final_q3[index] <= cells_q2[index] >> {shift_q2, 1'b0};
      end
      for (int unsigned offset = 0; offset < NearSpan; offset++) begin
        near_row_q3[offset] <= ({1'b0, read_row_q2} == near_hyp_q[offset]);
      end
    end
  end

  // ===========================================================================
  // Triple values and the first half of the maximum tree
  // ===========================================================================
  typedef struct packed {
    logic                      valid;
    logic [SweepLaneWidth-1:0] lane;
    logic [CellWidth-1:0]      value;
  } candidate_t;

  function automatic candidate_t pick(input candidate_t left, input candidate_t right);
    if (right.valid && (!left.valid || (right.value > left.value))) return right;
    return left;
  endfunction

  candidate_t [  SweepCells-1:0] leaf;
  candidate_t [SweepCells/2-1:0] level1;
  candidate_t [SweepCells/4-1:0] level2;

  always_comb begin
    for (int unsigned index = 0; index < SweepCells; index++) begin
      logic [PointWidth-1:0] position;
      position          = {read_half_q3, SweepLaneWidth'(index)};
      leaf[index].valid = !(|near_row_q3 && near_mask_q[position]);
      leaf[index].lane  = SweepLaneWidth'(index);
      leaf[index].value = final_q3[index];
    end
    for (int unsigned pair = 0; pair < SweepCells / 2; pair++) begin
      level1[pair] = pick(leaf[2*pair], leaf[2*pair+1]);
    end
    for (int unsigned pair = 0; pair < SweepCells / 4; pair++) begin
      level2[pair] = pick(level1[2*pair], level1[2*pair+1]);
    end
  end

  logic                                           read_valid_q4;
  logic       [    HypWidth-1:0]                  read_row_q4;
  logic                                           read_half_q4;
  logic       [  SweepCells-1:0][TripleWidth-1:0] triple_q4;
  candidate_t [SweepCells/4-1:0]                  level2_q4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q4 <= 1'b0;
    end else begin
      read_valid_q4 <= read_valid_q3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q3) begin
      read_row_q4  <= read_row_q3;
      read_half_q4 <= read_half_q3;
      level2_q4    <= level2;
      for (int unsigned index = 0; index < SweepCells; index++) begin
        triple_q4[index] <= TripleWidth'(final_q3[index]) + (TripleWidth'(final_q3[index]) << 1);
      end
    end
  end

  // ===========================================================================
  // Crossings and the second half of the maximum tree
  // ===========================================================================
  candidate_t [1:0] level3;
  candidate_t       level4;

  always_comb begin
    level3[0] = pick(level2_q4[0], level2_q4[1]);
    level3[1] = pick(level2_q4[2], level2_q4[3]);
    level4    = pick(level3[0], level3[1]);
  end

  logic                        read_valid_q5;
  logic       [  HypWidth-1:0] read_row_q5;
  logic                        read_half_q5;
  logic       [SweepCells-1:0] cross_q5;
  candidate_t                  best_q5;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q5 <= 1'b0;
    end else begin
      read_valid_q5 <= read_valid_q4;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q4) begin
      read_row_q5  <= read_row_q4;
      read_half_q5 <= read_half_q4;
      best_q5      <= level4;
      for (int unsigned index = 0; index < SweepCells; index++) begin
        cross_q5[index] <= !limit_over_q && (triple_q4[index] > limit_low_q);
      end
    end
  end

  // ===========================================================================
  // Counts and second peak
  // ===========================================================================
  logic      [  PopWidth-1:0] cross_count;
  logic      [CrossWidth-1:0] crossings_q;
  logic                       second_valid_q;
  map_cell_t                  second_q;

  always_comb begin
    cross_count = '0;
    for (int unsigned index = 0; index < SweepCells; index++) begin
      cross_count = cross_count + PopWidth'(cross_q5[index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossings_q    <= '0;
      second_valid_q <= 1'b0;
      second_q       <= '0;
    end else if (state_q == SweepPrepare) begin
      crossings_q    <= '0;
      second_valid_q <= 1'b0;
      second_q       <= '0;
    end else if (read_valid_q5) begin
      crossings_q <= crossings_q + CrossWidth'(cross_count);
      if (best_q5.valid && (!second_valid_q || (best_q5.value > second_q.value))) begin
        second_valid_q    <= 1'b1;
        second_q.hyp      <= read_row_q5;
        second_q.position <= {read_half_q5, best_q5.lane};
        second_q.value    <= best_q5.value;
      end
    end
  end

  assign pipeline_busy = read_valid_q1 || read_valid_q2 || read_valid_q3 || read_valid_q4
                      || read_valid_q5;

  // ===========================================================================
  // Neighborhood
  // ===========================================================================
  logic [NeighborCount-1:0][CellWidth-1:0] neighbor;

  if (NeighborhoodEnable) begin : g_neighborhood
    logic [NearSpan-1:0][PointWidth-1:0] near_position_q;
    logic [NeighborCount-1:0][CellWidth-1:0] neighbor_q;

    always_ff @(posedge clk_i) begin
      if (state_q == SweepPrepare) begin
        near_position_q <= near_position;
      end
    end

    always_ff @(posedge clk_i) begin
      if (state_q == SweepPrepare) begin
        neighbor_q <= '0;
      end else if (read_valid_q3) begin
        for (int unsigned hyp_offset = 0; hyp_offset < NearSpan; hyp_offset++) begin
          for (int unsigned bin_offset = 0; bin_offset < NearSpan; bin_offset++) begin
            if (near_row_q3[hyp_offset]
                && (near_position_q[bin_offset][PointWidth-1] == read_half_q3)) begin
              neighbor_q[NearSpan*hyp_offset+bin_offset] <=
                  final_q3[near_position_q[bin_offset][SweepLaneWidth-1:0]];
            end
          end
        end
      end
    end

    assign neighbor = neighbor_q;
  end else begin : g_no_neighborhood
    assign neighbor = '0;
  end

  // ===========================================================================
  // Outcome
  // ===========================================================================
  assign sweep_report_valid_o   = (state_q == SweepHold);
  assign sweep_report_summary_o = summary_q;

  always_comb begin
    sweep_report_outcome_o.detect      = threshold_detect;
    sweep_report_outcome_o.crossings   = crossings_q;
    sweep_report_outcome_o.second      = second_q;
    sweep_report_outcome_o.floor_value = threshold_floor;
    sweep_report_outcome_o.neighbor    = neighbor;
  end

endmodule
