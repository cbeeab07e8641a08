// =============================================================================
// bba_trk_formal_samples_helpers.sv : induction invariants of the sample proof
// =============================================================================

module bba_trk_formal_samples_helpers
  import bba_trk_pkg::*;
  import bba_trk_channel_pkg::*;
  import bba_trk_formal_samples_pkg::*;
#(
    parameter  int unsigned ChannelCount   = 3,
    localparam int unsigned EntryWidth     = SampleCountWidth + 1 + 2 * SampleWidth,
    localparam int unsigned FifoCountWidth = $clog2(InputFifoDepth + 1),
    localparam int unsigned FifoPtrWidth   = $clog2(InputFifoDepth),
    localparam int unsigned StageCount     = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [    ChannelWidth-1:0] watch_channel_i,
    input logic [SampleCountWidth-1:0] watch_sample_i,

    // Events that start or move an age
    input logic sample_valid_i,
    input logic fifo_push_i,
    input logic opening_i,
    input logic stop_here_i,
    input logic watch_arrives_i,

    // Ingress
    input logic                                          lost_i,
    input logic   [SampleCountWidth-1:0]                 count_i,
    input sweep_t                                        sweep_i,
    input logic   [  FifoCountWidth-1:0]                 fifo_count_i,
    input logic   [    FifoPtrWidth-1:0]                 fifo_read_i,
    input logic   [    FifoPtrWidth-1:0]                 fifo_write_i,
    input logic   [  InputFifoDepth-1:0][EntryWidth-1:0] fifo_entries_i,

    // Channel table
    input phase_e [ChannelMax-1:0]                       phase_i,
    input logic   [ChannelMax-1:0][SampleCountWidth-1:0] start_times_i,
    input logic   [ChannelMax-1:0][SampleCountWidth-1:0] stop_times_i,

    // Pipeline stages 1 to 7, stage 7 being the op
    input logic [StageCount-1:0]                       process_i,
    input logic [StageCount-1:0]                       stop_i,
    input logic [StageCount-1:0][    ChannelWidth-1:0] channel_i,
    input logic [StageCount-1:0][SampleCountWidth-1:0] number_i,

    // Harness state of the watched channel and sample
    input logic                          stop_out_i,
    input logic                          run_i,
    input logic                          opened_i,
    input logic                          closed_i,
    input logic   [SampleCountWidth-1:0] start_time_i,
    input logic   [SampleCountWidth-1:0] open_number_i,
    input logic   [SampleCountWidth-1:0] stop_count_i,
    input watch_e                        watch_i,
    input logic                          taken_i,
    input logic                          count_far_i
);

  localparam int unsigned SignBit = SampleCountWidth - 1;
  localparam int unsigned SlotWideWidth = ChannelWidth + 1;
  localparam logic [SlotWideWidth-1:0] SweepLength = SlotWideWidth'(SweepCycles);
  localparam logic [ChannelWidth-1:0] SlotLast = ChannelWidth'(SweepCycles - 1);
  localparam logic [FifoPtrWidth-1:0] PlaceLast = FifoPtrWidth'(InputFifoDepth - 1);
  localparam logic [FifoCountWidth-1:0] HeldMax = FifoCountWidth'(InputFifoDepth);

  // Age limits in samples
  localparam logic [SampleCountWidth-1:0] FifoAgeMax = SweepCycles * InputFifoDepth;
  localparam logic [SampleCountWidth-1:0] SweepAgeBase = FifoAgeMax + 1;
  localparam logic [SampleCountWidth-1:0] StageAgeBase = SweepAgeBase + SweepCycles;
  localparam logic [SampleCountWidth-1:0] SweepAgeMax = SweepAgeBase + SweepCycles - 1;
  localparam logic [SampleCountWidth-1:0] StageAgeMax = StageAgeBase + SweepCycles - 1;
  localparam logic [SampleCountWidth-1:0] StopAgeMax = FifoAgeMax + ChannelMax + SweepCycles;
  localparam logic [SampleCountWidth-1:0] FirstWait = SweepCycles - 1;
  localparam logic [SampleCountWidth-1:0] AgeOne = 1;

  function automatic logic earlier(input logic [SampleCountWidth-1:0] number,
                                   input logic [SampleCountWidth-1:0] mark);
    logic [SampleCountWidth-1:0] difference;
    difference = number - mark;
    return difference[SignBit];
  endfunction

  // ===========================================================================
  // Ages
  // ===========================================================================
  // The age of a number in flight is the count less that number. Each age is
  // kept here as a counter of its own, linked to its number by an equality,
  // and only the counter is bounded. Bounds on differences of free 32-bit
  // words kept the solvers busy for many minutes.
  logic [  InputFifoDepth-1:0][SampleCountWidth-1:0] entry_age_q;
  logic [SampleCountWidth-1:0]                       sweep_age_q;
  logic [      StageCount-1:0][SampleCountWidth-1:0] stage_age_q;
  logic [SampleCountWidth-1:0]                       stop_age_q;
  logic [SampleCountWidth-1:0]                       open_age_q;
  logic [SampleCountWidth-1:0]                       watch_age_q;
  logic [SampleCountWidth-1:0]                       step;
  logic                                              sweep_load;

  assign step       = SampleCountWidth'(sample_valid_i);
  assign sweep_load = sweep_i.slot == SlotLast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_age_q <= '0;
      sweep_age_q <= '0;
      stage_age_q <= '0;
      stop_age_q  <= '0;
      open_age_q  <= '0;
      watch_age_q <= '0;
    end else begin
      for (int unsigned place = 0; place < InputFifoDepth; place++) begin
        if (fifo_push_i && fifo_write_i == FifoPtrWidth'(place)) begin
          entry_age_q[place] <= AgeOne;
        end else begin
          entry_age_q[place] <= entry_age_q[place] + step;
        end
      end

      if (!sweep_load) begin
        sweep_age_q <= sweep_age_q + step;
      end else if (fifo_count_i != '0) begin
        sweep_age_q <= entry_age_q[fifo_read_i] + step;
      end else begin
        sweep_age_q <= step;
      end

      stage_age_q[0] <= sweep_age_q + step;
      for (int unsigned stage = 1; stage < StageCount; stage++) begin
        stage_age_q[stage] <= stage_age_q[stage-1] + step;
      end

      stop_age_q  <= stop_here_i ? step : stop_age_q + step;
      open_age_q  <= opening_i ? AgeOne : open_age_q + step;
      watch_age_q <= watch_arrives_i ? AgeOne : watch_age_q + step;
    end
  end

  // ===========================================================================
  // Ingress view
  // ===========================================================================
  // Entries are taken by storage index, with their place 0 the oldest
  logic [    ChannelWidth-1:0]                       slot;
  logic [SampleCountWidth-1:0]                       slot_wide;
  logic [  InputFifoDepth-1:0][    FifoPtrWidth-1:0] entry_place;
  logic [  InputFifoDepth-1:0]                       entry_valid;
  logic [  InputFifoDepth-1:0][SampleCountWidth-1:0] entry_number;

  assign slot      = sweep_i.slot;
  assign slot_wide = SampleCountWidth'(slot);

  always_comb begin
    for (int unsigned index = 0; index < InputFifoDepth; index++) begin
      entry_place[index]  = FifoPtrWidth'(index) - fifo_read_i;
      entry_valid[index]  = FifoCountWidth'(entry_place[index]) < fifo_count_i;
      entry_number[index] = fifo_entries_i[index][EntryWidth-1-:SampleCountWidth];
    end
  end

  // ===========================================================================
  // Watched channel view
  // ===========================================================================
  phase_e                        phase;
  logic   [SampleCountWidth-1:0] start_time;
  logic   [SampleCountWidth-1:0] stop_time;

  always_comb begin
    phase      = PhaseIdle;
    start_time = '0;
    stop_time  = '0;
    for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
      if (watch_channel_i == ChannelWidth'(ch)) begin
        phase      = phase_i[ch];
        start_time = start_times_i[ch];
        stop_time  = stop_times_i[ch];
      end
    end
  end

  logic idle;
  logic waiting;
  logic going;
  logic stopping;
  logic stop_sent;

  assign idle      = phase == PhaseIdle;
  assign waiting   = phase == PhasePending || phase == PhaseStopPending;
  assign going     = phase == PhaseRunning || phase == PhaseStopRunning;
  assign stopping  = phase == PhaseStopPending || phase == PhaseStopRunning;
  assign stop_sent = phase == PhaseStopSent;

  // The sweep sample is still ahead of the watched channel up to its slot
  logic sweep_ahead;

  assign sweep_ahead = sweep_i.valid && slot <= watch_channel_i;

  // Cycles since the watched channel's last slot, 24 in the slot itself
  logic [SlotWideWidth-1:0] slot_offset;
  logic [SlotWideWidth-1:0] since_slot;

  assign slot_offset = SlotWideWidth'(slot) + SweepLength - SlotWideWidth'(watch_channel_i);

  always_comb begin
    if (slot_offset > SweepLength) begin
      since_slot = slot_offset - SweepLength;
    end else begin
      since_slot = slot_offset;
    end
  end

  // ===========================================================================
  // Ingress: occupancy, ages and order
  // ===========================================================================
  // An entry at place p leaves with the (p + 1)-th sweep start, and the count
  // grows by at most one a cycle, so its age plus its remaining wait stays
  // within 96. A sweep sample is one older when it is loaded. An empty sweep
  // carries the count of its first cycle, so its age is at most its slot.
  logic pointers_ok;
  logic sweep_age_ok;

  // A sweep holds its sample in the FIFO's count until the end of its first
  // cycle, so an arrival in that cycle is tested against four held.
  logic [FifoCountWidth-1:0] held_count;

  assign held_count = fifo_count_i + FifoCountWidth'(slot == '0 && sweep_i.valid);

  assign pointers_ok = fifo_count_i <= FifoCountWidth'(InputFifoDepth) &&
      fifo_write_i == fifo_read_i + FifoPtrWidth'(fifo_count_i);
  assign sweep_age_ok = sweep_age_q != '0 && sweep_age_q <= SweepAgeMax &&
      sweep_age_q <= SweepAgeBase + slot_wide;

  always_comb begin
    h_fifo_pointers : assert (!rst_ni || pointers_ok);
    h_held_range : assert (!rst_ni || held_count <= HeldMax);
    h_lost_when_held_full : assert (!rst_ni || lost_i == (sample_valid_i && held_count == HeldMax));
    h_slot_range : assert (!rst_ni || slot <= SlotLast);
    h_sweep_age : assert (!rst_ni || !sweep_i.valid || sweep_age_ok);
    h_sweep_empty_age : assert (!rst_ni || sweep_i.valid || sweep_age_q <= slot_wide);
    h_sweep_link : assert (!rst_ni || sweep_i.number + sweep_age_q == count_i);
  end

  for (genvar index = 0; index < InputFifoDepth; index++) begin : g_entry
    localparam logic [FifoPtrWidth-1:0] Next = FifoPtrWidth'(index + 1);

    logic [SampleCountWidth-1:0] age;
    logic [SampleCountWidth-1:0] wait_cycles;
    logic                        age_ok;
    logic                        ordered;

    assign age = entry_age_q[index];

    // 23, 47, 71 or 95 cycles until the entry leaves, by its place
    always_comb begin
      wait_cycles = FirstWait;
      for (int unsigned place = 1; place < InputFifoDepth; place++) begin
        if (entry_place[index] == FifoPtrWidth'(place)) begin
          wait_cycles = FirstWait + SweepCycles * place;
        end
      end
    end

    assign age_ok = age != '0 && age <= FifoAgeMax && age + wait_cycles <= FifoAgeMax + slot_wide;
    assign ordered = !entry_valid[Next] || entry_place[index] == PlaceLast ||
        age > entry_age_q[Next];

    always_comb begin
      h_entry_age : assert (!rst_ni || !entry_valid[index] || age_ok);
      h_entry_link :
      assert (!rst_ni || !entry_valid[index] || entry_number[index] + age == count_i);
      h_entry_order : assert (!rst_ni || !entry_valid[index] || ordered);
      h_sweep_order :
      assert (!rst_ni || !entry_valid[index] || (sweep_i.valid ? sweep_age_q > age : sweep_age_q >= age));
    end
  end

  // ===========================================================================
  // Pipeline stages
  // ===========================================================================
  // Stage k holds the step taken k cycles ago, in the slot of its channel, on
  // the sweep sample of that cycle.
  logic [StageCount-1:0] watch_in_stage;

  for (genvar stage = 1; stage <= StageCount; stage++) begin : g_stage
    localparam logic [ChannelWidth-1:0] Back = ChannelWidth'(stage);
    localparam logic [ChannelWidth-1:0] Wrap = ChannelWidth'(SweepCycles - stage);

    logic                        process;
    logic                        stop;
    logic                        here;
    logic [    ChannelWidth-1:0] channel;
    logic [SampleCountWidth-1:0] number;
    logic [SampleCountWidth-1:0] age;
    logic [    ChannelWidth-1:0] slot_back;
    logic                        channel_ok;
    logic                        same_sweep_ok;
    logic                        last_sweep_ok;
    logic                        number_ok;
    logic                        later_than_watch;

    assign process = process_i[stage-1];
    assign stop = stop_i[stage-1];
    assign channel = channel_i[stage-1];
    assign number = number_i[stage-1];
    assign age = stage_age_q[stage-1];
    assign here = channel == watch_channel_i;

    assign slot_back = (slot >= Back) ? slot - Back : slot + Wrap;
    assign channel_ok = channel == slot_back && channel < ChannelWidth'(ChannelCount);

    assign same_sweep_ok = sweep_i.valid && number == sweep_i.number && age == sweep_age_q;
    assign last_sweep_ok = age != '0 && age <= StageAgeMax &&
        age <= StageAgeBase + slot_wide && (!sweep_i.valid || age > sweep_age_q);
    assign number_ok = (slot >= Back) ? same_sweep_ok : last_sweep_ok;

    assign later_than_watch = number != watch_sample_i && !earlier(number, watch_sample_i);
    assign watch_in_stage[stage-1] = process && here && number == watch_sample_i;

    always_comb begin
      h_stage_channel : assert (!rst_ni || !(process || stop) || channel_ok);
      h_stage_kind : assert (!rst_ni || !process || !stop);
      h_stage_link : assert (!rst_ni || !process || number + age == count_i);
      h_stage_number : assert (!rst_ni || !process || number_ok);
      h_stage_running : assert (!rst_ni || !process || !here || going);
      h_stage_stopped : assert (!rst_ni || !stop || !here || (stop_sent && !stop_out_i));
    end

    // After the watched sample is taken, every step of the channel is later
    always_comb begin
      w_stage_after_taken :
      assert (!rst_ni || !taken_i || count_far_i || !process || !here || later_than_watch);
    end
  end

  // ===========================================================================
  // Watched channel against the harness window
  // ===========================================================================
  logic                        open_run_ok;
  logic                        closed_run_ok;
  logic [SampleCountWidth-1:0] stop_age_limit;
  logic                        stop_time_ok;

  assign open_run_ok = phase == PhasePending || phase == PhaseRunning;
  assign closed_run_ok = run_i && (stopping || stop_sent || idle);

  // A stopping channel passes its slot with a sample below C or stops, so
  // C is never older than that sample plus the cycles since the slot.
  assign stop_age_limit = FifoAgeMax + SampleCountWidth'(watch_channel_i) +
      SampleCountWidth'(since_slot);
  assign stop_time_ok = stop_time == stop_count_i && stop_age_q <= StopAgeMax &&
      stop_age_q <= stop_age_limit;

  always_comb begin
    h_idle_before_run : assert (!rst_ni || run_i || idle);
    h_opened_run : assert (!rst_ni || run_i || !opened_i);
    h_start_time : assert (!rst_ni || !run_i || start_time == start_time_i);
    h_open_run : assert (!rst_ni || !run_i || closed_i || open_run_ok);
    h_closed_run : assert (!rst_ni || !closed_i || closed_run_ok);
    h_stop_time : assert (!rst_ni || !stopping || stop_time_ok);
    h_stop_link : assert (!rst_ni || !stopping || stop_count_i + stop_age_q == count_i);
    h_stop_out : assert (!rst_ni || !stop_out_i || stop_sent);
    h_started_opened : assert (!rst_ni || !going || opened_i);
  end

  // A waiting channel holds its opening sample, and every sample older than
  // it lies before T. Before the opening, a sample at or after T is one that
  // arrived after the stop.
  logic                      waiting_opened;
  logic [InputFifoDepth-1:0] open_in_entry;
  logic                      open_in_sweep;
  logic                      open_present;
  logic                      sweep_waiting_ok;

  assign waiting_opened = waiting && opened_i;
  assign open_in_sweep = sweep_ahead && sweep_i.number == open_number_i;
  assign open_present = (open_in_sweep || (|open_in_entry)) && !earlier(
      open_number_i, start_time_i
  );

  logic before_start_sweep;
  logic after_stop_sweep;
  logic stop_pending;

  assign stop_pending = phase == PhaseStopPending;
  assign before_start_sweep = earlier(sweep_i.number, start_time_i);
  assign after_stop_sweep = !earlier(sweep_i.number, stop_count_i);

  assign sweep_waiting_ok = opened_i ? (sweep_age_q <= open_age_q || before_start_sweep) :
      (before_start_sweep || (stop_pending && after_stop_sweep));

  for (genvar index = 0; index < InputFifoDepth; index++) begin : g_entry_window
    logic before_start;
    logic after_stop;
    logic waiting_entry_ok;

    assign open_in_entry[index] = entry_valid[index] && entry_number[index] == open_number_i;
    assign before_start = earlier(entry_number[index], start_time_i);
    assign after_stop = !earlier(entry_number[index], stop_count_i);
    assign waiting_entry_ok = opened_i ? (entry_age_q[index] <= open_age_q || before_start) :
        (before_start || (stop_pending && after_stop));

    always_comb begin
      h_entry_waiting : assert (!rst_ni || !entry_valid[index] || !waiting || waiting_entry_ok);
    end
  end

  always_comb begin
    h_sweep_waiting : assert (!rst_ni || !sweep_ahead || !waiting || sweep_waiting_ok);
    h_open_present : assert (!rst_ni || !waiting_opened || open_present);
    h_open_link : assert (!rst_ni || !waiting_opened || open_number_i + open_age_q == count_i);
    h_open_before_stop :
    assert (!rst_ni || !stop_pending || !opened_i || earlier(open_number_i, stop_count_i));
  end

  // ===========================================================================
  // Watched sample
  // ===========================================================================
  logic [InputFifoDepth-1:0] watch_in_entry;
  logic [InputFifoDepth-1:0] entry_later;
  logic                      watch_in_sweep;
  logic                      watch_held;
  logic                      watch_in_pipe;
  logic                      watch_seen;
  logic                      sweep_later;
  logic                      inside_ok;
  logic                      early_ok;
  logic                      late_ok;

  for (genvar index = 0; index < InputFifoDepth; index++) begin : g_entry_watch
    assign watch_in_entry[index] = entry_valid[index] && entry_number[index] == watch_sample_i;
    assign entry_later[index] = !entry_valid[index] ||
        (entry_number[index] != watch_sample_i && !earlier(
        entry_number[index], watch_sample_i
    ));
  end

  assign watch_in_sweep = sweep_ahead && sweep_i.number == watch_sample_i;
  assign watch_held = watch_in_sweep || (|watch_in_entry);
  assign watch_in_pipe = |watch_in_stage;
  assign watch_seen = watch_held || watch_in_pipe;
  assign sweep_later = !sweep_ahead || (sweep_i.number != watch_sample_i && !earlier(
      sweep_i.number, watch_sample_i
  ));

  // A held sample of the window will be processed, and no other will
  assign inside_ok = (going || (waiting_opened && watch_age_q <= open_age_q)) &&
      (!stopping || earlier(
      watch_sample_i, stop_count_i
  ));
  assign early_ok = (idle || waiting || stop_sent) && (!run_i || earlier(
      watch_sample_i, start_time_i
  )) && (!opened_i || watch_age_q > open_age_q);
  assign late_ok = closed_i && phase != PhasePending && phase != PhaseRunning &&
      (!stopping || !earlier(
      watch_sample_i, stop_count_i
  ));

  always_comb begin
    w_link : assert (!rst_ni || !watch_seen || watch_sample_i + watch_age_q == count_i);
    w_absent : assert (!rst_ni || watch_i != WatchAbsent || !watch_seen);
    w_held : assert (!rst_ni || !watch_held || (!watch_in_pipe && !taken_i));
    w_pipe : assert (!rst_ni || !watch_in_pipe || (watch_i == WatchInside && !taken_i));
    w_taken : assert (!rst_ni || !taken_i || watch_i == WatchInside);
    w_kept : assert (!rst_ni || watch_i != WatchInside || watch_seen || taken_i);
    w_inside : assert (!rst_ni || !watch_held || watch_i != WatchInside || inside_ok);
    w_early : assert (!rst_ni || !watch_held || watch_i != WatchEarly || early_ok);
    w_late : assert (!rst_ni || !watch_held || watch_i != WatchLate || late_ok);
    w_entry_after_taken : assert (!rst_ni || !taken_i || count_far_i || (&entry_later));
    w_sweep_after_taken : assert (!rst_ni || !taken_i || count_far_i || sweep_later);
  end

endmodule
