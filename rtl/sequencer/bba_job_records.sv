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

    output queue_head_t                   records_head_o,
    input  job_event_t                    ingress_records_event_i,
    input  logic                          corner_records_overrun_i,
    input  logic        [RecordWidth-1:0] corner_records_overrun_record_i,

    input  logic [   RecordWidth-1:0] detector_records_record_i,
    output logic [ThresholdWidth-1:0] records_detector_threshold_o,

    output logic                                  records_report_valid_o,
    output logic           [     RecordWidth-1:0] records_report_record_o,
    output record_state_e                         records_report_state_o,
    output report_status_e                        records_report_status_o,
    output logic                                  records_report_overrun_o,
    output logic           [     JobTagWidth-1:0] records_report_tag_o,
    output logic           [SampleCountWidth-1:0] records_report_start_o,
    input  logic                                  report_records_free_i
);

  // An aborted head job is held back this many cycles before it is ended, so
  // that a start the ingress decided from the old head still wins the race.
  localparam int unsigned AbortGuardCycles = 8;
  localparam int unsigned GuardWidth = $clog2(AbortGuardCycles);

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
  record_mask_t                                           overrun_q;
  record_mask_t                                           pending_q;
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
  record_mask_t                   event_taken;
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
    end
  end

  assign eligible_mask = queued_mask & ~pending_q;
  assign event_taken   = start_hit | late_hit;
  assign first_valid   = eligible_mask != '0;
  assign first_record  = first_in_order(eligible_mask, oldest_record);
  assign first_onehot  = first_valid ? record_mask_t'(1) << first_record : '0;

  // ===========================================================================
  // Abort targets
  // ===========================================================================
  // The oldest eligible job may already be seen by the ingress as the head, so
  // it is guarded. Any other target is ended at once.
  record_mask_t abort_candidates;
  record_mask_t abort_target;
  record_mask_t abort_now;
  record_mask_t abort_guarded;
  record_mask_t guard_expired;
  logic         abort_missed_now;
  logic         abort_missed_later;

  always_comb begin
    for (int unsigned record = 0; record < RecordCount; record++) begin
      abort_candidates[record] = eligible_mask[record]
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

  // A start or LATE decision that meets the abort wins
  assign abort_guarded = abort_target & ~event_taken & first_onehot;
  assign abort_now = abort_target & ~event_taken & ~first_onehot;

  // This version cannot end a job that is taking samples, so an abort of all
  // jobs that meets one is reported as missed
  assign abort_missed_now = regs_records_abort_i
                            && ((abort_target & ~event_taken) == '0
                                || (regs_records_abort_all_i
                                    && (taking_q != '0 || (abort_target & start_hit) != '0)));
  assign abort_missed_later = (pending_q & event_taken) != '0;

  always_comb begin
    for (int unsigned record = 0; record < RecordCount; record++) begin
      guard_expired[record] = pending_q[record] && guard_q[record] == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_regs_abort_missed_o <= 1'b0;
    end else begin
      records_regs_abort_missed_o <= abort_missed_now || abort_missed_later;
    end
  end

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
    logic overrun_hit;
    logic abort_end;

    assign take = submit_write && submit_record == RecordWidth'(record);
    assign release_record = free_write && oldest_record == RecordWidth'(record);
    assign overrun_hit    = corner_records_overrun_i
                            && corner_records_overrun_record_i == RecordWidth'(record)
                            && state_q[record] == RecordRunning;
    assign abort_end = abort_now[record] || (guard_expired[record] && !event_taken[record]);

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
        state_q[record] <= RecordRunning;
      end else if (late_hit[record]) begin
        state_q[record]  <= RecordFinished;
        status_q[record] <= StatusLate;
      end else if (abort_end) begin
        state_q[record]  <= RecordFinished;
        status_q[record] <= StatusAborted;
      end
    end

    // Flags
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        started_q[record] <= 1'b0;
        taking_q[record]  <= 1'b0;
        overrun_q[record] <= 1'b0;
      end else if (take || release_record) begin
        started_q[record] <= 1'b0;
        taking_q[record]  <= 1'b0;
        overrun_q[record] <= 1'b0;
      end else begin
        if (start_hit[record]) begin
          started_q[record] <= 1'b1;
        end
        if (start_hit[record] || last_hit[record]) begin
          taking_q[record] <= start_hit[record];
        end
        if (overrun_hit) begin
          overrun_q[record] <= 1'b1;
        end
      end
    end

    // Abort guard
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[record] <= 1'b0;
        guard_q[record]   <= '0;
      end else if (abort_guarded[record]) begin
        pending_q[record] <= 1'b1;
        guard_q[record]   <= GuardWidth'(AbortGuardCycles - 1);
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
  assign records_report_overrun_o = overrun_q[oldest_record];
  assign records_report_tag_o = desc_q[oldest_record].tag;
  assign records_report_start_o   = started_q[oldest_record] ? start_index_q[oldest_record]
                                  : oldest_immediate ? '0 : oldest_time;

endmodule
