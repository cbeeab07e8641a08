// =============================================================================
// bba_trk_control_checker.sv : tracking APB, command and slot assertions
// =============================================================================

module bba_trk_control_checker
  import bba_trk_pkg::*;
  import bba_trk_control_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                psel_i,
    input logic                                penable_i,
    input logic                                pwrite_i,
    input logic         [    ApbAddrWidth-1:0] paddr_i,
    input logic         [    ApbDataWidth-1:0] pwdata_i,
    input logic         [       StrbWidth-1:0] pstrb_i,
    input logic         [    ApbDataWidth-1:0] prdata_o,
    input logic                                pready_o,
    input logic                                pslverr_o,
    input logic                                irq_o,
    input logic         [SampleCountWidth-1:0] ingress_control_count_i,
    input command_t                            control_channel_command_o,
    input chan_cfg_t    [      ChannelMax-1:0] control_channel_cfg_o,
    input chan_state_e  [      ChannelMax-1:0] channel_control_state_i,
    input code_access_t                        control_store_access_o,
    input logic                                store_control_ready_i
);

  // ===========================================================================
  // Reference terms
  // ===========================================================================
  logic                               transfer_done;
  logic                               write_accepted;
  logic                               command_address;
  logic                               slot_address;
  logic        [       SlotCount-1:0] slot_busy;
  command_t                           command;
  chan_state_e                        command_state;
  logic        [SampleCountWidth-1:0] command_lead;

  assign transfer_done   = psel_i && penable_i && pready_o;
  assign write_accepted  = transfer_done && pwrite_i && !pslverr_o;
  assign command_address = paddr_i[13:11] == 3'b001 && paddr_i[5:0] == 6'd0;
  assign slot_address    = paddr_i[13:8] == 6'h01;
  assign command         = control_channel_command_o;
  assign command_state   = channel_control_state_i[command.channel];
  assign command_lead    = command.time_stamp - ingress_control_count_i;

  // Aiding words pass through unchecked
  logic unused_aid_words;
  assign unused_aid_words = ^{command.aid_carrier, command.aid_rate, command.aid_code};

  always_comb begin
    slot_busy = '0;
    for (int unsigned channel = 0; channel < ChannelCount; channel++) begin
      if (channel_control_state_i[channel] != ChanIdle) begin
        slot_busy[control_channel_cfg_o[channel].slot] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================
  property idle_in_reset_p;
    @(posedge clk_i) !rst_ni |-> !pready_o && !pslverr_o && !command.valid;
  endproperty
  assert property (idle_in_reset_p)
  else $error("control: response or command while in reset");

  // The first edge of a reset from a random start is not checked
  property quiet_in_reset_p;
    @(posedge clk_i) !rst_ni [* 2] |-> !irq_o && !control_store_access_o.valid;
  endproperty
  assert property (quiet_in_reset_p)
  else $error("control: interrupt or code store access while in reset");

  // ===========================================================================
  // Bus protocol
  // ===========================================================================
  bba_apb_protocol_checker #(
      .AddrWidth (ApbAddrWidth),
      .DataWidth (ApbDataWidth),
      .StrbWidth (StrbWidth),
      .WaitStates(1'b1),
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
  // Channel commands
  // ===========================================================================
  property command_in_accepted_write_p;
    @(posedge clk_i) disable iff (!rst_ni)
      command.valid |-> write_accepted && command_address
                        && paddr_i[10:6] == command.channel;
  endproperty
  assert property (command_in_accepted_write_p)
  else $error("control: command outside an accepted CH_COMMAND write");

  property accepted_write_commands_p;
    @(posedge clk_i) disable iff (!rst_ni) write_accepted && command_address |-> command.valid;
  endproperty
  assert property (accepted_write_commands_p)
  else $error("control: accepted CH_COMMAND write without a command");

  property command_channel_exists_p;
    @(posedge clk_i) disable iff (!rst_ni) command.valid |-> 32'(command.channel) < ChannelCount;
  endproperty
  assert property (command_channel_exists_p)
  else $error("control: command to a channel that does not exist");

  property start_on_idle_p;
    @(posedge clk_i) disable iff (!rst_ni)
      command.valid && command.kind == CmdStart |-> command_state == ChanIdle;
  endproperty
  assert property (start_on_idle_p)
  else $error("control: start of a channel that is not IDLE");

  property stop_and_aid_on_active_p;
    @(posedge clk_i) disable iff (!rst_ni)
      command.valid && command.kind != CmdStart |-> command_state == ChanPending
                                                    || command_state == ChanRunning;
  endproperty
  assert property (stop_and_aid_on_active_p)
  else $error("control: stop or aiding commit of a channel that is not PENDING or RUNNING");

  property timed_command_lead_p;
    @(posedge clk_i) disable iff (!rst_ni) command.valid && command.kind != CmdStop |->
        command_lead >= MinLead && command_lead <= LeadMax;
  endproperty
  assert property (timed_command_lead_p)
  else $error("control: start or aiding commit with a lead outside its window");

  property untimed_start_time_p;
    @(posedge clk_i) disable iff (!rst_ni)
      command.valid && command.kind == CmdStart && !pwdata_i[CommandTimed]
      |-> command_lead == MinLead;
  endproperty
  assert property (untimed_start_time_p)
  else $error("control: untimed start not at the count plus the minimum lead");

  property stop_time_p;
    @(posedge clk_i) disable iff (!rst_ni)
      command.valid && command.kind == CmdStop |-> command.time_stamp == ingress_control_count_i;
  endproperty
  assert property (stop_time_p)
  else $error("control: stop not stamped with the sample count");

  // ===========================================================================
  // Slots in use
  // ===========================================================================
  property slot_write_free_p;
    @(posedge clk_i) disable iff (!rst_ni)
      write_accepted && slot_address |-> !slot_busy[paddr_i[7:3]];
  endproperty
  assert property (slot_write_free_p)
  else $error("control: slot register written while a channel uses the slot");

  property code_write_free_p;
    @(posedge clk_i) disable iff (!rst_ni)
      control_store_access_o.valid && control_store_access_o.write
      |-> !slot_busy[control_store_access_o.slot];
  endproperty
  assert property (code_write_free_p)
  else $error("control: code store written while a channel uses the slot");

  // ===========================================================================
  // Code store access
  // ===========================================================================
  property access_held_p;
    @(posedge clk_i) disable iff (!rst_ni)
      control_store_access_o.valid && !store_control_ready_i
      |=> control_store_access_o.valid && $stable(
        control_store_access_o
    );
  endproperty
  assert property (access_held_p)
  else $error("control: code store access dropped or changed before ready");

  property access_ends_on_ready_p;
    @(posedge clk_i) disable iff (!rst_ni)
      control_store_access_o.valid && store_control_ready_i |=> !control_store_access_o.valid;
  endproperty
  assert property (access_ends_on_ready_p)
  else $error("control: code store access repeated after ready");

  property ready_with_access_p;
    @(posedge clk_i) disable iff (!rst_ni) store_control_ready_i |-> control_store_access_o.valid;
  endproperty
  assert property (ready_with_access_p)
  else $error("control: code store ready without an access");

  property access_in_transfer_p;
    @(posedge clk_i) disable iff (!rst_ni)
      control_store_access_o.valid |-> psel_i && penable_i && !pready_o && paddr_i[13];
  endproperty
  assert property (access_in_transfer_p)
  else $error("control: code store access outside its transfer");

endmodule
