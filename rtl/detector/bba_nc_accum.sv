// =============================================================================
// bba_nc_accum.sv : noncoherent map update with row exponents
// =============================================================================

module bba_nc_accum
  import bba_pkg::*;
  import bba_detector_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        power_accum_lookahead_valid_i,
    input frame_tag_t  power_accum_lookahead_tag_i,
    input power_cell_t power_accum_cell_i,

    output map_access_t                 accum_map_read_o,
    output map_access_t                 accum_map_write_o,
    output map_word_t                   accum_map_wdata_o,
    input  map_word_t   [BankCount-1:0] map_accum_rdata_i,

    input  logic [HypWidth-1:0] sweep_accum_row_i,
    output logic [ExpWidth-1:0] accum_sweep_exponent_o,

    output final_point_t accum_scan_final_o,

    output logic [RecordCount-1:0] accum_token_records_o
);

  localparam logic [HypWidth-1:0] LastHyp = HypWidth'(HypCount - 1);

  // ===========================================================================
  // Word reads ahead of the points
  // ===========================================================================
  // The lookahead tag is two cycles ahead of its contribution, so a word read
  // on its first point is held in time for that point and the next seven.
  frame_tag_t  lookahead_tag;
  map_access_t read_access;

  assign lookahead_tag = power_accum_lookahead_tag_i;

  always_comb begin
    read_access.req  = power_accum_lookahead_valid_i && !lookahead_tag.segment_first
                    && (lookahead_tag.point[LaneWidth-1:0] == '0);
    read_access.bank = lookahead_tag.point[LaneWidth];
    read_access.addr = {lookahead_tag.hyp, lookahead_tag.point[PointWidth-1]};
  end

  assign accum_map_read_o = read_access;

  logic read_valid_q2;
  logic read_bank_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q2 <= 1'b0;
      read_bank_q2  <= 1'b0;
    end else begin
      read_valid_q2 <= read_access.req;
      if (read_access.req) begin
        read_bank_q2 <= read_access.bank;
      end
    end
  end

  map_word_t [BankCount-1:0] held_word_q3;

  for (genvar bank = 0; bank < BankCount; bank++) begin : g_held_word
    always_ff @(posedge clk_i) begin
      if (read_valid_q2 && (read_bank_q2 == 1'(bank))) begin
        held_word_q3[bank] <= map_accum_rdata_i[bank];
      end
    end
  end

  // ===========================================================================
  // Row exponents
  // ===========================================================================
  // Rows are kept in blocks of 128, so no read passes the end of an array
  localparam int unsigned BlockRowWidth = HypWidth - MacroSelWidth;
  localparam int unsigned BlockRows = 1 << BlockRowWidth;

  logic [ExpWidth-1:0] row_exponent_q[MacrosPerBank][BlockRows];
  logic [ExpWidth-1:0] row_exponent_new;

  // Rows past the last hypothesis read as zero
  function automatic logic [ExpWidth-1:0] row_exponent(input logic [HypWidth-1:0] row);
    logic [BlockRowWidth-1:0] block_row;
    block_row = row[BlockRowWidth-1:0];
    case (row[HypWidth-1-:MacroSelWidth])
      2'd0:    return row_exponent_q[0][block_row];
      2'd1:    return row_exponent_q[1][block_row];
      2'd2:    return row_exponent_q[2][block_row];
      default: return '0;
    endcase
  endfunction

  logic                lookahead_valid_q2;
  logic                lookahead_first_q2;
  logic                lookahead_frame_last_q2;
  logic [HypWidth-1:0] lookahead_hyp_q2;
  logic [ExpWidth-1:0] lookahead_exponent_q2;
  logic [ExpWidth-1:0] lookahead_dwell_scale_q2;
  logic [ExpWidth-1:0] row_exponent_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookahead_valid_q2 <= 1'b0;
    end else begin
      lookahead_valid_q2 <= power_accum_lookahead_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (power_accum_lookahead_valid_i) begin
      lookahead_first_q2       <= lookahead_tag.segment_first;
      lookahead_frame_last_q2  <= lookahead_tag.frame_last;
      lookahead_hyp_q2         <= lookahead_tag.hyp;
      lookahead_exponent_q2    <= lookahead_tag.exponent;
      lookahead_dwell_scale_q2 <= lookahead_tag.dwell_scale;
      row_exponent_q2          <= row_exponent(lookahead_tag.hyp);
    end
  end

  // New row exponent, written once the frame's last point has read the old one
  always_comb begin
    if (lookahead_first_q2 || (lookahead_exponent_q2 < row_exponent_q2)) begin
      row_exponent_new = lookahead_exponent_q2;
    end else begin
      row_exponent_new = row_exponent_q2;
    end
  end

  for (genvar block = 0; block < MacrosPerBank; block++) begin : g_row_block
    always_ff @(posedge clk_i) begin
      if (lookahead_valid_q2 && lookahead_frame_last_q2
          && (lookahead_hyp_q2[HypWidth-1-:MacroSelWidth] == MacroSelWidth'(block))) begin
        row_exponent_q[block][lookahead_hyp_q2[BlockRowWidth-1:0]] <= row_exponent_new;
      end
    end
  end

  // Sweep read, one cycle like the map
  always_ff @(posedge clk_i) begin
    accum_sweep_exponent_o <= row_exponent(sweep_accum_row_i);
  end

  // Alignment shifts, in units of two bits
  logic [ExpWidth-1:0] stored_shift_q3;
  logic [ExpWidth-1:0] contrib_shift_q3;
  logic [ExpWidth-1:0] final_shift_q3;

  always_ff @(posedge clk_i) begin
    if (lookahead_valid_q2) begin
      stored_shift_q3  <= lookahead_first_q2 ? '0 : row_exponent_q2 - row_exponent_new;
      contrib_shift_q3 <= lookahead_exponent_q2 - row_exponent_new;
      final_shift_q3   <= row_exponent_new - lookahead_dwell_scale_q2;
    end
  end

  // ===========================================================================
  // Alignment
  // ===========================================================================
  power_cell_t                 incoming;
  logic        [CellWidth-1:0] stored_value;
  logic        [LaneWidth-1:0] cell_lane;
  logic                        cell_bank;

  assign incoming  = power_accum_cell_i;
  assign cell_lane = incoming.tag.point[LaneWidth-1:0];
  assign cell_bank = incoming.tag.point[LaneWidth];

  always_comb begin
    if (incoming.tag.segment_first) begin
      stored_value = '0;
    end else begin
      stored_value = held_word_q3[cell_bank][cell_lane];
    end
  end

  logic                       align_valid_q4;
  logic       [CellWidth-1:0] align_stored_q4;
  logic       [CellWidth-1:0] align_contrib_q4;
  logic       [ ExpWidth-1:0] align_final_shift_q4;
  frame_tag_t                 align_tag_q4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_valid_q4 <= 1'b0;
    end else begin
      align_valid_q4 <= incoming.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (incoming.valid) begin
      align_stored_q4      <= stored_value >> {stored_shift_q3, 1'b0};
      align_contrib_q4     <= CellWidth'(incoming.contrib) >> {contrib_shift_q3, 1'b0};
      align_final_shift_q4 <= final_shift_q3;
      align_tag_q4         <= incoming.tag;
    end
  end

  // ===========================================================================
  // Update and word assembly
  // ===========================================================================
  logic       [  CellWidth:0] update_sum;
  logic                       update_valid_q5;
  logic       [CellWidth-1:0] update_value_q5;
  logic       [ ExpWidth-1:0] update_final_shift_q5;
  frame_tag_t                 update_tag_q5;
  map_word_t                  assembly_q5;

  assign update_sum = (CellWidth + 1)'(align_stored_q4) + (CellWidth + 1)'(align_contrib_q4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q5 <= 1'b0;
    end else begin
      update_valid_q5 <= align_valid_q4;
    end
  end

  always_ff @(posedge clk_i) begin
    if (align_valid_q4) begin
      update_value_q5                                <= update_sum[CellWidth-1:0];
      update_final_shift_q5                          <= align_final_shift_q4;
      update_tag_q5                                  <= align_tag_q4;
      assembly_q5[align_tag_q4.point[LaneWidth-1:0]] <= update_sum[CellWidth-1:0];
    end
  end

  // Write request when the word's last lane is in
  map_access_t write_access_q5;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_access_q5 <= '0;
    end else begin
      write_access_q5.req <= align_valid_q4 && (align_tag_q4.point[LaneWidth-1:0] == '1);
      if (align_valid_q4) begin
        write_access_q5.bank <= align_tag_q4.point[LaneWidth];
        write_access_q5.addr <= {align_tag_q4.hyp, align_tag_q4.point[PointWidth-1]};
      end
    end
  end

  assign accum_map_write_o = write_access_q5;
  assign accum_map_wdata_o = assembly_q5;

  // ===========================================================================
  // Final values
  // ===========================================================================
  logic                   final_valid_q6;
  logic                   final_first_q6;
  logic                   final_last_q6;
  logic                   final_l32_q6;
  logic [   ExpWidth-1:0] final_dwell_scale_q6;
  logic [RecordWidth-1:0] final_record_q6;
  logic [   HypWidth-1:0] final_hyp_q6;
  logic [ PointWidth-1:0] final_position_q6;
  logic [  CellWidth-1:0] final_value_q6;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_valid_q6 <= 1'b0;
    end else begin
      final_valid_q6 <= update_valid_q5 && update_tag_q5.segment_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_valid_q5 && update_tag_q5.segment_last) begin
      final_first_q6       <= (update_tag_q5.hyp == '0) && (update_tag_q5.point == '0);
      final_last_q6        <= (update_tag_q5.hyp == LastHyp) && update_tag_q5.frame_last;
      final_l32_q6         <= update_tag_q5.l32;
      final_dwell_scale_q6 <= update_tag_q5.dwell_scale;
      final_record_q6      <= update_tag_q5.record;
      final_hyp_q6         <= update_tag_q5.hyp;
      final_position_q6    <= update_tag_q5.point;
      final_value_q6       <= update_value_q5 >> {update_final_shift_q5, 1'b0};
    end
  end

  always_comb begin
    accum_scan_final_o.valid       = final_valid_q6;
    accum_scan_final_o.first       = final_first_q6;
    accum_scan_final_o.last        = final_last_q6;
    accum_scan_final_o.l32         = final_l32_q6;
    accum_scan_final_o.dwell_scale = final_dwell_scale_q6;
    accum_scan_final_o.record      = final_record_q6;
    accum_scan_final_o.hyp         = final_hyp_q6;
    accum_scan_final_o.position    = final_position_q6;
    accum_scan_final_o.value       = final_value_q6;
  end

  // ===========================================================================
  // Records with a map write to come
  // ===========================================================================
  for (genvar record = 0; record < RecordCount; record++) begin : g_record
    assign accum_token_records_o[record] =
        (align_valid_q4 && (align_tag_q4.record == RecordWidth'(record)))
        || (update_valid_q5 && (update_tag_q5.record == RecordWidth'(record)));
  end

  logic unused_tag;
  assign unused_tag = ^{lookahead_tag.record, lookahead_tag.l32, lookahead_tag.frame_first,
                        lookahead_tag.segment_last, update_sum[CellWidth],
                        update_tag_q5.exponent, update_tag_q5.frame_first,
                        update_tag_q5.segment_first};

endmodule
