// =============================================================================
// bba_im_formal_sva.sv : front end proof properties as concurrent assertions
// =============================================================================

module bba_im_formal_sva
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sample port and ingress
    input logic                  sample_valid_i,
    input logic [InputWidth-1:0] sample_i_i,
    input logic [InputWidth-1:0] sample_q_i,
    input logic                  lost_i,
    input tag_t                  arrival_tag_i,

    // Control
    input bank_t    [1:0] banks_i,
    input logic           bank_i,
    input logic           commit_i,
    input restart_t       restart_i,

    // Hand-overs and output
    input sweep_t        sweep_i,
    input blank_sample_t blanker_sample_i,
    input notch_sample_t notch_sample_i,
    input out_sample_t   monitor_sample_i,
    input logic          sample_valid_o,

    // Monitor and status
    input logic            [  IrqCount-1:0] irq_status_i,
    input snapshot_t                        snapshot_i,
    input monitor_events_t                  events_i,
    input logic            [CountWidth-1:0] missed_i
);

  localparam int unsigned HistorySweeps = DelaySweeps + 2;
  localparam int unsigned WaitWidth = $clog2(InputFifoDepth + 1);
  localparam int unsigned InsideWidth = 6;
  localparam int unsigned OutputPhase = LatencyCycles % SweepCycles;
  localparam int unsigned OutputSweeps = LatencyCycles / SweepCycles;
  localparam logic [SlotWidth-1:0] PhaseLast = SlotWidth'(SweepCycles - 1);
  localparam logic [WindowCountWidth-1:0] WindowCountOne = WindowCountWidth'(1);
  localparam logic [InputWidth-1:0] PartMin = {1'b1, {(InputWidth - 1) {1'b0}}};
  localparam logic [InputWidth-1:0] PartMax = {1'b0, {(InputWidth - 1) {1'b1}}};

  typedef struct packed {
    tag_t                  tag;
    logic [InputWidth-1:0] i;
    logic [InputWidth-1:0] q;
  } port_sample_t;

  typedef struct packed {
    logic                  blank;
    logic                  suspended;
    logic                  suspension_start;
    logic [PowerWidth-1:0] power;
  } side_t;

  // ===========================================================================
  // Ingress rules
  // ===========================================================================
  // Waiting samples, oldest first, the sweep phase and the sample that the
  // next sweep takes
  port_sample_t [InputFifoDepth-1:0] queue_q;
  logic         [     WaitWidth-1:0] waiting_q;
  logic         [     SlotWidth-1:0] phase_q;
  logic                              start_valid_q;
  port_sample_t                      start_sample_q;
  logic                              arrive_lost;
  logic                              arrive_kept;
  logic                              take;
  port_sample_t                      arriving;

  assign arrive_lost = sample_valid_i && waiting_q == WaitWidth'(InputFifoDepth);
  assign arrive_kept = sample_valid_i && !arrive_lost;
  assign take        = phase_q == PhaseLast && (waiting_q != '0 || arrive_kept);

  // Tags of an arriving sample
  logic     [         LostWidth:0] lost_since_q;
  restart_t                        pending_q;
  logic     [WindowCountWidth-1:0] window_count_q;
  logic     [  ClipCountWidth-1:0] clips;
  tag_t                            expected_tag;

  assign clips = ClipCountWidth'(sample_i_i == PartMin || sample_i_i == PartMax) +
      ClipCountWidth'(sample_q_i == PartMin || sample_q_i == PartMax);

  always_comb begin
    expected_tag = '0;
    expected_tag.bank = bank_i;
    expected_tag.restart = pending_q;
    expected_tag.lost = LostWidth'(lost_since_q);
    expected_tag.clips = clips;
    expected_tag.window_last =
        window_count_q + 1'b1 >= (WindowCountOne << banks_i[bank_i].mon_window);
  end

  assign arriving = '{tag: expected_tag, i: sample_i_i, q: sample_q_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q        <= '0;
      waiting_q      <= '0;
      phase_q        <= '0;
      start_valid_q  <= 1'b0;
      start_sample_q <= '0;
      lost_since_q   <= '0;
      pending_q      <= '0;
      window_count_q <= '0;
    end else begin
      port_sample_t [InputFifoDepth-1:0] queue;
      logic [WaitWidth-1:0] waiting;

      queue   = queue_q;
      waiting = waiting_q;
      if (arrive_kept) begin
        queue[waiting[1:0]] = arriving;
        waiting             = waiting + 1'b1;
      end
      if (take) begin
        start_sample_q <= queue[0];
        for (int unsigned k = 0; k + 1 < InputFifoDepth; k++) begin
          queue[k] = queue[k+1];
        end
        waiting = waiting - 1'b1;
      end
      queue_q       <= queue;
      waiting_q     <= waiting;
      phase_q       <= (phase_q == PhaseLast) ? '0 : phase_q + 1'b1;
      start_valid_q <= take;

      if (arrive_lost) begin
        lost_since_q <= lost_since_q + 1'b1;
      end else if (arrive_kept) begin
        lost_since_q <= '0;
      end
      pending_q <= (arrive_kept ? '0 : pending_q) | (commit_i ? restart_i : '0);
      if (arrive_kept) begin
        window_count_q <= expected_tag.window_last ? '0 : window_count_q + 1'b1;
      end
    end
  end

  a_lost :
  assert property (@(posedge clk_i) rst_ni |-> lost_i == arrive_lost);

  a_arrival_tag :
  assert property (@(posedge clk_i) rst_ni && arrive_kept |-> arrival_tag_i == expected_tag);

  a_sweep_taken :
  assert property (@(posedge clk_i) rst_ni && phase_q == '0 |->
      sweep_i.valid == start_valid_q && sweep_i.slot == '0 &&
      (!start_valid_q || (sweep_i.tag == start_sample_q.tag && sweep_i.i == start_sample_q.i &&
                          sweep_i.q == start_sample_q.q)));

  // ===========================================================================
  // Sample order and latency
  // ===========================================================================
  // One entry per sweep, newest first, loaded in the sweep's first cycle
  typedef struct packed {
    logic                 valid;
    port_sample_t sample;
  } history_t;

  history_t [HistorySweeps-1:0] history_q;
  side_t                        exit_side_q;
  side_t                        notch_side_q;
  side_t                        blanker_side;
  side_t                        notch_side;
  side_t                        monitor_side;

  assign blanker_side = '{
          blank: blanker_sample_i.blank,
          suspended: blanker_sample_i.suspended,
          suspension_start: blanker_sample_i.suspension_start,
          power: blanker_sample_i.power
      };
  assign notch_side = '{
          blank: notch_sample_i.blank,
          suspended: notch_sample_i.suspended,
          suspension_start: notch_sample_i.suspension_start,
          power: notch_sample_i.power
      };
  assign monitor_side = '{
          blank: monitor_sample_i.blank,
          suspended: monitor_sample_i.suspended,
          suspension_start: monitor_sample_i.suspension_start,
          power: monitor_sample_i.in_power
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q    <= '0;
      exit_side_q  <= '0;
      notch_side_q <= '0;
    end else if (phase_q == '0) begin
      history_q <= {
        history_q[HistorySweeps-2:0], history_t'{valid: start_valid_q, sample : start_sample_q}
      };
      exit_side_q <= blanker_side;
      notch_side_q <= notch_side;
    end
  end

  // Blanker exit in the first cycle of the sweep 16 sweeps later
  a_blanker_exit :
  assert property (@(posedge clk_i) rst_ni |->
      blanker_sample_i.valid == (phase_q == '0 && history_q[DelaySweeps-1].valid));

  a_blanker_exit_sample :
  assert property (@(posedge clk_i) rst_ni && blanker_sample_i.valid |->
      blanker_sample_i.tag == history_q[DelaySweeps-1].sample.tag &&
      blanker_sample_i.i == history_q[DelaySweeps-1].sample.i &&
      blanker_sample_i.q == history_q[DelaySweeps-1].sample.q);

  // Notch bank exit one sweep later, with the blanker's flags and power
  a_notch_exit :
  assert property (@(posedge clk_i) rst_ni |->
      notch_sample_i.valid == (phase_q == '0 && history_q[DelaySweeps].valid));

  a_notch_exit_sample :
  assert property (@(posedge clk_i) rst_ni && notch_sample_i.valid |->
      notch_sample_i.tag == history_q[DelaySweeps].sample.tag && notch_side == exit_side_q);

  // Output port at S + LatencyCycles, with the tags, flags and power
  a_output_at_latency :
  assert property (@(posedge clk_i) rst_ni |->
      sample_valid_o == (phase_q == SlotWidth'(OutputPhase) && history_q[OutputSweeps].valid));

  a_output_sample :
  assert property (@(posedge clk_i) rst_ni && sample_valid_o |->
      monitor_sample_i.valid && monitor_sample_i.tag == history_q[OutputSweeps].sample.tag &&
      monitor_side == notch_side_q);

  // ===========================================================================
  // Bank exclusivity
  // ===========================================================================
  // Samples inside per bank, from the arrival to the output cycle. A commit
  // overwrites the bank that is not current at the end of its cycle, so only
  // a sample leaving in that cycle may still carry that bank.
  logic [1:0][InsideWidth-1:0] inside_q;
  logic                        target;
  logic                        leaving_target;

  assign target = !bank_i;
  assign leaving_target = monitor_sample_i.valid && monitor_sample_i.tag.bank == target;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        inside_q[bank] <= inside_q[bank] +
            InsideWidth'(arrive_kept && bank_i == 1'(bank)) -
            InsideWidth'(monitor_sample_i.valid && monitor_sample_i.tag.bank == 1'(bank));
      end
    end
  end

  a_bank_free :
  assert property (@(posedge clk_i) rst_ni && commit_i |->
      inside_q[target] == InsideWidth'(leaving_target));

  // ===========================================================================
  // One outcome per window
  // ===========================================================================
  logic                  window_end;
  logic                  window_open;
  logic [CountWidth-1:0] number_q;
  logic [CountWidth-1:0] discarded_q;

  assign window_end  = monitor_sample_i.valid && monitor_sample_i.tag.window_last;
  assign window_open = !irq_status_i[IrqWindow];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      number_q    <= '0;
      discarded_q <= '0;
    end else begin
      if (window_end) begin
        number_q <= number_q + 1'b1;
      end
      if (window_end && !window_open) begin
        discarded_q <= discarded_q + 1'b1;
      end
    end
  end

  a_window_published :
  assert property (@(posedge clk_i) rst_ni && window_end && window_open |=> !rst_ni ||
      (snapshot_i.index == $past(
      number_q
  ) && irq_status_i[IrqWindow] && missed_i == $past(
      missed_i
  )));

  a_window_missed :
  assert property (@(posedge clk_i) rst_ni && window_end && !window_open |=> !rst_ni ||
      (missed_i == $past(
      missed_i
  ) + 1'b1 && irq_status_i[IrqMissed] && snapshot_i == $past(
      snapshot_i
  )));

  a_window_none :
  assert property (@(posedge clk_i) rst_ni && !window_end |=> !rst_ni || (missed_i == $past(
      missed_i
  ) && snapshot_i == $past(
      snapshot_i
  )));

  a_missed_count :
  assert property (@(posedge clk_i) rst_ni |-> missed_i == discarded_q);

  a_window_events :
  assert property (@(posedge clk_i) rst_ni |->
      events_i.published == (window_end && window_open) &&
      events_i.missed == (window_end && !window_open));

  // Values that the properties do not constrain
  logic unused_inputs;
  assign unused_inputs = ^{
      notch_sample_i.engaged,
      notch_sample_i.change,
      notch_sample_i.i,
      notch_sample_i.q,
      monitor_sample_i.rq_power,
      monitor_sample_i.out_power,
      monitor_sample_i.out_clips,
      monitor_sample_i.engaged,
      monitor_sample_i.change,
      monitor_sample_i.agc_limit,
      monitor_sample_i.agc_limit_event,
      monitor_sample_i.gain,
      events_i.suspension,
      events_i.change,
      events_i.agc_limit
  };

endmodule
