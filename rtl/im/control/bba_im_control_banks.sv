// =============================================================================
// bba_im_control_banks.sv : setting banks, commit, lockout and restarts
// =============================================================================

module bba_im_control_banks
  import bba_im_pkg::*;
  import bba_im_control_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     apb_commit_i,
    input bank_t    staging_banks_bank_i,
    input restart_t staging_banks_restart_i,

    output logic           banks_refused_o,
    output logic           banks_commit_o,
    output restart_t       banks_restart_o,
    output bank_t    [1:0] banks_o,
    output logic           banks_current_o,
    output logic           banks_lockout_o
);

  // ===========================================================================
  // Lockout
  // ===========================================================================
  // The counter holds the cycles left in which a commit is refused. An
  // accepted commit in cycle c loads 575, so cycles c + 1 to c + 575 are
  // locked and c + 576 is free again.
  localparam logic [LockoutWidth-1:0] LockoutLoad = LockoutWidth'(LockoutCycles - 1);

  logic [LockoutWidth-1:0] lockout_q;
  logic                    lockout;
  logic                    commit;

  assign lockout = lockout_q != '0;
  assign commit  = apb_commit_i && !lockout;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lockout_q <= '0;
    end else if (commit) begin
      lockout_q <= LockoutLoad;
    end else if (lockout) begin
      lockout_q <= lockout_q - 1'b1;
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================
  bank_t [1:0] banks_q;
  logic        current_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= 1'b0;
    end else if (commit) begin
      current_q <= !current_q;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        banks_q[bank] <= BankReset;
      end else if (commit && current_q != 1'(bank)) begin
        banks_q[bank] <= staging_banks_bank_i;
      end
    end
  end

  // ===========================================================================
  // Restart set
  // ===========================================================================
  // Taken against the bank that is current before the commit
  restart_t restart;

  always_comb begin
    for (int unsigned stage = 0; stage < StageCount; stage++) begin
      restart.stage[stage] = staging_banks_restart_i.stage[stage]
                             || (banks_q[current_q].notch[stage].mode == ModeOff
                                 && staging_banks_bank_i.notch[stage].mode != ModeOff);
    end
    restart.agc = staging_banks_restart_i.agc
                  || (!banks_q[current_q].agc.auto_gain && staging_banks_bank_i.agc.auto_gain);
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign banks_refused_o = apb_commit_i && lockout;
  assign banks_commit_o  = commit;
  assign banks_restart_o = commit ? restart : '0;
  assign banks_o         = banks_q;
  assign banks_current_o = current_q;
  assign banks_lockout_o = lockout;

endmodule
