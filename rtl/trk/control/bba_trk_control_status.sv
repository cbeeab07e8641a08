// =============================================================================
// bba_trk_control_status.sv : status, change bits and interrupt
// =============================================================================

module bba_trk_control_status
  import bba_trk_pkg::*;
  import bba_trk_control_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
) (
    input logic clk_i,
    input logic rst_ni,

    input apb_decode_t                    apb_decode_i,
    input logic                           apb_write_i,
    input logic        [ApbDataWidth-1:0] apb_wdata_i,
    input logic        [ApbDataWidth-1:0] apb_mask_i,

    input logic                        ingress_status_lost_i,
    input logic                        channel_status_error_i,
    input logic [      ChannelMax-1:0] loop_status_change_i,
    input logic [RecordCountWidth-1:0] record_status_beats_i,
    input logic                        record_status_dropped_i,

    output logic [ApbDataWidth-1:0] status_read_static_o,
    output logic [ApbDataWidth-1:0] status_read_live_o,
    output logic                    irq_o
);

  localparam logic [ChannelMax-1:0] ChannelMask = ChannelMax'((33'd1 << ChannelCount) - 1);

  // Decode fields of the other pages
  logic unused_decode;
  assign unused_decode = ^apb_decode_i;

  logic global_write;

  assign global_write = apb_write_i && apb_decode_i.region == RegionGlobal;

  // ===========================================================================
  // Change bits
  // ===========================================================================
  logic [ChannelMax-1:0] change_q;
  logic [ChannelMax-1:0] change_set;
  logic [ChannelMax-1:0] change_clear;

  assign change_set = loop_status_change_i & ChannelMask;
  assign change_clear = (global_write && apb_decode_i.word == WordChange)
                        ? apb_wdata_i[ChannelMax-1:0] & apb_mask_i[ChannelMax-1:0] : '0;

  // A clearing write that meets its event leaves the bit set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_q <= '0;
    end else begin
      change_q <= (change_q & ~change_clear) | change_set;
    end
  end

  // ===========================================================================
  // Status, enables and watermark
  // ===========================================================================
  logic [   StatusWidth-1:0] status_q;
  logic [   StatusWidth-1:0] status_d;
  logic [   StatusWidth-1:0] status_set;
  logic [   StatusWidth-1:0] status_clear;
  logic [   StatusWidth-1:0] irq_enable_q;
  logic [   StatusWidth-1:0] irq_enable_d;
  logic [WatermarkWidth-1:0] watermark_q;
  logic [  ApbDataWidth-1:0] merged_irq_enable;
  logic [  ApbDataWidth-1:0] merged_watermark;
  logic                      irq_q;

  always_comb begin
    status_set                      = '0;
    status_set[StatusWatermark]     = record_status_beats_i > watermark_q;
    status_set[StatusChannelChange] = |change_set;
    status_set[StatusRecordDropped] = record_status_dropped_i;
    status_set[StatusSampleLost]    = ingress_status_lost_i;
    status_set[StatusInternalError] = channel_status_error_i;
  end

  assign status_clear = (global_write && apb_decode_i.word == WordStatus)
                        ? apb_wdata_i[StatusWidth-1:0] & apb_mask_i[StatusWidth-1:0] : '0;
  assign status_d = (status_q & ~status_clear) | status_set;

  assign merged_irq_enable = merge_word(ApbDataWidth'(irq_enable_q), apb_wdata_i, apb_mask_i);
  assign merged_watermark = merge_word(ApbDataWidth'(watermark_q), apb_wdata_i, apb_mask_i);
  assign irq_enable_d = (global_write && apb_decode_i.word == WordIrqEnable)
                        ? merged_irq_enable[StatusWidth-1:0] : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q     <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      status_q     <= status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(status_d & irq_enable_d);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watermark_q <= '0;
    end else if (global_write && apb_decode_i.word == WordWatermark) begin
      watermark_q <= merged_watermark[WatermarkWidth-1:0];
    end
  end

  logic unused_merged_bits;
  assign unused_merged_bits = ^{
    merged_irq_enable[ApbDataWidth-1:StatusWidth], merged_watermark[ApbDataWidth-1:WatermarkWidth]
  };

  assign irq_o = irq_q;

  // ===========================================================================
  // Read data
  // ===========================================================================
  always_comb begin
    status_read_static_o = '0;
    status_read_live_o   = '0;
    if (apb_decode_i.region == RegionGlobal) begin
      case (apb_decode_i.word)
        WordIrqEnable:    status_read_static_o = ApbDataWidth'(irq_enable_q);
        WordWatermark:    status_read_static_o = ApbDataWidth'(watermark_q);
        WordStatus:       status_read_live_o = ApbDataWidth'(status_q);
        WordRecordStatus: status_read_live_o = ApbDataWidth'(record_status_beats_i);
        WordChange:       status_read_live_o = ApbDataWidth'(change_q);
        default:          ;
      endcase
    end
  end

endmodule
