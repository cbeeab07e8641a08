// =============================================================================
// bba_trk_correlator_checker.sv : correlator op and queue entry assertions
// =============================================================================

// Checkers take whole structs and look at some of their fields. Their
// disable iff samples the reset that the design uses asynchronously.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
module bba_trk_correlator_checker
  import bba_trk_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
) (
    input logic         clk_i,
    input logic         rst_ni,
    input corr_op_t     channel_corr_op_i,
    input logic         corr_loop_valid_o,
    input queue_entry_t corr_loop_entry_o,
    input logic         loop_corr_ready_i
);

  localparam int AccLimit = 2 ** (AccWidth - 1);

  logic checker_rst_n;
  logic op_any;

  assign checker_rst_n = rst_ni;
  assign op_any = channel_corr_op_i.accumulate || channel_corr_op_i.first
      || channel_corr_op_i.dump || channel_corr_op_i.stop;

  // ===========================================================================
  // Op rules
  // ===========================================================================
  a_op_channel_exists :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      op_any |-> 32'(channel_corr_op_i.channel) < ChannelCount)
  else $error("op for channel %0d", channel_corr_op_i.channel);

  a_op_one_entry :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      !(channel_corr_op_i.dump && channel_corr_op_i.stop))
  else $error("dump and stop in one op");

  a_op_stop_alone :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      channel_corr_op_i.stop |-> !channel_corr_op_i.accumulate && !channel_corr_op_i.first)
  else $error("stop with an accumulation");

  // ===========================================================================
  // Reference accumulators and entries
  // ===========================================================================
  int           ref_i         [ChannelCount] [CorrCount];
  int           ref_q         [ChannelCount] [CorrCount];
  logic         ref_saturated [ChannelCount] [CorrCount];
  int           next_i        [   CorrCount];
  int           next_q        [   CorrCount];
  logic         next_saturated[   CorrCount];
  int           op_channel;
  logic         op_known;
  queue_entry_t op_entry;
  queue_entry_t expected_q    [           $];
  queue_entry_t expected_head;
  logic         expected_any;

  function automatic int clip(input int value);
    if (value > AccLimit - 1) begin
      return AccLimit - 1;
    end
    if (value < -AccLimit) begin
      return -AccLimit;
    end
    return value;
  endfunction

  assign op_channel = int'(channel_corr_op_i.channel);
  assign op_known   = op_any && (op_channel < ChannelCount);

  always_comb begin
    logic [CorrCount-1:0] negate;
    int                   sign;
    int                   base_i;
    int                   base_q;
    int                   sum_i;
    int                   sum_q;
    negate = {
      channel_corr_op_i.late_neg, channel_corr_op_i.prompt_neg, channel_corr_op_i.early_neg
    };
    for (int corr = 0; corr < CorrCount; corr++) begin
      if (channel_corr_op_i.first || !op_known) begin
        base_i = 0;
        base_q = 0;
        next_saturated[corr] = 1'b0;
      end else begin
        base_i = ref_i[op_channel][corr];
        base_q = ref_q[op_channel][corr];
        next_saturated[corr] = ref_saturated[op_channel][corr];
      end
      sign = negate[corr] ? -1 : 1;
      sum_i = base_i + sign * int'(channel_corr_op_i.yi);
      sum_q = base_q + sign * int'(channel_corr_op_i.yq);
      next_i[corr] = base_i;
      next_q[corr] = base_q;
      if (channel_corr_op_i.accumulate) begin
        next_i[corr] = clip(sum_i);
        next_q[corr] = clip(sum_q);
        if (next_i[corr] != sum_i || next_q[corr] != sum_q) begin
          next_saturated[corr] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    op_entry         = '0;
    op_entry.channel = channel_corr_op_i.channel;
    op_entry.info    = channel_corr_op_i.info;
    if (channel_corr_op_i.stop) begin
      op_entry.kind = EntryStopped;
    end else begin
      op_entry.kind = EntryDump;
      for (int corr = 0; corr < CorrCount; corr++) begin
        op_entry.sums[corr].i    = AccWidth'(next_i[corr]);
        op_entry.sums[corr].q    = AccWidth'(next_q[corr]);
        op_entry.saturated[corr] = next_saturated[corr];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_known && (channel_corr_op_i.first || channel_corr_op_i.accumulate)) begin
      for (int corr = 0; corr < CorrCount; corr++) begin
        ref_i[op_channel][corr]         <= next_i[corr];
        ref_q[op_channel][corr]         <= next_q[corr];
        ref_saturated[op_channel][corr] <= next_saturated[corr];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q.delete();
    end else begin
      if (corr_loop_valid_o && loop_corr_ready_i && expected_q.size() != 0) begin
        void'(expected_q.pop_front());
      end
      if (op_known && (channel_corr_op_i.dump || channel_corr_op_i.stop)) begin
        expected_q.push_back(op_entry);
      end
    end
  end

  always_comb begin
    expected_any  = expected_q.size() != 0;
    expected_head = '0;
    if (expected_any) begin
      expected_head = expected_q[0];
    end
  end

  // ===========================================================================
  // Queue output
  // ===========================================================================
  a_entry_expected :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      corr_loop_valid_o |-> expected_any && corr_loop_entry_o == expected_head)
  else
    $error("queue entry for channel %0d does not match the reference", corr_loop_entry_o.channel);

  a_entry_stable :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      corr_loop_valid_o && !loop_corr_ready_i |=> corr_loop_valid_o && $stable(
      corr_loop_entry_o
  ))
  else $error("entry changed while waiting");

  a_entry_arrives :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      expected_any && !corr_loop_valid_o |-> ##[1:5] corr_loop_valid_o)
  else $error("pushed entry not presented");

endmodule
