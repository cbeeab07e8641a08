// =============================================================================
// bba_im_formal_banks.sv : setting bank exclusivity proof harness
// =============================================================================

module bba_im_formal_banks
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sample port
    input logic                  sample_valid_i,
    input logic [InputWidth-1:0] sample_i_i,
    input logic [InputWidth-1:0] sample_q_i,

    // Register port
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [ApbAddrWidth-1:0] paddr_i,
    input logic [ApbDataWidth-1:0] pwdata_i,
    input logic [             3:0] pstrb_i,
    input logic [             2:0] pprot_i,

    // Monitor side
    input snapshot_t                        snapshot_i,
    input monitor_events_t                  events_i,
    input live_status_t                     live_i,
    input logic            [CountWidth-1:0] missed_i,

    // Watched arrival
    input logic watch_i
);

  // A sample arriving in cycle t leaves by t + 512: at most 96 cycles to its
  // sweep and LatencyCycles from the sweep to the output.
  localparam int unsigned WaitCycles = InputFifoDepth * SweepCycles;
  localparam int unsigned LifeCycles = WaitCycles + LatencyCycles;
  localparam int unsigned AgeWidth = LockoutWidth + 1;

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
  // Control and ingress
  // ===========================================================================
  bank_t    [                 1:0] banks;
  logic                            current;
  logic                            commit;
  restart_t                        restart;
  logic                            done;
  sweep_t                          sweep;
  logic     [SampleCountWidth-1:0] count;
  logic                            lost;
  logic     [    ApbDataWidth-1:0] prdata;
  logic                            pready;
  logic                            pslverr;
  logic                            irq;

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
      .ingress_control_count_i   (count),
      .ingress_control_lost_i    (lost),
      .monitor_control_snapshot_i(snapshot_i),
      .monitor_control_events_i  (events_i),
      .monitor_control_live_i    (live_i),
      .monitor_control_missed_i  (missed_i),
      .control_units_banks_o     (banks),
      .control_ingress_bank_o    (current),
      .control_ingress_commit_o  (commit),
      .control_ingress_restart_o (restart),
      .control_monitor_done_o    (done)
  );

  bba_im_ingress u_ingress (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .sample_valid_i           (sample_valid_i),
      .sample_i_i               (sample_i_i),
      .sample_q_i               (sample_q_i),
      .control_ingress_bank_i   (current),
      .control_ingress_commit_i (commit),
      .control_ingress_restart_i(restart),
      .control_units_banks_i    (banks),
      .ingress_blanker_sweep_o  (sweep),
      .ingress_control_count_o  (count),
      .ingress_control_lost_o   (lost)
  );

  logic unused_outputs;
  assign unused_outputs = ^{done, sweep, prdata, pready, pslverr, irq};

  // ===========================================================================
  // Watched sample
  // ===========================================================================
  // One kept arrival, picked freely, with the bank that the ingress tags it
  // with and that bank's settings in its arrival cycle
  logic                 watch;
  logic                 watched_q;
  logic                 watched_bank_q;
  bank_t                watched_settings_q;
  logic  [AgeWidth-1:0] age_q;
  bank_t                watched_now;

  assign watch = watch_i && u_ingress.sample_taken && !watched_q;
  assign watched_now = banks[watched_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q          <= 1'b0;
      watched_bank_q     <= 1'b0;
      watched_settings_q <= '0;
      age_q              <= '0;
    end else begin
      if (watch) begin
        watched_q          <= 1'b1;
        watched_bank_q     <= u_ingress.port_sample.tag.bank;
        watched_settings_q <= banks[u_ingress.port_sample.tag.bank];
      end
      if (watched_q && age_q <= AgeWidth'(LifeCycles)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // The bank of the sample keeps its settings until the sample has left
  a_bank_held :
  assert property (@(posedge clk_i)
      !rst_ni || !watched_q || age_q >= AgeWidth'(LifeCycles) ||
      watched_now == watched_settings_q);

  a_tag_current :
  assert property (@(posedge clk_i)
      !rst_ni || !u_ingress.sample_taken || u_ingress.port_sample.tag.bank == current);

  c_bank_flipped :
  cover property (@(posedge clk_i) rst_ni && watched_q && current != watched_bank_q);

  // ===========================================================================
  // Invariants
  // ===========================================================================
  // After a commit moves away from the watched bank, the lockout still has
  // more cycles to run than the sample has left inside.
  h_lockout_range :
  assert property (@(posedge clk_i)
      !rst_ni || u_control.u_banks.lockout_q <= LockoutWidth'(LockoutCycles - 1));

  h_watch_idle :
  assert property (@(posedge clk_i) !rst_ni || watched_q || age_q == '0);

  h_watch_lockout :
  assert property (@(posedge clk_i)
      !rst_ni || !watched_q || age_q >= AgeWidth'(LifeCycles) || current == watched_bank_q ||
      AgeWidth'(u_control.u_banks.lockout_q) + age_q >= AgeWidth'(LockoutCycles - 1));

endmodule
