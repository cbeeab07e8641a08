// =============================================================================
// bba_records_checker.sv : job record, queue and head assertions
// =============================================================================

module bba_records_checker
  import bba_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input record_state_e  [RecordCount-1:0] state_q,
    input report_status_e [RecordCount-1:0] status_q,
    input job_desc_t      [RecordCount-1:0] desc_q,
    input logic           [RecordCount-1:0] eligible_mask,
    input logic           [RecordCount-1:0] taking_q,
    input logic           [RecordCount-1:0] stopping_q,
    input logic           [RecordCount-1:0] stop_request,
    input job_stop_t                        stop_o,
    input job_flush_t                       flush_o,
    input logic           [  RecordWidth:0] oldest_ptr_q,
    input logic           [  RecordWidth:0] newest_ptr_q,
    input logic                             first_valid,
    input logic           [RecordWidth-1:0] first_record,
    input queue_head_t                      head_q,
    input job_event_t                       event_i,
    input logic                             submit_i,
    input logic                             free_i
);

  logic unused_sample_index;
  assign unused_sample_index = ^event_i.sample_index;

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  logic [  RecordWidth:0] used;
  logic [RecordWidth-1:0] oldest;
  logic [RecordWidth-1:0] newest;
  logic [RecordCount-1:0] in_use;
  logic [RecordCount-1:0] older_than_head;

  assign used   = newest_ptr_q - oldest_ptr_q;
  assign oldest = oldest_ptr_q[RecordWidth-1:0];
  assign newest = newest_ptr_q[RecordWidth-1:0];

  always_comb begin
    for (int unsigned record = 0; record < RecordCount; record++) begin
      logic [RecordWidth-1:0] age;
      logic [RecordWidth-1:0] head_age;
      age                     = RecordWidth'(record) - oldest;
      head_age                = head_q.record - oldest;
      in_use[record]          = (RecordWidth + 1)'(age) < used;
      older_than_head[record] = age < head_age;
    end
  end

  property records_bounded_p;
    @(posedge clk_i) disable iff (!rst_ni) used <= (RecordWidth + 1)'(RecordCount);
  endproperty
  assert property (records_bounded_p)
  else $error("records: more than %0d records in use", RecordCount);

  property queue_bounded_p;
    @(posedge clk_i) disable iff (!rst_ni) $countones(
        eligible_mask
    ) <= QueueDepth;
  endproperty
  assert property (queue_bounded_p)
  else $error("records: more than %0d jobs queued", QueueDepth);

  for (genvar record = 0; record < RecordCount; record++) begin : g_record
    property used_in_order_p;
      @(posedge clk_i) disable iff (!rst_ni) (state_q[record] != RecordFree) == in_use[record];
    endproperty
    assert property (used_in_order_p)
    else $error("records: record %0d in use outside the submission order", record);
  end

  // ===========================================================================
  // Take and free
  // ===========================================================================
  property submit_takes_free_p;
    @(posedge clk_i) disable iff (!rst_ni)
      submit_i |-> used < (RecordWidth + 1)'(RecordCount) && state_q[newest] == RecordFree;
  endproperty
  assert property (submit_takes_free_p)
  else $error("records: submit into a record in use");

  property free_once_p;
    @(posedge clk_i) disable iff (!rst_ni)
      free_i |-> used != '0 && state_q[oldest] inside {RecordRunning, RecordFinished};
  endproperty
  assert property (free_once_p)
  else $error("records: record %0d freed while free or queued", oldest);

  // ===========================================================================
  // Queue head
  // ===========================================================================
  property head_is_oldest_p;
    @(posedge clk_i) disable iff (!rst_ni)
      head_q.valid |-> state_q[head_q.record] == RecordQueued
                       && (eligible_mask & older_than_head) == '0;
  endproperty
  assert property (head_is_oldest_p)
  else $error("records: head %0d is not the oldest queued record", head_q.record);

  property head_descriptor_p;
    @(posedge clk_i) disable iff (!rst_ni) head_q.valid |-> head_q.desc == desc_q[head_q.record];
  endproperty
  assert property (head_descriptor_p)
  else $error("records: head descriptor differs from its record");

  property head_follows_p;
    @(posedge clk_i) disable iff (!rst_ni) (first_valid && $stable(
        first_record
    )) [* 4] |-> head_q.valid && head_q.record == first_record;
  endproperty
  assert property (head_follows_p)
  else $error("records: head did not move to record %0d within four cycles", first_record);

  property head_empty_p;
    @(posedge clk_i) disable iff (!rst_ni) (!first_valid) [* 3] |-> !head_q.valid;
  endproperty
  assert property (head_empty_p)
  else $error("records: head valid with no queued job");

  // ===========================================================================
  // Ingress events
  // ===========================================================================
  property decision_on_queued_p;
    @(posedge clk_i) disable iff (!rst_ni)
      event_i.start || event_i.late |-> state_q[event_i.record] == RecordQueued;
  endproperty
  assert property (decision_on_queued_p)
  else $error("records: start or LATE for record %0d, which is not queued", event_i.record);

  property last_on_taking_p;
    @(posedge clk_i) disable iff (!rst_ni) event_i.last |-> taking_q[event_i.record];
  endproperty
  assert property (last_on_taking_p)
  else $error("records: last sample for record %0d, which takes no samples", event_i.record);

  property one_event_p;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {event_i.start, event_i.late, event_i.last}
    );
  endproperty
  assert property (one_event_p)
  else $error("records: more than one job event in a cycle");

  // ===========================================================================
  // Stop and flush
  // ===========================================================================
  property one_stop_p;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        stop_request
    );
  endproperty
  assert property (one_stop_p)
  else $error("records: stop requested for more than one record");

  property stop_of_taking_p;
    @(posedge clk_i) disable iff (!rst_ni)
      stop_o.valid |-> taking_q[stop_o.record] && stopping_q[stop_o.record];
  endproperty
  assert property (stop_of_taking_p)
  else $error("records: stop sent for record %0d, which takes no samples", stop_o.record);

  property stopped_on_request_p;
    @(posedge clk_i) disable iff (!rst_ni)
      event_i.last && event_i.stopped |-> stopping_q[event_i.record];
  endproperty
  assert property (stopped_on_request_p)
  else $error("records: record %0d stopped without a request", event_i.record);

  // Stopped last of the previous cycle
  logic                   stopped_q;
  logic [RecordWidth-1:0] stopped_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q        <= 1'b0;
      stopped_record_q <= '0;
    end else begin
      stopped_q        <= event_i.last && event_i.stopped;
      stopped_record_q <= event_i.record;
    end
  end

  property stopped_finishes_p;
    @(posedge clk_i) disable iff (!rst_ni)
      stopped_q |-> state_q[stopped_record_q] == RecordFinished
                    && status_q[stopped_record_q] inside {StatusAborted, StatusOverrun};
  endproperty
  assert property (stopped_finishes_p)
  else $error("records: stopped record %0d not finished ABORTED or OVERRUN", stopped_record_q);

  property flush_follows_stop_p;
    @(posedge clk_i) disable iff (!rst_ni)
      flush_o.valid == stopped_q && (!stopped_q || flush_o.record == stopped_record_q);
  endproperty
  assert property (flush_follows_stop_p)
  else $error("records: flush does not follow a stopped last");

endmodule
