// =============================================================================
// bba_trk_cover.sv : test plan cover points on bba_trk_top
// =============================================================================

module bba_trk_cover
  import bba_trk_pkg::*;
  import bba_trk_control_pkg::*;
  import bba_trk_channel_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
) (
    input logic clk_i,
    input logic rst_ni,

    // APB response and decode
    input logic        pwrite_i,
    input logic        pready_o,
    input logic        pslverr_o,
    input apb_decode_t apb_decode,
    input logic        field_refused,
    input logic        loop_refused,
    input logic        if_word_refused,
    input logic        slot_refused,

    // Command checks
    input logic                  command_single,
    input logic                  command_start,
    input logic                  command_stop,
    input logic                  command_aid,
    input logic [           1:0] select_state,
    input logic                  slot_programmed,
    input chan_cfg_t             select_cfg,
    input slot_cfg_t             select_slot,
    input logic                  start_spacing_legal,
    input logic                  start_lead_ok,
    input logic                  aid_lead_ok,

    // Channel table
    input phase_e   [  ChannelMax-1:0] phase_q,
    input phase_e   [  ChannelMax-1:0] phase_next,
    input logic     [  ChannelMax-1:0] start_accept,
    input phase_e                      slot_phase,
    input sweep_t                      sweep,
    input front_t                      front,
    input writeback_t                  writeback,
    input run_cfg_t [  ChannelMax-1:0] table_run,
    input logic                        record_stopped,
    input logic     [ChannelWidth-1:0] record_stopped_channel,

    // Ingress, correlators and code store
    input logic         sample_lost,
    input corr_op_t     corr_op,
    input logic         accumulate_s1,
    input logic [CorrCount-1:0] clip_i,
    input logic [CorrCount-1:0] clip_q,
    input logic [1:0]   access_state,
    input code_access_t store_access,
    input fetch_req_t   store_fetch,

    // Loop processor and record unit
    input logic         loop_write_back,
    input logic         loop_stage_before,
    input logic         loop_stage_after,
    input run_cfg_t     loop_run,
    input logic         record_accept,
    input logic         record_fits
);

  localparam int unsigned DumpRunWidth = 5;
  localparam logic [1:0] AccessIdle = 2'd0;
  localparam logic [1:0] AccessWrite = 2'd2;

  // ===========================================================================
  // Refusal cases
  // ===========================================================================
  logic error_write;
  logic error_command;
  logic error_start;
  logic start_chip_legal;
  logic start_sec_legal;

  assign error_write = pready_o && pslverr_o && pwrite_i;
  assign error_command = error_write && apb_decode.mapped && apb_decode.region == RegionChannel
                         && apb_decode.channel_reg == ChanRegCommand;
  assign error_start = error_command && command_single && command_start
                       && select_state == ChanIdle;

  assign start_chip_legal = select_cfg.chip < select_slot.length;
  assign start_sec_legal = SecLengthWidth'(select_cfg.sec_index) < select_slot.sec_length;

  // ===========================================================================
  // Channel phases and changes
  // ===========================================================================
  logic [ChannelMax-1:0] in_idle;
  logic [ChannelMax-1:0] in_pending;
  logic [ChannelMax-1:0] in_running;
  logic [ChannelMax-1:0] in_stop_pending;
  logic [ChannelMax-1:0] in_stop_running;
  logic [ChannelMax-1:0] in_stop_sent;
  logic [ChannelMax-1:0] idle_to_pending;
  logic [ChannelMax-1:0] pending_to_running;
  logic [ChannelMax-1:0] pending_to_stop;
  logic [ChannelMax-1:0] running_to_stop;
  logic [ChannelMax-1:0] stop_pending_to_running;
  logic [ChannelMax-1:0] stop_pending_to_sent;
  logic [ChannelMax-1:0] stop_running_to_sent;
  logic [ChannelMax-1:0] sent_to_idle;

  always_comb begin
    for (int unsigned ch = 0; ch < ChannelMax; ch++) begin
      in_idle[ch]                 = ch < ChannelCount && phase_q[ch] == PhaseIdle;
      in_pending[ch]              = phase_q[ch] == PhasePending;
      in_running[ch]              = phase_q[ch] == PhaseRunning;
      in_stop_pending[ch]         = phase_q[ch] == PhaseStopPending;
      in_stop_running[ch]         = phase_q[ch] == PhaseStopRunning;
      in_stop_sent[ch]            = phase_q[ch] == PhaseStopSent;
      idle_to_pending[ch]         = in_idle[ch] && phase_next[ch] == PhasePending;
      pending_to_running[ch]      = in_pending[ch] && phase_next[ch] == PhaseRunning;
      pending_to_stop[ch]         = in_pending[ch] && phase_next[ch] == PhaseStopPending;
      running_to_stop[ch]         = in_running[ch] && phase_next[ch] == PhaseStopRunning;
      stop_pending_to_running[ch] = in_stop_pending[ch] && phase_next[ch] == PhaseStopRunning;
      stop_pending_to_sent[ch]    = in_stop_pending[ch] && phase_next[ch] == PhaseStopSent;
      stop_running_to_sent[ch]    = in_stop_running[ch] && phase_next[ch] == PhaseStopSent;
      sent_to_idle[ch]            = in_stop_sent[ch] && phase_next[ch] == PhaseIdle;
    end
  end

  // ===========================================================================
  // Restart after a STOPPED record
  // ===========================================================================
  logic [ChannelMax-1:0] stopped_seen_q;
  logic                  restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_seen_q <= '0;
    end else begin
      for (int unsigned ch = 0; ch < ChannelMax; ch++) begin
        if (start_accept[ch]) begin
          stopped_seen_q[ch] <= 1'b0;
        end else if (record_stopped && record_stopped_channel == ChannelWidth'(ch)) begin
          stopped_seen_q[ch] <= 1'b1;
        end
      end
    end
  end

  assign restart = |(start_accept & stopped_seen_q);

  // ===========================================================================
  // Change of N at a dump
  // ===========================================================================
  logic [NWidth-1:0] dump_n_before;

  always_comb begin
    dump_n_before = '0;
    for (int unsigned ch = 0; ch < ChannelMax; ch++) begin
      if (writeback.channel == ChannelWidth'(ch)) begin
        dump_n_before = table_run[ch].n;
      end
    end
  end

  // ===========================================================================
  // Dumps of one sample
  // ===========================================================================
  // Counts back-to-back dump ops of one sample number, which the sweep
  // issues in channel order
  logic [    DumpRunWidth-1:0] dump_run_q;
  logic [SampleCountWidth-1:0] dump_sample_q;
  logic                        dump_same;

  assign dump_same = corr_op.dump && dump_run_q != '0 && corr_op.info.sample == dump_sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_run_q    <= '0;
      dump_sample_q <= '0;
    end else if (corr_op.dump) begin
      dump_run_q    <= dump_same ? dump_run_q + 1'b1 : DumpRunWidth'(1);
      dump_sample_q <= corr_op.info.sample;
    end
  end

  // ===========================================================================
  // Loop stage of an update
  // ===========================================================================
  logic update_stage;

  assign update_stage = loop_run.auto_stage ? loop_stage_before : loop_run.force_stage;

  logic unused_bits;
  assign unused_bits = ^{apb_decode, select_cfg, select_slot, sweep, front, writeback, table_run,
                         corr_op, store_access, store_fetch, loop_run};

  // ===========================================================================
  // Cover points
  // ===========================================================================
  // Channel phases
  cover_phase_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |in_idle);
  cover_phase_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |in_pending);
  cover_phase_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |in_running);
  cover_phase_stop_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |in_stop_pending);
  cover_phase_stop_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |in_stop_running);
  cover_phase_stop_sent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |in_stop_sent);

  // Channel phase changes
  cover_idle_to_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |idle_to_pending);
  cover_pending_to_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |pending_to_running);
  cover_pending_to_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |pending_to_stop);
  cover_running_to_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |running_to_stop);
  cover_stop_pending_to_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |stop_pending_to_running);
  cover_stop_pending_to_sent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |stop_pending_to_sent);
  cover_stop_running_to_sent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |stop_running_to_sent);
  cover_sent_to_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |sent_to_idle);
  cover_restart_after_stopped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) restart);

  // Loop stages
  cover_stage_pull_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) loop_write_back && !update_stage);
  cover_stage_lock :
  cover property (@(posedge clk_i) disable iff (!rst_ni) loop_write_back && update_stage);
  cover_stage_promote :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  loop_write_back && loop_run.auto_stage && !loop_stage_before
                  && loop_stage_after);
  cover_stage_demote :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  loop_write_back && loop_run.auto_stage && loop_stage_before
                  && !loop_stage_after);
  cover_stage_forced :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  loop_write_back && !loop_run.auto_stage && loop_run.force_stage);
  cover_carrier_open :
  cover property (@(posedge clk_i) disable iff (!rst_ni) loop_write_back && loop_run.carrier_open);
  cover_code_open :
  cover property (@(posedge clk_i) disable iff (!rst_ni) loop_write_back && loop_run.code_open);

  // Refused writes
  cover_error_unmapped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pready_o && pslverr_o && !apb_decode.mapped);
  cover_error_start_field :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error_write && field_refused);
  cover_error_slot_in_use :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  error_write && slot_refused && apb_decode.region == RegionSlot);
  cover_error_code_in_use :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  error_write && slot_refused && apb_decode.region == RegionCode);
  cover_error_if_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error_write && if_word_refused);
  cover_error_n :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error_write && loop_refused);
  cover_error_command_bits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error_command && !command_single);

  // Start refusals, each with every earlier check passed
  cover_start_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  error_command && command_single && command_start && select_state != ChanIdle);
  cover_start_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error_start && !slot_programmed);
  cover_start_chip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  error_start && slot_programmed && !start_chip_legal);
  cover_start_sec_index :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  error_start && slot_programmed && start_chip_legal && !start_sec_legal);
  cover_start_spacing :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  error_start && slot_programmed && start_chip_legal && start_sec_legal
                  && !start_spacing_legal);
  cover_start_lead :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  error_start && slot_programmed && start_chip_legal && start_sec_legal
                  && start_spacing_legal && !start_lead_ok);

  // Stop and aiding refusals
  cover_stop_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  error_command && command_single && command_stop && select_state == ChanIdle);
  cover_stop_stopping :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  error_command && command_single && command_stop
                  && select_state == ChanStopping);
  cover_aid_inactive :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  error_command && command_single && command_aid
                  && (select_state == ChanIdle || select_state == ChanStopping));
  cover_aid_lead :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  error_command && command_single && command_aid
                  && (select_state == ChanPending || select_state == ChanRunning)
                  && !aid_lead_ok);

  // Samples, sums and records
  cover_sample_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sample_lost);
  cover_gap_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  sweep.valid && sweep.gap && slot_phase == PhaseRunning && front.process);
  cover_aid_on_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) front.start && front.aid_apply);
  cover_accumulator_clip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accumulate_s1 && |{clip_i, clip_q});
  cover_n_change_at_dump :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  writeback.valid && writeback.dump && writeback.run_next.n != dump_n_before);
  cover_dumps_24_one_sample :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  dump_same && dump_run_q == DumpRunWidth'(SweepCycles - 1));
  cover_record_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_accept && !record_fits);
  cover_code_access_waited :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  store_access.valid && store_fetch.valid
                  && (access_state == AccessIdle || access_state == AccessWrite));

endmodule
