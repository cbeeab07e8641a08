// =============================================================================
// bba_trk_channel_checker.sv : channel pipeline assertions
// =============================================================================

// Checkers take whole structs and look at some of their fields. Their
// disable iff samples the reset that the design uses asynchronously.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
module bba_trk_channel_checker
  import bba_trk_pkg::*;
  import bba_trk_channel_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sweep_t                         ingress_channel_sweep_i,
    input command_t                       control_channel_command_i,
    input fetch_req_t                     channel_store_fetch_o,
    input fetch_rsp_t                     store_channel_fetch_i,
    input corr_op_t                       channel_corr_op_o,
    input logic                           record_channel_stopped_i,
    input logic        [ChannelWidth-1:0] record_channel_stopped_channel_i,
    input chan_state_e [  ChannelMax-1:0] channel_control_state_o,
    input logic                           channel_control_error_o,

    // Internal state
    input phase_e [  ChannelMax-1:0]                     phase,
    input logic                                          front_start,
    input logic                                          front_process,
    input logic                                          front_stop,
    input logic                                          load_issue,
    input logic                                          advance_issue,
    input logic   [ChannelWidth-1:0]                     fetch_channel,
    input logic   [  ChannelMax-1:0][LoadCountWidth-1:0] load_count,
    input logic   [  ChannelMax-1:0]                     start_request,
    input logic                                          remainder_busy,
    input logic   [ChannelWidth-1:0]                     remainder_channel
);

  localparam int unsigned OpLatency = 7;

  logic                    checker_rst_n;
  logic [ChannelWidth-1:0] slot;
  logic                    op_any;

  assign checker_rst_n = rst_ni;
  assign slot = ingress_channel_sweep_i.slot;
  assign op_any        = channel_corr_op_o.accumulate || channel_corr_op_o.first
      || channel_corr_op_o.dump || channel_corr_op_o.stop;

  // ===========================================================================
  // Fetches
  // ===========================================================================
  fetch_one_source :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) !(load_issue && advance_issue));

  fetch_own_slot :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      channel_store_fetch_o.valid |-> (fetch_channel == slot));

  fetch_response_time :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      channel_store_fetch_o.valid |-> ##FetchLatency store_channel_fetch_i.valid);

  // ===========================================================================
  // Correlator ops
  // ===========================================================================
  op_own_slot :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      op_any |-> (channel_corr_op_o.channel == $past(
      slot, OpLatency
  )));

  op_stop_alone :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      channel_corr_op_o.stop |-> !channel_corr_op_o.accumulate && !channel_corr_op_o.dump);

  op_dump_running :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      channel_corr_op_o.dump
      |-> (phase[channel_corr_op_o.channel] == PhaseRunning)
          || (phase[channel_corr_op_o.channel] == PhaseStopRunning));

  op_dump_accumulates :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      channel_corr_op_o.dump |-> channel_corr_op_o.accumulate);

  update_never_late :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) !channel_control_error_o);

  // ===========================================================================
  // Commands from control
  // ===========================================================================
  command_start_idle :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      control_channel_command_i.valid && (control_channel_command_i.kind == CmdStart)
      |-> (channel_control_state_o[control_channel_command_i.channel] == ChanIdle));

  command_stop_live :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      control_channel_command_i.valid && (control_channel_command_i.kind != CmdStart)
      |-> (channel_control_state_o[control_channel_command_i.channel] == ChanPending)
          || (channel_control_state_o[control_channel_command_i.channel] == ChanRunning));

  // ===========================================================================
  // Start sample with chips and remainder in place
  // ===========================================================================
  start_ready :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      front_start
      |-> (load_count[slot] == LoadCount) && !start_request[slot]
          && !(remainder_busy && (remainder_channel == slot)));

  // ===========================================================================
  // States and STOPPED ops per channel
  // ===========================================================================
  for (genvar ch = 0; ch < ChannelMax; ch++) begin : g_channel
    logic                        stop_owed_q;
    logic                        stop_sent_q;
    logic                        stop_op;
    logic                        stopped;
    logic [SampleCountWidth-1:0] stop_count_q;
    logic [SampleCountWidth-1:0] stop_distance;
    logic                        stop_front;

    assign stop_op = channel_corr_op_o.stop && (channel_corr_op_o.channel == ChannelWidth'(ch));
    assign stopped = record_channel_stopped_i
        && (record_channel_stopped_channel_i == ChannelWidth'(ch));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stop_owed_q <= 1'b0;
        stop_sent_q <= 1'b0;
      end else begin
        if (stop_op) begin
          stop_owed_q <= 1'b0;
        end else if ((channel_control_state_o[ch] == ChanStopping) && ($past(
                channel_control_state_o[ch]
            ) != ChanStopping)) begin
          stop_owed_q <= 1'b1;
        end
        if (stop_op) begin
          stop_sent_q <= 1'b1;
        end else if (channel_control_state_o[ch] == ChanIdle) begin
          stop_sent_q <= 1'b0;
        end
      end
    end

    // Stop count from the command itself
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stop_count_q <= '0;
      end else if (control_channel_command_i.valid && (control_channel_command_i.kind == CmdStop)
                   && (control_channel_command_i.channel == ChannelWidth'(ch))) begin
        stop_count_q <= control_channel_command_i.time_stamp;
      end
    end

    // The sweep number is the sample, or the count at the first cycle of an
    // empty sweep. Either way it decides between processing and stopping.
    assign stop_distance = ingress_channel_sweep_i.number - stop_count_q;
    assign stop_front = (slot == ChannelWidth'(ch))
        && ((phase[ch] == PhaseStopPending) || (phase[ch] == PhaseStopRunning));

    stop_at_first_sweep_past_count :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n)
        stop_front |-> (front_stop == !stop_distance[SampleCountWidth-1]))
    else
      $error(
          "channel %0d: stop decision differs from the sweep number %0d against C %0d",
          ch,
          ingress_channel_sweep_i.number,
          stop_count_q
      );

    stopping_processes_below_count :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n)
        stop_front && front_process |-> ingress_channel_sweep_i.valid
                                        && stop_distance[SampleCountWidth-1])
    else
      $error(
          "channel %0d: sample %0d processed at or after C %0d",
          ch,
          ingress_channel_sweep_i.number,
          stop_count_q
      );

    state_path :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n)
        (channel_control_state_o[ch] != $past(
        channel_control_state_o[ch]
    )) |-> (($past(
        channel_control_state_o[ch]
    ) == ChanIdle) && (channel_control_state_o[ch] == ChanPending)) || (($past(
        channel_control_state_o[ch]
    ) == ChanPending) && (channel_control_state_o[ch] == ChanRunning)) || (($past(
        channel_control_state_o[ch]
    ) == ChanPending) && (channel_control_state_o[ch] == ChanStopping)) || (($past(
        channel_control_state_o[ch]
    ) == ChanRunning) && (channel_control_state_o[ch] == ChanStopping)) || (($past(
        channel_control_state_o[ch]
    ) == ChanStopping) && (channel_control_state_o[ch] == ChanIdle)));

    stop_op_once :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n) stop_op |-> stop_owed_q);

    stop_op_before_idle :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n)
        stopped |-> stop_sent_q && (channel_control_state_o[ch] == ChanStopping));

    idle_after_stop_op :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n)
        (channel_control_state_o[ch] == ChanStopping) && !stop_sent_q
        |=> (channel_control_state_o[ch] != ChanIdle));
  end

endmodule

// verilator lint_on SYNCASYNCNET
// verilator lint_on UNUSEDSIGNAL
