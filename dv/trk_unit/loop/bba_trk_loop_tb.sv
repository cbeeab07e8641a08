// =============================================================================
// bba_trk_loop_tb.sv : loop processor unit testbench wrapper, flat ports
// =============================================================================

module bba_trk_loop_tb
  import bba_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Queue entry
    input  logic                               entry_valid_i,
    output logic                               entry_ready_o,
    input  logic                               entry_kind_i,
    input  logic        [    ChannelWidth-1:0] entry_channel_i,
    input  logic signed [        AccWidth-1:0] entry_ie_i,
    input  logic signed [        AccWidth-1:0] entry_qe_i,
    input  logic signed [        AccWidth-1:0] entry_ip_i,
    input  logic signed [        AccWidth-1:0] entry_qp_i,
    input  logic signed [        AccWidth-1:0] entry_il_i,
    input  logic signed [        AccWidth-1:0] entry_ql_i,
    input  logic        [       CorrCount-1:0] entry_saturated_i,
    input  logic        [ GenerationWidth-1:0] entry_generation_i,
    input  logic                               entry_first_i,
    input  logic                               entry_pilot_i,
    input  logic                               entry_sample_lost_i,
    input  logic        [SampleCountWidth-1:0] entry_sample_i,
    input  logic        [      EpochWidth-1:0] entry_epoch_i,
    input  logic        [   SecIndexWidth-1:0] entry_sec_index_i,
    input  logic        [      PhaseWidth-1:0] entry_phase_i,
    input  logic        [      CycleWidth-1:0] entry_cycles_i,
    input  logic        [       WordWidth-1:0] entry_frac_i,
    input  logic        [          NWidth-1:0] run_n_i,
    input  logic        [    ProfileWidth-1:0] run_pull_profile_i,
    input  logic        [    ProfileWidth-1:0] run_lock_profile_i,
    input  logic                               run_auto_stage_i,
    input  logic                               run_force_stage_i,
    input  logic                               run_carrier_open_i,
    input  logic                               run_code_open_i,
    input  logic        [FilterShiftWidth-1:0] run_filter_shift_i,
    input  logic        [                 7:0] run_phase_fraction_i,
    input  logic        [  LockCountWidth-1:0] run_promote_i,
    input  logic        [  LockCountWidth-1:0] run_demote_i,
    input  logic        [                15:0] run_freq_level_i,
    input  logic        [       LockWidth-1:0] run_signal_level_i,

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
    output logic [  ChannelMax-1:0] change_o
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
  always_comb begin
    corr_loop_entry.kind                    = entry_kind_e'(entry_kind_i);
    corr_loop_entry.channel                 = entry_channel_i;
    corr_loop_entry.sums[SumEarly].i        = entry_ie_i;
    corr_loop_entry.sums[SumEarly].q        = entry_qe_i;
    corr_loop_entry.sums[SumPrompt].i       = entry_ip_i;
    corr_loop_entry.sums[SumPrompt].q       = entry_qp_i;
    corr_loop_entry.sums[SumLate].i         = entry_il_i;
    corr_loop_entry.sums[SumLate].q         = entry_ql_i;
    corr_loop_entry.saturated               = entry_saturated_i;
    corr_loop_entry.info.generation         = entry_generation_i;
    corr_loop_entry.info.first              = entry_first_i;
    corr_loop_entry.info.pilot              = entry_pilot_i;
    corr_loop_entry.info.sample_lost        = entry_sample_lost_i;
    corr_loop_entry.info.sample             = entry_sample_i;
    corr_loop_entry.info.epoch              = entry_epoch_i;
    corr_loop_entry.info.sec_index          = entry_sec_index_i;
    corr_loop_entry.info.phase              = entry_phase_i;
    corr_loop_entry.info.cycles             = entry_cycles_i;
    corr_loop_entry.info.frac               = entry_frac_i;
    corr_loop_entry.info.run.n              = run_n_i;
    corr_loop_entry.info.run.pull_profile   = run_pull_profile_i;
    corr_loop_entry.info.run.lock_profile   = run_lock_profile_i;
    corr_loop_entry.info.run.auto_stage     = run_auto_stage_i;
    corr_loop_entry.info.run.force_stage    = run_force_stage_i;
    corr_loop_entry.info.run.carrier_open   = run_carrier_open_i;
    corr_loop_entry.info.run.code_open      = run_code_open_i;
    corr_loop_entry.info.run.filter_shift   = run_filter_shift_i;
    corr_loop_entry.info.run.phase_fraction = run_phase_fraction_i;
    corr_loop_entry.info.run.promote        = run_promote_i;
    corr_loop_entry.info.run.demote         = run_demote_i;
    corr_loop_entry.info.run.freq_level     = run_freq_level_i;
    corr_loop_entry.info.run.signal_level   = run_signal_level_i;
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

  for (genvar channel = 0; channel < ChannelMax; channel++) begin : g_status
    assign status_o[channel*4+:4] = {
      loop_control_status[channel].stage,
      loop_control_status[channel].phase_lock,
      loop_control_status[channel].freq_lock,
      loop_control_status[channel].signal_lost
    };
  end

endmodule
