// =============================================================================
// bba_trk_channel_table.sv : channel states, commands and front decisions
// =============================================================================

module bba_trk_channel_table
  import bba_trk_pkg::*;
  import bba_trk_channel_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
) (
    input logic clk_i,
    input logic rst_ni,

    input sweep_t                        ingress_channel_sweep_i,
    input command_t                      control_channel_command_i,
    input logic       [  ChannelMax-1:0] control_table_pilot_i,
    input run_cfg_t   [  ChannelMax-1:0] control_channel_run_i,
    input update_t                       loop_channel_update_i,
    input logic                          record_channel_stopped_i,
    input logic       [ChannelWidth-1:0] record_channel_stopped_channel_i,
    input writeback_t                    dump_table_writeback_i,

    output front_t                                               table_state_front_o,
    output ctrl_t                                                table_dump_ctrl_o,
    output channel_event_t                                       table_start_o,
    output phase_e         [ChannelMax-1:0]                      table_fetch_phase_o,
    output run_cfg_t       [ChannelMax-1:0]                      table_run_o,
    output chan_state_e    [ChannelMax-1:0]                      channel_control_state_o,
    output logic           [ChannelMax-1:0][GenerationWidth-1:0] channel_control_generation_o,
    output logic                                                 channel_control_error_o
);

  localparam logic [SampleCountWidth-1:0] UpdateLead = UpdateDelay;

  // ===========================================================================
  // Per-channel tables
  // ===========================================================================
  phase_e      [  ChannelMax-1:0]                       phase_q;
  logic        [  ChannelMax-1:0][ GenerationWidth-1:0] generation_q;
  logic        [  ChannelMax-1:0][SampleCountWidth-1:0] start_time_q;
  logic        [  ChannelMax-1:0][SampleCountWidth-1:0] stop_time_q;
  logic        [  ChannelMax-1:0]                       aid_valid_q;
  aid_words_t  [  ChannelMax-1:0]                       aid_words_q;
  logic        [  ChannelMax-1:0][SampleCountWidth-1:0] aid_time_q;
  logic        [  ChannelMax-1:0]                       update_valid_q;
  loop_words_t [  ChannelMax-1:0]                       update_words_q;
  logic        [  ChannelMax-1:0][SampleCountWidth-1:0] update_time_q;
  logic        [  ChannelMax-1:0]                       await_q;
  logic        [  ChannelMax-1:0][SampleCountWidth-1:0] await_time_q;
  run_cfg_t    [  ChannelMax-1:0]                       run_q;

  // ===========================================================================
  // Stage 0: decisions for the slot's channel
  // ===========================================================================
  sweep_t                                               sweep;
  logic        [ChannelWidth-1:0]                       slot;
  phase_e                                               slot_phase;
  logic                                                 has_sample;
  logic                                                 after_start;
  logic                                                 before_stop;
  logic                                                 stopping;
  logic                                                 front_start;
  logic                                                 front_continue;
  logic                                                 front_process;
  logic                                                 front_stop;
  logic                                                 front_error;
  front_t                                               front;

  // Fields of the slot's channel, read through a decoder so that the five
  // slot bits never index past the 24 entries
  typedef struct packed {
    phase_e                      phase;
    logic [GenerationWidth-1:0]  generation;
    logic [SampleCountWidth-1:0] start_time;
    logic [SampleCountWidth-1:0] stop_time;
    logic                        aid_valid;
    aid_words_t                  aid_words;
    logic [SampleCountWidth-1:0] aid_time;
    logic                        update_valid;
    loop_words_t                 update_words;
    logic [SampleCountWidth-1:0] update_time;
    logic                        await_valid;
    logic [SampleCountWidth-1:0] await_time;
    logic [NWidth-1:0]           n;
    logic                        pilot;
    run_cfg_t                    run_next;
  } entry_t;

  entry_t entry;

  always_comb begin
    entry = '{phase: PhaseIdle, default: '0};
    for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
      if (slot == ChannelWidth'(ch)) begin
        entry.phase        = phase_q[ch];
        entry.generation   = generation_q[ch];
        entry.start_time   = start_time_q[ch];
        entry.stop_time    = stop_time_q[ch];
        entry.aid_valid    = aid_valid_q[ch];
        entry.aid_words    = aid_words_q[ch];
        entry.aid_time     = aid_time_q[ch];
        entry.update_valid = update_valid_q[ch];
        entry.update_words = update_words_q[ch];
        entry.update_time  = update_time_q[ch];
        entry.await_valid  = await_q[ch];
        entry.await_time   = await_time_q[ch];
        entry.n            = run_q[ch].n;
        entry.pilot        = control_table_pilot_i[ch];
        entry.run_next     = control_channel_run_i[ch];
      end
    end
  end

  assign sweep = ingress_channel_sweep_i;
  assign slot = sweep.slot;
  assign slot_phase = entry.phase;
  assign has_sample = sweep.valid;

  assign after_start = reached(sweep.number, entry.start_time);
  assign before_stop = !reached(sweep.number, entry.stop_time);
  assign stopping = (slot_phase == PhaseStopPending) || (slot_phase == PhaseStopRunning);

  // A channel stopped before its start sample still runs the samples between
  // T and C.
  assign front_start = has_sample && after_start
      && ((slot_phase == PhasePending) || ((slot_phase == PhaseStopPending) && before_stop));
  assign front_continue = has_sample
      && ((slot_phase == PhaseRunning) || ((slot_phase == PhaseStopRunning) && before_stop));
  assign front_process = front_start || front_continue;
  // An empty sweep carries the count at its first cycle, so it stops the
  // channel only when it began at or after the stop. One that began earlier
  // can be followed by samples below C.
  assign front_stop = stopping && !before_stop;
  assign front_error = front_process && entry.await_valid && reached(
      sweep.number, entry.await_time
  );

  always_comb begin
    front.process = front_process;
    front.start = front_start;
    front.aid_apply = front_process && entry.aid_valid && reached(sweep.number, entry.aid_time);
    front.update_apply = front_process && entry.update_valid &&
        reached(sweep.number, entry.update_time);
    front.aid = entry.aid_words;
    front.update = entry.update_words;
  end

  assign table_state_front_o = front;

  function automatic logic reached(input logic [SampleCountWidth-1:0] number,
                                   input logic [SampleCountWidth-1:0] mark);
    logic [SampleCountWidth-1:0] difference;
    difference = number - mark;
    return !difference[SampleCountWidth-1];
  endfunction

  // ===========================================================================
  // Stage 1 control
  // ===========================================================================
  ctrl_t ctrl_s1;
  logic  process_s1;
  logic  stop_s1;
  logic  error_s1;

  // Process and stop are the valids of every later stage, so they come from
  // reset flops that load in every cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      process_s1 <= 1'b0;
      stop_s1    <= 1'b0;
      error_s1   <= 1'b0;
    end else begin
      process_s1 <= front_process;
      stop_s1    <= front_stop;
      error_s1   <= front_error;
    end
  end

  always_ff @(posedge clk_i) begin
    if (front_process || front_stop) begin
      ctrl_s1.process    <= front_process;
      ctrl_s1.stop       <= front_stop;
      ctrl_s1.channel    <= slot;
      ctrl_s1.generation <= entry.generation;
      ctrl_s1.number     <= front_stop ? entry.stop_time : sweep.number;
      ctrl_s1.gap        <= sweep.gap;
      ctrl_s1.sample_i   <= sweep.i;
      ctrl_s1.sample_q   <= sweep.q;
      ctrl_s1.pilot      <= entry.pilot;
      ctrl_s1.n          <= entry.n;
      ctrl_s1.run_next   <= entry.run_next;
    end
  end

  always_comb begin
    table_dump_ctrl_o         = ctrl_s1;
    table_dump_ctrl_o.process = process_s1;
    table_dump_ctrl_o.stop    = stop_s1;
  end

  assign channel_control_error_o = error_s1;

  // ===========================================================================
  // Commands and events per channel
  // ===========================================================================
  command_t                    command;
  update_t                     update;
  writeback_t                  writeback;
  phase_e     [ChannelMax-1:0] phase_next;
  logic       [ChannelMax-1:0] start_accept;
  logic       [ChannelMax-1:0] stop_accept;
  logic       [ChannelMax-1:0] aid_accept;
  logic       [ChannelMax-1:0] update_arrive;
  logic       [ChannelMax-1:0] dump_here;
  logic       [ChannelMax-1:0] front_here;

  assign command   = control_channel_command_i;
  assign update    = loop_channel_update_i;
  assign writeback = dump_table_writeback_i;

  always_comb begin
    for (int unsigned ch = 0; ch < ChannelMax; ch++) begin
      phase_e phase;
      logic   command_here;
      logic   stopped_here;

      command_here = command.valid && (command.channel == ChannelWidth'(ch)) && (ch < ChannelCount);
      stopped_here  = record_channel_stopped_i
          && (record_channel_stopped_channel_i == ChannelWidth'(ch));
      front_here[ch] = (slot == ChannelWidth'(ch));

      // Pipeline events first, then the command on top
      phase = phase_q[ch];
      if (front_here[ch] && front_start) begin
        phase = (phase_q[ch] == PhasePending) ? PhaseRunning : PhaseStopRunning;
      end
      if (front_here[ch] && front_stop) begin
        phase = PhaseStopSent;
      end

      start_accept[ch] = command_here && (command.kind == CmdStart) && (phase == PhaseIdle);
      stop_accept[ch]  = command_here && (command.kind == CmdStop)
          && ((phase == PhasePending) || (phase == PhaseRunning));
      aid_accept[ch]   = command_here && (command.kind == CmdAid)
          && ((phase == PhasePending) || (phase == PhaseRunning));

      if (start_accept[ch]) begin
        phase = PhasePending;
      end
      if (stop_accept[ch]) begin
        phase = (phase == PhasePending) ? PhaseStopPending : PhaseStopRunning;
      end
      if (stopped_here && (phase == PhaseStopSent)) begin
        phase = PhaseIdle;
      end
      phase_next[ch] = phase;

      update_arrive[ch] = update.valid && (update.channel == ChannelWidth'(ch))
          && (update.generation == generation_q[ch]);
      dump_here[ch] = writeback.valid && writeback.dump && (writeback.channel == ChannelWidth'(ch));
    end
  end

  // ===========================================================================
  // State and flags
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q        <= '{default: PhaseIdle};
      generation_q   <= '0;
      aid_valid_q    <= '0;
      update_valid_q <= '0;
      await_q        <= '0;
    end else begin
      for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
        if (phase_next[ch] != phase_q[ch]) begin
          phase_q[ch] <= phase_next[ch];
        end

        if (start_accept[ch]) begin
          generation_q[ch] <= generation_q[ch] + 1'b1;
        end

        if (aid_accept[ch]) begin
          aid_valid_q[ch] <= 1'b1;
        end else if (start_accept[ch] || stop_accept[ch]) begin
          aid_valid_q[ch] <= 1'b0;
        end else if (front_here[ch] && front.aid_apply) begin
          aid_valid_q[ch] <= 1'b0;
        end

        // An update of the old run that meets a start is stale
        if (start_accept[ch]) begin
          update_valid_q[ch] <= 1'b0;
        end else if (update_arrive[ch]) begin
          update_valid_q[ch] <= 1'b1;
        end else if (front_here[ch] && front.update_apply) begin
          update_valid_q[ch] <= 1'b0;
        end

        if (start_accept[ch]) begin
          await_q[ch] <= 1'b0;
        end else if (dump_here[ch]) begin
          await_q[ch] <= 1'b1;
        end else if (update_arrive[ch]) begin
          await_q[ch] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Times, words and latched run-time fields
  // ===========================================================================
  logic [SampleCountWidth-1:0] await_time;

  assign await_time = writeback.number + UpdateLead;

  always_ff @(posedge clk_i) begin
    for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
      if (start_accept[ch]) begin
        start_time_q[ch] <= command.time_stamp;
      end
      if (stop_accept[ch]) begin
        stop_time_q[ch] <= command.time_stamp;
      end
      if (aid_accept[ch]) begin
        aid_words_q[ch] <= '{
            carrier: command.aid_carrier,
            rate: command.aid_rate,
            code: command.aid_code
        };
        aid_time_q[ch] <= command.time_stamp;
      end
      if (update_arrive[ch]) begin
        update_words_q[ch] <= '{carrier_loop: update.carrier_loop, code_loop: update.code_loop};
        update_time_q[ch]  <= update.effective;
      end
      if (dump_here[ch]) begin
        await_time_q[ch] <= await_time;
      end
      if (start_accept[ch]) begin
        run_q[ch] <= control_channel_run_i[ch];
      end else if (dump_here[ch]) begin
        run_q[ch] <= writeback.run_next;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    table_start_o = '0;
    for (int unsigned ch = 0; ch < ChannelMax; ch++) begin
      if (start_accept[ch]) begin
        table_start_o = '{valid: 1'b1, channel: ChannelWidth'(ch)};
      end
    end
  end

  always_comb begin
    for (int unsigned ch = 0; ch < ChannelMax; ch++) begin
      case (phase_q[ch])
        PhaseIdle:    channel_control_state_o[ch] = ChanIdle;
        PhasePending: channel_control_state_o[ch] = ChanPending;
        PhaseRunning: channel_control_state_o[ch] = ChanRunning;
        default:      channel_control_state_o[ch] = ChanStopping;
      endcase
    end
  end

  assign channel_control_generation_o = generation_q;
  assign table_fetch_phase_o          = phase_q;
  assign table_run_o                  = run_q;

  logic unused_writeback_bits;
  assign unused_writeback_bits = ^{
      writeback.advance, writeback.recompute, writeback.remainder, writeback.late
  };

endmodule
