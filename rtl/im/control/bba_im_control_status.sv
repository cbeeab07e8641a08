// =============================================================================
// bba_im_control_status.sv : live status, sticky events and interrupt
// =============================================================================

module bba_im_control_status
  import bba_im_pkg::*;
  import bba_im_control_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input word_t                    apb_word_i,
    input logic                     apb_write_i,
    input logic  [ApbDataWidth-1:0] apb_wdata_i,
    input logic  [ApbDataWidth-1:0] apb_mask_i,

    input logic            banks_status_current_i,
    input logic            banks_status_lockout_i,
    input live_status_t    monitor_status_live_i,
    input monitor_events_t monitor_status_events_i,
    input logic            ingress_status_lost_i,

    output logic [    IrqCount-1:0] status_irq_status_o,
    output logic [ApbDataWidth-1:0] status_read_o,
    output logic                    irq_o
);

  // ===========================================================================
  // Sticky events
  // ===========================================================================
  logic [IrqCount-1:0] irq_status_q;
  logic [IrqCount-1:0] irq_status_d;
  logic [IrqCount-1:0] irq_set;
  logic [IrqCount-1:0] irq_clear;

  always_comb begin
    irq_set                        = '0;
    irq_set[IrqWindow]             = monitor_status_events_i.published;
    irq_set[IrqMissed]             = monitor_status_events_i.missed;
    irq_set[IrqLost]               = ingress_status_lost_i;
    irq_set[IrqSuspension]         = monitor_status_events_i.suspension;
    irq_set[IrqChange+:StageCount] = monitor_status_events_i.change;
    irq_set[IrqAgcLimit]           = monitor_status_events_i.agc_limit;
  end

  assign irq_clear = (apb_write_i && apb_word_i == WordIrqStatus)
                     ? apb_wdata_i[IrqCount-1:0] & apb_mask_i[IrqCount-1:0] : '0;

  // An event that meets its clear leaves the bit set
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  // ===========================================================================
  // Enables and interrupt
  // ===========================================================================
  logic [    IrqCount-1:0] irq_enable_q;
  logic [    IrqCount-1:0] irq_enable_d;
  logic [ApbDataWidth-1:0] merged_enable;
  logic                    irq_q;

  assign merged_enable = merge_word(ApbDataWidth'(irq_enable_q), apb_wdata_i, apb_mask_i);
  assign irq_enable_d  = (apb_write_i && apb_word_i == WordIrqEnable)
                         ? merged_enable[IrqCount-1:0] : irq_enable_q;

  logic unused_merged_enable;
  assign unused_merged_enable = ^merged_enable[ApbDataWidth-1:IrqCount];

  // The interrupt is taken from the next state, so it follows the status and
  // enables of the same cycle from a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  logic [ApbDataWidth-1:0] status_word;

  always_comb begin
    status_word                               = '0;
    status_word[StatusBank]                   = banks_status_current_i;
    status_word[StatusLockout]                = banks_status_lockout_i;
    status_word[StatusSuspended]              = monitor_status_live_i.suspended;
    status_word[StatusAgcLimit]               = monitor_status_live_i.agc_limit;
    status_word[StatusEngagedLsb+:StageCount] = monitor_status_live_i.engaged;
  end

  always_comb begin
    case (apb_word_i)
      WordStatus:    status_read_o = status_word;
      WordIrqStatus: status_read_o = ApbDataWidth'(irq_status_q);
      WordIrqEnable: status_read_o = ApbDataWidth'(irq_enable_q);
      default:       status_read_o = '0;
    endcase
  end

  assign status_irq_status_o = irq_status_q;

  // Gated by the reset as well, so the output is low in reset from a random
  // start state, before the first clock edge clears the flop
  assign irq_o = rst_ni && irq_q;

endmodule
