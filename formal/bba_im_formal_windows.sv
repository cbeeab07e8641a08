// =============================================================================
// bba_im_formal_windows.sv : monitor window outcome proof harness
// =============================================================================

module bba_im_formal_windows
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requantizer, blanker and notch side
    input out_sample_t                      sample_i,
    input logic            [PowerWidth-1:0] floor_i,
    input stage_snapshot_t [StageCount-1:0] stages_i,

    // Ingress side
    input logic [SampleCountWidth-1:0] count_i,
    input logic                        lost_i,

    // Register port
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [ApbAddrWidth-1:0] paddr_i,
    input logic [ApbDataWidth-1:0] pwdata_i,
    input logic [             3:0] pstrb_i,
    input logic [             2:0] pprot_i
);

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

  // ===========================================================================
  // Monitor and control
  // ===========================================================================
  snapshot_t                          snapshot;
  monitor_events_t                    events;
  live_status_t                       live;
  logic            [  CountWidth-1:0] missed;
  logic                               done;
  bank_t           [             1:0] banks;
  logic                               current;
  logic                               commit;
  restart_t                           restart;
  logic            [ApbDataWidth-1:0] prdata;
  logic                               pready;
  logic                               pslverr;
  logic                               irq;

  bba_im_monitor u_monitor (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .requant_monitor_sample_i  (sample_i),
      .blanker_monitor_floor_i   (floor_i),
      .notch_monitor_snapshot_i  (stages_i),
      .control_monitor_done_i    (done),
      .monitor_control_snapshot_o(snapshot),
      .monitor_control_events_o  (events),
      .monitor_control_live_o    (live),
      .monitor_control_missed_o  (missed)
  );

  bba_im_control u_control (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .psel_i                    (psel_i),
      .penable_i                 (penable_i),
      .pwrite_i                  (pwrite_i),
      .paddr_i                   (paddr_i),
      .pwdata_i                  (pwdata_i),
      .pstrb_i                   (pstrb_i),
      .pprot_i                   (pprot_i),
      .prdata_o                  (prdata),
      .pready_o                  (pready),
      .pslverr_o                 (pslverr),
      .irq_o                     (irq),
      .ingress_control_count_i   (count_i),
      .ingress_control_lost_i    (lost_i),
      .monitor_control_snapshot_i(snapshot),
      .monitor_control_events_i  (events),
      .monitor_control_live_i    (live),
      .monitor_control_missed_i  (missed),
      .control_units_banks_o     (banks),
      .control_ingress_bank_o    (current),
      .control_ingress_commit_o  (commit),
      .control_ingress_restart_o (restart),
      .control_monitor_done_o    (done)
  );

  logic unused_outputs;
  assign unused_outputs = ^{banks, current, commit, restart, prdata, pready, pslverr, irq};

  // ===========================================================================
  // Window ends and their outcomes
  // ===========================================================================
  // The outcome of a window end in cycle O is checked in cycle O + 1 against
  // the state that the registers held in cycle O.
  logic [IrqCount-1:0] irq_status;
  logic                window_end;
  logic                window_open;

  assign irq_status  = u_control.u_status.irq_status_q;
  assign window_end  = sample_i.valid && sample_i.tag.window_last;
  assign window_open = !irq_status[IrqWindow];

  logic      [CountWidth-1:0] number_q;
  logic      [CountWidth-1:0] discarded_q;
  logic                       last_end_q;
  logic                       last_open_q;
  logic      [CountWidth-1:0] last_number_q;
  logic      [CountWidth-1:0] last_missed_q;
  snapshot_t                  last_snapshot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      number_q        <= '0;
      discarded_q     <= '0;
      last_end_q      <= 1'b0;
      last_open_q     <= 1'b0;
      last_number_q   <= '0;
      last_missed_q   <= '0;
      last_snapshot_q <= '0;
    end else begin
      if (window_end) begin
        number_q <= number_q + 1'b1;
      end
      if (window_end && !window_open) begin
        discarded_q <= discarded_q + 1'b1;
      end
      last_end_q      <= window_end;
      last_open_q     <= window_open;
      last_number_q   <= number_q;
      last_missed_q   <= missed;
      last_snapshot_q <= snapshot;
    end
  end

  // Published: the snapshot holds the window's number and WINDOW is set
  a_window_published :
  assert property (@(posedge clk_i)
      !rst_ni || !last_end_q || !last_open_q ||
      (snapshot.index == last_number_q && irq_status[IrqWindow] && missed == last_missed_q));

  // Discarded: one more missed window, the snapshot kept and MISSED set
  a_window_missed :
  assert property (@(posedge clk_i)
      !rst_ni || !last_end_q || last_open_q ||
      (missed == last_missed_q + 1'b1 && irq_status[IrqMissed] &&
       snapshot == last_snapshot_q));

  // Neither without a window end
  a_window_none :
  assert property (@(posedge clk_i)
      !rst_ni || last_end_q || (missed == last_missed_q && snapshot == last_snapshot_q));

  a_missed_count :
  assert property (@(posedge clk_i) !rst_ni || missed == discarded_q);

  a_window_events :
  assert property (@(posedge clk_i)
      !rst_ni || (events.published == (window_end && window_open) &&
                  events.missed == (window_end && !window_open)));

  c_published :
  cover property (@(posedge clk_i) rst_ni && last_end_q && last_open_q && number_q == 32'd2);

  c_missed :
  cover property (@(posedge clk_i) rst_ni && last_end_q && !last_open_q && missed == 32'd1);

  // ===========================================================================
  // Invariants
  // ===========================================================================
  h_number :
  assert property (@(posedge clk_i) !rst_ni || u_monitor.index_q == number_q);

endmodule
