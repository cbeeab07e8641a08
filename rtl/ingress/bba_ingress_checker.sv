// =============================================================================
// bba_ingress_checker.sv : ingress stream, sweep and job event assertions
// =============================================================================

module bba_ingress_checker
  import bba_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              sample_valid_i,
    input logic                              fifo_push,
    input logic                              fifo_full,
    input logic                              fifo_pop_s0,
    input logic                              fifo_empty,
    input logic       [SampleCountWidth-1:0] fifo_pop_index,
    input job_stop_t                         sequencer_ingress_stop_i,
    input logic                              mixer_valid_s5,
    input job_event_t                        ingress_job_event_o,
    input sweep_t                            ingress_sweep_o,
    input logic       [SampleCountWidth-1:0] ingress_sequencer_count_o,
    input logic                              ingress_sequencer_overflow_o,
    input logic                              ingress_sequencer_running_o
);

  localparam logic [SlotWidth-1:0] SlotLast = SlotWidth'(SlotCount - 1);
  localparam int unsigned PopToDecision = 2;
  localparam int unsigned PopToLast = 3;

  typedef struct packed {
    logic signed [MixWidth-1:0] i;
    logic signed [MixWidth-1:0] q;
    logic [RecordWidth-1:0]     record;
    logic                       job_first;
    logic                       job_last;
    logic                       dump_first;
    logic                       dump_last;
    logic [PointWidth-1:0]      dump;
    logic [SegmentWidth-1:0]    segment;
    logic                       segment_last;
    logic                       l32;
    logic [ShiftWidth-1:0]      shift;
    logic                       sec_wipe;
  } sweep_fields_t;

  job_event_t    job_event;
  sweep_t        sweep;
  sweep_fields_t sweep_fields;

  assign job_event = ingress_job_event_o;
  assign sweep = ingress_sweep_o;
  assign sweep_fields = '{
          i: sweep.i,
          q: sweep.q,
          record: sweep.record,
          job_first: sweep.job_first,
          job_last: sweep.job_last,
          dump_first: sweep.dump_first,
          dump_last: sweep.dump_last,
          dump: sweep.dump,
          segment: sweep.segment,
          segment_last: sweep.segment_last,
          l32: sweep.l32,
          shift: sweep.shift,
          sec_wipe: sweep.sec_wipe
      };

  // ===========================================================================
  // Checking window
  // ===========================================================================
  // Assertions are disabled by a flop rather than by the reset itself, so the
  // reset net is never read synchronously. They start one cycle after the
  // reset ends, when every history flop below holds a value from outside it.
  logic checking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  // ===========================================================================
  // History
  // ===========================================================================
  logic          [SampleCountWidth-1:0]                       expected_count_q;
  logic                                                       lost_q;
  logic                                                       sweep_valid_q;
  logic          [       SlotWidth-1:0]                       sweep_slot_q;
  sweep_fields_t                                              sweep_fields_q;
  logic          [       PopToLast-1:0]                       pop_history_q;
  logic          [       PopToLast-1:0][SampleCountWidth-1:0] pop_index_history_q;
  logic                                                       job_open_q;
  logic          [     RecordWidth-1:0]                       job_record_q;
  logic                                                       stop_waiting_q;
  logic          [     RecordWidth-1:0]                       stop_record_q;
  logic                                                       stop_at_pop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_count_q    <= '0;
      lost_q              <= 1'b0;
      sweep_valid_q       <= 1'b0;
      sweep_slot_q        <= '0;
      sweep_fields_q      <= '0;
      pop_history_q       <= '0;
      pop_index_history_q <= '0;
    end else begin
      expected_count_q    <= expected_count_q + SampleCountWidth'(sample_valid_i);
      lost_q              <= sample_valid_i && fifo_full;
      sweep_valid_q       <= sweep.valid;
      sweep_slot_q        <= sweep.slot;
      sweep_fields_q      <= sweep_fields;
      pop_history_q       <= {pop_history_q[PopToLast-2:0], fifo_pop_s0};
      pop_index_history_q <= {pop_index_history_q[PopToLast-2:0], fifo_pop_index};
    end
  end

  // Stop request as seen at each pop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_waiting_q <= 1'b0;
      stop_record_q  <= '0;
      stop_at_pop_q  <= 1'b0;
    end else begin
      if (sequencer_ingress_stop_i.valid) begin
        stop_waiting_q <= 1'b1;
        stop_record_q  <= sequencer_ingress_stop_i.record;
      end else if (fifo_pop_s0) begin
        stop_waiting_q <= 1'b0;
      end
      stop_at_pop_q <= fifo_pop_s0 && stop_waiting_q && job_open_q && stop_record_q == job_record_q;
    end
  end

  // Open job, as told by the events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q   <= 1'b0;
      job_record_q <= '0;
    end else if (job_event.start) begin
      job_open_q   <= 1'b1;
      job_record_q <= job_event.record;
    end else if (job_event.last) begin
      job_open_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Sample counter and input FIFO
  // ===========================================================================
  count_every_sample :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ingress_sequencer_count_o == expected_count_q);

  push_never_full :
  assert property (@(posedge clk_i) disable iff (!checking_q) fifo_push |-> !fifo_full);

  push_when_room :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      sample_valid_i && !fifo_full |-> fifo_push);

  overflow_when_lost :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ingress_sequencer_overflow_o == lost_q);

  pop_never_empty :
  assert property (@(posedge clk_i) disable iff (!checking_q) fifo_pop_s0 |-> !fifo_empty);

  one_pop_per_period :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      fifo_pop_s0 |=> !fifo_pop_s0 [* CyclesPerSample - 1]);

  // ===========================================================================
  // Sweep
  // ===========================================================================
  slot_in_range :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      sweep.valid |-> sweep.slot <= SlotLast);

  slot_counts_up :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      sweep_valid_q && sweep_slot_q != SlotLast |->
      sweep.valid && sweep.slot == sweep_slot_q + 1'b1);

  sweep_starts_at_zero :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      sweep.valid && (!sweep_valid_q || sweep_slot_q == SlotLast) |-> sweep.slot == '0);

  sweep_fields_stable :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      sweep_valid_q && sweep_slot_q != SlotLast |-> sweep_fields == sweep_fields_q);

  sweep_no_overlap :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      mixer_valid_s5 |-> !sweep.valid || sweep.slot == SlotLast);

  job_first_opens_dump :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      sweep.valid && sweep.job_first |-> sweep.dump_first && sweep.dump == '0 &&
      sweep.segment == '0 && !sweep.job_last);

  job_last_closes_dump :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      sweep.valid && sweep.job_last |-> sweep.dump_last && sweep.segment_last);

  // ===========================================================================
  // Job events
  // ===========================================================================
  one_event_kind :
  assert property (@(posedge clk_i) disable iff (!checking_q) $onehot0(
      {job_event.start, job_event.late, job_event.last}
  ));

  stopped_only_on_last :
  assert property (@(posedge clk_i) disable iff (!checking_q) job_event.stopped |-> job_event.last);

  decision_of_popped_sample :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      job_event.start || job_event.late |-> pop_history_q[PopToDecision-1] &&
      job_event.sample_index == pop_index_history_q[PopToDecision-1]);

  last_of_popped_sample :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      job_event.last && !job_event.stopped |-> pop_history_q[PopToLast-1] &&
      job_event.sample_index == pop_index_history_q[PopToLast-1]);

  stopped_at_pop :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      job_event.stopped |-> pop_history_q[0] && job_event.sample_index == pop_index_history_q[0]);

  stopped_on_request :
  assert property (@(posedge clk_i) disable iff (!checking_q) job_event.stopped |-> stop_at_pop_q);

  // A matching request at a pop stops the job there
  request_taken :
  assert property (@(posedge clk_i) disable iff (!checking_q) stop_at_pop_q |-> job_event.stopped);

  no_start_while_running :
  assert property (@(posedge clk_i) disable iff (!checking_q) job_event.start |-> !job_open_q);

  last_closes_started_job :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      job_event.last |-> job_open_q && job_event.record == job_record_q);

  running_follows_events :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ingress_sequencer_running_o == ((job_open_q || job_event.start) && !job_event.last));

  // A job stopped on its second sample closes while its first sweep runs
  sweep_of_started_job :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      sweep.valid && sweep.job_first && sweep.slot == '0 |->
      job_open_q && sweep.record == job_record_q);

endmodule
