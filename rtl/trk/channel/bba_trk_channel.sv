// =============================================================================
// bba_trk_channel.sv : tracking channel pipeline
// =============================================================================

module bba_trk_channel
  import bba_trk_pkg::*;
  import bba_trk_channel_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
) (
    input logic clk_i,
    input logic rst_ni,

    input sweep_t                     ingress_channel_sweep_i,
    input command_t                   control_channel_command_i,
    input chan_cfg_t [ChannelMax-1:0] control_channel_cfg_i,
    input run_cfg_t  [ChannelMax-1:0] control_channel_run_i,
    input slot_cfg_t [ SlotCount-1:0] control_channel_slots_i,
    input logic      [ WordWidth-1:0] control_channel_if_word_i,

    output fetch_req_t channel_store_fetch_o,
    input  fetch_rsp_t store_channel_fetch_i,

    output corr_op_t channel_corr_op_o,

    input update_t                    loop_channel_update_i,
    input logic                       record_channel_stopped_i,
    input logic    [ChannelWidth-1:0] record_channel_stopped_channel_i,

    output chan_state_e [ChannelMax-1:0]                      channel_control_state_o,
    output logic        [ChannelMax-1:0][GenerationWidth-1:0] channel_control_generation_o,
    output logic                                              channel_control_error_o
);

  if (ChannelCount < 1 || ChannelCount > ChannelMax) begin : g_channel_count_check
    $error("ChannelCount must lie in 1 to %0d", ChannelMax);
  end

  // ===========================================================================
  // Start fields by use
  // ===========================================================================
  logic [ChannelMax-1:0]                 cfg_pilot;
  logic [ChannelMax-1:0][ SlotWidth-1:0] cfg_slot;
  logic [ChannelMax-1:0][ ChipWidth-1:0] cfg_chip;
  logic [ChannelMax-1:0][EpochWidth-1:0] cfg_epoch;

  always_comb begin
    for (int unsigned ch = 0; ch < ChannelMax; ch++) begin
      cfg_pilot[ch] = control_channel_cfg_i[ch].pilot;
      cfg_slot[ch]  = control_channel_cfg_i[ch].slot;
      cfg_chip[ch]  = control_channel_cfg_i[ch].chip;
      cfg_epoch[ch] = control_channel_cfg_i[ch].epoch;
    end
  end

  // ===========================================================================
  // Channel table
  // ===========================================================================
  front_t                                      table_front;
  ctrl_t                                       table_ctrl;
  channel_event_t                              table_start;
  phase_e         [ChannelMax-1:0]             table_phase;
  run_cfg_t       [ChannelMax-1:0]             table_run;
  logic           [ChannelMax-1:0][NWidth-1:0] table_n;
  writeback_t                                  writeback;

  bba_trk_channel_table #(
      .ChannelCount(ChannelCount)
  ) u_table (
      .clk_i                           (clk_i),
      .rst_ni                          (rst_ni),
      .ingress_channel_sweep_i         (ingress_channel_sweep_i),
      .control_channel_command_i       (control_channel_command_i),
      .control_table_pilot_i           (cfg_pilot),
      .control_channel_run_i           (control_channel_run_i),
      .loop_channel_update_i           (loop_channel_update_i),
      .record_channel_stopped_i        (record_channel_stopped_i),
      .record_channel_stopped_channel_i(record_channel_stopped_channel_i),
      .dump_table_writeback_i          (writeback),
      .table_state_front_o             (table_front),
      .table_dump_ctrl_o               (table_ctrl),
      .table_start_o                   (table_start),
      .table_fetch_phase_o             (table_phase),
      .table_run_o                     (table_run),
      .channel_control_state_o         (channel_control_state_o),
      .channel_control_generation_o    (channel_control_generation_o),
      .channel_control_error_o         (channel_control_error_o)
  );

  always_comb begin
    for (int unsigned ch = 0; ch < ChannelMax; ch++) begin
      table_n[ch] = table_run[ch].n;
    end
  end

  // ===========================================================================
  // Chip windows and fetches
  // ===========================================================================
  logic [WindowChips-1:0] fetch_window;

  bba_trk_channel_fetch #(
      .ChannelCount(ChannelCount)
  ) u_fetch (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .ingress_fetch_slot_i   (ingress_channel_sweep_i.slot),
      .control_fetch_slot_i   (cfg_slot),
      .control_fetch_chip_i   (cfg_chip),
      .control_channel_slots_i(control_channel_slots_i),
      .table_start_i          (table_start),
      .table_fetch_phase_i    (table_phase),
      .dump_fetch_writeback_i (writeback),
      .store_channel_fetch_i  (store_channel_fetch_i),
      .channel_store_fetch_o  (channel_store_fetch_o),
      .fetch_state_window_o   (fetch_window)
  );

  // ===========================================================================
  // Epoch remainders
  // ===========================================================================
  logic [  ChannelWidth-1:0] remainder_channel;
  logic [RemainderWidth-1:0] remainder_value;
  logic [    EpochWidth-1:0] state_epoch;

  bba_trk_channel_remainder #(
      .ChannelCount(ChannelCount)
  ) u_remainder (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .ingress_remainder_slot_i  (ingress_channel_sweep_i.slot),
      .control_remainder_epoch_i (cfg_epoch),
      .table_remainder_n_i       (table_n),
      .table_start_i             (table_start),
      .state_remainder_epoch_i   (state_epoch),
      .dump_remainder_writeback_i(writeback),
      .remainder_state_channel_o (remainder_channel),
      .remainder_state_value_o   (remainder_value)
  );

  // ===========================================================================
  // NCO state
  // ===========================================================================
  nco_state_t state_nco;
  stage_cfg_t state_cfg;

  bba_trk_channel_state u_state (
      .clk_i                    (clk_i),
      .ingress_channel_sweep_i  (ingress_channel_sweep_i),
      .control_channel_cfg_i    (control_channel_cfg_i),
      .control_channel_slots_i  (control_channel_slots_i),
      .table_state_front_i      (table_front),
      .fetch_state_window_i     (fetch_window),
      .remainder_state_value_i  (remainder_value),
      .dump_state_writeback_i   (writeback),
      .remainder_state_channel_i(remainder_channel),
      .state_remainder_epoch_o  (state_epoch),
      .state_pipe_nco_o         (state_nco),
      .state_pipe_cfg_o         (state_cfg)
  );

  // ===========================================================================
  // Carrier and code stages
  // ===========================================================================
  mix_t                          carrier_mix;
  carrier_next_t                 carrier_next;
  logic signed   [WordWidth-1:0] carrier_aid;
  negate_t                       code_negate;
  logic          [WordWidth-1:0] code_word;

  bba_trk_channel_carrier u_carrier (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .table_carrier_valid_i    (table_ctrl.process),
      .table_carrier_odd_i      (table_ctrl.number[0]),
      .table_carrier_i_i        (table_ctrl.sample_i),
      .table_carrier_q_i        (table_ctrl.sample_q),
      .state_carrier_nco_i      (state_nco),
      .state_carrier_ratio_i    (state_cfg.ratio),
      .control_channel_if_word_i(control_channel_if_word_i),
      .carrier_dump_mix_o       (carrier_mix),
      .carrier_dump_next_o      (carrier_next),
      .carrier_code_aid_o       (carrier_aid)
  );

  bba_trk_channel_code u_code (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .table_code_valid_i(table_ctrl.process),
      .state_code_nco_i  (state_nco),
      .state_code_cfg_i  (state_cfg),
      .carrier_code_aid_i(carrier_aid),
      .code_dump_negate_o(code_negate),
      .code_dump_word_o  (code_word)
  );

  // ===========================================================================
  // Phase update, epochs and dumps
  // ===========================================================================
  bba_trk_channel_dump u_dump (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .table_dump_ctrl_i  (table_ctrl),
      .state_dump_nco_i   (state_nco),
      .state_dump_cfg_i   (state_cfg),
      .carrier_dump_mix_i (carrier_mix),
      .carrier_dump_next_i(carrier_next),
      .code_dump_negate_i (code_negate),
      .code_dump_word_i   (code_word),
      .table_run_i        (table_run),
      .channel_corr_op_o  (channel_corr_op_o),
      .dump_writeback_o   (writeback)
  );

  // The tag is read by the record unit alone
  logic unused_cfg_bits;
  always_comb begin
    unused_cfg_bits = 1'b0;
    for (int unsigned ch = 0; ch < ChannelMax; ch++) begin
      unused_cfg_bits ^= ^control_channel_cfg_i[ch].tag;
    end
  end

endmodule
