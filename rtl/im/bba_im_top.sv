// =============================================================================
// bba_im_top.sv : interference-mitigation front end top level
// =============================================================================

module bba_im_top
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  sample_valid_i,
    input logic [InputWidth-1:0] sample_i_i,
    input logic [InputWidth-1:0] sample_q_i,

    output logic                   sample_valid_o,
    output logic [OutputWidth-1:0] sample_i_o,
    output logic [OutputWidth-1:0] sample_q_o,

    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [ApbStrbWidth-1:0] pstrb_i,
    input  logic [ApbProtWidth-1:0] pprot_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    output logic irq_o
);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic rst_sync_n;

  bba_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // ===========================================================================
  // Unit connections
  // ===========================================================================
  bank_t           [                 1:0] control_units_banks;
  logic                                   control_ingress_bank;
  logic                                   control_ingress_commit;
  restart_t                               control_ingress_restart;
  logic                                   control_monitor_done;

  sweep_t                                 ingress_blanker_sweep;
  logic            [SampleCountWidth-1:0] ingress_control_count;
  logic                                   ingress_control_lost;

  blank_sample_t                          blanker_notch_sample;
  logic            [      PowerWidth-1:0] blanker_monitor_floor;

  notch_sample_t                          notch_requant_sample;
  stage_snapshot_t [      StageCount-1:0] notch_monitor_snapshot;

  out_sample_t                            requant_monitor_sample;

  snapshot_t                              monitor_control_snapshot;
  monitor_events_t                        monitor_control_events;
  live_status_t                           monitor_control_live;
  logic            [      CountWidth-1:0] monitor_control_missed;

  // ===========================================================================
  // Ingress
  // ===========================================================================
  bba_im_ingress u_ingress (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .sample_valid_i           (sample_valid_i),
      .sample_i_i               (sample_i_i),
      .sample_q_i               (sample_q_i),
      .control_ingress_bank_i   (control_ingress_bank),
      .control_ingress_commit_i (control_ingress_commit),
      .control_ingress_restart_i(control_ingress_restart),
      .control_units_banks_i    (control_units_banks),
      .ingress_blanker_sweep_o  (ingress_blanker_sweep),
      .ingress_control_count_o  (ingress_control_count),
      .ingress_control_lost_o   (ingress_control_lost)
  );

  // ===========================================================================
  // Pulse blanker
  // ===========================================================================
  bba_im_blanker u_blanker (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_sync_n),
      .ingress_blanker_sweep_i(ingress_blanker_sweep),
      .control_units_banks_i  (control_units_banks),
      .blanker_notch_sample_o (blanker_notch_sample),
      .blanker_monitor_floor_o(blanker_monitor_floor)
  );

  // ===========================================================================
  // Notch bank
  // ===========================================================================
  bba_im_notch u_notch (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_sync_n),
      .blanker_notch_sample_i  (blanker_notch_sample),
      .control_units_banks_i   (control_units_banks),
      .notch_requant_sample_o  (notch_requant_sample),
      .notch_monitor_snapshot_o(notch_monitor_snapshot)
  );

  // ===========================================================================
  // Requantizer
  // ===========================================================================
  bba_im_requant u_requant (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_sync_n),
      .notch_requant_sample_i  (notch_requant_sample),
      .control_units_banks_i   (control_units_banks),
      .requant_port_valid_o    (sample_valid_o),
      .requant_port_i_o        (sample_i_o),
      .requant_port_q_o        (sample_q_o),
      .requant_monitor_sample_o(requant_monitor_sample)
  );

  // ===========================================================================
  // Monitor
  // ===========================================================================
  bba_im_monitor u_monitor (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_sync_n),
      .requant_monitor_sample_i  (requant_monitor_sample),
      .blanker_monitor_floor_i   (blanker_monitor_floor),
      .notch_monitor_snapshot_i  (notch_monitor_snapshot),
      .control_monitor_done_i    (control_monitor_done),
      .monitor_control_snapshot_o(monitor_control_snapshot),
      .monitor_control_events_o  (monitor_control_events),
      .monitor_control_live_o    (monitor_control_live),
      .monitor_control_missed_o  (monitor_control_missed)
  );

  // ===========================================================================
  // Control and registers
  // ===========================================================================
  bba_im_control u_control (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_sync_n),
      .psel_i                    (psel_i),
      .penable_i                 (penable_i),
      .pwrite_i                  (pwrite_i),
      .paddr_i                   (paddr_i),
      .pwdata_i                  (pwdata_i),
      .pstrb_i                   (pstrb_i),
      .pprot_i                   (pprot_i),
      .prdata_o                  (prdata_o),
      .pready_o                  (pready_o),
      .pslverr_o                 (pslverr_o),
      .irq_o                     (irq_o),
      .ingress_control_count_i   (ingress_control_count),
      .ingress_control_lost_i    (ingress_control_lost),
      .monitor_control_snapshot_i(monitor_control_snapshot),
      .monitor_control_events_i  (monitor_control_events),
      .monitor_control_live_i    (monitor_control_live),
      .monitor_control_missed_i  (monitor_control_missed),
      .control_units_banks_o     (control_units_banks),
      .control_ingress_bank_o    (control_ingress_bank),
      .control_ingress_commit_o  (control_ingress_commit),
      .control_ingress_restart_o (control_ingress_restart),
      .control_monitor_done_o    (control_monitor_done)
  );

endmodule
