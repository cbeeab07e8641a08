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
    input logic           [StageCount-1:0] stage_shift,
    input logic           [StageCount-1:0] stage_power_sum,
    input logic           [StageCount-1:0] stage_limit,
    input logic           [StageCount-1:0] stage_predict,
    input logic           [StageCount-1:0] stage_decide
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

  // Step order at elaboration. A result is read exactly its latency after the
  // step that asks for it, every other read comes after the write it needs,
  // and the multiplier slots of a stage sit at least StageCount steps apart.
  if (StepShift != StepAdapt + MultLatency || StepPowerSum != StepSquaresXy + MultLatency
      || StepLimit != StepSquaresZa + MultLatency || StepPredict != StepFilter + MultLatency
      || StepDecide != StepRatio + RatioLatency)
  begin : gen_product_steps
    $error("notch schedule: a product is read off its latency");
  end
  if (StepAverageXDone != StepAverageX + AverageLatency
      || StepAverageYDone != StepAverageY + AverageLatency
      || StepAccumulateDone != StepAccumulate + AverageLatency)
  begin : gen_average_steps
    $error("notch schedule: an average is written off its latency");
  end
  if (StepCascade <= StepPrepare || StepAdapt <= StepCascade || StepSquaresXy <= StepCascade
      || StepCandidate <= StepShift || StepSquaresZa <= StepCandidate
      || StepAverageX <= StepPowerSum || StepAverageY <= StepAverageX
      || StepAccumulate <= StepAverageY || StepAccumulate <= StepLimit
      || StepRatio <= StepAverageYDone || StepFilter <= StepLimit)
  begin : gen_step_order
    $error("notch schedule: a step reads a register before its write");
  end
  if (StepSquaresXy < StepAdapt + StageCount || StepSquaresZa < StepSquaresXy + StageCount
      || StepFilter < StepSquaresZa + StageCount)
  begin : gen_slot_spacing
    $error("notch schedule: multiplier slots of a stage closer than StageCount");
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
  // Result owners
  // ===========================================================================
  // Every request is tagged with its stage and step, and the tag follows the
  // product, so each step that takes a product can check that it is its own.
  localparam int unsigned OwnerWidth = $clog2(StageCount);

  typedef struct packed {
    logic                  valid;
    logic [OwnerWidth-1:0] stage;
    logic [SlotWidth-1:0]  step;
  } owner_tag_t;

  owner_tag_t                    mult_issue;
  owner_tag_t                    ratio_issue;
  owner_tag_t [ MultLatency-1:0] mult_tag_q;
  owner_tag_t [RatioLatency-1:0] ratio_tag_q;

  always_comb begin
    mult_issue  = '0;
    ratio_issue = '0;
    for (int unsigned stage = 0; stage < StageCount; stage++) begin
      if (mult_valid[stage]) begin
        mult_issue.valid = 1'b1;
        mult_issue.stage = OwnerWidth'(stage);
        mult_issue.step  = phase_q - SlotWidth'(stage);
      end
      if (ratio_valid[stage]) begin
        ratio_issue.valid = 1'b1;
        ratio_issue.stage = OwnerWidth'(stage);
        ratio_issue.step  = phase_q - SlotWidth'(stage);
      end
    end
  end

  always_ff @(posedge clk_i or negedge checker_rst_n) begin
    if (!checker_rst_n) begin
      mult_tag_q  <= '0;
      ratio_tag_q <= '0;
    end else begin
      mult_tag_q  <= {mult_tag_q[MultLatency-2:0], mult_issue};
      ratio_tag_q <= {ratio_tag_q[RatioLatency-2:0], ratio_issue};
    end
  end

  function automatic logic owned(owner_tag_t tag, int unsigned stage, int unsigned step);
    return tag.valid && (tag.stage == OwnerWidth'(stage)) && (tag.step == SlotWidth'(step));
  endfunction

  for (genvar stage = 0; stage < StageCount; stage++) begin : gen_result_owner
    a_shift_own_product :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n) stage_shift[stage] |-> owned(
        mult_tag_q[MultLatency-1], stage, StepAdapt
    ));

    a_power_sum_own_product :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n) stage_power_sum[stage] |-> owned(
        mult_tag_q[MultLatency-1], stage, StepSquaresXy
    ));

    a_limit_own_product :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n) stage_limit[stage] |-> owned(
        mult_tag_q[MultLatency-1], stage, StepSquaresZa
    ));

    a_predict_own_product :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n) stage_predict[stage] |-> owned(
        mult_tag_q[MultLatency-1], stage, StepFilter
    ));

    a_decide_own_ratio :
    assert property (@(posedge clk_i) disable iff (!checker_rst_n) stage_decide[stage] |-> owned(
        ratio_tag_q[RatioLatency-1], stage, StepRatio
    ));
  end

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
