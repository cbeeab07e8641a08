// =============================================================================
// bba_im_notch_checker.sv : notch bank schedule and hand-over assertions
// =============================================================================

// Checkers take whole structs and look at some of their fields. Their
// disable iff samples the reset that the design uses asynchronously.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off TICKCOUNT
module bba_im_notch_checker
  import bba_im_pkg::*;
  import bba_im_notch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input blank_sample_t                    blanker_notch_sample_i,
    input notch_sample_t                    notch_requant_sample_o,
    input stage_snapshot_t [StageCount-1:0] notch_monitor_snapshot_o,

    // Internal state
    input logic                            busy_q,
    input logic           [ SlotWidth-1:0] phase_q,
    input logic                            finish,
    input blank_sample_t                   sample_q,
    input notch_cfg_t     [StageCount-1:0] cfg,
    input mult_request_t  [StageCount-1:0] stage_mult_request,
    input ratio_request_t [StageCount-1:0] stage_ratio_request,
    input mult_result_t                    mult_stage_result,
    input ratio_result_t                   ratio_stage_result,
    input stage_state_t   [StageCount-1:0] stage_notch_state,
    input logic           [StageCount-1:0] stage_predict,
    input logic           [StageCount-1:0] stage_decide,
    input logic           [StageCount-1:0] stage_limit
);

  logic                  checker_rst_n;
  logic                  entry;
  logic [StageCount-1:0] mult_valid;
  logic [StageCount-1:0] ratio_valid;

  assign checker_rst_n = rst_ni;
  assign entry         = blanker_notch_sample_i.valid;

  always_comb begin
    for (int unsigned stage = 0; stage < StageCount; stage++) begin
      mult_valid[stage]  = stage_mult_request[stage].valid;
      ratio_valid[stage] = stage_ratio_request[stage].valid;
    end
  end

  // ===========================================================================
  // Schedule
  // ===========================================================================
  // Slot owner of each phase: stage k issues step j in phase j + k
  function automatic logic mult_slot(int unsigned phase, int unsigned stage);
    return (phase == StepAdapt + stage) || (phase == StepSquaresXy + stage)
        || (phase == StepSquaresZa + stage) || (phase == StepFilter + stage);
  endfunction

  initial begin
    a_schedule_fits :
    assert (StepPredict + StageCount <= SweepCycles && StepDecide + StageCount <= SweepCycles);
  end

  a_mult_one_owner :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) $onehot0(mult_valid));

  a_ratio_one_owner :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) $onehot0(ratio_valid));

  for (genvar stage = 0; stage < StageCount; stage++) begin : gen_owner
    a_mult_owner :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n)
        busy_q |-> (mult_valid[stage] == mult_slot(
        int'(phase_q), stage
    )));

    a_ratio_owner :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n)
        busy_q |-> (ratio_valid[stage] == (int'(phase_q) == StepRatio + stage)));
  end

  a_mult_idle :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      !busy_q |-> (mult_valid == '0) && (ratio_valid == '0));

  a_mult_latency :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      (mult_valid != '0) |-> ##MultLatency mult_stage_result.valid);

  a_mult_result_owned :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) mult_stage_result.valid |-> $past(
      mult_valid != '0, MultLatency
  ));

  a_ratio_latency :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      (ratio_valid != '0) |-> ##RatioLatency ratio_stage_result.valid);

  // ===========================================================================
  // Entry and exit
  // ===========================================================================
  a_entry_spacing :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) entry |-> !busy_q);

  a_exit_time :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      entry |-> ##SweepCycles notch_requant_sample_o.valid);

  a_exit_entered :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      notch_requant_sample_o.valid |-> $past(
      entry, SweepCycles
  ));

  a_exit_one_cycle :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      notch_requant_sample_o.valid |=> !notch_requant_sample_o.valid);

  a_exit_blank_zero :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      notch_requant_sample_o.valid && notch_requant_sample_o.blank
      |-> (notch_requant_sample_o.i == '0) && (notch_requant_sample_o.q == '0));

  for (genvar stage = 0; stage < StageCount; stage++) begin : gen_off
    a_off_not_engaged :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n)
        finish && (cfg[stage].mode == ModeOff)
        |=> !notch_requant_sample_o.engaged[stage] && !notch_requant_sample_o.change[stage]);
  end

  // ===========================================================================
  // Write-back before the next sample
  // ===========================================================================
  // Each entry opens the stage's prediction, decision and zero limit steps,
  // and all of them must have run before the sample leaves the bank.
  logic [StageCount-1:0] predict_open_q;
  logic [StageCount-1:0] decide_open_q;
  logic [StageCount-1:0] limit_open_q;

  always_ff @(posedge clk_i or negedge checker_rst_n) begin
    if (!checker_rst_n) begin
      predict_open_q <= '0;
      decide_open_q  <= '0;
      limit_open_q   <= '0;
    end else begin
      predict_open_q <= entry ? '1 : (predict_open_q & ~stage_predict);
      decide_open_q  <= entry ? '1 : (decide_open_q & ~stage_decide);
      limit_open_q   <= entry ? '1 : (limit_open_q & ~stage_limit);
    end
  end

  a_writeback_done :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      finish |-> (predict_open_q == '0) && (decide_open_q == '0) && (limit_open_q == '0));

  a_writeback_in_sweep :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      (stage_predict != '0) || (stage_decide != '0) || (stage_limit != '0) |-> busy_q);

  // ===========================================================================
  // Snapshot
  // ===========================================================================
  for (genvar stage = 0; stage < StageCount; stage++) begin : gen_average
    a_average_whole_fits :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n)
        (stage_notch_state[stage].avg_x[AvgWidth-1:AvgFracWidth+CountWidth] == '0)
        && (stage_notch_state[stage].avg_y[AvgWidth-1:AvgFracWidth+CountWidth] == '0));
  end

  a_snapshot_stable :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) !$past(
      finish && sample_q.tag.window_last
  ) |-> $stable(
      notch_monitor_snapshot_o
  ));

endmodule
