// =============================================================================
// bba_im_control.sv : front end APB4 slave, registers and interrupt
// =============================================================================

module bba_im_control
  import bba_im_pkg::*;
  import bba_im_control_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [   StrbWidth-1:0] pstrb_i,
    input  logic [ApbProtWidth-1:0] pprot_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,
    output logic                    irq_o,

    input logic [SampleCountWidth-1:0] ingress_control_count_i,
    input logic                        ingress_control_lost_i,

    input snapshot_t                        monitor_control_snapshot_i,
    input monitor_events_t                  monitor_control_events_i,
    input live_status_t                     monitor_control_live_i,
    input logic            [CountWidth-1:0] monitor_control_missed_i,

    output bank_t    [1:0] control_units_banks_o,
    output logic           control_ingress_bank_o,
    output logic           control_ingress_commit_o,
    output restart_t       control_ingress_restart_o,
    output logic           control_monitor_done_o
);

  // Protection attributes do not change any access
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  // ===========================================================================
  // Unit connections
  // ===========================================================================
  bank_t                          staging_bank;
  restart_t                       staging_restart;
  logic                           staging_refused;
  logic        [ApbDataWidth-1:0] staging_read;

  logic                           banks_refused;
  logic                           banks_commit;
  restart_t                       banks_restart;
  bank_t       [             1:0] banks;
  logic                           banks_current;
  logic                           banks_lockout;

  logic        [    IrqCount-1:0] status_irq_status;
  logic        [ApbDataWidth-1:0] status_read;

  // ===========================================================================
  // Transfer decode
  // ===========================================================================
  // The address is decoded in the cycle that uses it. The protocol holds it
  // from the setup cycle to the access cycle, so a transfer whose setup cycle
  // lies in the reset and whose access cycle is R0 needs no held decode.
  apb_decode_t                    decode;
  logic                           apb_capture;
  logic                           apb_access;
  logic        [ApbDataWidth-1:0] apb_mask;

  assign decode      = decode_address(paddr_i);
  assign apb_access  = rst_ni && psel_i && penable_i;
  assign apb_capture = psel_i && !apb_access;
  assign apb_mask    = strobe_mask(pstrb_i);

  // ===========================================================================
  // Refusals and response
  // ===========================================================================
  logic                    commit_write;
  logic                    write_refused;
  logic                    apb_error;
  logic                    reg_write;
  logic [ApbDataWidth-1:0] read_data;
  logic [ApbDataWidth-1:0] live_read;

  // A write with no strobe set leaves every register as it is, so it cannot
  // be refused for the register it addresses
  assign commit_write = apb_access && pwrite_i && decode.mapped && decode.word == WordCommit
                        && pstrb_i[CommitGo / 8] && pwdata_i[CommitGo];
  assign write_refused = (decode.read_only && |pstrb_i) || staging_refused || banks_refused;
  assign apb_error = !decode.mapped || (pwrite_i && write_refused);
  assign reg_write = apb_access && pwrite_i && !apb_error;

  assign read_data = staging_read | status_read | live_read;

  assign pready_o = rst_ni;
  assign pslverr_o = apb_access && apb_error;
  assign prdata_o = (apb_access && !pwrite_i && !apb_error) ? read_data : '0;

  // ===========================================================================
  // Counters and snapshot
  // ===========================================================================
  function automatic word_t mon_stage_word_of(input int unsigned stage,
                                              input int unsigned register);
    return WordMonStageBase + word_t'(stage * MonStageStride + register);
  endfunction

  function automatic logic [ApbDataWidth-1:0] zero_word(input logic signed [ZeroWidth-1:0] zero);
    return {{(ApbDataWidth - ZeroWidth) {zero[ZeroWidth-1]}}, zero};
  endfunction

  snapshot_t snapshot;

  assign snapshot = monitor_control_snapshot_i;

  always_comb begin
    case (decode.word)
      WordId: begin
        live_read                  = '0;
        live_read[IdVersionLsb+:8] = Version;
        live_read[IdBlockLsb+:16]  = BlockId;
      end
      WordSampleCount: live_read = ingress_control_count_i;
      WordMissedCount: live_read = monitor_control_missed_i;
      WordMonIndex: live_read = snapshot.index;
      WordMonInPowerLo: live_read = snapshot.in_power[ApbDataWidth-1:0];
      WordMonInPowerHi:
      live_read = ApbDataWidth'(snapshot.in_power[InPowerSumWidth-1:ApbDataWidth]);
      WordMonRqPowerLo: live_read = snapshot.rq_power[ApbDataWidth-1:0];
      WordMonRqPowerHi:
      live_read = ApbDataWidth'(snapshot.rq_power[RqPowerSumWidth-1:ApbDataWidth]);
      WordMonOutPower: live_read = snapshot.out_power;
      WordMonBlanked: live_read = snapshot.blanked;
      WordMonPulses: live_read = snapshot.pulses;
      WordMonSuspensions: live_read = snapshot.suspensions;
      WordMonInClips: live_read = snapshot.in_clips;
      WordMonOutClips: live_read = snapshot.out_clips;
      WordMonLost: live_read = snapshot.lost;
      WordMonFloor: live_read = ApbDataWidth'(snapshot.floor_level);
      WordMonGain: live_read = gain_word(snapshot.gain);
      default: live_read = '0;
    endcase

    for (int unsigned stage = 0; stage < StageCount; stage++) begin
      if (decode.word == mon_stage_word_of(stage, MonStageZeroI)) begin
        live_read = zero_word(snapshot.stage[stage].zero_i);
      end
      if (decode.word == mon_stage_word_of(stage, MonStageZeroQ)) begin
        live_read = zero_word(snapshot.stage[stage].zero_q);
      end
      if (decode.word == mon_stage_word_of(stage, MonStageState)) begin
        live_read                             = '0;
        live_read[MonStageModeLsb+:ModeWidth] = snapshot.stage[stage].mode;
        live_read[MonStageEngaged]            = snapshot.stage[stage].engaged;
      end
      if (decode.word == mon_stage_word_of(stage, MonStageAvgX)) begin
        live_read = snapshot.stage[stage].avg_x;
      end
      if (decode.word == mon_stage_word_of(stage, MonStageAvgY)) begin
        live_read = snapshot.stage[stage].avg_y;
      end
    end
  end

  // ===========================================================================
  // Staging registers
  // ===========================================================================
  bba_im_control_staging u_staging (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .apb_capture_i         (apb_capture),
      .apb_word_i            (decode.word),
      .apb_write_i           (reg_write),
      .apb_wdata_i           (pwdata_i),
      .apb_mask_i            (apb_mask),
      .banks_staging_commit_i(banks_commit),
      .staging_bank_o        (staging_bank),
      .staging_restart_o     (staging_restart),
      .staging_refused_o     (staging_refused),
      .staging_read_o        (staging_read)
  );

  // ===========================================================================
  // Banks and commit
  // ===========================================================================
  bba_im_control_banks u_banks (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .apb_commit_i           (commit_write),
      .staging_banks_bank_i   (staging_bank),
      .staging_banks_restart_i(staging_restart),
      .banks_refused_o        (banks_refused),
      .banks_commit_o         (banks_commit),
      .banks_restart_o        (banks_restart),
      .banks_o                (banks),
      .banks_current_o        (banks_current),
      .banks_lockout_o        (banks_lockout)
  );

  // ===========================================================================
  // Status and interrupt
  // ===========================================================================
  bba_im_control_status u_status (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .apb_word_i             (decode.word),
      .apb_write_i            (reg_write),
      .apb_wdata_i            (pwdata_i),
      .apb_mask_i             (apb_mask),
      .banks_status_current_i (banks_current),
      .banks_status_lockout_i (banks_lockout),
      .monitor_status_live_i  (monitor_control_live_i),
      .monitor_status_events_i(monitor_control_events_i),
      .ingress_status_lost_i  (ingress_control_lost_i),
      .status_irq_status_o    (status_irq_status),
      .status_read_o          (status_read),
      .irq_o                  (irq_o)
  );

  // ===========================================================================
  // Unit outputs
  // ===========================================================================
  assign control_units_banks_o     = banks;
  assign control_ingress_bank_o    = banks_current;
  assign control_ingress_commit_o  = banks_commit;
  assign control_ingress_restart_o = banks_restart;
  assign control_monitor_done_o    = status_irq_status[IrqWindow];

endmodule
