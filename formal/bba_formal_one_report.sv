// =============================================================================
// bba_formal_one_report.sv : job records and report stream proof harness
// =============================================================================

module bba_formal_one_report
  import bba_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register side
    input logic                        submit_i,
    input job_desc_t                   desc_i,
    input logic                        abort_i,
    input logic                        abort_all_i,
    input logic      [JobTagWidth-1:0] abort_tag_i,
    input logic                        watch_i,

    // Ingress side
    input job_event_t                        event_i,
    input logic                              overflow_i,
    input logic       [SampleCountWidth-1:0] count_i,

    // Corner turn and detector side
    input logic                               overrun_i,
    input logic             [RecordWidth-1:0] overrun_record_i,
    input logic             [RecordWidth-1:0] threshold_record_i,
    input detector_result_t                   result_i,
    input logic                               result_valid_i,

    input logic m_axis_tready_i
);

  localparam int unsigned CountWidth = 6;
  localparam int unsigned OutstandingMax = RecordCount + ResultFifoDepth / ReportBeatsFull;
  localparam int unsigned BeatIndexWidth = $clog2(ReportBeatsFull);
  // Tag bit 0 travels in bit 16 of the first beat
  localparam int unsigned TagColorBit = 0;
  localparam int unsigned BeatColorBit = 16;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  // The proof starts from this initial value, which holds reset in the
  // first cycle. Nothing in the design relies on it.
  // verilator lint_off PROCASSINIT
  logic first_cycle_q = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  a_reset_first :
  assume property (@(posedge clk_i) !first_cycle_q || !rst_ni);

  // ===========================================================================
  // Job records and report output
  // ===========================================================================
  logic           [                 3:0] queued;
  logic           [       RecordWidth:0] used;
  logic           [   CodeSlotCount-1:0] slot_busy;
  logic                                  abort_missed;
  queue_head_t                           head;
  job_stop_t                             stop;
  job_flush_t                            flush;
  logic           [  ThresholdWidth-1:0] threshold;

  logic                                  report_valid;
  logic           [     RecordWidth-1:0] report_record;
  record_state_e                         report_state;
  report_status_e                        report_status;
  logic           [     JobTagWidth-1:0] report_tag;
  logic           [SampleCountWidth-1:0] report_start;
  logic                                  report_free;
  logic                                  result_ready;
  logic                                  regs_written;
  logic                                  regs_error;

  logic                                  m_axis_tvalid;
  logic           [       BeatWidth-1:0] m_axis_tdata;
  logic                                  m_axis_tlast;

  bba_job_records u_records (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .regs_records_submit_i          (submit_i),
      .regs_records_desc_i            (desc_i),
      .regs_records_abort_i           (abort_i),
      .regs_records_abort_all_i       (abort_all_i),
      .regs_records_abort_tag_i       (abort_tag_i),
      .records_regs_queued_o          (queued),
      .records_regs_used_o            (used),
      .records_regs_slot_busy_o       (slot_busy),
      .records_regs_abort_missed_o    (abort_missed),
      .records_head_o                 (head),
      .ingress_records_event_i        (event_i),
      .ingress_records_overflow_i     (overflow_i),
      .ingress_records_count_i        (count_i),
      .records_ingress_stop_o         (stop),
      .records_flush_o                (flush),
      .corner_records_overrun_i       (overrun_i),
      .corner_records_overrun_record_i(overrun_record_i),
      .detector_records_record_i      (threshold_record_i),
      .records_detector_threshold_o   (threshold),
      .records_report_valid_o         (report_valid),
      .records_report_record_o        (report_record),
      .records_report_state_o         (report_state),
      .records_report_status_o        (report_status),
      .records_report_tag_o           (report_tag),
      .records_report_start_o         (report_start),
      .report_records_free_i          (report_free)
  );

  bba_report_out u_report (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .records_report_valid_i        (report_valid),
      .records_report_record_i       (report_record),
      .records_report_state_i        (report_state),
      .records_report_status_i       (report_status),
      .records_report_tag_i          (report_tag),
      .records_report_start_i        (report_start),
      .report_records_free_o         (report_free),
      .detector_report_result_i      (result_i),
      .detector_report_result_valid_i(result_valid_i),
      .report_detector_result_ready_o(result_ready),
      .report_regs_written_o         (regs_written),
      .report_regs_error_o           (regs_error),
      .m_axis_tvalid_o               (m_axis_tvalid),
      .m_axis_tready_i               (m_axis_tready_i),
      .m_axis_tdata_o                (m_axis_tdata),
      .m_axis_tlast_o                (m_axis_tlast)
  );

  logic unused_outputs;

  assign unused_outputs = ^{slot_busy, abort_missed, head.desc, flush, threshold, regs_written,
                            regs_error};

  // ===========================================================================
  // Register side
  // ===========================================================================
  // A submit is accepted only with room in the queue and in the records, as
  // the register block checks before it passes the write on.
  a_submit_with_room :
  assume property (@(posedge clk_i)
      !rst_ni || !submit_i ||
      queued < 4'(QueueDepth) && used < (RecordWidth + 1)'(RecordCount));

  // One submission, picked freely, is watched. Its tag alone has the color
  // bit set, so that its report can be told from every other one.
  logic                  watched_q;
  logic [CountWidth-1:0] watched_index_q;
  logic                  watch_now;
  logic                  watched_written_q;
  logic                  watched_reported_q;

  assign watch_now = submit_i && watch_i && !watched_q;

  a_color_only_watched :
  assume property (@(posedge clk_i) !rst_ni || !submit_i || desc_i.tag[TagColorBit] == watch_now);

  // ===========================================================================
  // Ingress side
  // ===========================================================================
  // The ingress decides on the head it took with the popped sample, two
  // cycles before the event, runs one job at a time and ends it with one
  // last event, stopped only after a stop request.
  logic                   head_valid_d1_q;
  logic                   head_valid_d2_q;
  logic [RecordWidth-1:0] head_record_d1_q;
  logic [RecordWidth-1:0] head_record_d2_q;
  logic                   running_q;
  logic [RecordWidth-1:0] running_record_q;
  logic                   stop_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_d1_q  <= 1'b0;
      head_valid_d2_q  <= 1'b0;
      head_record_d1_q <= '0;
      head_record_d2_q <= '0;
    end else begin
      head_valid_d1_q  <= head.valid;
      head_valid_d2_q  <= head_valid_d1_q;
      head_record_d1_q <= head.record;
      head_record_d2_q <= head_record_d1_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q        <= 1'b0;
      running_record_q <= '0;
      stop_seen_q      <= 1'b0;
    end else begin
      if (event_i.start) begin
        running_q        <= 1'b1;
        running_record_q <= event_i.record;
      end else if (event_i.last) begin
        running_q <= 1'b0;
      end
      if (event_i.start || event_i.last) begin
        stop_seen_q <= 1'b0;
      end else if (stop.valid && stop.record == running_record_q) begin
        stop_seen_q <= running_q;
      end
    end
  end

  a_one_event :
  assume property (@(posedge clk_i) !rst_ni || $countones(
      {event_i.start, event_i.late, event_i.last}
  ) <= 1);

  a_start_from_head :
  assume property (@(posedge clk_i)
      !rst_ni || !event_i.start ||
      !running_q && head_valid_d2_q && event_i.record == head_record_d2_q);

  a_late_from_head :
  assume property (@(posedge clk_i)
      !rst_ni || !event_i.late || head_valid_d2_q && event_i.record == head_record_d2_q);

  a_last_of_running :
  assume property (@(posedge clk_i)
      !rst_ni || !event_i.last || running_q && event_i.record == running_record_q);

  a_stopped_after_stop :
  assume property (@(posedge clk_i) !rst_ni || !event_i.stopped || event_i.last && stop_seen_q);

  // ===========================================================================
  // Detector side
  // ===========================================================================
  // A result comes only for a job that ended normally and has no result
  // yet, and it is held until taken.
  logic [RecordCount-1:0] result_due_q;
  logic                   result_held_q;
  logic [RecordWidth-1:0] result_held_record_q;
  logic                   result_taken;

  assign result_taken = result_valid_i && result_ready;

  for (genvar record = 0; record < RecordCount; record++) begin : g_record
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        result_due_q[record] <= 1'b0;
      end else if (event_i.last && !event_i.stopped && event_i.record == RecordWidth'(record)) begin
        result_due_q[record] <= 1'b1;
      end else if (result_taken && result_i.record == RecordWidth'(record)) begin
        result_due_q[record] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_held_q        <= 1'b0;
      result_held_record_q <= '0;
    end else begin
      result_held_q        <= result_valid_i && !result_ready;
      result_held_record_q <= result_i.record;
    end
  end

  a_result_due :
  assume property (@(posedge clk_i) !rst_ni || !result_valid_i || result_due_q[result_i.record]);

  a_result_held :
  assume property (@(posedge clk_i)
      !rst_ni || !result_held_q || result_valid_i && result_i.record == result_held_record_q);

  // ===========================================================================
  // Reports on the stream
  // ===========================================================================
  logic                      beat_taken;
  logic                      report_first;
  logic [BeatIndexWidth-1:0] beat_q;
  logic [    CountWidth-1:0] submitted_q;
  logic [    CountWidth-1:0] reported_q;
  logic [    CountWidth-1:0] outstanding;
  logic                      report_color;

  assign beat_taken   = m_axis_tvalid && m_axis_tready_i;
  assign report_first = beat_taken && beat_q == '0;
  assign report_color = m_axis_tdata[BeatColorBit];
  assign outstanding  = submitted_q - reported_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (beat_taken) begin
      beat_q <= m_axis_tlast ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      submitted_q <= '0;
    end else if (submit_i) begin
      submitted_q <= submitted_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q <= '0;
    end else if (report_first) begin
      reported_q <= reported_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q       <= 1'b0;
      watched_index_q <= '0;
    end else if (watch_now) begin
      watched_q       <= 1'b1;
      watched_index_q <= submitted_q;
    end
  end

  // ===========================================================================
  // Exactly one report per job, in submission order
  // ===========================================================================
  a_report_of_submitted_job :
  assert property (@(posedge clk_i) !rst_ni || !report_first || outstanding != '0);

  // The counters wrap, so the watched report is expected once only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_reported_q <= 1'b0;
    end else if (report_first && watched_q && reported_q == watched_index_q) begin
      watched_reported_q <= 1'b1;
    end
  end

  a_report_of_watched_job :
  assert property (@(posedge clk_i)
      !rst_ni || !report_first ||
      report_color == (watched_q && !watched_reported_q && reported_q == watched_index_q));

  a_outstanding_bounded :
  assert property (@(posedge clk_i) !rst_ni || outstanding <= CountWidth'(OutstandingMax));

  // ===========================================================================
  // The same at the result FIFO input
  // ===========================================================================
  // The stream properties follow from these and the FIFO order proof, which
  // together close far faster than the stream properties alone.
  logic                  written_first;
  logic                  written_color;
  logic [CountWidth-1:0] written_q;
  logic [CountWidth-1:0] unwritten;

  assign written_first = u_report.fifo_push && u_report.beat_q == '0;
  assign written_color = u_report.fifo_push_data[BeatColorBit];
  assign unwritten     = submitted_q - written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (written_first) begin
      written_q <= written_q + 1'b1;
    end
  end

  a_written_of_submitted_job :
  assert property (@(posedge clk_i) !rst_ni || !written_first || unwritten != '0);

  logic watched_unwritten;

  assign watched_unwritten = watched_q && !watched_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_written_q <= 1'b0;
    end else if (written_first && watched_q && written_q == watched_index_q) begin
      watched_written_q <= 1'b1;
    end
  end

  a_written_of_watched_job :
  assert property (@(posedge clk_i)
      !rst_ni || !written_first ||
      written_color == (watched_unwritten && written_q == watched_index_q));

  a_unwritten_bounded :
  assert property (@(posedge clk_i) !rst_ni || unwritten <= CountWidth'(RecordCount));

  a_report_fits :
  assert property (@(posedge clk_i) !rst_ni || !u_report.fifo_push || !u_report.fifo_full);

  // Beat 0 follows a last beat, so the stream finds each report start from
  // TLAST alone
  logic after_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_last_q <= 1'b1;
    end else if (u_report.fifo_push) begin
      after_last_q <= u_report.fifo_push_data[BeatWidth];
    end
  end

  a_first_after_last :
  assert property (@(posedge clk_i)
      !rst_ni || !u_report.fifo_push || (u_report.beat_q == '0) == after_last_q);

  a_last_beat_marked :
  assert property (@(posedge clk_i)
      !rst_ni || !u_report.fifo_push ||
      u_report.fifo_push_data[BeatWidth] == (u_report.beat_q == BeatIndexWidth'(ReportBeatsFull - 1)));

  // ===========================================================================
  // Reachability
  // ===========================================================================
  c_watched_reported :
  cover property (@(posedge clk_i) rst_ni && report_first && report_color);

  c_second_report :
  cover property (@(posedge clk_i) rst_ni && report_first && reported_q == CountWidth'(1));

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================
  logic                   report_writing;
  logic                   report_opening;
  logic [  RecordWidth:0] freed;
  logic [RecordWidth-1:0] oldest_unwritten;

  assign report_writing = u_report.writing_q;
  assign report_opening = report_writing && u_report.beat_q == '0;
  assign freed = (RecordWidth + 1)'(written_q - CountWidth'(report_writing && !report_opening));
  assign oldest_unwritten = written_q[RecordWidth-1:0];

  a_newest_counts_submits :
  assert property (@(posedge clk_i)
      !rst_ni || u_records.newest_ptr_q == submitted_q[RecordWidth:0]);

  a_oldest_counts_reports :
  assert property (@(posedge clk_i) !rst_ni || u_records.oldest_ptr_q == freed);

  a_opening_has_job :
  assert property (@(posedge clk_i) !rst_ni || !report_opening || unwritten != '0);

  a_beat_in_range :
  assert property (@(posedge clk_i)
      !rst_ni || !report_writing || u_report.beat_q < BeatIndexWidth'(ReportBeatsFull));

  a_fifo_room :
  assert property (@(posedge clk_i)
      !rst_ni || 32'(u_report.fifo_count) <= ResultFifoDepth &&
      (!report_writing ||
       32'(u_report.fifo_count) + ReportBeatsFull - 32'(u_report.beat_q) <= ResultFifoDepth));

  a_after_last_idle :
  assert property (@(posedge clk_i) !rst_ni || report_writing || after_last_q);

  a_after_last_writing :
  assert property (@(posedge clk_i) !rst_ni || !report_writing || after_last_q == report_opening);

  a_written_after_watch :
  assert property (@(posedge clk_i) !rst_ni || !watched_written_q || watched_q);

  a_watched_waits :
  assert property (@(posedge clk_i)
      !rst_ni || !watched_unwritten || watched_index_q - written_q < unwritten);

  a_opening_color :
  assert property (@(posedge clk_i)
      !rst_ni || !report_opening ||
      u_report.tag_q[TagColorBit] == (watched_unwritten && watched_index_q == written_q));

  for (genvar record = 0; record < RecordCount; record++) begin : g_record_color
    logic [RecordWidth-1:0] offset;

    assign offset = RecordWidth'(record) - oldest_unwritten;

    a_record_color :
    assert property (@(posedge clk_i)
        !rst_ni || CountWidth'(offset) >= unwritten ||
        u_records.desc_q[record].tag[TagColorBit] ==
        (watched_unwritten && watched_index_q[RecordWidth-1:0] == RecordWidth'(record)));
  end

endmodule
