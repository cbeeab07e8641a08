// =============================================================================
// bba_im_formal_order.sv : front end sample order proof harness
// =============================================================================

module bba_im_formal_order
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sample port
    input logic                  sample_valid_i,
    input logic [InputWidth-1:0] sample_i_i,
    input logic [InputWidth-1:0] sample_q_i,

    // Control side
    input bank_t    [1:0] banks_i,
    input logic           bank_i,
    input logic           commit_i,
    input restart_t       restart_i,

    // Watched arrival
    input logic watch_i
);

  localparam int unsigned HistorySweeps = DelaySweeps + 2;
  localparam int unsigned WaitWidth = $clog2(InputFifoDepth + 1);
  localparam int unsigned AgeWidth = $clog2(LatencyCycles + 2);
  localparam int unsigned WaitCycles = InputFifoDepth * SweepCycles;
  localparam int unsigned WaitAgeWidth = $clog2(WaitCycles);
  localparam int unsigned LineAge = 7;
  localparam int unsigned NotchAge = NotchEntryCycle;
  localparam int unsigned RequantAge = RequantEntryCycle;
  localparam int unsigned PortAge = LatencyCycles;
  localparam int unsigned OutputPhase = LatencyCycles % SweepCycles;
  localparam int unsigned OutputSweeps = LatencyCycles / SweepCycles;
  localparam logic [SlotWidth-1:0] PhaseLast = SlotWidth'(SweepCycles - 1);
  localparam logic [WindowCountWidth-1:0] WindowCountOne = WindowCountWidth'(1);

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  // verilator lint_off PROCASSINIT
  logic first_cycle_q = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  a_reset_first :
  assume property (@(posedge clk_i) !first_cycle_q || !rst_ni);

  // Banks hold only windows that pass the register range check
  a_window_range :
  assume property (@(posedge clk_i)
      banks_i[0].mon_window >= ShiftFieldWidth'(MonWindowMin) &&
      banks_i[0].mon_window <= ShiftFieldWidth'(MonWindowMax) &&
      banks_i[1].mon_window >= ShiftFieldWidth'(MonWindowMin) &&
      banks_i[1].mon_window <= ShiftFieldWidth'(MonWindowMax));

  // ===========================================================================
  // Datapath units
  // ===========================================================================
  sweep_t                                 sweep;
  logic            [SampleCountWidth-1:0] count;
  logic                                   lost;
  blank_sample_t                          blanker_sample;
  logic            [      PowerWidth-1:0] floor_level;
  notch_sample_t                          notch_sample;
  stage_snapshot_t [      StageCount-1:0] stage_snapshot;
  logic                                   port_valid;
  logic            [     OutputWidth-1:0] port_i;
  logic            [     OutputWidth-1:0] port_q;
  out_sample_t                            monitor_sample;

  bba_im_ingress u_ingress (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .sample_valid_i           (sample_valid_i),
      .sample_i_i               (sample_i_i),
      .sample_q_i               (sample_q_i),
      .control_ingress_bank_i   (bank_i),
      .control_ingress_commit_i (commit_i),
      .control_ingress_restart_i(restart_i),
      .control_units_banks_i    (banks_i),
      .ingress_blanker_sweep_o  (sweep),
      .ingress_control_count_o  (count),
      .ingress_control_lost_o   (lost)
  );

  bba_im_blanker u_blanker (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .ingress_blanker_sweep_i(sweep),
      .control_units_banks_i  (banks_i),
      .blanker_notch_sample_o (blanker_sample),
      .blanker_monitor_floor_o(floor_level)
  );

  bba_im_notch u_notch (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .blanker_notch_sample_i  (blanker_sample),
      .control_units_banks_i   (banks_i),
      .notch_requant_sample_o  (notch_sample),
      .notch_monitor_snapshot_o(stage_snapshot)
  );

  bba_im_requant u_requant (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .notch_requant_sample_i  (notch_sample),
      .control_units_banks_i   (banks_i),
      .requant_port_valid_o    (port_valid),
      .requant_port_i_o        (port_i),
      .requant_port_q_o        (port_q),
      .requant_monitor_sample_o(monitor_sample)
  );

  logic unused_outputs;
  assign unused_outputs = ^{count, floor_level, stage_snapshot, port_i, port_q};

  // ===========================================================================
  // Ingress rules
  // ===========================================================================
  // Samples waiting at the start of the cycle, the sweep phase, and one bit
  // per sweep, newest first, that tells whether the sweep took a sample.
  logic [    WaitWidth-1:0] waiting_q;
  logic [    SlotWidth-1:0] phase_q;
  logic [HistorySweeps-1:0] taken_q;
  logic                     arrive_lost;
  logic                     arrive_kept;
  logic                     take;
  logic [    WaitWidth-1:0] waiting_next;

  assign arrive_lost  = sample_valid_i && waiting_q == WaitWidth'(InputFifoDepth);
  assign arrive_kept  = sample_valid_i && !arrive_lost;
  assign take         = phase_q == PhaseLast && (waiting_q != '0 || arrive_kept);
  assign waiting_next = waiting_q + WaitWidth'(arrive_kept) - WaitWidth'(take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      phase_q   <= '0;
      taken_q   <= '0;
    end else begin
      waiting_q <= waiting_next;
      phase_q   <= (phase_q == PhaseLast) ? '0 : phase_q + 1'b1;
      if (phase_q == PhaseLast) begin
        taken_q <= {taken_q[HistorySweeps-2:0], take};
      end
    end
  end

  // Tags: lost count, pending restarts and the window count
  logic     [         LostWidth:0] lost_since_q;
  restart_t                        pending_q;
  logic     [WindowCountWidth-1:0] window_count_q;
  logic     [WindowCountWidth-1:0] window_length;
  logic     [  ClipCountWidth-1:0] clips;
  tag_t                            expected_tag;

  assign window_length = WindowCountOne << banks_i[bank_i].mon_window;
  assign clips = ClipCountWidth'(sample_i_i == 12'h800 || sample_i_i == 12'h7FF) +
      ClipCountWidth'(sample_q_i == 12'h800 || sample_q_i == 12'h7FF);

  always_comb begin
    expected_tag             = '0;
    expected_tag.bank        = bank_i;
    expected_tag.restart     = pending_q;
    expected_tag.lost        = LostWidth'(lost_since_q);
    expected_tag.clips       = clips;
    expected_tag.window_last = window_count_q + 1'b1 >= window_length;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_since_q   <= '0;
      pending_q      <= '0;
      window_count_q <= '0;
    end else begin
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

  // ===========================================================================
  // Sample order
  // ===========================================================================
  // Each sweep that took a sample gives exactly one output LatencyCycles
  // after it starts, and no other cycle has one.
  logic expected_output;

  assign expected_output = phase_q == SlotWidth'(OutputPhase) && taken_q[OutputSweeps];

  a_output_at_latency :
  assert property (@(posedge clk_i) !rst_ni || port_valid == expected_output);

  a_monitor_with_port :
  assert property (@(posedge clk_i) !rst_ni || monitor_sample.valid == port_valid);

  a_lost :
  assert property (@(posedge clk_i) !rst_ni || lost == arrive_lost);

  a_tag :
  assert property (@(posedge clk_i)
      !rst_ni || !arrive_kept || u_ingress.port_sample.tag == expected_tag);

  // ===========================================================================
  // Watched sample
  // ===========================================================================
  // One kept arrival, picked freely, is followed from the port to the
  // output. Its place in the queue is the number of older samples waiting.
  typedef struct packed {
    tag_t                         tag;
    logic signed [InputWidth-1:0] i;
    logic signed [InputWidth-1:0] q;
  } port_sample_t;

  typedef struct packed {
    logic                  suspended;
    logic                  suspension_start;
    logic [PowerWidth-1:0] power;
  } side_t;

  logic                            watch;
  logic                            watched_q;
  logic                            accepted_q;
  logic         [   WaitWidth-1:0] ahead_q;
  logic         [    AgeWidth-1:0] age_q;
  logic         [WaitAgeWidth-1:0] wait_q;
  logic         [   SlotWidth-1:0] line_entry_q;
  port_sample_t                    watched_sample_q;
  side_t                           watched_side_q;
  logic                            watched_blank_q;
  logic                            taken_now;

  assign watch = watch_i && arrive_kept && !watched_q;
  assign taken_now = take &&
      ((watched_q && !accepted_q && ahead_q == '0) || (watch && waiting_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q        <= 1'b0;
      accepted_q       <= 1'b0;
      ahead_q          <= '0;
      age_q            <= '0;
      wait_q           <= '0;
      line_entry_q     <= '0;
      watched_sample_q <= '0;
      watched_side_q   <= '0;
      watched_blank_q  <= 1'b0;
    end else begin
      if (watch) begin
        watched_q        <= 1'b1;
        ahead_q          <= waiting_q - WaitWidth'(take && waiting_q != '0);
        watched_sample_q <= '{tag: expected_tag, i: sample_i_i, q: sample_q_i};
      end else if (watched_q && !accepted_q && take && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end

      if (taken_now) begin
        accepted_q <= 1'b1;
      end
      if (watched_q && !accepted_q && !taken_now) begin
        wait_q <= wait_q + 1'b1;
      end
      if (accepted_q && age_q <= AgeWidth'(PortAge)) begin
        age_q <= age_q + 1'b1;
      end
      if (accepted_q && phase_q == PhaseLast && age_q >= AgeWidth'(LineAge)) begin
        line_entry_q <= line_entry_q + 1'b1;
      end

      if (accepted_q && age_q == AgeWidth'(LineAge - 1)) begin
        watched_side_q <= '{
            suspended: u_blanker.entry_line_sample.suspended,
            suspension_start: u_blanker.entry_line_sample.suspension_start,
            power: u_blanker.entry_line_sample.power
        };
      end
      if (accepted_q && age_q == AgeWidth'(NotchAge)) begin
        watched_blank_q <= blanker_sample.blank;
      end
    end
  end

  // Accepted in a sweep that starts at most WaitCycles after its arrival
  a_watched_wait :
  assert property (@(posedge clk_i)
      !rst_ni || !taken_now || !watched_q || wait_q < WaitAgeWidth'(WaitCycles - 1));

  // Accepted in its sweep with its own values and tags
  a_watched_accepted :
  assert property (@(posedge clk_i)
      !rst_ni || !accepted_q || age_q != '0 ||
      (sweep.valid && sweep.slot == '0 && sweep.tag == watched_sample_q.tag &&
       sweep.i == watched_sample_q.i && sweep.q == watched_sample_q.q));

  // Leaves the delay line, the notch bank and the port on time, unchanged
  a_watched_blanker :
  assert property (@(posedge clk_i)
      !rst_ni || !accepted_q || age_q != AgeWidth'(NotchAge) ||
      (blanker_sample.valid && blanker_sample.tag == watched_sample_q.tag &&
       blanker_sample.i == watched_sample_q.i && blanker_sample.q == watched_sample_q.q &&
       blanker_sample.suspended == watched_side_q.suspended &&
       blanker_sample.suspension_start == watched_side_q.suspension_start &&
       blanker_sample.power == watched_side_q.power));

  a_watched_notch :
  assert property (@(posedge clk_i)
      !rst_ni || !accepted_q || age_q != AgeWidth'(RequantAge) ||
      (notch_sample.valid && notch_sample.tag == watched_sample_q.tag &&
       notch_sample.blank == watched_blank_q &&
       notch_sample.suspended == watched_side_q.suspended &&
       notch_sample.suspension_start == watched_side_q.suspension_start &&
       notch_sample.power == watched_side_q.power));

  a_watched_port :
  assert property (@(posedge clk_i)
      !rst_ni || !accepted_q || age_q != AgeWidth'(PortAge) ||
      (port_valid && monitor_sample.tag == watched_sample_q.tag &&
       monitor_sample.blank == watched_blank_q &&
       monitor_sample.suspended == watched_side_q.suspended &&
       monitor_sample.suspension_start == watched_side_q.suspension_start &&
       monitor_sample.in_power == watched_side_q.power));

  c_watched_port :
  cover property (@(posedge clk_i)
      rst_ni && accepted_q && age_q == AgeWidth'(PortAge) && port_valid);

  // ===========================================================================
  // Invariants of the schedule
  // ===========================================================================
  h_waiting :
  assert property (@(posedge clk_i)
      !rst_ni || (waiting_q <= WaitWidth'(InputFifoDepth) && waiting_q == u_ingress.fifo_count));

  h_phase :
  assert property (@(posedge clk_i) !rst_ni || (phase_q <= PhaseLast && sweep.slot == phase_q));

  h_sweep :
  assert property (@(posedge clk_i) !rst_ni || sweep.valid == taken_q[0]);

  // Losses since the last kept sample fall in the cycles in which four
  // samples wait, and a sweep start always frees one place
  h_lost_since :
  assert property (@(posedge clk_i)
      !rst_ni || (u_ingress.lost_count_q == LostWidth'(lost_since_q) &&
                  (waiting_q == WaitWidth'(InputFifoDepth) ?
                   lost_since_q <= (LostWidth + 1)'(phase_q) :
                   lost_since_q <= (LostWidth + 1)'(SweepCycles))));

  h_fifo_pointers :
  assert property (@(posedge clk_i)
      !rst_ni || u_ingress.u_input_fifo.write_ptr_q ==
      u_ingress.u_input_fifo.read_ptr_q + 2'(u_ingress.u_input_fifo.count_q));

  h_pending :
  assert property (@(posedge clk_i) !rst_ni || u_ingress.restart_pending_q == pending_q);

  h_window :
  assert property (@(posedge clk_i)
      !rst_ni || (u_ingress.window_count_q == window_count_q &&
                  window_count_q < (WindowCountOne << MonWindowMax)));

  for (genvar k = 1; k < DelaySweeps; k++) begin : g_line
    h_line :
    assert property (@(posedge clk_i)
        !rst_ni || u_blanker.u_delay_line.flags_q[k].valid == taken_q[k]);
  end

  h_line_first :
  assert property (@(posedge clk_i)
      !rst_ni || u_blanker.u_delay_line.flags_q[0].valid ==
      (taken_q[0] && phase_q >= SlotWidth'(LineAge)));

  h_line_exit :
  assert property (@(posedge clk_i)
      !rst_ni || blanker_sample.valid == (phase_q == '0 && taken_q[DelaySweeps]));

  h_notch_busy :
  assert property (@(posedge clk_i)
      !rst_ni || u_notch.busy_q == (phase_q != '0 && taken_q[DelaySweeps]));

  h_notch_phase :
  assert property (@(posedge clk_i) !rst_ni || !u_notch.busy_q || u_notch.phase_q == phase_q);

  h_notch_out :
  assert property (@(posedge clk_i)
      !rst_ni || notch_sample.valid == (phase_q == '0 && taken_q[DelaySweeps+1]));

  logic [6:0] requant_valid;
  logic [6:0] requant_expected;

  assign requant_valid = {
    u_requant.valid_s7,
    u_requant.valid_s6,
    u_requant.valid_s5,
    u_requant.valid_s4,
    u_requant.valid_s3,
    u_requant.valid_s2,
    u_requant.valid_s1
  };

  always_comb begin
    requant_expected = '0;
    for (int unsigned k = 1; k <= 7; k++) begin
      requant_expected[k-1] = taken_q[DelaySweeps+1] && phase_q == SlotWidth'(k);
    end
  end

  h_requant :
  assert property (@(posedge clk_i) !rst_ni || requant_valid == requant_expected);

  // ===========================================================================
  // Invariants of the watched sample
  // ===========================================================================
  logic [InputFifoDepth-1:0][$bits(port_sample_t)-1:0] fifo_words;
  logic [WaitWidth-1:0] fifo_place;

  for (genvar k = 0; k < InputFifoDepth; k++) begin : g_word
    assign fifo_words[k] = u_ingress.u_input_fifo.entry_q[k];
  end

  assign fifo_place = WaitWidth'(u_ingress.u_input_fifo.read_ptr_q) + ahead_q;

  h_watch_idle :
  assert property (@(posedge clk_i)
      !rst_ni || watched_q || (!accepted_q && ahead_q == '0 && wait_q == '0));

  h_watch_waiting :
  assert property (@(posedge clk_i)
      !rst_ni || !watched_q || accepted_q ||
      (ahead_q < waiting_q &&
       fifo_words[fifo_place[1:0]] == watched_sample_q));

  // Cycles waited so far plus those until the sweep that takes it
  h_watch_wait :
  assert property (@(posedge clk_i)
      !rst_ni || !watched_q || accepted_q ||
      (WaitAgeWidth + 1)'(wait_q) + (WaitAgeWidth + 1)'(PhaseLast - phase_q) +
      (WaitAgeWidth + 1)'(ahead_q) * (WaitAgeWidth + 1)'(SweepCycles) <
      (WaitAgeWidth + 1)'(WaitCycles - 1));

  h_watch_age :
  assert property (@(posedge clk_i) !rst_ni || accepted_q || (age_q == '0 && line_entry_q == '0));

  h_watch_phase :
  assert property (@(posedge clk_i)
      !rst_ni || !accepted_q || age_q > AgeWidth'(PortAge) ||
      phase_q == SlotWidth'(age_q % SweepCycles));

  h_watch_entry :
  assert property (@(posedge clk_i)
      !rst_ni || !accepted_q || age_q > AgeWidth'(PortAge) ||
      line_entry_q == SlotWidth'(age_q / SweepCycles));

  h_watch_taken :
  assert property (@(posedge clk_i)
      !rst_ni || !accepted_q || age_q > AgeWidth'(PortAge) || taken_q[line_entry_q]);

  h_watch_sweep :
  assert property (@(posedge clk_i)
      !rst_ni || !accepted_q || age_q >= AgeWidth'(SweepCycles) ||
      (sweep.valid && sweep.tag == watched_sample_q.tag &&
       sweep.i == watched_sample_q.i && sweep.q == watched_sample_q.q));

  h_watch_line :
  assert property (@(posedge clk_i)
      !rst_ni || !accepted_q || age_q < AgeWidth'(LineAge) || age_q >= AgeWidth'(NotchAge) ||
      (u_blanker.u_delay_line.flags_q[line_entry_q[3:0]].valid &&
       u_blanker.u_delay_line.values_q[line_entry_q[3:0]].tag == watched_sample_q.tag &&
       u_blanker.u_delay_line.values_q[line_entry_q[3:0]].i == watched_sample_q.i &&
       u_blanker.u_delay_line.values_q[line_entry_q[3:0]].q == watched_sample_q.q &&
       u_blanker.u_delay_line.values_q[line_entry_q[3:0]].power == watched_side_q.power &&
       u_blanker.u_delay_line.flags_q[line_entry_q[3:0]].suspended ==
       watched_side_q.suspended &&
       u_blanker.u_delay_line.flags_q[line_entry_q[3:0]].suspension_start ==
       watched_side_q.suspension_start));

  h_watch_notch :
  assert property (@(posedge clk_i)
      !rst_ni || !accepted_q || age_q <= AgeWidth'(NotchAge) || age_q > AgeWidth'(RequantAge) ||
      (u_notch.sample_q.tag == watched_sample_q.tag &&
       u_notch.sample_q.blank == watched_blank_q &&
       u_notch.sample_q.suspended == watched_side_q.suspended &&
       u_notch.sample_q.suspension_start == watched_side_q.suspension_start &&
       u_notch.sample_q.power == watched_side_q.power));

  h_watch_requant :
  assert property (@(posedge clk_i)
      !rst_ni || !accepted_q || age_q <= AgeWidth'(RequantAge) || age_q > AgeWidth'(PortAge) ||
      (u_requant.held_q.tag == watched_sample_q.tag &&
       u_requant.held_q.blank == watched_blank_q &&
       u_requant.held_q.suspended == watched_side_q.suspended &&
       u_requant.held_q.suspension_start == watched_side_q.suspension_start &&
       u_requant.held_q.in_power == watched_side_q.power));

endmodule
