// =============================================================================
// bba_im_control_checker.sv : APB, commit, lockout and interrupt assertions
// =============================================================================

module bba_im_control_checker
  import bba_im_pkg::*;
  import bba_im_control_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [ApbAddrWidth-1:0] paddr_i,
    input logic [ApbDataWidth-1:0] pwdata_i,
    input logic [   StrbWidth-1:0] pstrb_i,
    input logic [ApbDataWidth-1:0] prdata_o,
    input logic                    pready_o,
    input logic                    pslverr_o,
    input logic                    irq_o,

    input bank_t    [1:0] control_units_banks_o,
    input logic           control_ingress_bank_o,
    input logic           control_ingress_commit_o,
    input restart_t       control_ingress_restart_o,
    input logic           control_monitor_done_o,

    input bank_t                   staging_bank,
    input restart_t                staging_restart,
    input logic                    banks_lockout,
    input logic     [IrqCount-1:0] irq_status,
    input logic     [IrqCount-1:0] irq_enable
);

  localparam logic [ApbAddrWidth-1:0] CommitAddress = ApbAddrWidth'(WordCommit) << 2;
  localparam logic [ApbAddrWidth-1:0] IrqStatusAddress = ApbAddrWidth'(WordIrqStatus) << 2;
  localparam int unsigned SinceWidth = LockoutWidth + 1;

  // ===========================================================================
  // Reference terms
  // ===========================================================================
  logic  access;
  logic  commit_attempt;
  logic  irq_status_write;
  bank_t current_settings;

  // A transfer held through the reset completes only once PREADY rises
  assign access = psel_i && penable_i && pready_o;
  assign commit_attempt = access && pwrite_i && paddr_i == CommitAddress && pstrb_i[0]
                          && pwdata_i[CommitGo];
  assign irq_status_write = access && pwrite_i && !pslverr_o && paddr_i == IrqStatusAddress;
  assign current_settings = control_units_banks_o[control_ingress_bank_o];

  // Cycles since the last accepted commit, counted apart from the design
  logic                  committed_q;
  logic [SinceWidth-1:0] since_q;
  logic                  locked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= 1'b0;
      since_q     <= '0;
    end else if (control_ingress_commit_o) begin
      committed_q <= 1'b1;
      since_q     <= SinceWidth'(1);
    end else if (since_q < SinceWidth'(LockoutCycles)) begin
      since_q <= since_q + 1'b1;
    end
  end

  assign locked = committed_q && since_q < SinceWidth'(LockoutCycles);

  // Expected restart set of a commit in this cycle
  restart_t restart_expected;

  always_comb begin
    for (int unsigned stage = 0; stage < StageCount; stage++) begin
      restart_expected.stage[stage] = staging_restart.stage[stage]
          || (current_settings.notch[stage].mode == ModeOff
              && staging_bank.notch[stage].mode != ModeOff);
    end
    restart_expected.agc = staging_restart.agc
                           || (!current_settings.agc.auto_gain && staging_bank.agc.auto_gain);
  end

  // ===========================================================================
  // Reset
  // ===========================================================================
  property quiet_in_reset_p;
    @(posedge clk_i) !rst_ni |-> !pready_o && !pslverr_o && prdata_o == '0
                                  && !control_ingress_commit_o;
  endproperty
  assert property (quiet_in_reset_p)
  else $error("control: response or commit while in reset");

  // The first edge of a reset from a random start is not checked
  property irq_low_in_reset_p;
    @(posedge clk_i) !rst_ni [* 2] |-> !irq_o;
  endproperty
  assert property (irq_low_in_reset_p)
  else $error("control: interrupt while in reset");

  // ===========================================================================
  // Bus protocol
  // ===========================================================================
  bba_apb_protocol_checker #(
      .AddrWidth (ApbAddrWidth),
      .DataWidth (ApbDataWidth),
      .StrbWidth (StrbWidth),
      .WaitStates(1'b0),
      .Label     ("control")
  ) u_protocol (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .prdata_o (prdata_o),
      .pready_o (pready_o),
      .pslverr_o(pslverr_o)
  );

  // ===========================================================================
  // Commit and lockout
  // ===========================================================================
  property commit_refused_in_lockout_p;
    @(posedge clk_i) disable iff (!rst_ni) commit_attempt |-> pslverr_o == locked;
  endproperty
  assert property (commit_refused_in_lockout_p)
  else $error("control: COMMIT refused outside the lockout or accepted inside it");

  property commit_when_accepted_p;
    @(posedge clk_i) disable iff (!rst_ni) control_ingress_commit_o == (commit_attempt && !locked);
  endproperty
  assert property (commit_when_accepted_p)
  else $error("control: commit pulse without an accepted COMMIT");

  property lockout_status_p;
    @(posedge clk_i) disable iff (!rst_ni) banks_lockout == locked;
  endproperty
  assert property (lockout_status_p)
  else $error("control: STATUS.LOCKOUT differs from the lockout");

  property bank_flips_on_commit_p;
    @(posedge clk_i) disable iff (!rst_ni)
      control_ingress_commit_o |=> control_ingress_bank_o != $past(
        control_ingress_bank_o
    );
  endproperty
  assert property (bank_flips_on_commit_p)
  else $error("control: accepted commit did not flip the current bank");

  property bank_held_without_commit_p;
    @(posedge clk_i) disable iff (!rst_ni) !control_ingress_commit_o |=> $stable(
        control_ingress_bank_o
    );
  endproperty
  assert property (bank_held_without_commit_p)
  else $error("control: current bank changed without an accepted commit");

  // ===========================================================================
  // Bank contents
  // ===========================================================================
  // The datapath reads only the banks, so staging writes must never reach
  // them between commits
  property banks_held_without_commit_p;
    @(posedge clk_i) disable iff (!rst_ni) !control_ingress_commit_o |=> $stable(
        control_units_banks_o
    );
  endproperty
  assert property (banks_held_without_commit_p)
  else $error("control: a bank changed without an accepted commit");

  property commit_copies_staging_p;
    @(posedge clk_i) disable iff (!rst_ni) control_ingress_commit_o |=> current_settings == $past(
        staging_bank
    );
  endproperty
  assert property (commit_copies_staging_p)
  else $error("control: new current bank differs from the staging registers");

  property commit_keeps_old_bank_p;
    @(posedge clk_i) disable iff (!rst_ni) control_ingress_commit_o |=>
        control_units_banks_o[!control_ingress_bank_o] == $past(
        current_settings
    );
  endproperty
  assert property (commit_keeps_old_bank_p)
  else $error("control: commit changed the bank that was current");

  // ===========================================================================
  // Restart set
  // ===========================================================================
  property restart_with_commit_p;
    @(posedge clk_i) disable iff (!rst_ni)
      control_ingress_restart_o == (control_ingress_commit_o ? restart_expected : '0);
  endproperty
  assert property (restart_with_commit_p)
  else $error("control: restart set differs from RESTART and the mode changes");

  property restart_cleared_p;
    @(posedge clk_i) disable iff (!rst_ni) control_ingress_commit_o |=> staging_restart == '0;
  endproperty
  assert property (restart_cleared_p)
  else $error("control: accepted commit left RESTART set");

  // ===========================================================================
  // Sticky events and interrupt
  // ===========================================================================
  property irq_masked_or_p;
    @(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status & irq_enable);
  endproperty
  assert property (irq_masked_or_p)
  else $error("control: irq_o differs from the enabled IRQ_STATUS bits");

  property done_is_window_p;
    @(posedge clk_i) disable iff (!rst_ni) control_monitor_done_o == irq_status[IrqWindow];
  endproperty
  assert property (done_is_window_p)
  else $error("control: monitor done differs from IRQ_STATUS.WINDOW");

  for (genvar bit_index = 0; bit_index < IrqCount; bit_index++) begin : g_sticky
    property bit_cleared_by_write_p;
      @(posedge clk_i) disable iff (!rst_ni) $fell(
          irq_status[bit_index]
      ) |-> $past(
          irq_status_write && pstrb_i[bit_index/8] && pwdata_i[bit_index]
      );
    endproperty
    assert property (bit_cleared_by_write_p)
    else $error("control: IRQ_STATUS bit %0d fell without a clearing write", bit_index);
  end

endmodule
