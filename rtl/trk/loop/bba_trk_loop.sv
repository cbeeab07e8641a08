// =============================================================================
// bba_trk_loop.sv : loop processor, one update per dump
// =============================================================================

module bba_trk_loop
  import bba_trk_pkg::*;
  import bba_trk_loop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         corr_loop_valid_i,
    input  queue_entry_t corr_loop_entry_i,
    output logic         loop_corr_ready_o,

    input profile_t [ProfileCount-1:0] control_loop_profiles_i,

    output update_t loop_channel_update_o,

    output logic    loop_record_valid_o,
    output record_t loop_record_record_o,
    input  logic    record_loop_ready_i,

    output lock_status_t [ChannelMax-1:0] loop_control_status_o,
    output logic         [ChannelMax-1:0] loop_control_change_o
);

  localparam int unsigned SumIndexPrompt = 1;

  // ===========================================================================
  // Pop and sequence
  // ===========================================================================
  // One update runs at a time, and a pop waits for the record slot to be
  // empty, so records leave in pop order and the slot is free at the write.
  logic        busy_q;
  step_t       step_q;
  logic        pop;
  logic        pop_dump;
  logic        pop_stopped;
  logic        write_back;
  dump_entry_t entry_q;

  assign loop_corr_ready_o = !busy_q && !loop_record_valid_o;
  assign pop               = corr_loop_valid_i && loop_corr_ready_o;
  assign pop_dump          = pop && (corr_loop_entry_i.kind == EntryDump);
  assign pop_stopped       = pop && (corr_loop_entry_i.kind == EntryStopped);
  assign write_back        = step_at(busy_q, step_q, StepWrite);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (pop_dump || write_back) begin
      busy_q <= pop_dump;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (pop_dump || busy_q) begin
      step_q <= pop_dump ? '0 : step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_dump) begin
      entry_q.channel   <= corr_loop_entry_i.channel;
      entry_q.sums      <= corr_loop_entry_i.sums;
      entry_q.saturated <= corr_loop_entry_i.saturated;
      entry_q.info      <= corr_loop_entry_i.info;
    end
  end

  // ===========================================================================
  // Loop state
  // ===========================================================================
  loop_state_t state_read;
  loop_state_t state_q;
  loop_state_t state_write;
  logic        stage;

  bba_ram_2p #(
      .Depth(ChannelMax),
      .Width(LoopStateWidth)
  ) u_state_ram (
      .clk_i       (clk_i),
      .write_en_i  (write_back),
      .write_addr_i(entry_q.channel),
      .write_data_i(state_write),
      .read_en_i   (pop_dump),
      .read_addr_i (corr_loop_entry_i.channel),
      .read_data_o (state_read)
  );

  // The first dump of a run starts from a cleared state
  always_ff @(posedge clk_i) begin
    if (step_at(busy_q, step_q, StepLoad)) begin
      state_q <= entry_q.info.first ? '0 : state_read;
    end
  end

  // ===========================================================================
  // Profile
  // ===========================================================================
  // All seven coefficients are taken in one cycle, so a commit never splits
  // an update
  profile_t profile_q;

  always_comb begin
    stage = entry_q.info.run.force_stage;
    if (entry_q.info.run.auto_stage) begin
      stage = !entry_q.info.first && state_read.stage;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_at(busy_q, step_q, StepLoad)) begin
      profile_q <= control_loop_profiles_i[stage ? entry_q.info.run.lock_profile :
                                                   entry_q.info.run.pull_profile];
    end
  end

  // ===========================================================================
  // Discriminators
  // ===========================================================================
  logic                        fll_valid;
  logic signed [DiscWidth-1:0] pll;
  logic signed [DiscWidth-1:0] fll;
  logic signed [DiscWidth-1:0] dll;

  assign fll_valid = state_q.prompt_valid && (state_q.prompt_n == entry_q.info.run.n) &&
      !entry_q.info.sample_lost;

  bba_trk_loop_disc u_disc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_i      (busy_q),
      .step_i        (step_q),
      .entry_sums_i  (entry_q.sums),
      .entry_pilot_i (entry_q.info.pilot),
      .prompt_i_i    (state_q.prompt_i),
      .prompt_q_i    (state_q.prompt_q),
      .prompt_valid_i(state_q.prompt_valid),
      .fll_valid_i   (fll_valid),
      .pll_o         (pll),
      .fll_o         (fll),
      .dll_o         (dll)
  );

  // ===========================================================================
  // Filters
  // ===========================================================================
  logic signed [IntegratorWidth-1:0] a_next;
  logic signed [IntegratorWidth-1:0] v_next;
  logic signed [IntegratorWidth-1:0] u_next;
  logic signed [      WordWidth-1:0] carrier_loop;
  logic signed [      WordWidth-1:0] code_loop;

  bba_trk_loop_filter u_filter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_i      (busy_q),
      .step_i        (step_q),
      .profile_i     (profile_q),
      .carrier_open_i(entry_q.info.run.carrier_open),
      .code_open_i   (entry_q.info.run.code_open),
      .pll_i         (pll),
      .fll_i         (fll),
      .dll_i         (dll),
      .a_i           (state_q.a),
      .v_i           (state_q.v),
      .u_i           (state_q.u),
      .a_o           (a_next),
      .v_o           (v_next),
      .u_o           (u_next),
      .carrier_loop_o(carrier_loop),
      .code_loop_o   (code_loop)
  );

  // ===========================================================================
  // Lock detectors
  // ===========================================================================
  logic signed [     LockWidth-1:0] ld_next;
  logic        [     LockWidth-1:0] lp_next;
  logic        [ LockFreqWidth-1:0] lf_next;
  logic                             stage_next;
  logic        [LockCountWidth-1:0] cp_next;
  logic        [LockCountWidth-1:0] cd_next;
  logic        [LockCountWidth-1:0] cl_next;
  logic                             lost_next;
  logic                             phase_lock;
  logic                             freq_lock;

  bba_trk_loop_lock u_lock (
      .clk_i           (clk_i),
      .active_i        (busy_q),
      .step_i          (step_q),
      .prompt_i_i      (entry_q.sums[SumIndexPrompt].i),
      .prompt_q_i      (entry_q.sums[SumIndexPrompt].q),
      .auto_stage_i    (entry_q.info.run.auto_stage),
      .force_stage_i   (entry_q.info.run.force_stage),
      .filter_shift_i  (entry_q.info.run.filter_shift),
      .phase_fraction_i(entry_q.info.run.phase_fraction),
      .promote_i       (entry_q.info.run.promote),
      .demote_i        (entry_q.info.run.demote),
      .freq_level_i    (entry_q.info.run.freq_level),
      .signal_level_i  (entry_q.info.run.signal_level),
      .fll_valid_i     (fll_valid),
      .fll_i           (fll),
      .ld_i            (state_q.ld),
      .lp_i            (state_q.lp),
      .lf_i            (state_q.lf),
      .stage_i         (state_q.stage),
      .cp_i            (state_q.cp),
      .cd_i            (state_q.cd),
      .cl_i            (state_q.cl),
      .ld_o            (ld_next),
      .lp_o            (lp_next),
      .lf_o            (lf_next),
      .stage_o         (stage_next),
      .cp_o            (cp_next),
      .cd_o            (cd_next),
      .cl_o            (cl_next),
      .lost_o          (lost_next),
      .phase_lock_o    (phase_lock),
      .freq_lock_o     (freq_lock)
  );

  // ===========================================================================
  // Write back
  // ===========================================================================
  lock_status_t status_next;

  always_comb begin
    state_write.a            = a_next;
    state_write.v            = v_next;
    state_write.u            = u_next;
    state_write.ld           = ld_next;
    state_write.lp           = lp_next;
    state_write.lf           = lf_next;
    state_write.stage        = stage_next;
    state_write.cp           = cp_next;
    state_write.cd           = cd_next;
    state_write.cl           = cl_next;
    state_write.lost         = lost_next;
    state_write.prompt_i     = entry_q.sums[SumIndexPrompt].i;
    state_write.prompt_q     = entry_q.sums[SumIndexPrompt].q;
    state_write.prompt_n     = entry_q.info.run.n;
    state_write.prompt_valid = 1'b1;

    status_next.stage        = stage_next;
    status_next.phase_lock   = phase_lock;
    status_next.freq_lock    = freq_lock;
    status_next.signal_lost  = lost_next;
  end

  // ===========================================================================
  // Update and status
  // ===========================================================================
  logic                        update_valid_q;
  logic [    ChannelWidth-1:0] update_channel_q;
  logic [ GenerationWidth-1:0] update_generation_q;
  logic [       WordWidth-1:0] update_carrier_loop_q;
  logic [       WordWidth-1:0] update_code_loop_q;
  logic [SampleCountWidth-1:0] update_effective_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= write_back;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_back) begin
      update_channel_q      <= entry_q.channel;
      update_generation_q   <= entry_q.info.generation;
      update_carrier_loop_q <= carrier_loop;
      update_code_loop_q    <= code_loop;
      update_effective_q    <= entry_q.info.sample + UpdateDelay;
    end
  end

  always_comb begin
    loop_channel_update_o.valid        = update_valid_q;
    loop_channel_update_o.channel      = update_channel_q;
    loop_channel_update_o.generation   = update_generation_q;
    loop_channel_update_o.carrier_loop = update_carrier_loop_q;
    loop_channel_update_o.code_loop    = update_code_loop_q;
    loop_channel_update_o.effective    = update_effective_q;
  end

  lock_status_t [ChannelMax-1:0] status_q;
  logic         [ChannelMax-1:0] change_q;
  logic                          change;

  assign change = (stage_next != state_q.stage) || (lost_next != state_q.lost);

  for (genvar channel = 0; channel < ChannelMax; channel++) begin : g_status
    logic channel_write;

    assign channel_write = write_back && (entry_q.channel == ChannelWidth'(channel));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_q[channel] <= '0;
      end else if (channel_write) begin
        status_q[channel] <= status_next;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        change_q[channel] <= 1'b0;
      end else begin
        change_q[channel] <= channel_write && change;
      end
    end
  end

  assign loop_control_status_o = status_q;
  assign loop_control_change_o = change_q;

  // ===========================================================================
  // Record slot
  // ===========================================================================
  // A STOPPED entry carries only its kind, channel, generation and stop sample
  record_t record_dump;
  record_t record_stopped;
  logic    record_valid_q;
  record_t record_q;

  always_comb begin
    record_stopped            = '0;
    record_stopped.kind       = EntryStopped;
    record_stopped.channel    = corr_loop_entry_i.channel;
    record_stopped.generation = corr_loop_entry_i.info.generation;
    record_stopped.sample     = corr_loop_entry_i.info.sample;
  end

  always_comb begin
    record_dump              = '0;
    record_dump.kind         = EntryDump;
    record_dump.channel      = entry_q.channel;
    record_dump.generation   = entry_q.info.generation;
    record_dump.sample       = entry_q.info.sample;
    record_dump.epoch        = entry_q.info.epoch;
    record_dump.sums         = entry_q.sums;
    record_dump.pll          = pll;
    record_dump.fll          = fll;
    record_dump.dll          = dll;
    record_dump.saturated    = entry_q.saturated;
    record_dump.sample_lost  = entry_q.info.sample_lost;
    record_dump.status       = status_next;
    record_dump.fll_valid    = fll_valid;
    record_dump.carrier_open = entry_q.info.run.carrier_open;
    record_dump.code_open    = entry_q.info.run.code_open;
    record_dump.n            = entry_q.info.run.n;
    record_dump.lock_diff    = ld_next;
    record_dump.lock_power   = lp_next;
    record_dump.lock_freq    = lf_next[LockFreqWidth-1:8];
    record_dump.sec_index    = entry_q.info.sec_index;
    record_dump.code_loop    = code_loop;
    record_dump.phase        = entry_q.info.phase;
    record_dump.cycles       = entry_q.info.cycles;
    record_dump.frac         = entry_q.info.frac;
    record_dump.carrier_loop = carrier_loop;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
    end else if (pop_stopped || write_back) begin
      record_valid_q <= 1'b1;
    end else if (record_loop_ready_i) begin
      record_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_stopped || write_back) begin
      record_q <= pop_stopped ? record_stopped : record_dump;
    end
  end

  assign loop_record_valid_o  = record_valid_q;
  assign loop_record_record_o = record_q;

endmodule
