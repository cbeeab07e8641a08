// =============================================================================
// bba_trk_loop_tb.sv : loop processor unit testbench wrapper, flat ports
// =============================================================================

module bba_trk_loop_tb
  import bba_trk_pkg::*;
#(
    localparam int unsigned EntryWordWidth = 1 + ChannelWidth + 2 * CorrCount * AccWidth +
        CorrCount + GenerationWidth + 3 + SampleCountWidth + EpochWidth + SecIndexWidth +
        PhaseWidth + CycleWidth + WordWidth + NWidth + 2 * ProfileWidth + 4 +
        FilterShiftWidth + 8 + 2 * LockCountWidth + 16 + LockWidth,
    localparam int unsigned MonitorWordWidth = 3 + 5 * ChannelMax,
    localparam int unsigned UpdateWordWidth = ChannelWidth + GenerationWidth + 2 * WordWidth +
        SampleCountWidth,
    localparam int unsigned RecordWordWidth = 1 + ChannelWidth + GenerationWidth +
        SampleCountWidth + EpochWidth + 2 * CorrCount * AccWidth + 3 * DiscWidth + CorrCount +
        8 + NWidth + 2 * LockWidth + 16 + SecIndexWidth + 3 * WordWidth + PhaseWidth +
        CycleWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Queue entry, every field of entry_word_t in one word
    input  logic                      entry_valid_i,
    output logic                      entry_ready_o,
    input  logic [EntryWordWidth-1:0] entry_word_i,

    // Profiles, coefficient i of profile p at index p * CoeffCount + i
    input logic [  ProfileCount*CoeffCount*MantissaWidth-1:0] profile_mantissa_i,
    input logic [ProfileCount*CoeffCount*CoeffShiftWidth-1:0] profile_shift_i,

    // Update
    output logic                        update_valid_o,
    output logic [    ChannelWidth-1:0] update_channel_o,
    output logic [ GenerationWidth-1:0] update_generation_o,
    output logic [       WordWidth-1:0] update_carrier_loop_o,
    output logic [       WordWidth-1:0] update_code_loop_o,
    output logic [SampleCountWidth-1:0] update_effective_o,

    // Record
    output logic                               record_valid_o,
    input  logic                               record_ready_i,
    output logic                               record_kind_o,
    output logic        [    ChannelWidth-1:0] record_channel_o,
    output logic        [ GenerationWidth-1:0] record_generation_o,
    output logic        [SampleCountWidth-1:0] record_sample_o,
    output logic        [      EpochWidth-1:0] record_epoch_o,
    output logic signed [        AccWidth-1:0] record_ie_o,
    output logic signed [        AccWidth-1:0] record_qe_o,
    output logic signed [        AccWidth-1:0] record_ip_o,
    output logic signed [        AccWidth-1:0] record_qp_o,
    output logic signed [        AccWidth-1:0] record_il_o,
    output logic signed [        AccWidth-1:0] record_ql_o,
    output logic signed [       DiscWidth-1:0] record_pll_o,
    output logic signed [       DiscWidth-1:0] record_fll_o,
    output logic signed [       DiscWidth-1:0] record_dll_o,
    output logic        [       CorrCount-1:0] record_saturated_o,
    output logic                               record_sample_lost_o,
    output logic                               record_stage_o,
    output logic                               record_phase_lock_o,
    output logic                               record_freq_lock_o,
    output logic                               record_signal_lost_o,
    output logic                               record_fll_valid_o,
    output logic                               record_carrier_open_o,
    output logic                               record_code_open_o,
    output logic        [          NWidth-1:0] record_n_o,
    output logic signed [       LockWidth-1:0] record_lock_diff_o,
    output logic        [       LockWidth-1:0] record_lock_power_o,
    output logic        [                15:0] record_lock_freq_o,
    output logic        [   SecIndexWidth-1:0] record_sec_index_o,
    output logic        [       WordWidth-1:0] record_code_loop_o,
    output logic        [      PhaseWidth-1:0] record_phase_o,
    output logic        [      CycleWidth-1:0] record_cycles_o,
    output logic        [       WordWidth-1:0] record_frac_o,
    output logic        [       WordWidth-1:0] record_carrier_loop_o,

    // Status, four bits a channel: stage, phase lock, freq lock, signal lost
    output logic [ChannelMax*4-1:0] status_o,
    output logic [  ChannelMax-1:0] change_o,

    // The outputs above again as words, so the test reads each in one access
    output logic [MonitorWordWidth-1:0] monitor_word_o,
    output logic [ UpdateWordWidth-1:0] update_word_o,
    output logic [ RecordWordWidth-1:0] record_word_o
);

  localparam int unsigned SumEarly = 0;
  localparam int unsigned SumPrompt = 1;
  localparam int unsigned SumLate = 2;

  queue_entry_t                    corr_loop_entry;
  profile_t     [ProfileCount-1:0] control_loop_profiles;
  update_t                         loop_channel_update;
  record_t                         loop_record_record;
  lock_status_t [  ChannelMax-1:0] loop_control_status;

  // ===========================================================================
  // Inputs
  // ===========================================================================
  typedef struct packed {
    logic                                kind;
    logic [ChannelWidth-1:0]             channel;
    logic signed [AccWidth-1:0]          ie;
    logic signed [AccWidth-1:0]          qe;
    logic signed [AccWidth-1:0]          ip;
    logic signed [AccWidth-1:0]          qp;
    logic signed [AccWidth-1:0]          il;
    logic signed [AccWidth-1:0]          ql;
    logic [CorrCount-1:0]                saturated;
    logic [GenerationWidth-1:0]          generation;
    logic                                first;
    logic                                pilot;
    logic                                sample_lost;
    logic [SampleCountWidth-1:0] sample;
    logic [EpochWidth-1:0]               epoch;
    logic [SecIndexWidth-1:0]            sec_index;
    logic [PhaseWidth-1:0]               phase;
    logic [CycleWidth-1:0]               cycles;
    logic [WordWidth-1:0]                frac;
    run_cfg_t                            run;
  } entry_word_t;

  if ($bits(entry_word_t) != EntryWordWidth) begin : g_entry_width
    $error("entry_word_t is %0d bits, EntryWordWidth %0d", $bits(entry_word_t), EntryWordWidth);
  end

  entry_word_t entry;
  assign entry = entry_word_i;

  always_comb begin
    corr_loop_entry.kind              = entry_kind_e'(entry.kind);
    corr_loop_entry.channel           = entry.channel;
    corr_loop_entry.sums[SumEarly].i  = entry.ie;
    corr_loop_entry.sums[SumEarly].q  = entry.qe;
    corr_loop_entry.sums[SumPrompt].i = entry.ip;
    corr_loop_entry.sums[SumPrompt].q = entry.qp;
    corr_loop_entry.sums[SumLate].i   = entry.il;
    corr_loop_entry.sums[SumLate].q   = entry.ql;
    corr_loop_entry.saturated         = entry.saturated;
    corr_loop_entry.info.generation   = entry.generation;
    corr_loop_entry.info.first        = entry.first;
    corr_loop_entry.info.pilot        = entry.pilot;
    corr_loop_entry.info.sample_lost  = entry.sample_lost;
    corr_loop_entry.info.sample       = entry.sample;
    corr_loop_entry.info.epoch        = entry.epoch;
    corr_loop_entry.info.sec_index    = entry.sec_index;
    corr_loop_entry.info.phase        = entry.phase;
    corr_loop_entry.info.cycles       = entry.cycles;
    corr_loop_entry.info.frac         = entry.frac;
    corr_loop_entry.info.run          = entry.run;
  end

  for (genvar profile = 0; profile < ProfileCount; profile++) begin : g_profile
    for (genvar coeff = 0; coeff < CoeffCount; coeff++) begin : g_coeff
      localparam int unsigned Index = profile * CoeffCount + coeff;
      assign control_loop_profiles[profile][coeff].mantissa =
          profile_mantissa_i[Index*MantissaWidth+:MantissaWidth];
      assign control_loop_profiles[profile][coeff].shift =
          profile_shift_i[Index*CoeffShiftWidth+:CoeffShiftWidth];
    end
  end

  // ===========================================================================
  // Loop processor
  // ===========================================================================
  bba_trk_loop u_loop (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .corr_loop_valid_i      (entry_valid_i),
      .corr_loop_entry_i      (corr_loop_entry),
      .loop_corr_ready_o      (entry_ready_o),
      .control_loop_profiles_i(control_loop_profiles),
      .loop_channel_update_o  (loop_channel_update),
      .loop_record_valid_o    (record_valid_o),
      .loop_record_record_o   (loop_record_record),
      .record_loop_ready_i    (record_ready_i),
      .loop_control_status_o  (loop_control_status),
      .loop_control_change_o  (change_o)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    update_valid_o        = loop_channel_update.valid;
    update_channel_o      = loop_channel_update.channel;
    update_generation_o   = loop_channel_update.generation;
    update_carrier_loop_o = loop_channel_update.carrier_loop;
    update_code_loop_o    = loop_channel_update.code_loop;
    update_effective_o    = loop_channel_update.effective;

    record_kind_o         = loop_record_record.kind;
    record_channel_o      = loop_record_record.channel;
    record_generation_o   = loop_record_record.generation;
    record_sample_o       = loop_record_record.sample;
    record_epoch_o        = loop_record_record.epoch;
    record_ie_o           = loop_record_record.sums[SumEarly].i;
    record_qe_o           = loop_record_record.sums[SumEarly].q;
    record_ip_o           = loop_record_record.sums[SumPrompt].i;
    record_qp_o           = loop_record_record.sums[SumPrompt].q;
    record_il_o           = loop_record_record.sums[SumLate].i;
    record_ql_o           = loop_record_record.sums[SumLate].q;
    record_pll_o          = loop_record_record.pll;
    record_fll_o          = loop_record_record.fll;
    record_dll_o          = loop_record_record.dll;
    record_saturated_o    = loop_record_record.saturated;
    record_sample_lost_o  = loop_record_record.sample_lost;
    record_stage_o        = loop_record_record.status.stage;
    record_phase_lock_o   = loop_record_record.status.phase_lock;
    record_freq_lock_o    = loop_record_record.status.freq_lock;
    record_signal_lost_o  = loop_record_record.status.signal_lost;
    record_fll_valid_o    = loop_record_record.fll_valid;
    record_carrier_open_o = loop_record_record.carrier_open;
    record_code_open_o    = loop_record_record.code_open;
    record_n_o            = loop_record_record.n;
    record_lock_diff_o    = loop_record_record.lock_diff;
    record_lock_power_o   = loop_record_record.lock_power;
    record_lock_freq_o    = loop_record_record.lock_freq;
    record_sec_index_o    = loop_record_record.sec_index;
    record_code_loop_o    = loop_record_record.code_loop;
    record_phase_o        = loop_record_record.phase;
    record_cycles_o       = loop_record_record.cycles;
    record_frac_o         = loop_record_record.frac;
    record_carrier_loop_o = loop_record_record.carrier_loop;
  end

  // Words for the test, fields in port order. Each holds the outputs as they
  // stood just before the last rising edge, the values the test would see in
  // the read-only phase after the falling edge before. The test reads them at
  // the next falling edge instead, so it waits for one trigger a cycle.
  always @(posedge clk_i) begin
    monitor_word_o <= {entry_ready_o, record_valid_o, update_valid_o, change_o, status_o};

    update_word_o <= {
      update_channel_o,
      update_generation_o,
      update_carrier_loop_o,
      update_code_loop_o,
      update_effective_o
    };

    record_word_o <= {
      record_kind_o,
      record_channel_o,
      record_generation_o,
      record_sample_o,
      record_epoch_o,
      record_ie_o,
      record_qe_o,
      record_ip_o,
      record_qp_o,
      record_il_o,
      record_ql_o,
      record_pll_o,
      record_fll_o,
      record_dll_o,
      record_saturated_o,
      record_sample_lost_o,
      record_stage_o,
      record_phase_lock_o,
      record_freq_lock_o,
      record_signal_lost_o,
      record_fll_valid_o,
      record_carrier_open_o,
      record_code_open_o,
      record_n_o,
      record_lock_diff_o,
      record_lock_power_o,
      record_lock_freq_o,
      record_sec_index_o,
      record_code_loop_o,
      record_phase_o,
      record_cycles_o,
      record_frac_o,
      record_carrier_loop_o
    };
  end

  for (genvar channel = 0; channel < ChannelMax; channel++) begin : g_status
    assign status_o[channel*4+:4] = {
      loop_control_status[channel].stage,
      loop_control_status[channel].phase_lock,
      loop_control_status[channel].freq_lock,
      loop_control_status[channel].signal_lost
    };
  end

endmodule
