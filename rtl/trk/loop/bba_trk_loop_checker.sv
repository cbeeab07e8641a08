// =============================================================================
// bba_trk_loop_checker.sv : loop processor handshake and order assertions
// =============================================================================

// Checkers watch only some fields of the words they see
// verilator lint_off UNUSEDSIGNAL
module bba_trk_loop_checker
  import bba_trk_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          corr_loop_valid_i,
    input queue_entry_t                  corr_loop_entry_i,
    input logic                          loop_corr_ready_o,
    input update_t                       loop_channel_update_o,
    input logic                          loop_record_valid_o,
    input record_t                       loop_record_record_o,
    input logic                          record_loop_ready_i,
    input logic         [ChannelMax-1:0] loop_control_change_o
);

  typedef struct packed {
    entry_kind_e                         kind;
    logic [ChannelWidth-1:0]             channel;
    logic [GenerationWidth-1:0]          generation;
    logic [SampleCountWidth-1:0] sample;
  } order_t;

  // Read by the testbench, which fails a test on any assertion failure
  int unsigned failure_count = 0;

  logic checker_rst_n;
  logic pop;
  logic record_taken;

  assign checker_rst_n = rst_ni;
  assign pop           = corr_loop_valid_i && loop_corr_ready_o;
  assign record_taken  = loop_record_valid_o && record_loop_ready_i;

  // ===========================================================================
  // Reference queues
  // ===========================================================================
  // Every pop is owed one record, and every dump one update within the bound
  order_t      record_owed_q[$];
  order_t      update_owed_q[$];
  longint      update_time_q[$];
  longint      cycle_q;
  order_t      record_head;
  order_t      update_head;
  longint      update_age;
  int unsigned update_count;
  order_t      popped;
  order_t      recorded;

  always_comb begin
    popped.kind         = corr_loop_entry_i.kind;
    popped.channel      = corr_loop_entry_i.channel;
    popped.generation   = corr_loop_entry_i.info.generation;
    popped.sample       = corr_loop_entry_i.info.sample;
    recorded.kind       = loop_record_record_o.kind;
    recorded.channel    = loop_record_record_o.channel;
    recorded.generation = loop_record_record_o.generation;
    recorded.sample     = loop_record_record_o.sample;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_owed_q.delete();
      update_owed_q.delete();
      update_time_q.delete();
      cycle_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (record_taken && record_owed_q.size() != 0) begin
        void'(record_owed_q.pop_front());
      end
      if (loop_channel_update_o.valid && update_owed_q.size() != 0) begin
        void'(update_owed_q.pop_front());
        void'(update_time_q.pop_front());
      end
      if (pop) begin
        record_owed_q.push_back(popped);
        if (corr_loop_entry_i.kind == EntryDump) begin
          update_owed_q.push_back(popped);
          update_time_q.push_back(cycle_q);
        end
      end
    end
  end

  always_comb begin
    record_head  = '0;
    update_head  = '0;
    update_age   = 0;
    update_count = update_owed_q.size();
    if (record_owed_q.size() != 0) begin
      record_head = record_owed_q[0];
    end
    if (update_count != 0) begin
      update_head = update_owed_q[0];
      update_age  = cycle_q - update_time_q[0];
    end
  end

  // ===========================================================================
  // Queue port
  // ===========================================================================
  // Counts the cycles an entry waits, which stay below the dump interval as
  // long as the record unit takes each record within its bound
  int unsigned entry_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_wait_q <= 0;
    end else begin
      entry_wait_q <= (corr_loop_valid_i && !loop_corr_ready_o) ? entry_wait_q + 1 : 0;
    end
  end

  a_entry_interval :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) entry_wait_q < UpdateInterval)
  else begin
    failure_count++;
    $error("queue entry waited %0d cycles", entry_wait_q);
  end

  a_entry_held :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    corr_loop_valid_i && !loop_corr_ready_o |=> corr_loop_valid_i && $stable(
      corr_loop_entry_i
  ))
  else begin
    failure_count++;
    $error("queue entry changed or withdrawn before its pop");
  end

  // ===========================================================================
  // Record port
  // ===========================================================================
  a_record_held :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    loop_record_valid_o && !record_loop_ready_i |=>
      loop_record_valid_o && $stable(
      loop_record_record_o
  ))
  else begin
    failure_count++;
    $error("record changed or withdrawn before it was taken");
  end

  a_record_owed :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    loop_record_valid_o |-> record_owed_q.size() != 0)
  else begin
    failure_count++;
    $error("record without a popped entry");
  end

  a_record_in_order :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    loop_record_valid_o |-> recorded == record_head)
  else begin
    failure_count++;
    $error("record of channel %0d kind %0d out of pop order", recorded.channel, recorded.kind);
  end

  // ===========================================================================
  // Updates
  // ===========================================================================
  a_update_owed :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    loop_channel_update_o.valid |-> update_count != 0)
  else begin
    failure_count++;
    $error("update without a popped dump");
  end

  a_update_in_order :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    loop_channel_update_o.valid |->
      loop_channel_update_o.channel == update_head.channel &&
      loop_channel_update_o.generation == update_head.generation &&
      loop_channel_update_o.effective == update_head.sample + UpdateDelay)
  else begin
    failure_count++;
    $error("update of channel %0d does not match its dump", loop_channel_update_o.channel);
  end

  a_update_within_bound :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    update_age <= longint'(UpdateLatencyMax))
  else begin
    failure_count++;
    $error("update %0d cycles after its pop", update_age);
  end

  a_one_change :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) $onehot0(loop_control_change_o))
  else begin
    failure_count++;
    $error("several channels changed in one cycle");
  end

  a_change_with_update :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
    loop_control_change_o != '0 |->
      loop_channel_update_o.valid &&
      loop_control_change_o == ChannelMax'(1) << loop_channel_update_o.channel)
  else begin
    failure_count++;
    $error("change pulse without the update of its channel");
  end

endmodule
