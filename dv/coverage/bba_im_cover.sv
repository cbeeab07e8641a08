// =============================================================================
// bba_im_cover.sv : test plan cover points on bba_im_top
// =============================================================================

module bba_im_cover
  import bba_im_pkg::*;
  import bba_im_control_pkg::*;
#(
    localparam int unsigned AgcCompareWidth = AgcWindowMax + 2 + TargetWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Port and ingress
    input logic                          sample_valid_i,
    input logic                          sample_lost,
    input logic                          sample_taken,
    input logic   [  ClipCountWidth-1:0] port_clips,
    input logic   [WindowCountWidth-1:0] window_count,
    input logic   [ ShiftFieldWidth-1:0] window_shift,
    input sweep_t                        sweep,

    // Commit and lockout
    input logic     commit,
    input logic     commit_refused,
    input restart_t commit_restart,

    // Registers and events
    input logic                           pready_o,
    input logic                           pslverr_o,
    input apb_decode_t                    apb_decode,
    input logic                           staging_refused,
    input logic            [IrqCount-1:0] irq_set,
    input logic            [IrqCount-1:0] irq_clear,
    input monitor_events_t                events,

    // Blanker entry and delay line
    input logic                         blank_decide,
    input logic                         blank_exceeded,
    input blank_cfg_t                   blank_cfg,
    input logic                         blank_suspended,
    input logic                         blank_post_open,
    input logic                         blank_run_limit_hit,
    input logic                         blank_suspension_ends,
    input logic                         line_mark_write,
    input logic       [DelaySweeps-1:0] line_mark,
    input logic       [DelaySweeps-1:0] line_valid,

    // Notch stages, bit k for stage k
    input notch_cfg_t [StageCount-1:0] stage_cfg,
    input logic       [StageCount-1:0] stage_prepare,
    input logic       [StageCount-1:0] stage_decide,
    input logic       [StageCount-1:0] stage_limit,
    input logic       [StageCount-1:0] stage_blank,
    input logic       [StageCount-1:0] stage_restart,
    input logic       [StageCount-1:0] stage_inside,
    input logic       [StageCount-1:0] stage_engaged,
    input logic       [StageCount-1:0] stage_engaged_next,

    // Requantizer and AGC
    input out_sample_t                       monitor_sample,
    input agc_cfg_t                          agc_cfg,
    input logic                              agc_window_end,
    input logic                              agc_window_end_step,
    input logic        [AgcCompareWidth-1:0] agc_level_scaled,
    input logic        [AgcCompareWidth-1:0] agc_target_scaled,
    input logic                              agc_above_max,
    input logic                              agc_below_min
);

  localparam int unsigned SinceWidth = LockoutWidth;
  localparam logic [SinceWidth-1:0] SinceMax = '1;
  localparam int unsigned BurstWidth = 2;
  localparam logic [WindowCountWidth-1:0] WindowCountOne = WindowCountWidth'(1);

  // ===========================================================================
  // Input bursts and empty sweeps
  // ===========================================================================
  logic [BurstWidth-1:0] taken_run_q;
  logic [           1:0] sweep_history_q;
  logic                  sweep_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_run_q <= '0;
    end else if (!sample_taken) begin
      taken_run_q <= '0;
    end else if (taken_run_q != '1) begin
      taken_run_q <= taken_run_q + 1'b1;
    end
  end

  // Valid flags of the two sweeps before the current one, newest in bit 0
  assign sweep_first = sweep.slot == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_history_q <= '0;
    end else if (sweep_first) begin
      sweep_history_q <= {sweep_history_q[0], sweep.valid};
    end
  end

  // ===========================================================================
  // Cycles since the last accepted commit
  // ===========================================================================
  logic [SinceWidth-1:0] since_commit_q;
  logic                  committed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_commit_q <= '0;
      committed_q    <= 1'b0;
    end else if (commit) begin
      since_commit_q <= SinceWidth'(1);
      committed_q    <= 1'b1;
    end else if (committed_q && since_commit_q != SinceMax) begin
      since_commit_q <= since_commit_q + 1'b1;
    end
  end

  // ===========================================================================
  // Blanker
  // ===========================================================================
  logic blank_mark;
  logic mark_across_empty;

  assign blank_mark = blank_decide && !blank_suspended && blank_cfg.enable && blank_exceeded;

  // A marked entry with an empty entry between it and the exceeding sample
  always_comb begin
    mark_across_empty = 1'b0;
    for (int unsigned older = 2; older < DelaySweeps; older++) begin
      for (int unsigned newer = 1; newer < older; newer++) begin
        if (line_mark[older] && !line_valid[newer]) begin
          mark_across_empty = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Notch stages
  // ===========================================================================
  logic [StageCount-1:0] mode_off;
  logic [StageCount-1:0] mode_on;
  logic [StageCount-1:0] mode_auto;
  logic [StageCount-1:0] decision;
  logic [StageCount-1:0] engage;
  logic [StageCount-1:0] release_stage;

  always_comb begin
    for (int unsigned stage = 0; stage < StageCount; stage++) begin
      mode_off[stage]      = stage_cfg[stage].mode == ModeOff;
      mode_on[stage]       = stage_cfg[stage].mode == ModeOn;
      mode_auto[stage]     = stage_cfg[stage].mode == ModeAuto;
      decision[stage]      = stage_decide[stage] && !mode_off[stage] && !stage_blank[stage];
      engage[stage]        = decision[stage] && !stage_engaged[stage] && stage_engaged_next[stage];
      release_stage[stage] = decision[stage] && stage_engaged[stage] && !stage_engaged_next[stage];
    end
  end

  logic unused_bits;
  assign unused_bits = ^{port_clips, sweep, commit_restart, blank_cfg, stage_cfg, monitor_sample,
                         agc_cfg, events, apb_decode};

  // ===========================================================================
  // Cover points
  // ===========================================================================
  // Ingress
  cover_sample_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sample_lost);
  cover_burst_of_four_kept :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  sample_taken && taken_run_q == BurstWidth'(3));
  cover_empty_sweep_between :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  sweep_first && sweep.valid && sweep_history_q == 2'b10);
  cover_window_ended_by_lowered_w :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  sample_taken && window_count > (WindowCountOne << window_shift) - 1'b1);
  cover_input_clip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sample_taken && port_clips != '0);

  // Commit and lockout
  cover_commit_refused_574 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  commit_refused && since_commit_q == SinceWidth'(LockoutCycles - 2));
  cover_commit_refused_575 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  commit_refused && since_commit_q == SinceWidth'(LockoutCycles - 1));
  cover_commit_accepted_576 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  commit && committed_q && since_commit_q == SinceWidth'(LockoutCycles));
  cover_sample_at_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit && sample_valid_i);
  cover_commit_restart_stage :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit && commit_restart.stage != '0);
  cover_commit_restart_agc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit && commit_restart.agc);

  // Refused transfers
  cover_refused_unmapped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pready_o && pslverr_o && !apb_decode.mapped);
  cover_refused_read_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pready_o && pslverr_o && apb_decode.mapped && apb_decode.read_only);
  cover_refused_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pready_o && pslverr_o && staging_refused);

  // Windows and sticky bits
  cover_window_published :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.published);
  cover_window_missed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.missed);
  cover_window_clear_at_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (events.published || events.missed) && irq_clear[IrqWindow]);
  cover_sticky_set_and_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(irq_set & irq_clear));

  // Blanker
  cover_exceed_relative :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  blank_decide && blank_exceeded && !blank_cfg.absolute);
  cover_exceed_absolute :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  blank_decide && blank_exceeded && blank_cfg.absolute);
  cover_pre_mark_across_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) line_mark_write && mark_across_empty);
  cover_post_extended :
  cover property (@(posedge clk_i) disable iff (!rst_ni) blank_mark && blank_post_open);
  cover_suspension_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) blank_decide && blank_run_limit_hit);
  cover_suspension_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) blank_decide && blank_suspension_ends);

  // Notch stages
  cover_stage_mode_off :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(stage_prepare & mode_off));
  cover_stage_mode_on :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(stage_prepare & mode_on));
  cover_stage_mode_auto :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(stage_prepare & mode_auto));
  cover_blank_held_in_stage :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  |(stage_prepare & stage_blank & ~mode_off));
  cover_zero_inward_move :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  |(stage_limit & ~mode_off & ~stage_blank & ~stage_inside));
  cover_engage_auto :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(engage & mode_auto));
  cover_engage_on :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(engage & mode_on));
  cover_release_auto :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(release_stage & mode_auto));
  cover_restart_engaged :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  |(stage_prepare & stage_restart & stage_engaged));
  cover_four_stages_engaged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &stage_engaged);

  // Requantizer and AGC
  cover_agc_step_up :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  agc_window_end && agc_level_scaled < agc_target_scaled);
  cover_agc_step_down :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  agc_window_end && agc_level_scaled > agc_target_scaled);
  cover_agc_held_at_max :
  cover property (@(posedge clk_i) disable iff (!rst_ni) agc_window_end_step && agc_above_max);
  cover_agc_held_at_min :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  agc_window_end_step && !agc_above_max && agc_below_min);
  cover_agc_manual_sample :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  monitor_sample.valid && !agc_cfg.auto_gain);
  cover_output_clip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  monitor_sample.valid && monitor_sample.out_clips != '0);

endmodule
