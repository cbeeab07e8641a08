// =============================================================================
// bba_report_out.sv : report assembly, result FIFO and stream
// =============================================================================

module bba_report_out
  import bba_pkg::*;
#(
    parameter bit NeighborhoodEnable = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                  records_report_valid_i,
    input  logic           [     RecordWidth-1:0] records_report_record_i,
    input  record_state_e                         records_report_state_i,
    input  report_status_e                        records_report_status_i,
    input  logic           [     JobTagWidth-1:0] records_report_tag_i,
    input  logic           [SampleCountWidth-1:0] records_report_start_i,
    output logic                                  report_records_free_o,

    input  detector_result_t detector_report_result_i,
    input  logic             detector_report_result_valid_i,
    output logic             report_detector_result_ready_o,

    output logic report_regs_written_o,
    output logic report_regs_error_o,

    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [BeatWidth-1:0] m_axis_tdata_o,
    output logic                 m_axis_tlast_o
);

  localparam int unsigned ReportBeats = NeighborhoodEnable ? ReportBeatsFull : ReportBeatsShort;
  localparam int unsigned BeatIndexWidth = $clog2(ReportBeatsFull);
  localparam int unsigned FifoWidth = BeatWidth + 1;
  localparam int unsigned FifoCountWidth = $clog2(ResultFifoDepth + 1);
  localparam logic [FifoCountWidth-1:0] FifoRoomLimit =
      FifoCountWidth'(ResultFifoDepth - ReportBeats);
  localparam logic [BeatIndexWidth-1:0] LastBeat = BeatIndexWidth'(ReportBeats - 1);

  // ===========================================================================
  // Report start
  // ===========================================================================
  logic                                  fifo_push;
  logic           [       FifoWidth-1:0] fifo_push_data;
  logic                                  fifo_pop;
  logic           [       FifoWidth-1:0] fifo_pop_data;
  logic                                  fifo_empty;
  logic                                  fifo_full;
  logic           [  FifoCountWidth-1:0] fifo_count;

  logic                                  fifo_has_room;
  logic                                  oldest_finished;
  logic                                  oldest_result;
  logic                                  report_start;

  logic                                  writing_q;
  logic           [  BeatIndexWidth-1:0] beat_q;
  logic                                  last_beat;
  logic                                  from_result_q;
  report_status_e                        status_q;
  logic           [     JobTagWidth-1:0] tag_q;
  logic           [SampleCountWidth-1:0] start_q;
  logic           [        SeqWidth-1:0] sequence_q;

  assign fifo_has_room = fifo_count <= FifoRoomLimit;
  assign oldest_finished = records_report_valid_i && records_report_state_i == RecordFinished;
  assign oldest_result   = records_report_valid_i && records_report_state_i == RecordRunning
                           && detector_report_result_valid_i
                           && detector_report_result_i.record == records_report_record_i;
  assign report_start = !writing_q && fifo_has_room && (oldest_finished || oldest_result);
  assign last_beat = writing_q && beat_q == LastBeat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q <= 1'b0;
      beat_q    <= '0;
    end else if (report_start) begin
      writing_q <= 1'b1;
      beat_q    <= '0;
    end else if (writing_q) begin
      writing_q <= !last_beat;
      beat_q    <= beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      from_result_q <= 1'b0;
      status_q      <= StatusDone;
      tag_q         <= '0;
      start_q       <= '0;
    end else if (report_start) begin
      from_result_q <= oldest_result;
      tag_q         <= records_report_tag_i;
      start_q       <= records_report_start_i;
      status_q      <= oldest_finished ? records_report_status_i : StatusDone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_q <= '0;
    end else if (last_beat) begin
      sequence_q <= sequence_q + 1'b1;
    end
  end

  // The detector holds its result until the last beat takes it
  assign report_detector_result_ready_o = last_beat && from_result_q;
  assign report_records_free_o          = last_beat;
  assign report_regs_written_o          = last_beat;
  assign report_regs_error_o            = last_beat && status_q != StatusDone;

  // ===========================================================================
  // Beats
  // ===========================================================================
  detector_result_t                 result;
  logic             [BeatWidth-1:0] beat_data;

  // Every result field is zero unless the job ends DONE
  assign result = (from_result_q && status_q == StatusDone) ? detector_report_result_i : '0;

  always_comb begin
    beat_data = '0;
    case (beat_q)
      4'd0: begin
        beat_data[63:48] = ReportStartCode;
        beat_data[47:40] = BeatCountWidth'(ReportBeats);
        beat_data[39:32] = sequence_q;
        beat_data[31:16] = tag_q;
        beat_data[15:14] = status_q;
        beat_data[13]    = result.detect;
      end
      4'd1: begin
        beat_data[31:0]  = start_q;
        beat_data[35:32] = result.dwell_scale;
        beat_data[49:36] = result.crossings;
      end
      4'd2: begin
        beat_data[23:0]  = result.peak.value;
        beat_data[28:24] = result.peak.bin;
        beat_data[40:32] = result.peak.hyp;
      end
      4'd3: begin
        beat_data[23:0]  = result.second.value;
        beat_data[28:24] = result.second.bin;
        beat_data[40:32] = result.second.hyp;
      end
      4'd4: begin
        beat_data[37:0]  = result.sum;
        beat_data[63:40] = result.floor_value;
      end
      4'd5: begin
        beat_data[23:0]  = result.neighbor[0];
        beat_data[55:32] = result.neighbor[1];
      end
      4'd6: begin
        beat_data[23:0]  = result.neighbor[2];
        beat_data[55:32] = result.neighbor[3];
      end
      4'd7: begin
        beat_data[23:0]  = result.neighbor[4];
        beat_data[55:32] = result.neighbor[5];
      end
      4'd8: begin
        beat_data[23:0]  = result.neighbor[6];
        beat_data[55:32] = result.neighbor[7];
      end
      4'd9: begin
        beat_data[23:0] = result.neighbor[8];
      end
      default: beat_data = '0;
    endcase
  end

  assign fifo_push      = writing_q;
  assign fifo_push_data = {last_beat, beat_data};

  // ===========================================================================
  // Result FIFO and stream
  // ===========================================================================
  bba_fifo #(
      .Width(FifoWidth),
      .Depth(ResultFifoDepth)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (fifo_push),
      .push_data_i(fifo_push_data),
      .full_o     (fifo_full),
      .pop_i      (fifo_pop),
      .pop_data_o (fifo_pop_data),
      .empty_o    (fifo_empty),
      .count_o    (fifo_count)
  );

  // TLAST is gated with TVALID because the FIFO entries are not reset
  assign m_axis_tvalid_o = !fifo_empty;
  assign m_axis_tlast_o  = m_axis_tvalid_o && fifo_pop_data[BeatWidth];
  assign m_axis_tdata_o  = fifo_pop_data[BeatWidth-1:0];
  assign fifo_pop        = !fifo_empty && m_axis_tready_i;

  // The room check before a report keeps the FIFO from filling
  logic unused_report_bits;
  assign unused_report_bits = ^{fifo_full, result.record};

endmodule
