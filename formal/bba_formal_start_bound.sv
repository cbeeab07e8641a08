// =============================================================================
// bba_formal_start_bound.sv : ingress start bound proof harness
// =============================================================================

module bba_formal_start_bound
  import bba_pkg::*;
#(
    parameter int unsigned StartBound    = 256,
    parameter int unsigned PreloadCycles = 230,
    parameter int unsigned ReadyBound    = 25
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   sample_valid_i,
    input logic [SampleWidth-1:0] sample_i_i,
    input logic [SampleWidth-1:0] sample_q_i,

    input queue_head_t                   head_i,
    input job_stop_t                     stop_i,
    input logic                          preload_done_i,
    input logic        [RecordWidth-1:0] preload_record_i
);

  localparam int unsigned GapWidth = $clog2(CyclesPerSample + 1);
  localparam int unsigned WaitWidth = $clog2(StartBound + 2);
  localparam int unsigned AgeWidth = $clog2(PreloadCycles + 1);
  localparam int unsigned ReadyWidth = $clog2(ReadyBound + 2);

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
  // Ingress
  // ===========================================================================
  job_event_t                        job_event;
  sweep_t                            sweep;
  swap_copy_t                        swap_copy;
  logic       [SampleCountWidth-1:0] sample_count;
  logic                              overflow;
  logic                              running;

  bba_ingress u_dut (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .sample_valid_i                 (sample_valid_i),
      .sample_i_i                     (sample_i_i),
      .sample_q_i                     (sample_q_i),
      .sequencer_ingress_head_i       (head_i),
      .sequencer_ingress_stop_i       (stop_i),
      .window_ingress_preload_done_i  (preload_done_i),
      .window_ingress_preload_record_i(preload_record_i),
      .ingress_job_event_o            (job_event),
      .ingress_sweep_o                (sweep),
      .ingress_window_swap_copy_o     (swap_copy),
      .ingress_sequencer_count_o      (sample_count),
      .ingress_sequencer_overflow_o   (overflow),
      .ingress_sequencer_running_o    (running)
  );

  logic unused_outputs;

  assign unused_outputs = ^{sweep, swap_copy, sample_count, overflow, job_event.last,
                            job_event.stopped, job_event.sample_index};

  // ===========================================================================
  // Preload of the head
  // ===========================================================================
  // The code window is replaced by a free preload flag and record, with one
  // promise: the head is preloaded once it has kept its record for
  // PreloadCycles cycles.
  logic [   AgeWidth-1:0] head_age_q;
  logic [RecordWidth-1:0] head_record_q;
  logic                   head_valid_q;
  logic                   head_same;

  assign head_same = head_i.valid && head_valid_q && head_i.record == head_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      head_record_q <= '0;
      head_age_q    <= '0;
    end else begin
      head_valid_q  <= head_i.valid;
      head_record_q <= head_i.record;
      if (!head_same) begin
        head_age_q <= '0;
      end else if (head_age_q != AgeWidth'(PreloadCycles)) begin
        head_age_q <= head_age_q + 1'b1;
      end
    end
  end

  a_preload_in_time :
  assume property (@(posedge clk_i)
      !rst_ni || !head_same || head_age_q != AgeWidth'(PreloadCycles) ||
      preload_done_i && preload_record_i == head_i.record);

  // ===========================================================================
  // Start bound
  // ===========================================================================
  // The wait counts while an immediate job is at the head, no job takes
  // samples and samples come no more than one sample period apart. It
  // restarts when the head changes.
  logic [ GapWidth-1:0] gap_q;
  logic                 samples_flowing;
  logic                 head_waiting;
  logic                 head_decided;
  logic [WaitWidth-1:0] wait_q;

  assign samples_flowing = gap_q < GapWidth'(CyclesPerSample);
  assign head_decided = (job_event.start || job_event.late) && job_event.record == head_i.record;
  assign head_waiting = head_i.valid && head_i.desc.immediate && !running && samples_flowing &&
                        !head_decided;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= GapWidth'(CyclesPerSample);
    end else if (sample_valid_i) begin
      gap_q <= '0;
    end else if (samples_flowing) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      if (!head_waiting) begin
        wait_q <= '0;
      end else if (wait_q == '0 || head_i.record != head_record_q) begin
        wait_q <= WaitWidth'(1);
      end else if (wait_q <= WaitWidth'(StartBound)) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  a_immediate_start_bounded :
  assert property (@(posedge clk_i) !rst_ni || wait_q <= WaitWidth'(StartBound));

  // ===========================================================================
  // Proof split
  // ===========================================================================
  // A counter to 256 is too deep for a direct proof. The wait is split into
  // the preload, which the head age covers, and the time from a preloaded
  // head to its start, which is proved on its own. The lemmas then give the
  // bound by induction.
  logic [ReadyWidth-1:0] ready_q;
  logic                  head_preloaded;

  assign head_preloaded = head_waiting && head_same && head_age_q == AgeWidth'(PreloadCycles);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else if (!head_preloaded) begin
      ready_q <= '0;
    end else if (ready_q <= ReadyWidth'(ReadyBound)) begin
      ready_q <= ready_q + 1'b1;
    end
  end

  a_preloaded_start_bounded :
  assert property (@(posedge clk_i) !rst_ni || ready_q <= ReadyWidth'(ReadyBound));

  a_age_in_range :
  assert property (@(posedge clk_i) !rst_ni || head_age_q <= AgeWidth'(PreloadCycles));

  a_wait_has_head :
  assert property (@(posedge clk_i) !rst_ni || wait_q == '0 || head_valid_q);

  a_wait_within_age :
  assert property (@(posedge clk_i)
      !rst_ni || wait_q == '0 || head_age_q == AgeWidth'(PreloadCycles) ||
      32'(wait_q) <= 32'(head_age_q) + 1);

  a_wait_within_ready :
  assert property (@(posedge clk_i)
      !rst_ni || wait_q == '0 || head_age_q != AgeWidth'(PreloadCycles) ||
      32'(wait_q) <= 32'(ready_q) + PreloadCycles + 1);

endmodule
