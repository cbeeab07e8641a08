// =============================================================================
// bba_trk_top.sv : tracking channel bank top level
// =============================================================================

module bba_trk_top
  import bba_trk_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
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
    input  logic [             3:0] pstrb_i,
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
  sweep_t                                                   ingress_channel_sweep;
  logic         [SampleCountWidth-1:0]                      ingress_control_count;
  logic                                                     ingress_control_lost;

  command_t                                                 control_channel_command;
  chan_cfg_t    [      ChannelMax-1:0]                      control_channel_cfg;
  run_cfg_t     [      ChannelMax-1:0]                      control_channel_run;
  slot_cfg_t    [       SlotCount-1:0]                      control_channel_slots;
  logic         [       WordWidth-1:0]                      control_channel_if_word;
  chan_state_e  [      ChannelMax-1:0]                      channel_control_state;
  logic         [      ChannelMax-1:0][GenerationWidth-1:0] channel_control_generation;
  logic                                                     channel_control_error;

  fetch_req_t                                               channel_store_fetch;
  fetch_rsp_t                                               store_channel_fetch;
  code_access_t                                             control_store_access;
  logic                                                     store_control_ready;
  logic         [    ApbDataWidth-1:0]                      store_control_rdata;

  corr_op_t                                                 channel_corr_op;
  logic                                                     corr_loop_valid;
  queue_entry_t                                             corr_loop_entry;
  logic                                                     loop_corr_ready;

  profile_t     [    ProfileCount-1:0]                      control_loop_profiles;
  update_t                                                  loop_channel_update;
  logic                                                     loop_record_valid;
  record_t                                                  loop_record_record;
  logic                                                     record_loop_ready;
  lock_status_t [      ChannelMax-1:0]                      loop_control_status;
  logic         [      ChannelMax-1:0]                      loop_control_change;

  logic         [      ChannelMax-1:0][       TagWidth-1:0] control_record_tags;
  logic                                                     record_channel_stopped;
  logic         [    ChannelWidth-1:0]                      record_channel_stopped_channel;
  logic         [RecordCountWidth-1:0]                      record_control_beats;
  logic                                                     record_control_dropped;

  // ===========================================================================
  // Ingress
  // ===========================================================================
  bba_trk_ingress u_ingress (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_sync_n),
      .sample_valid_i         (sample_valid_i),
      .sample_i_i             (sample_i_i),
      .sample_q_i             (sample_q_i),
      .ingress_channel_sweep_o(ingress_channel_sweep),
      .ingress_control_count_o(ingress_control_count),
      .ingress_control_lost_o (ingress_control_lost)
  );

  // ===========================================================================
  // Code store
  // ===========================================================================
  bba_trk_code_store u_code_store (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .channel_store_fetch_i (channel_store_fetch),
      .store_channel_fetch_o (store_channel_fetch),
      .control_store_access_i(control_store_access),
      .store_control_ready_o (store_control_ready),
      .store_control_rdata_o (store_control_rdata)
  );

  // ===========================================================================
  // Channel pipeline
  // ===========================================================================
  bba_trk_channel #(
      .ChannelCount(ChannelCount)
  ) u_channel (
      .clk_i                           (clk_i),
      .rst_ni                          (rst_sync_n),
      .ingress_channel_sweep_i         (ingress_channel_sweep),
      .control_channel_command_i       (control_channel_command),
      .control_channel_cfg_i           (control_channel_cfg),
      .control_channel_run_i           (control_channel_run),
      .control_channel_slots_i         (control_channel_slots),
      .control_channel_if_word_i       (control_channel_if_word),
      .channel_store_fetch_o           (channel_store_fetch),
      .store_channel_fetch_i           (store_channel_fetch),
      .channel_corr_op_o               (channel_corr_op),
      .loop_channel_update_i           (loop_channel_update),
      .record_channel_stopped_i        (record_channel_stopped),
      .record_channel_stopped_channel_i(record_channel_stopped_channel),
      .channel_control_state_o         (channel_control_state),
      .channel_control_generation_o    (channel_control_generation),
      .channel_control_error_o         (channel_control_error)
  );

  // ===========================================================================
  // Correlators and dump queue
  // ===========================================================================
  bba_trk_correlator #(
      .ChannelCount(ChannelCount)
  ) u_correlator (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .channel_corr_op_i(channel_corr_op),
      .corr_loop_valid_o(corr_loop_valid),
      .corr_loop_entry_o(corr_loop_entry),
      .loop_corr_ready_i(loop_corr_ready)
  );

  // ===========================================================================
  // Loop processor
  // ===========================================================================
  bba_trk_loop u_loop (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_sync_n),
      .corr_loop_valid_i      (corr_loop_valid),
      .corr_loop_entry_i      (corr_loop_entry),
      .loop_corr_ready_o      (loop_corr_ready),
      .control_loop_profiles_i(control_loop_profiles),
      .loop_channel_update_o  (loop_channel_update),
      .loop_record_valid_o    (loop_record_valid),
      .loop_record_record_o   (loop_record_record),
      .record_loop_ready_i    (record_loop_ready),
      .loop_control_status_o  (loop_control_status),
      .loop_control_change_o  (loop_control_change)
  );

  // ===========================================================================
  // Record unit
  // ===========================================================================
  bba_trk_record #(
      .ChannelCount(ChannelCount)
  ) u_record (
      .clk_i                           (clk_i),
      .rst_ni                          (rst_sync_n),
      .loop_record_valid_i             (loop_record_valid),
      .loop_record_record_i            (loop_record_record),
      .record_loop_ready_o             (record_loop_ready),
      .control_record_tags_i           (control_record_tags),
      .record_channel_stopped_o        (record_channel_stopped),
      .record_channel_stopped_channel_o(record_channel_stopped_channel),
      .m_axis_tvalid_o                 (m_axis_tvalid_o),
      .m_axis_tready_i                 (m_axis_tready_i),
      .m_axis_tdata_o                  (m_axis_tdata_o),
      .m_axis_tlast_o                  (m_axis_tlast_o),
      .record_control_beats_o          (record_control_beats),
      .record_control_dropped_o        (record_control_dropped)
  );

  // ===========================================================================
  // Control and registers
  // ===========================================================================
  bba_trk_control #(
      .ChannelCount(ChannelCount)
  ) u_control (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_sync_n),
      .psel_i                      (psel_i),
      .penable_i                   (penable_i),
      .pwrite_i                    (pwrite_i),
      .paddr_i                     (paddr_i),
      .pwdata_i                    (pwdata_i),
      .pstrb_i                     (pstrb_i),
      .pprot_i                     (pprot_i),
      .prdata_o                    (prdata_o),
      .pready_o                    (pready_o),
      .pslverr_o                   (pslverr_o),
      .irq_o                       (irq_o),
      .ingress_control_count_i     (ingress_control_count),
      .ingress_control_lost_i      (ingress_control_lost),
      .control_channel_command_o   (control_channel_command),
      .control_channel_cfg_o       (control_channel_cfg),
      .control_channel_run_o       (control_channel_run),
      .control_channel_slots_o     (control_channel_slots),
      .control_channel_if_word_o   (control_channel_if_word),
      .channel_control_state_i     (channel_control_state),
      .channel_control_generation_i(channel_control_generation),
      .channel_control_error_i     (channel_control_error),
      .control_store_access_o      (control_store_access),
      .store_control_ready_i       (store_control_ready),
      .store_control_rdata_i       (store_control_rdata),
      .control_loop_profiles_o     (control_loop_profiles),
      .loop_control_status_i       (loop_control_status),
      .loop_control_change_i       (loop_control_change),
      .control_record_tags_o       (control_record_tags),
      .record_control_beats_i      (record_control_beats),
      .record_control_dropped_i    (record_control_dropped)
  );

endmodule
