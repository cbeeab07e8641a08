// =============================================================================
// bba_sequencer.sv : job sequencer, registers and result stream
// =============================================================================

module bba_sequencer
  import bba_pkg::*;
#(
    parameter bit SecondaryEnable    = 1'b1,
    parameter bit DopplerRateEnable  = 1'b1,
    parameter bit NeighborhoodEnable = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [ApbStrbWidth-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    output queue_head_t                        sequencer_head_o,
    input  job_event_t                         ingress_sequencer_event_i,
    output job_stop_t                          sequencer_ingress_stop_o,
    output job_flush_t                         sequencer_flush_o,
    input  logic        [SampleCountWidth-1:0] ingress_sequencer_count_i,
    input  logic                               ingress_sequencer_overflow_i,
    input  logic                               ingress_sequencer_running_i,

    output slot_config_t [CodeSlotCount-1:0] sequencer_window_slots_o,
    output replica_req_t                     sequencer_window_replica_o,
    input  logic                             window_sequencer_replica_ack_i,
    input  logic         [ ApbDataWidth-1:0] window_sequencer_replica_rdata_i,

    input logic                   corner_sequencer_overrun_i,
    input logic [RecordWidth-1:0] corner_sequencer_overrun_record_i,

    input  logic             [   RecordWidth-1:0] detector_sequencer_record_i,
    output logic             [ThresholdWidth-1:0] sequencer_detector_threshold_o,
    input  detector_result_t                      detector_sequencer_result_i,
    input  logic                                  detector_sequencer_result_valid_i,
    output logic                                  sequencer_detector_result_ready_o,

    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [BeatWidth-1:0] m_axis_tdata_o,
    output logic                 m_axis_tlast_o,

    output logic irq_o
);

  // ===========================================================================
  // Unit connections
  // ===========================================================================
  logic                                  regs_records_submit;
  job_desc_t                             regs_records_desc;
  logic                                  regs_records_abort;
  logic                                  regs_records_abort_all;
  logic           [     JobTagWidth-1:0] regs_records_abort_tag;
  logic           [                 3:0] records_regs_queued;
  logic           [       RecordWidth:0] records_regs_used;
  logic           [   CodeSlotCount-1:0] records_regs_slot_busy;
  logic                                  records_regs_abort_missed;

  logic                                  records_report_valid;
  logic           [     RecordWidth-1:0] records_report_record;
  record_state_e                         records_report_state;
  report_status_e                        records_report_status;
  logic           [     JobTagWidth-1:0] records_report_tag;
  logic           [SampleCountWidth-1:0] records_report_start;
  logic                                  report_records_free;
  logic                                  report_regs_written;
  logic                                  report_regs_error;

  // Protection attributes do not change any access
  logic                                  unused_pprot;
  assign unused_pprot = ^pprot_i;

  // ===========================================================================
  // APB registers
  // ===========================================================================
  bba_apb_regs #(
      .SecondaryEnable   (SecondaryEnable),
      .DopplerRateEnable (DopplerRateEnable),
      .NeighborhoodEnable(NeighborhoodEnable)
  ) u_regs (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .psel_i                     (psel_i),
      .penable_i                  (penable_i),
      .pwrite_i                   (pwrite_i),
      .paddr_i                    (paddr_i),
      .pwdata_i                   (pwdata_i),
      .pstrb_i                    (pstrb_i),
      .prdata_o                   (prdata_o),
      .pready_o                   (pready_o),
      .pslverr_o                  (pslverr_o),
      .regs_records_submit_o      (regs_records_submit),
      .regs_records_desc_o        (regs_records_desc),
      .regs_records_abort_o       (regs_records_abort),
      .regs_records_abort_all_o   (regs_records_abort_all),
      .regs_records_abort_tag_o   (regs_records_abort_tag),
      .records_regs_queued_i      (records_regs_queued),
      .records_regs_used_i        (records_regs_used),
      .records_regs_slot_busy_i   (records_regs_slot_busy),
      .records_regs_abort_missed_i(records_regs_abort_missed),
      .report_regs_written_i      (report_regs_written),
      .report_regs_error_i        (report_regs_error),
      .ingress_regs_count_i       (ingress_sequencer_count_i),
      .ingress_regs_overflow_i    (ingress_sequencer_overflow_i),
      .ingress_regs_running_i     (ingress_sequencer_running_i),
      .regs_window_slots_o        (sequencer_window_slots_o),
      .regs_window_replica_o      (sequencer_window_replica_o),
      .window_regs_replica_ack_i  (window_sequencer_replica_ack_i),
      .window_regs_replica_rdata_i(window_sequencer_replica_rdata_i),
      .irq_o                      (irq_o)
  );

  // ===========================================================================
  // Job records and queue head
  // ===========================================================================
  bba_job_records u_records (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .regs_records_submit_i          (regs_records_submit),
      .regs_records_desc_i            (regs_records_desc),
      .regs_records_abort_i           (regs_records_abort),
      .regs_records_abort_all_i       (regs_records_abort_all),
      .regs_records_abort_tag_i       (regs_records_abort_tag),
      .records_regs_queued_o          (records_regs_queued),
      .records_regs_used_o            (records_regs_used),
      .records_regs_slot_busy_o       (records_regs_slot_busy),
      .records_regs_abort_missed_o    (records_regs_abort_missed),
      .records_head_o                 (sequencer_head_o),
      .ingress_records_event_i        (ingress_sequencer_event_i),
      .ingress_records_overflow_i     (ingress_sequencer_overflow_i),
      .ingress_records_count_i        (ingress_sequencer_count_i),
      .records_ingress_stop_o         (sequencer_ingress_stop_o),
      .records_flush_o                (sequencer_flush_o),
      .corner_records_overrun_i       (corner_sequencer_overrun_i),
      .corner_records_overrun_record_i(corner_sequencer_overrun_record_i),
      .detector_records_record_i      (detector_sequencer_record_i),
      .records_detector_threshold_o   (sequencer_detector_threshold_o),
      .records_report_valid_o         (records_report_valid),
      .records_report_record_o        (records_report_record),
      .records_report_state_o         (records_report_state),
      .records_report_status_o        (records_report_status),
      .records_report_tag_o           (records_report_tag),
      .records_report_start_o         (records_report_start),
      .report_records_free_i          (report_records_free)
  );

  // ===========================================================================
  // Reports and result stream
  // ===========================================================================
  bba_report_out #(
      .NeighborhoodEnable(NeighborhoodEnable)
  ) u_report (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .records_report_valid_i        (records_report_valid),
      .records_report_record_i       (records_report_record),
      .records_report_state_i        (records_report_state),
      .records_report_status_i       (records_report_status),
      .records_report_tag_i          (records_report_tag),
      .records_report_start_i        (records_report_start),
      .report_records_free_o         (report_records_free),
      .detector_report_result_i      (detector_sequencer_result_i),
      .detector_report_result_valid_i(detector_sequencer_result_valid_i),
      .report_detector_result_ready_o(sequencer_detector_result_ready_o),
      .report_regs_written_o         (report_regs_written),
      .report_regs_error_o           (report_regs_error),
      .m_axis_tvalid_o               (m_axis_tvalid_o),
      .m_axis_tready_i               (m_axis_tready_i),
      .m_axis_tdata_o                (m_axis_tdata_o),
      .m_axis_tlast_o                (m_axis_tlast_o)
  );

endmodule
