// =============================================================================
// bba_im_notch.sv : notch bank schedule, cascade and hand-over
// =============================================================================

module bba_im_notch
  import bba_im_pkg::*;
  import bba_im_notch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input blank_sample_t       blanker_notch_sample_i,
    input bank_t         [1:0] control_units_banks_i,

    output notch_sample_t                    notch_requant_sample_o,
    output stage_snapshot_t [StageCount-1:0] notch_monitor_snapshot_o
);

  // ===========================================================================
  // Entry register
  // ===========================================================================
  logic          entry;
  blank_sample_t sample_q;

  assign entry = blanker_notch_sample_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
    end else if (entry) begin
      sample_q <= blanker_notch_sample_i;
    end
  end

  // The settings are read from the sample's bank for its whole sweep. The
  // commit lockout keeps that bank unchanged until the sample has left.
  notch_cfg_t [StageCount-1:0] cfg;

  assign cfg = control_units_banks_i[sample_q.tag.bank].notch;

  // ===========================================================================
  // Phase counter
  // ===========================================================================
  logic                 busy_q;
  logic [SlotWidth-1:0] phase_q;
  logic                 finish;

  assign finish = busy_q && (phase_q == SlotWidth'(LastPhase));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      phase_q <= '0;
    end else if (entry || busy_q) begin
      busy_q  <= entry || !finish;
      phase_q <= entry ? SlotWidth'(1) : (finish ? '0 : phase_q + SlotWidth'(1));
    end
  end

  // ===========================================================================
  // Stages
  // ===========================================================================
  stage_value_t   [  StageCount:0] cascade_x;
  acc_value_t     [StageCount-1:0] stage_notch_take;
  acc_value_t     [  StageCount:1] notch_stage_later;
  mult_request_t  [StageCount-1:0] stage_mult_request;
  ratio_request_t [StageCount-1:0] stage_ratio_request;
  stage_state_t   [StageCount-1:0] stage_notch_state;
  mult_result_t                    mult_stage_result;
  ratio_result_t                   ratio_stage_result;

  assign cascade_x[0].re = StageWidth'(sample_q.i);
  assign cascade_x[0].im = StageWidth'(sample_q.q);

  // Takes of the later stages
  assign notch_stage_later[StageCount] = '0;

  for (genvar stage = 1; stage < StageCount; stage++) begin : gen_later
    assign notch_stage_later[stage].re = notch_stage_later[stage+1].re + stage_notch_take[stage].re;
    assign notch_stage_later[stage].im = notch_stage_later[stage+1].im + stage_notch_take[stage].im;
  end

  for (genvar stage = 0; stage < StageCount; stage++) begin : gen_stage
    logic                 run;
    logic [SlotWidth-1:0] step;

    assign run  = busy_q && (phase_q > SlotWidth'(stage));
    assign step = phase_q - SlotWidth'(stage);

    bba_im_notch_stage u_stage (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .run_i                (run),
        .step_i               (step),
        .notch_stage_cfg_i    (cfg[stage]),
        .blank_i              (sample_q.blank),
        .restart_i            (sample_q.tag.restart.stage[stage]),
        .cascade_stage_x_i    (cascade_x[stage]),
        .stage_cascade_x_o    (cascade_x[stage+1]),
        .stage_notch_take_o   (stage_notch_take[stage]),
        .notch_stage_later_i  (notch_stage_later[stage+1]),
        .stage_mult_request_o (stage_mult_request[stage]),
        .mult_stage_result_i  (mult_stage_result),
        .stage_ratio_request_o(stage_ratio_request[stage]),
        .ratio_stage_result_i (ratio_stage_result),
        .stage_notch_state_o  (stage_notch_state[stage])
    );
  end

  // ===========================================================================
  // Shared multipliers
  // ===========================================================================
  // Idle stages drive zero requests and the schedule gives each slot one
  // owner, so the operands are merged by OR.
  mult_request_t  notch_mult_request;
  ratio_request_t notch_ratio_request;

  always_comb begin
    notch_mult_request  = '0;
    notch_ratio_request = '0;
    for (int unsigned stage = 0; stage < StageCount; stage++) begin
      notch_mult_request  = notch_mult_request | stage_mult_request[stage];
      notch_ratio_request = notch_ratio_request | stage_ratio_request[stage];
    end
  end

  bba_im_notch_mult u_mult (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .notch_mult_request_i(notch_mult_request),
      .mult_notch_result_o (mult_stage_result)
  );

  bba_im_notch_ratio u_ratio (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .notch_ratio_request_i(notch_ratio_request),
      .ratio_notch_result_o (ratio_stage_result)
  );

  // ===========================================================================
  // Hand-over to the requantizer
  // ===========================================================================
  notch_sample_t                  out_q;
  logic          [StageCount-1:0] engaged;
  logic          [StageCount-1:0] change;

  always_comb begin
    for (int unsigned stage = 0; stage < StageCount; stage++) begin
      engaged[stage] = stage_notch_state[stage].engaged;
      change[stage]  = stage_notch_state[stage].change;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      out_q.valid <= finish;
      if (finish) begin
        out_q.tag              <= sample_q.tag;
        out_q.blank            <= sample_q.blank;
        out_q.suspended        <= sample_q.suspended;
        out_q.suspension_start <= sample_q.suspension_start;
        out_q.power            <= sample_q.power;
        out_q.engaged          <= engaged;
        out_q.change           <= change;
        out_q.i                <= cascade_x[StageCount].re;
        out_q.q                <= cascade_x[StageCount].im;
      end
    end
  end

  assign notch_requant_sample_o = out_q;

  // ===========================================================================
  // Snapshot of a window's last sample
  // ===========================================================================
  // The integer parts of Ax and Ay saturate at 2^32 - 1. The stage sizing
  // keeps them below that bound, which the checker asserts, so simulation
  // never reaches the saturation.
  localparam int unsigned WholeWidth = AvgWidth - AvgFracWidth;

  function automatic logic [CountWidth-1:0] average_count(logic [WholeWidth-1:0] whole);
    logic overflow;
    overflow = |whole[WholeWidth-1:CountWidth];
    return whole[CountWidth-1:0] | {CountWidth{overflow}};
  endfunction

  logic [StageCount-1:0][CountWidth-1:0] count_x;
  logic [StageCount-1:0][CountWidth-1:0] count_y;

  always_comb begin
    for (int unsigned stage = 0; stage < StageCount; stage++) begin
      count_x[stage] = average_count(stage_notch_state[stage].avg_x[AvgWidth-1:AvgFracWidth]);
      count_y[stage] = average_count(stage_notch_state[stage].avg_y[AvgWidth-1:AvgFracWidth]);
    end
  end

  stage_snapshot_t [StageCount-1:0] snapshot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_q <= '0;
    end else if (finish && sample_q.tag.window_last) begin
      for (int unsigned stage = 0; stage < StageCount; stage++) begin
        snapshot_q[stage].zero_i  <= stage_notch_state[stage].zero.re;
        snapshot_q[stage].zero_q  <= stage_notch_state[stage].zero.im;
        snapshot_q[stage].mode    <= cfg[stage].mode;
        snapshot_q[stage].engaged <= stage_notch_state[stage].engaged;
        snapshot_q[stage].avg_x   <= count_x[stage];
        snapshot_q[stage].avg_y   <= count_y[stage];
      end
    end
  end

  assign notch_monitor_snapshot_o = snapshot_q;

  // Stage 0 has no earlier stage to read its take
  logic unused_inputs;
  assign unused_inputs = ^{sample_q.valid, stage_notch_take[0]};

endmodule
