// =============================================================================
// bba_top.sv : Brownbul-ACQ acquisition engine top level
// =============================================================================

module bba_top
  import bba_pkg::*;
#(
    parameter bit SecondaryEnable    = 1'b1,
    parameter bit DopplerRateEnable  = 1'b1,
    parameter bit NeighborhoodEnable = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   sample_valid_i,
    input logic [SampleWidth-1:0] sample_i_i,
    input logic [SampleWidth-1:0] sample_q_i,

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

    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [BeatWidth-1:0] m_axis_tdata_o,
    output logic                 m_axis_tlast_o,

    output logic irq_o
);

  // ===========================================================================
  // Reset release
  // ===========================================================================
  logic rst_n;

  bba_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // Unit connections
  // ===========================================================================
  queue_head_t                             sequencer_head;
  job_event_t                              ingress_job_event;
  job_stop_t                               sequencer_ingress_stop;
  job_flush_t                              sequencer_flush;
  sweep_t                                  ingress_sweep;
  swap_copy_t                              ingress_window_swap_copy;
  logic             [SampleCountWidth-1:0] ingress_sequencer_count;
  logic                                    ingress_sequencer_overflow;
  logic                                    ingress_sequencer_running;

  logic                                    window_ingress_preload_done;
  logic             [     RecordWidth-1:0] window_ingress_preload_record;
  code_bits_t                              window_correlator_bits;
  slot_config_t     [   CodeSlotCount-1:0] sequencer_window_slots;
  replica_req_t                            sequencer_window_replica;
  logic                                    window_sequencer_replica_ack;
  logic             [    ApbDataWidth-1:0] window_sequencer_replica_rdata;

  dump_t                                   correlator_corner_dump;

  point_t                                  corner_fft_point;
  logic                                    corner_detector_map_take;
  logic             [     RecordWidth-1:0] corner_detector_map_record;
  logic                                    detector_corner_map_busy;
  logic                                    corner_sequencer_overrun;
  logic             [     RecordWidth-1:0] corner_sequencer_overrun_record;

  spectrum_t                               fft_detector_spectrum;

  logic             [     RecordWidth-1:0] detector_sequencer_record;
  logic             [  ThresholdWidth-1:0] sequencer_detector_threshold;
  detector_result_t                        detector_sequencer_result;
  logic                                    detector_sequencer_result_valid;
  logic                                    sequencer_detector_result_ready;

  // Testbench check points
  power_cell_t                             power_check;
  final_cell_t                             final_check;

  // ===========================================================================
  // Ingress and carrier NCO
  // ===========================================================================
  bba_ingress #(
      .DopplerRateEnable(DopplerRateEnable)
  ) u_ingress (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_n),
      .sample_valid_i                 (sample_valid_i),
      .sample_i_i                     (sample_i_i),
      .sample_q_i                     (sample_q_i),
      .sequencer_ingress_head_i       (sequencer_head),
      .sequencer_ingress_stop_i       (sequencer_ingress_stop),
      .window_ingress_preload_done_i  (window_ingress_preload_done),
      .window_ingress_preload_record_i(window_ingress_preload_record),
      .ingress_job_event_o            (ingress_job_event),
      .ingress_sweep_o                (ingress_sweep),
      .ingress_window_swap_copy_o     (ingress_window_swap_copy),
      .ingress_sequencer_count_o      (ingress_sequencer_count),
      .ingress_sequencer_overflow_o   (ingress_sequencer_overflow),
      .ingress_sequencer_running_o    (ingress_sequencer_running)
  );

  // ===========================================================================
  // Code window
  // ===========================================================================
  bba_code_window #(
      .SecondaryEnable(SecondaryEnable)
  ) u_code_window (
      .clk_i                           (clk_i),
      .rst_ni                          (rst_n),
      .sequencer_window_head_i         (sequencer_head),
      .ingress_window_event_i          (ingress_job_event),
      .ingress_window_sweep_i          (ingress_sweep),
      .ingress_window_swap_copy_i      (ingress_window_swap_copy),
      .sequencer_window_slots_i        (sequencer_window_slots),
      .sequencer_window_replica_i      (sequencer_window_replica),
      .window_sequencer_replica_ack_o  (window_sequencer_replica_ack),
      .window_sequencer_replica_rdata_o(window_sequencer_replica_rdata),
      .window_ingress_preload_done_o   (window_ingress_preload_done),
      .window_ingress_preload_record_o (window_ingress_preload_record),
      .window_correlator_bits_o        (window_correlator_bits)
  );

  // ===========================================================================
  // Correlator bank
  // ===========================================================================
  bba_correlator #(
      .SecondaryEnable(SecondaryEnable)
  ) u_correlator (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .ingress_correlator_sweep_i(ingress_sweep),
      .window_correlator_bits_i  (window_correlator_bits),
      .correlator_corner_dump_o  (correlator_corner_dump)
  );

  // ===========================================================================
  // Corner turn
  // ===========================================================================
  bba_corner_turn u_corner_turn (
      .clk_i                            (clk_i),
      .rst_ni                           (rst_n),
      .correlator_corner_dump_i         (correlator_corner_dump),
      .ingress_corner_event_i           (ingress_job_event),
      .sequencer_corner_flush_i         (sequencer_flush),
      .corner_fft_point_o               (corner_fft_point),
      .detector_corner_map_busy_i       (detector_corner_map_busy),
      .corner_detector_map_take_o       (corner_detector_map_take),
      .corner_detector_map_record_o     (corner_detector_map_record),
      .corner_sequencer_overrun_o       (corner_sequencer_overrun),
      .corner_sequencer_overrun_record_o(corner_sequencer_overrun_record)
  );

  // ===========================================================================
  // FFT
  // ===========================================================================
  bba_fft u_fft (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .corner_fft_point_i     (corner_fft_point),
      .fft_detector_spectrum_o(fft_detector_spectrum)
  );

  // ===========================================================================
  // Power, noncoherent accumulation and detector
  // ===========================================================================
  bba_detector #(
      .NeighborhoodEnable(NeighborhoodEnable)
  ) u_detector (
      .clk_i                            (clk_i),
      .rst_ni                           (rst_n),
      .fft_detector_spectrum_i          (fft_detector_spectrum),
      .ingress_detector_event_i         (ingress_job_event),
      .sequencer_detector_flush_i       (sequencer_flush),
      .corner_detector_map_take_i       (corner_detector_map_take),
      .corner_detector_map_record_i     (corner_detector_map_record),
      .detector_corner_map_busy_o       (detector_corner_map_busy),
      .detector_sequencer_record_o      (detector_sequencer_record),
      .sequencer_detector_threshold_i   (sequencer_detector_threshold),
      .detector_sequencer_result_o      (detector_sequencer_result),
      .detector_sequencer_result_valid_o(detector_sequencer_result_valid),
      .sequencer_detector_result_ready_i(sequencer_detector_result_ready),
      .detector_power_check_o           (power_check),
      .detector_final_check_o           (final_check)
  );

  // ===========================================================================
  // Job sequencer, registers and result stream
  // ===========================================================================
  bba_sequencer #(
      .SecondaryEnable   (SecondaryEnable),
      .DopplerRateEnable (DopplerRateEnable),
      .NeighborhoodEnable(NeighborhoodEnable)
  ) u_sequencer (
      .clk_i                            (clk_i),
      .rst_ni                           (rst_n),
      .psel_i                           (psel_i),
      .penable_i                        (penable_i),
      .pwrite_i                         (pwrite_i),
      .paddr_i                          (paddr_i),
      .pwdata_i                         (pwdata_i),
      .pstrb_i                          (pstrb_i),
      .pprot_i                          (pprot_i),
      .prdata_o                         (prdata_o),
      .pready_o                         (pready_o),
      .pslverr_o                        (pslverr_o),
      .sequencer_head_o                 (sequencer_head),
      .ingress_sequencer_event_i        (ingress_job_event),
      .sequencer_ingress_stop_o         (sequencer_ingress_stop),
      .sequencer_flush_o                (sequencer_flush),
      .ingress_sequencer_count_i        (ingress_sequencer_count),
      .ingress_sequencer_overflow_i     (ingress_sequencer_overflow),
      .ingress_sequencer_running_i      (ingress_sequencer_running),
      .sequencer_window_slots_o         (sequencer_window_slots),
      .sequencer_window_replica_o       (sequencer_window_replica),
      .window_sequencer_replica_ack_i   (window_sequencer_replica_ack),
      .window_sequencer_replica_rdata_i (window_sequencer_replica_rdata),
      .corner_sequencer_overrun_i       (corner_sequencer_overrun),
      .corner_sequencer_overrun_record_i(corner_sequencer_overrun_record),
      .detector_sequencer_record_i      (detector_sequencer_record),
      .sequencer_detector_threshold_o   (sequencer_detector_threshold),
      .detector_sequencer_result_i      (detector_sequencer_result),
      .detector_sequencer_result_valid_i(detector_sequencer_result_valid),
      .sequencer_detector_result_ready_o(sequencer_detector_result_ready),
      .m_axis_tvalid_o                  (m_axis_tvalid_o),
      .m_axis_tready_i                  (m_axis_tready_i),
      .m_axis_tdata_o                   (m_axis_tdata_o),
      .m_axis_tlast_o                   (m_axis_tlast_o),
      .irq_o                            (irq_o)
  );

endmodule
