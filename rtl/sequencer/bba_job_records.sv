// =============================================================================
// bba_job_records.sv : job records, queue head and abort
// =============================================================================

module bba_job_records
  import bba_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                          regs_records_submit_i,
    input  job_desc_t                     regs_records_desc_i,
    input  logic                          regs_records_abort_i,
    input  logic                          regs_records_abort_all_i,
    input  logic      [  JobTagWidth-1:0] regs_records_abort_tag_i,
    output logic      [              3:0] records_regs_queued_o,
    output logic      [    RecordWidth:0] records_regs_used_o,
    output logic      [CodeSlotCount-1:0] records_regs_slot_busy_o,
    output logic                          records_regs_abort_missed_o,

    output queue_head_t                        records_head_o,
    input  job_event_t                         ingress_records_event_i,
    input  logic                               ingress_records_overflow_i,
    input  logic        [SampleCountWidth-1:0] ingress_records_count_i,
    output job_stop_t                          records_ingress_stop_o,
    output job_flush_t                         records_flush_o,
    input  logic                               corner_records_overrun_i,
    input  logic        [     RecordWidth-1:0] corner_records_overrun_record_i,

    input  logic [   RecordWidth-1:0] detector_records_record_i,
    output logic [ThresholdWidth-1:0] records_detector_threshold_o,

    output logic                                  records_report_valid_o,
    output logic           [     RecordWidth-1:0] records_report_record_o,
    output record_state_e                         records_report_state_o,
    output report_status_e                        records_report_status_o,
    output logic           [     JobTagWidth-1:0] records_report_tag_o,
    output logic           [SampleCountWidth-1:0] records_report_start_o,
    input  logic                                  report_records_free_i
);

  // An aborted head job is held back this many cycles before it is ended, so
  // that a start the ingress decided from the old head still wins the race.
  localparam int unsigned AbortGuardCycles = 8;
  localparam int unsigned GuardWidth = $clog2(AbortGuardCycles);

  // An input overflow is matched against the records this many cycles late,
  // so that a job whose first sample left the FIFO before the lost sample
  // arrived is already marked as taking samples.
  localparam int unsigned OverflowDelay = 2;

  // Samples older than a lost one leave the FIFO within this many cycles, and
  // a job that starts on one of them spans the gap.
  localparam int unsigned LossWindowCycles = 128;
  localparam int unsigned LossWindowWidth = $clog2(LossWindowCycles);

  typedef logic [RecordCount-1:0] record_mask_t;

  // ===========================================================================
  // Record storage
  // ===========================================================================
  record_state_e  [RecordCount-1:0]                       state_q;
  report_status_e [RecordCount-1:0]                       status_q;
  job_desc_t      [RecordCount-1:0]                       desc_q;
  logic           [RecordCount-1:0][SampleCountWidth-1:0] start_index_q;
  record_mask_t                                           started_q;
  record_mask_t                                           taking_q;
  record_mask_t                                           stopping_q;
  record_mask_t                                           miss_q;
  record_mask_t                                           pending_q;
  record_mask_t                                           pending_miss_q;
  logic           [RecordCount-1:0][      GuardWidth-1:0] guard_q;

  logic           [  RecordWidth:0]                       oldest_ptr_q;
  logic           [  RecordWidth:0]                       newest_ptr_q;
  logic           [RecordWidth-1:0]                       oldest_record;
  logic           [RecordWidth-1:0]                       submit_record;

  assign oldest_record = oldest_ptr_q[RecordWidth-1:0];
  assign submit_record = newest_ptr_q[RecordWidth-1:0];

  // ===========================================================================
  // Oldest set bit at or after the oldest record, in submission order
  // ===========================================================================
  function automatic logic [RecordWidth-1:0] lowest_set(input record_mask_t mask);
    logic [RecordWidth-1:0] index;
    index = '0;
    for (int record = RecordCount - 1; record >= 0; record--) begin
      if (mask[record]) begin
        index = RecordWidth'(record);
      end
    end
    return index;
  endfunction

  function automatic logic [RecordWidth-1:0] first_in_order(input record_mask_t mask,
                                                            input logic [RecordWidth-1:0] base);
    record_mask_t upper;
    upper = mask & (record_mask_t'('1) << base);
    return (upper != '0) ? lowest_set(upper) : lowest_set(mask);
  endfunction

  // ===========================================================================
  // Masks
  // ===========================================================================
  record_mask_t                   queued_mask;
  record_mask_t                   eligible_mask;
  record_mask_t                   start_hit;
  record_mask_t                   late_hit;
  record_mask_t                   last_hit;
  record_mask_t                   stopped_hit;
  record_mask_t                   event_taken;
  record_mask_t                   running_mask;
  logic                           first_valid;
  logic         [RecordWidth-1:0] first_record;
  record_mask_t                   first_onehot;

  always_comb begin
    for (int unsigned record = 0; record < RecordCount; record++) begin
      queued_mask[record] = state_q[record] == RecordQueued;
      start_hit[record]   = ingress_records_event_i.start
                            && ingress_records_event_i.record == RecordWidth'(record)
                            && state_q[record] == RecordQueued;
      late_hit[record]    = ingress_records_event_i.late
                            && ingress_records_event_i.record == RecordWidth'(record)
                            && state_q[record] == RecordQueued;
      last_hit[record]    = ingress_records_event_i.last
                            && ingress_records_event_i.record == RecordWidth'(record);
      stopped_hit[record] = last_hit[record] && ingress_records_event_i.stopped;
    end
  end

  assign eligible_mask = queued_mask & ~pending_q;
  assign event_taken   = start_hit | late_hit;
  assign running_mask  = taking_q & ~last_hit;
  assign first_valid   = eligible_mask != '0;
  assign first_record  = first_in_order(eligible_mask, oldest_record);
  assign first_onehot  = first_valid ? record_mask_t'(1) << first_record : '0;

  // ===========================================================================
  // Abort targets
  // ===========================================================================
  // The oldest eligible job may already be seen by the ingress as the head, so
  // it is guarded. A job taking samples, or starting in this cycle, is
  // stopped. Any other target is ended at once.
  record_mask_t abort_candidates;
  record_mask_t abort_target;
  record_mask_t abort_now;
  record_mask_t abort_guarded;
  record_mask_t abort_stop;
  record_mask_t guard_expired;
  record_mask_t guard_start;
  logic         abort_alone;
  logic         abort_missed_now;
  logic         abort_missed_later;
  logic         stop_missed;

  always_comb begin
    for (int unsigned record = 0; record < RecordCount; record++) begin
      abort_candidates[record] = (eligible_mask[record] || running_mask[record])
                                 && (regs_records_abort_all_i
                                     || desc_q[record].tag == regs_records_abort_tag_i);
    end
  end

  always_comb begin
    abort_target = '0;
    if (regs_records_abort_i) begin
      if (regs_records_abort_all_i) begin
        abort_target = abort_candidates;
      end else if (abort_candidates != '0) begin
        abort_target = record_mask_t'(1) << first_in_order(abort_candidates, oldest_record);
      end
    end
  end

  // A LATE decision that meets the abort wins, and a start turns it into a stop
  assign abort_stop         = abort_target & (running_mask | start_hit);
  assign abort_guarded      = abort_target & eligible_mask & ~event_taken & first_onehot;
  assign abort_now          = abort_target & eligible_mask & ~event_taken & ~first_onehot;
  assign guard_start        = pending_q & start_hit;

  // A stop or guard that fails later counts as missed only when the abort
  // ended nothing else, which matters for an abort of all jobs
  assign abort_alone        = !regs_records_abort_all_i || abort_now == '0;
  assign abort_missed_now   = regs_records_abort_i && (abort_target & ~late_hit) == '0;
  assign abort_missed_later = (pending_q & pending_miss_q & late_hit) != '0;
  assign stop_missed        = (miss_q & last_hit & ~stopped_hit) != '0;

  always_comb begin
    for (int unsigned record = 0; record < RecordCount; record++) begin
      guard_expired[record] = pending_q[record] && guard_q[record] == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_regs_abort_missed_o <= 1'b0;
    end else begin
      records_regs_abort_missed_o <= abort_missed_now || abort_missed_later || stop_missed;
    end
  end

  // ===========================================================================
  // Stop of the job taking samples
  // ===========================================================================
  logic         [OverflowDelay-1:0] overflow_delay_q;
  logic                             overflow_seen;
  record_mask_t                     overrun_stop;
  record_mask_t                     aborted_stop;
  record_mask_t                     stop_request;
  record_mask_t                     miss_set;
  job_stop_t                        stop_q;
  job_flush_t                       flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_delay_q <= '0;
    end else begin
      overflow_delay_q <= {overflow_delay_q[OverflowDelay-2:0], ingress_records_overflow_i};
    end
  end

  assign overflow_seen = overflow_delay_q[OverflowDelay-1];

  // Jobs started on a sample older than the lost one
  logic                        loss_window_q;
  logic [ LossWindowWidth-1:0] loss_timer_q;
  logic [SampleCountWidth-1:0] loss_bound_q;
  logic [SampleCountWidth-1:0] loss_distance;
  logic                        early_start_q;
  logic [     RecordWidth-1:0] early_record_q;

  // The count already includes the lost sample when the overflow pulse comes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_window_q <= 1'b0;
      loss_timer_q  <= '0;
      loss_bound_q  <= '0;
    end else if (ingress_records_overflow_i) begin
      loss_window_q <= 1'b1;
      loss_timer_q  <= LossWindowWidth'(LossWindowCycles - 1);
      loss_bound_q  <= ingress_records_count_i;
    end else if (loss_window_q) begin
      loss_window_q <= loss_timer_q != '0;
      loss_timer_q  <= loss_timer_q - 1'b1;
    end
  end

  assign loss_distance = ingress_records_event_i.sample_index - loss_bound_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_start_q  <= 1'b0;
      early_record_q <= '0;
    end else begin
      early_start_q  <= loss_window_q && ingress_records_event_i.start
                        && loss_distance[SampleCountWidth-1];
      early_record_q <= ingress_records_event_i.record;
    end
  end

  always_comb begin
    for (int unsigned record = 0; record < RecordCount; record++) begin
      overrun_stop[record] = running_mask[record]
                             && (overflow_seen
                                 || (early_start_q && early_record_q == RecordWidth'(record))
                                 || (corner_records_overrun_i
                                     && corner_records_overrun_record_i == RecordWidth'(record)));
    end
  end

  // The first reason holds, and an overrun wins over an abort in one cycle
  assign aborted_stop = abort_stop | guard_start;
  assign stop_request = (overrun_stop | aborted_stop) & ~stopping_q;
  assign miss_set     = (abort_stop & {RecordCount{abort_alone}}) | (guard_start & pending_miss_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= '0;
    end else begin
      stop_q.valid  <= stop_request != '0;
      stop_q.record <= lowest_set(stop_request);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= '0;
    end else begin
      flush_q.valid  <= stopped_hit != '0;
      flush_q.record <= ingress_records_event_i.record;
    end
  end

  assign records_ingress_stop_o = stop_q;
  assign records_flush_o        = flush_q;

  // ===========================================================================
  // Record updates
  // ===========================================================================
  logic submit_write;
  logic free_write;

  assign submit_write = regs_records_submit_i;
  assign free_write   = report_records_free_i;

  for (genvar record = 0; record < RecordCount; record++) begin : g_record
    logic take;
    logic release_record;
    logic abort_end;
    logic normal_last;

    assign take = submit_write && submit_record == RecordWidth'(record);
    assign release_record = free_write && oldest_record == RecordWidth'(record);
    assign abort_end = abort_now[record] || (guard_expired[record] && !event_taken[record]);
    assign normal_last = last_hit[record] && !stopped_hit[record];

    // State and status
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[record]  <= RecordFree;
        status_q[record] <= StatusDone;
      end else if (take) begin
        state_q[record]  <= RecordQueued;
        status_q[record] <= StatusDone;
      end else if (release_record) begin
        state_q[record]  <= RecordFree;
        status_q[record] <= StatusDone;
      end else if (start_hit[record]) begin
        state_q[record]  <= RecordRunning;
        status_q[record] <= stop_request[record] ? StatusAborted : StatusDone;
      end else if (late_hit[record]) begin
        state_q[record]  <= RecordFinished;
        status_q[record] <= StatusLate;
      end else if (abort_end) begin
        state_q[record]  <= RecordFinished;
        status_q[record] <= StatusAborted;
      end else if (stopped_hit[record]) begin
        state_q[record] <= RecordFinished;
      end else if (stop_request[record]) begin
        status_q[record] <= overrun_stop[record] ? StatusOverrun : StatusAborted;
      end else if (normal_last) begin
        status_q[record] <= StatusDone;
      end
    end

    // Flags
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        started_q[record]  <= 1'b0;
        taking_q[record]   <= 1'b0;
        stopping_q[record] <= 1'b0;
        miss_q[record]     <= 1'b0;
      end else if (take || release_record) begin
        started_q[record]  <= 1'b0;
        taking_q[record]   <= 1'b0;
        stopping_q[record] <= 1'b0;
        miss_q[record]     <= 1'b0;
      end else begin
        if (start_hit[record]) begin
          started_q[record] <= 1'b1;
        end
        if (start_hit[record] || last_hit[record]) begin
          taking_q[record] <= start_hit[record];
        end
        if (stop_request[record] || last_hit[record]) begin
          stopping_q[record] <= !last_hit[record];
        end
        if (miss_set[record] || last_hit[record]) begin
          miss_q[record] <= !last_hit[record];
        end
      end
    end

    // Abort guard
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[record]      <= 1'b0;
        pending_miss_q[record] <= 1'b0;
        guard_q[record]        <= '0;
      end else if (abort_guarded[record]) begin
        pending_q[record]      <= 1'b1;
        pending_miss_q[record] <= abort_alone;
        guard_q[record]        <= GuardWidth'(AbortGuardCycles - 1);
      end else if (pending_q[record]) begin
        pending_q[record] <= !guard_expired[record] && !event_taken[record];
        guard_q[record]   <= guard_q[record] - GuardWidth'(!guard_expired[record]);
      end
    end

    // Start index
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        start_index_q[record] <= '0;
      end else if (start_hit[record]) begin
        start_index_q[record] <= ingress_records_event_i.sample_index;
      end
    end

    // Descriptor
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        desc_q[record] <= '0;
      end else if (take) begin
        desc_q[record] <= regs_records_desc_i;
      end
    end
  end

  // Submission order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_ptr_q <= '0;
    end else if (submit_write) begin
      newest_ptr_q <= newest_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_ptr_q <= '0;
    end else if (free_write) begin
      oldest_ptr_q <= oldest_ptr_q + 1'b1;
    end
  end

  // ===========================================================================
  // Queue head
  // ===========================================================================
  logic                          head_index_valid_q;
  logic        [RecordWidth-1:0] head_index_q;
  queue_head_t                   head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_index_valid_q <= 1'b0;
      head_index_q       <= '0;
    end else begin
      head_index_valid_q <= first_valid;
      head_index_q       <= first_record;
    end
  end

  // The head drops at once when its own start or LATE decision arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else begin
      head_q.valid  <= head_index_valid_q && eligible_mask[head_index_q]
                       && !event_taken[head_index_q];
      head_q.record <= head_index_q;
      head_q.desc <= desc_q[head_index_q];
    end
  end

  assign records_head_o = head_q;

  // ===========================================================================
  // Occupancy and slot use
  // ===========================================================================
  logic [              3:0] queued_count;
  logic [CodeSlotCount-1:0] slot_busy_d;
  logic [CodeSlotCount-1:0] slot_busy_q;

  always_comb begin
    queued_count = '0;
    for (int unsigned record = 0; record < RecordCount; record++) begin
      queued_count = queued_count + 4'(eligible_mask[record]);
    end
  end

  always_comb begin
    slot_busy_d = '0;
    for (int unsigned record = 0; record < RecordCount; record++) begin
      if (queued_mask[record] || taking_q[record]) begin
        slot_busy_d[desc_q[record].slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else begin
      slot_busy_q <= slot_busy_d;
    end
  end

  assign records_regs_queued_o        = queued_count;
  assign records_regs_used_o          = newest_ptr_q - oldest_ptr_q;
  assign records_regs_slot_busy_o     = slot_busy_q;

  // ===========================================================================
  // Threshold lookup
  // ===========================================================================
  assign records_detector_threshold_o = desc_q[detector_records_record_i].threshold;

  // ===========================================================================
  // Oldest record, for the report
  // ===========================================================================
  logic                        oldest_immediate;
  logic [SampleCountWidth-1:0] oldest_time;

  assign oldest_immediate = desc_q[oldest_record].immediate;
  assign oldest_time = desc_q[oldest_record].start_time;

  assign records_report_valid_o = oldest_ptr_q != newest_ptr_q;
  assign records_report_record_o = oldest_record;
  assign records_report_state_o = state_q[oldest_record];
  assign records_report_status_o = status_q[oldest_record];
  assign records_report_tag_o = desc_q[oldest_record].tag;
  assign records_report_start_o   = started_q[oldest_record] ? start_index_q[oldest_record]
                                  : oldest_immediate ? '0 : oldest_time;

endmodule
