// =============================================================================
// bba_trk_control.sv : tracking APB4 slave, registers and interrupt
// =============================================================================

module bba_trk_control
  import bba_trk_pkg::*;
  import bba_trk_control_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [   StrbWidth-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,
    output logic                    irq_o,

    input logic [SampleCountWidth-1:0] ingress_control_count_i,
    input logic                        ingress_control_lost_i,

    output command_t                                          control_channel_command_o,
    output chan_cfg_t   [ChannelMax-1:0]                      control_channel_cfg_o,
    output run_cfg_t    [ChannelMax-1:0]                      control_channel_run_o,
    output slot_cfg_t   [ SlotCount-1:0]                      control_channel_slots_o,
    output logic        [ WordWidth-1:0]                      control_channel_if_word_o,
    input  chan_state_e [ChannelMax-1:0]                      channel_control_state_i,
    input  logic        [ChannelMax-1:0][GenerationWidth-1:0] channel_control_generation_i,
    input  logic                                              channel_control_error_i,

    output code_access_t                    control_store_access_o,
    input  logic                            store_control_ready_i,
    input  logic         [ApbDataWidth-1:0] store_control_rdata_i,

    output profile_t     [ProfileCount-1:0] control_loop_profiles_o,
    input  lock_status_t [  ChannelMax-1:0] loop_control_status_i,
    input  logic         [  ChannelMax-1:0] loop_control_change_i,

    output logic [      ChannelMax-1:0][TagWidth-1:0] control_record_tags_o,
    input  logic [RecordCountWidth-1:0]               record_control_beats_i,
    input  logic                                      record_control_dropped_i
);

  if (ChannelCount < 1 || ChannelCount > ChannelMax) begin : g_channel_count_check
    $error("ChannelCount must lie in 1 to %0d", ChannelMax);
  end

  localparam logic [ChannelMax-1:0] ChannelMask = ChannelMax'((33'd1 << ChannelCount) - 1);

  // Protection attributes do not change any access
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  // ===========================================================================
  // Unit connections
  // ===========================================================================
  // Channel registers
  chan_cfg_t   [      ChannelMax-1:0]                       channels_cfg;
  run_cfg_t    [      ChannelMax-1:0]                       channels_run;
  logic        [      ChannelMax-1:0][SampleCountWidth-1:0] channels_start_time;
  logic        [    ApbDataWidth-1:0]                       channels_read;

  // Slots, profiles and staging
  slot_cfg_t   [       SlotCount-1:0]                       config_slots;
  profile_t    [    ProfileCount-1:0]                       config_profiles;
  logic        [       WordWidth-1:0]                       config_if_word;
  logic        [       WordWidth-1:0]                       config_aid_carrier;
  logic        [       RateWidth-1:0]                       config_aid_rate;
  logic        [       WordWidth-1:0]                       config_aid_code;
  logic        [SampleCountWidth-1:0]                       config_aid_time;
  logic        [    ApbDataWidth-1:0]                       config_read;

  // Status
  logic        [    ApbDataWidth-1:0]                       status_read_static;
  logic        [    ApbDataWidth-1:0]                       status_read_live;

  // Commands
  logic                                                     commands_refused;
  command_t                                                 commands_channel_command;

  // ===========================================================================
  // Transfer decode
  // ===========================================================================
  apb_decode_t                                              apb_decode;
  logic                                                     apb_access;
  logic        [    ApbDataWidth-1:0]                       apb_mask;
  logic        [      ChannelMax-1:0]                       channel_busy;
  logic        [      ChannelMax-1:0]                       channel_on_slot;
  logic        [ 2**ChannelWidth-1:0]                       channel_busy_index;
  logic                                                     slot_in_use;

  assign apb_decode = decode_address(paddr_i, ChannelCount);
  assign apb_access = psel_i && penable_i;
  assign apb_mask   = strobe_mask(pstrb_i);

  always_comb begin
    for (int unsigned channel = 0; channel < ChannelMax; channel++) begin
      channel_busy[channel]    = channel_control_state_i[channel] != ChanIdle;
      channel_on_slot[channel] = channels_cfg[channel].slot == apb_decode.slot;
    end
    channel_busy = channel_busy & ChannelMask;
  end

  assign slot_in_use = |(channel_busy & channel_on_slot);

  // Padded so that every channel field of the address selects a bit
  assign channel_busy_index = (2 ** ChannelWidth)'(channel_busy);

  // ===========================================================================
  // Static read data
  // ===========================================================================
  // Registers that only APB writes can change are read through a flop loaded
  // in every cycle, which holds the addressed word by the access phase. A
  // setup phase held in reset loads nothing, so the first cycle after reset
  // reads the reset values instead.
  logic [ApbDataWidth-1:0] static_read_q;
  logic                    static_read_valid_q;
  logic [ApbDataWidth-1:0] static_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      static_read_q       <= '0;
      static_read_valid_q <= 1'b0;
    end else begin
      static_read_q       <= channels_read | config_read | status_read_static;
      static_read_valid_q <= 1'b1;
    end
  end

  assign static_read = static_read_valid_q ? static_read_q : reset_read_word(apb_decode);

  // ===========================================================================
  // Live read data
  // ===========================================================================
  logic [ApbDataWidth-1:0] id_word;
  logic [ApbDataWidth-1:0] channel_status_word;
  logic [ApbDataWidth-1:0] channel_word;
  logic [ApbDataWidth-1:0] live_read;

  always_comb begin
    id_word                              = '0;
    id_word[IdChannelsLsb+:ChannelWidth] = ChannelWidth'(ChannelCount);
    id_word[IdVersionLsb+:8]             = Version;
    id_word[IdBlockLsb+:16]              = BlockId;
  end

  always_comb begin
    channel_status_word = '0;
    for (int unsigned channel = 0; channel < ChannelCount; channel++) begin
      channel_word = '0;
      channel_word[ChanStatusStateLsb+:2] = channel_control_state_i[channel];
      channel_word[ChanStatusStage] = loop_control_status_i[channel].stage;
      channel_word[ChanStatusPhaseLock] = loop_control_status_i[channel].phase_lock;
      channel_word[ChanStatusFreqLock] = loop_control_status_i[channel].freq_lock;
      channel_word[ChanStatusSignalLost] = loop_control_status_i[channel].signal_lost;
      channel_word[ChanStatusGenerationLsb+:GenerationWidth] =
          channel_control_generation_i[channel];
      channel_status_word = channel_status_word
                            | ({ApbDataWidth{apb_decode.channel == ChannelWidth'(channel)}}
                               & channel_word);
    end
  end

  always_comb begin
    live_read = status_read_live;
    if (apb_decode.region == RegionGlobal) begin
      case (apb_decode.word)
        WordId:          live_read = id_word;
        WordSampleCount: live_read = ingress_control_count_i;
        WordActive:      live_read = ApbDataWidth'(channel_busy);
        default:         ;
      endcase
    end else if (apb_decode.region == RegionChannel && apb_decode.channel_reg == ChanRegStatus)
    begin
      live_read = channel_status_word;
    end
  end

  // ===========================================================================
  // Refusals and response
  // ===========================================================================
  logic                    code_pending_q;
  logic                    code_done_q;
  logic [ApbDataWidth-1:0] code_rdata_q;
  logic [      NWidth-1:0] loop_n;
  logic                    start_field;
  logic                    field_refused;
  logic                    loop_refused;
  logic                    if_word_refused;
  logic                    slot_refused;
  logic                    command_refused;
  logic                    write_refused;
  logic                    apb_error;
  logic                    code_wait;
  logic                    apb_done;
  logic                    reg_write;
  logic                    command_write;
  logic [ApbDataWidth-1:0] read_data;

  // The static word of CH_LOOP is the channel's current value
  assign loop_n = pstrb_i[0] ? pwdata_i[LoopNLsb+:NWidth] : static_read[LoopNLsb+:NWidth];

  assign start_field = is_start_field(apb_decode.channel_reg);
  assign field_refused = apb_decode.region == RegionChannel && start_field
                         && channel_busy_index[apb_decode.channel];
  assign loop_refused = apb_decode.region == RegionChannel
                        && apb_decode.channel_reg == ChanRegLoop
                        && (loop_n == '0 || loop_n > NWidth'(NMax));
  assign if_word_refused = apb_decode.region == RegionGlobal && apb_decode.word == WordIfWord
                           && |channel_busy;
  assign slot_refused = (apb_decode.region == RegionSlot
                         || (apb_decode.region == RegionCode && !code_pending_q && !code_done_q))
                        && slot_in_use;
  assign command_refused = apb_decode.region == RegionChannel
                           && apb_decode.channel_reg == ChanRegCommand && commands_refused;

  assign write_refused = pwrite_i && (field_refused || loop_refused || if_word_refused
                                      || slot_refused || command_refused);
  assign apb_error = !apb_decode.mapped || write_refused;

  // Code store accesses hold the transfer until the store answers
  assign code_wait = apb_decode.mapped && apb_decode.region == RegionCode && !write_refused
                     && !code_done_q;

  // Every flop is held in reset, so only the response needs the reset gate
  assign apb_done = rst_ni && apb_access && !code_wait;
  assign reg_write = apb_done && pwrite_i && !apb_error && apb_decode.region != RegionCode;
  assign command_write = apb_done && pwrite_i && apb_decode.mapped
                         && apb_decode.region == RegionChannel
                         && apb_decode.channel_reg == ChanRegCommand;

  assign read_data = apb_decode.region == RegionCode ? code_rdata_q : static_read | live_read;

  assign pready_o = apb_done;
  assign pslverr_o = apb_done && apb_error;
  assign prdata_o = (apb_done && !apb_error && !pwrite_i) ? read_data : '0;

  // ===========================================================================
  // Code store window
  // ===========================================================================
  code_access_t                          code_access_q;
  logic         [         SlotWidth-1:0] code_slot_q;
  logic         [CodeWordIndexWidth-1:0] code_word_q;
  logic                                  code_issue;
  logic                                  code_answer;

  assign code_issue  = rst_ni && apb_access && code_wait && !code_pending_q;
  assign code_answer = code_pending_q && store_control_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_pending_q <= 1'b0;
      code_done_q    <= 1'b0;
    end else begin
      code_pending_q <= code_issue || (code_pending_q && !store_control_ready_i);
      code_done_q    <= code_answer;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_access_q <= '0;
    end else if (code_issue) begin
      code_access_q.write <= pwrite_i;
      code_access_q.wdata <= pwdata_i;
      code_access_q.strb  <= pstrb_i;
    end
  end

  // The slot and word drive the code store macro address, so they have no
  // asynchronous reset. Cleared between edges, they would move the address
  // under a write.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      code_slot_q <= '0;
      code_word_q <= '0;
    end else if (code_issue) begin
      code_slot_q <= apb_decode.slot;
      code_word_q <= apb_decode.code_word;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_rdata_q <= '0;
    end else if (code_answer) begin
      code_rdata_q <= store_control_rdata_i;
    end
  end

  always_comb begin
    control_store_access_o       = code_access_q;
    control_store_access_o.valid = code_pending_q;
    control_store_access_o.slot  = code_slot_q;
    control_store_access_o.word  = code_word_q;
  end

  // ===========================================================================
  // Channel registers
  // ===========================================================================
  bba_trk_control_channels #(
      .ChannelCount(ChannelCount)
  ) u_channels (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .apb_decode_i         (apb_decode),
      .apb_write_i          (reg_write),
      .apb_wdata_i          (pwdata_i),
      .apb_mask_i           (apb_mask),
      .channels_cfg_o       (channels_cfg),
      .channels_run_o       (channels_run),
      .channels_start_time_o(channels_start_time),
      .channels_read_o      (channels_read)
  );

  // ===========================================================================
  // Slot, profile, aiding and IF registers
  // ===========================================================================
  bba_trk_control_config u_config (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .apb_decode_i        (apb_decode),
      .apb_write_i         (reg_write),
      .apb_wdata_i         (pwdata_i),
      .apb_mask_i          (apb_mask),
      .config_slots_o      (config_slots),
      .config_profiles_o   (config_profiles),
      .config_if_word_o    (config_if_word),
      .config_aid_carrier_o(config_aid_carrier),
      .config_aid_rate_o   (config_aid_rate),
      .config_aid_code_o   (config_aid_code),
      .config_aid_time_o   (config_aid_time),
      .config_read_o       (config_read)
  );

  // ===========================================================================
  // Status and interrupt
  // ===========================================================================
  bba_trk_control_status #(
      .ChannelCount(ChannelCount)
  ) u_status (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .apb_decode_i           (apb_decode),
      .apb_write_i            (reg_write),
      .apb_wdata_i            (pwdata_i),
      .apb_mask_i             (apb_mask),
      .ingress_status_lost_i  (ingress_control_lost_i),
      .channel_status_error_i (channel_control_error_i),
      .loop_status_change_i   (loop_control_change_i),
      .record_status_beats_i  (record_control_beats_i),
      .record_status_dropped_i(record_control_dropped_i),
      .status_read_static_o   (status_read_static),
      .status_read_live_o     (status_read_live),
      .irq_o                  (irq_o)
  );

  // ===========================================================================
  // Channel commands
  // ===========================================================================
  bba_trk_control_commands #(
      .ChannelCount(ChannelCount)
  ) u_commands (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .apb_decode_i              (apb_decode),
      .apb_wdata_i               (pwdata_i),
      .apb_command_write_i       (command_write),
      .channels_cfg_i            (channels_cfg),
      .channels_start_time_i     (channels_start_time),
      .config_slots_i            (config_slots),
      .config_aid_carrier_i      (config_aid_carrier),
      .config_aid_rate_i         (config_aid_rate),
      .config_aid_code_i         (config_aid_code),
      .config_aid_time_i         (config_aid_time),
      .channel_commands_state_i  (channel_control_state_i),
      .ingress_commands_count_i  (ingress_control_count_i),
      .commands_refused_o        (commands_refused),
      .commands_channel_command_o(commands_channel_command)
  );

  // ===========================================================================
  // Unit outputs
  // ===========================================================================
  assign control_channel_command_o = commands_channel_command;
  assign control_channel_cfg_o     = channels_cfg;
  assign control_channel_run_o     = channels_run;
  assign control_channel_slots_o   = config_slots;
  assign control_channel_if_word_o = config_if_word;
  assign control_loop_profiles_o   = config_profiles;

  always_comb begin
    for (int unsigned channel = 0; channel < ChannelMax; channel++) begin
      control_record_tags_o[channel] = channels_cfg[channel].tag;
    end
  end

endmodule
