// =============================================================================
// bba_trk_correlator.sv : early, prompt and late accumulators per channel
// =============================================================================

module bba_trk_correlator
  import bba_trk_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
) (
    input logic clk_i,
    input logic rst_ni,

    input corr_op_t channel_corr_op_i,

    output logic         corr_loop_valid_o,
    output queue_entry_t corr_loop_entry_o,
    input  logic         loop_corr_ready_i
);

  // ===========================================================================
  // Widths and limits
  // ===========================================================================
  localparam int unsigned ProductWidth = MixWidth + 1;
  localparam int unsigned WideWidth = AccWidth + 1;
  localparam int unsigned QueueCountWidth = $clog2(DumpQueueDepth + 1);
  localparam logic signed [AccWidth-1:0] AccMax = {1'b0, {(AccWidth - 1) {1'b1}}};
  localparam logic signed [AccWidth-1:0] AccMin = {1'b1, {(AccWidth - 1) {1'b0}}};

  typedef struct packed {
    logic accumulate;
    logic first;
    logic dump;
    logic stop;
  } op_flags_t;

  typedef struct packed {
    logic [ChannelWidth-1:0]    channel;
    logic signed [MixWidth-1:0] yi;
    logic signed [MixWidth-1:0] yq;
    logic [CorrCount-1:0]       negate;
    dump_info_t                 info;
  } op_data_t;

  op_flags_t                          op_flags_s1;
  op_data_t                           op_data_s1;
  logic                               op_any;

  sums_t                              acc_sums_q       [ChannelCount];
  logic         [      CorrCount-1:0] acc_saturated_q  [ChannelCount];
  sums_t                              base_sums;
  logic         [      CorrCount-1:0] base_saturated;
  sums_t                              next_sums;
  logic         [      CorrCount-1:0] next_saturated;
  logic signed  [   ProductWidth-1:0] product_i        [   CorrCount];
  logic signed  [   ProductWidth-1:0] product_q        [   CorrCount];
  logic         [      CorrCount-1:0] clip_i;
  logic         [      CorrCount-1:0] clip_q;
  logic                               acc_write;
  sums_t                              stored_sums;
  logic         [      CorrCount-1:0] stored_saturated;

  logic                               push_s2;
  queue_entry_t                       entry_s2;
  logic                               push_s1;
  queue_entry_t                       entry_s1;
  logic         [QueueCountWidth-1:0] queue_count;

  // ===========================================================================
  // Op register
  // ===========================================================================
  assign op_any = channel_corr_op_i.accumulate || channel_corr_op_i.first
      || channel_corr_op_i.dump || channel_corr_op_i.stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_flags_s1 <= '0;
    end else begin
      op_flags_s1.accumulate <= channel_corr_op_i.accumulate;
      op_flags_s1.first      <= channel_corr_op_i.first;
      op_flags_s1.dump       <= channel_corr_op_i.dump;
      op_flags_s1.stop       <= channel_corr_op_i.stop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_any) begin
      op_data_s1.channel <= channel_corr_op_i.channel;
      op_data_s1.yi <= channel_corr_op_i.yi;
      op_data_s1.yq <= channel_corr_op_i.yq;
      op_data_s1.negate <= {
        channel_corr_op_i.late_neg, channel_corr_op_i.prompt_neg, channel_corr_op_i.early_neg
      };
      op_data_s1.info <= channel_corr_op_i.info;
    end
  end

  // ===========================================================================
  // Read, add and saturate
  // ===========================================================================
  // Decoded read, so a channel past ChannelCount reads as zero
  always_comb begin
    stored_sums      = '0;
    stored_saturated = '0;
    for (int unsigned channel = 0; channel < ChannelCount; channel++) begin
      if (op_data_s1.channel == ChannelWidth'(channel)) begin
        stored_sums      = acc_sums_q[channel];
        stored_saturated = acc_saturated_q[channel];
      end
    end
  end

  assign base_sums      = op_flags_s1.first ? '0 : stored_sums;
  assign base_saturated = op_flags_s1.first ? '0 : stored_saturated;

  always_comb begin
    for (int unsigned corr = 0; corr < CorrCount; corr++) begin
      if (op_data_s1.negate[corr]) begin
        product_i[corr] = -ProductWidth'(op_data_s1.yi);
        product_q[corr] = -ProductWidth'(op_data_s1.yq);
      end else begin
        product_i[corr] = ProductWidth'(op_data_s1.yi);
        product_q[corr] = ProductWidth'(op_data_s1.yq);
      end
    end
  end

  function automatic logic signed [AccWidth-1:0] clip_add(
      input logic signed [AccWidth-1:0] sum, input logic signed [ProductWidth-1:0] product,
      output logic clipped);
    logic signed [WideWidth-1:0] wide;
    wide    = WideWidth'(sum) + WideWidth'(product);
    clipped = wide[WideWidth-1] != wide[WideWidth-2];
    if (!clipped) begin
      return wide[AccWidth-1:0];
    end else if (wide[WideWidth-1]) begin
      return AccMin;
    end else begin
      return AccMax;
    end
  endfunction

  always_comb begin
    next_sums      = base_sums;
    next_saturated = base_saturated;
    clip_i         = '0;
    clip_q         = '0;
    if (op_flags_s1.accumulate) begin
      for (int unsigned corr = 0; corr < CorrCount; corr++) begin
        next_sums[corr].i = clip_add(base_sums[corr].i, product_i[corr], clip_i[corr]);
        next_sums[corr].q = clip_add(base_sums[corr].q, product_q[corr], clip_q[corr]);
      end
      next_saturated = base_saturated | clip_i | clip_q;
    end
  end

  // ===========================================================================
  // Accumulator write-back
  // ===========================================================================
  // Cleared by the first op of a run, so the arrays need no reset
  assign acc_write = op_flags_s1.accumulate || op_flags_s1.first;

  for (genvar channel = 0; channel < ChannelCount; channel++) begin : g_channel
    logic channel_write;

    assign channel_write = acc_write && (op_data_s1.channel == ChannelWidth'(channel));

    always_ff @(posedge clk_i) begin
      if (channel_write) begin
        acc_sums_q[channel]      <= next_sums;
        acc_saturated_q[channel] <= next_saturated;
      end
    end
  end

  // ===========================================================================
  // Queue entry
  // ===========================================================================
  assign push_s1 = op_flags_s1.dump || op_flags_s1.stop;

  always_comb begin
    entry_s1.channel = op_data_s1.channel;
    entry_s1.info    = op_data_s1.info;
    if (op_flags_s1.stop) begin
      entry_s1.kind      = EntryStopped;
      entry_s1.sums      = '0;
      entry_s1.saturated = '0;
    end else begin
      entry_s1.kind      = EntryDump;
      entry_s1.sums      = next_sums;
      entry_s1.saturated = next_saturated;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_s2 <= 1'b0;
    end else begin
      push_s2 <= push_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_s1) begin
      entry_s2 <= entry_s1;
    end
  end

  // ===========================================================================
  // Dump queue
  // ===========================================================================
  bba_ram_fifo #(
      .Depth(DumpQueueDepth),
      .Width($bits(queue_entry_t))
  ) u_dump_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_s2),
      .push_data_i(entry_s2),
      .pop_valid_o(corr_loop_valid_o),
      .pop_data_o (corr_loop_entry_o),
      .pop_ready_i(loop_corr_ready_i),
      .count_o    (queue_count)
  );

  // Each channel holds at most two entries, so the queue never fills
  logic unused_queue_count;
  assign unused_queue_count = ^queue_count;

endmodule
