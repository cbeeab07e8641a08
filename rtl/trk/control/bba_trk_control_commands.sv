// =============================================================================
// bba_trk_control_commands.sv : start, stop and aiding checks and issue
// =============================================================================

module bba_trk_control_commands
  import bba_trk_pkg::*;
  import bba_trk_control_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
) (
    input logic clk_i,
    input logic rst_ni,

    input apb_decode_t                    apb_decode_i,
    input logic        [ApbDataWidth-1:0] apb_wdata_i,
    input logic                           apb_command_write_i,

    input chan_cfg_t   [      ChannelMax-1:0]                       channels_cfg_i,
    input logic        [      ChannelMax-1:0][SampleCountWidth-1:0] channels_start_time_i,
    input slot_cfg_t   [       SlotCount-1:0]                       config_slots_i,
    input logic        [       WordWidth-1:0]                       config_aid_carrier_i,
    input logic        [       RateWidth-1:0]                       config_aid_rate_i,
    input logic        [       WordWidth-1:0]                       config_aid_code_i,
    input logic        [SampleCountWidth-1:0]                       config_aid_time_i,
    input chan_state_e [      ChannelMax-1:0]                       channel_commands_state_i,
    input logic        [SampleCountWidth-1:0]                       ingress_commands_count_i,

    output logic     commands_refused_o,
    output command_t commands_channel_command_o
);

  localparam logic [SampleCountWidth-1:0] LeadMin = MinLead;

  // Decode fields of the other pages
  logic unused_decode;
  assign unused_decode = ^apb_decode_i;

  // ===========================================================================
  // Addressed channel
  // ===========================================================================
  logic      [      ChannelMax-1:0] channel_select;
  chan_cfg_t                        select_cfg;
  logic      [                 1:0] select_state;
  logic      [SampleCountWidth-1:0] select_start_time;
  slot_cfg_t                        select_slot;

  // One-hot select, so each mux is a balanced AND-OR tree
  always_comb begin
    for (int unsigned channel = 0; channel < ChannelMax; channel++) begin
      channel_select[channel] = channel < ChannelCount
                                && apb_decode_i.channel == ChannelWidth'(channel);
    end
  end

  always_comb begin
    select_cfg        = '0;
    select_state      = '0;
    select_start_time = '0;
    for (int unsigned channel = 0; channel < ChannelCount; channel++) begin
      select_cfg = select_cfg |
          ({$bits(chan_cfg_t) {channel_select[channel]}} & channels_cfg_i[channel]);
      select_state = select_state |
          ({$bits(chan_state_e) {channel_select[channel]}} & channel_commands_state_i[channel]);
      select_start_time = select_start_time | ({SampleCountWidth{channel_select[channel]}}
                                               & channels_start_time_i[channel]);
    end
  end

  assign select_slot = config_slots_i[select_cfg.slot];

  // Fields the checks do not need
  logic unused_select;
  assign unused_select = ^{select_cfg, select_slot.sec_code};

  // ===========================================================================
  // Checks taken in the cycle before the access phase
  // ===========================================================================
  // Register operands change only in access phases, so a check or a mux
  // output taken in the setup cycle holds in the access phase. The leads use
  // the count of the access phase itself. The reset values are the outcomes
  // right after reset, with no slot programmed and all times zero.
  logic                        slot_programmed;
  logic                        start_window_legal;
  logic                        start_spacing_legal;
  logic [SampleCountWidth-1:0] start_lead;
  logic [SampleCountWidth-1:0] aid_lead;

  logic                        start_legal_q;
  logic [SampleCountWidth-1:0] start_time_q;

  assign slot_programmed = select_slot.length >= ChipWidth'(CodeLengthMin)
                           && select_slot.length <= ChipWidth'(CodeLengthMax)
                           && select_slot.sec_length != '0
                           && select_slot.sec_length <= SecLengthWidth'(SecCodeMax);
  assign start_window_legal = select_cfg.chip < select_slot.length
                              && SecLengthWidth'(select_cfg.sec_index) < select_slot.sec_length;
  assign start_spacing_legal = select_cfg.spacing <= SpacingMax;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_legal_q <= 1'b0;
      start_time_q  <= '0;
    end else begin
      start_legal_q <= slot_programmed && start_window_legal && start_spacing_legal;
      start_time_q  <= select_start_time;
    end
  end

  assign start_lead = start_time_q - ingress_commands_count_i;
  assign aid_lead   = config_aid_time_i - ingress_commands_count_i;

  // ===========================================================================
  // Command checks in the access phase
  // ===========================================================================
  logic                        start_lead_ok;
  logic                        aid_lead_ok;
  logic                        command_start;
  logic                        command_timed;
  logic                        command_stop;
  logic                        command_aid;
  logic                        command_single;
  logic                        start_refused;
  logic                        stop_refused;
  logic                        aid_refused;
  logic                        channel_active;
  logic [SampleCountWidth-1:0] start_time_now;

  assign start_lead_ok = start_lead >= LeadMin && start_lead <= LeadMax;
  assign aid_lead_ok = aid_lead >= LeadMin && aid_lead <= LeadMax;

  assign command_start = apb_wdata_i[CommandStart];
  assign command_timed = apb_wdata_i[CommandTimed];
  assign command_stop = apb_wdata_i[CommandStop];
  assign command_aid = apb_wdata_i[CommandAid];
  assign command_single = (command_start ^ command_stop ^ command_aid)
                          && !(command_start && command_stop && command_aid);

  assign channel_active = select_state == ChanPending || select_state == ChanRunning;

  assign start_refused = select_state != ChanIdle || !start_legal_q
                         || (command_timed && !start_lead_ok);
  assign stop_refused = !channel_active;
  assign aid_refused = !channel_active || !aid_lead_ok;

  assign commands_refused_o = !command_single
                              || (command_start && start_refused)
                              || (command_stop && stop_refused)
                              || (command_aid && aid_refused);

  // ===========================================================================
  // Command issue
  // ===========================================================================
  assign start_time_now = command_timed ? start_time_q : ingress_commands_count_i + LeadMin;

  always_comb begin
    commands_channel_command_o.valid       = apb_command_write_i && !commands_refused_o;
    commands_channel_command_o.channel     = apb_decode_i.channel;
    commands_channel_command_o.kind        = CmdAid;
    commands_channel_command_o.time_stamp  = config_aid_time_i;
    commands_channel_command_o.aid_carrier = config_aid_carrier_i;
    commands_channel_command_o.aid_rate    = config_aid_rate_i;
    commands_channel_command_o.aid_code    = config_aid_code_i;
    if (command_start) begin
      commands_channel_command_o.kind       = CmdStart;
      commands_channel_command_o.time_stamp = start_time_now;
    end else if (command_stop) begin
      commands_channel_command_o.kind       = CmdStop;
      commands_channel_command_o.time_stamp = ingress_commands_count_i;
    end
  end

endmodule
