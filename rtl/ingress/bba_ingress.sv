// =============================================================================
// bba_ingress.sv : sample counter, start rule, job tags and mix
// =============================================================================

module bba_ingress
  import bba_pkg::*;
#(
    parameter bit DopplerRateEnable = 1'b1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               sample_valid_i,
    input  logic        [     SampleWidth-1:0] sample_i_i,
    input  logic        [     SampleWidth-1:0] sample_q_i,
    input  queue_head_t                        sequencer_ingress_head_i,
    input  job_stop_t                          sequencer_ingress_stop_i,
    input  logic                               window_ingress_preload_done_i,
    input  logic        [     RecordWidth-1:0] window_ingress_preload_record_i,
    output job_event_t                         ingress_job_event_o,
    output sweep_t                             ingress_sweep_o,
    output swap_copy_t                         ingress_window_swap_copy_o,
    output logic        [SampleCountWidth-1:0] ingress_sequencer_count_o,
    output logic                               ingress_sequencer_overflow_o,
    output logic                               ingress_sequencer_running_o
);

  localparam int unsigned PeriodWidth = $clog2(CyclesPerSample);
  localparam int unsigned TableAddrWidth = SineIndexWidth + 2;
  localparam int unsigned FifoCountWidth = $clog2(InputFifoDepth + 1);

  localparam logic [PeriodWidth-1:0] PeriodLast = PeriodWidth'(CyclesPerSample - 1);
  localparam logic [SlotWidth-1:0] SlotLast = SlotWidth'(SlotCount - 1);
  localparam logic [PointWidth-1:0] DumpLast16 = PointWidth'(LMax / 2 - 1);
  localparam logic [PointWidth-1:0] DumpLast32 = PointWidth'(LMax - 1);

  // ===========================================================================
  // Local types
  // ===========================================================================
  typedef struct packed {
    logic signed [SampleWidth-1:0] i;
    logic signed [SampleWidth-1:0] q;
    logic [SampleCountWidth-1:0]   index;
  } input_sample_t;

  localparam int unsigned InputSampleWidth = $bits(input_sample_t);

  // Job parameters latched at the first sample
  typedef struct packed {
    logic [RecordWidth-1:0]  record;
    logic [MWidth-1:0]       m_last;
    logic                    l32;
    logic [SegmentWidth-1:0] k_last;
    logic [ShiftWidth-1:0]   shift;
    logic                    sec_wipe;
  } job_params_t;

  // Queue head as seen when a sample is popped
  typedef struct packed {
    logic                        valid;
    logic                        immediate;
    logic                        preloaded;
    logic                        time_equal;
    logic                        time_passed;
    job_params_t                 params;
    logic signed [FreqWidth-1:0] carrier_freq;
    logic signed [RateWidth-1:0] doppler_rate;
  } head_view_t;

  // Position of the next sample in the running job
  typedef struct packed {
    logic [MWidth-1:0]       dump_sample;
    logic [PointWidth-1:0]   dump;
    logic [SegmentWidth-1:0] segment;
    logic                    odd;
  } job_position_t;

  // Sweep fields other than valid, slot and the mixed sample
  typedef struct packed {
    logic [RecordWidth-1:0]  record;
    logic                    job_first;
    logic                    job_last;
    logic                    dump_first;
    logic                    dump_last;
    logic [PointWidth-1:0]   dump;
    logic [SegmentWidth-1:0] segment;
    logic                    segment_last;
    logic                    l32;
    logic [ShiftWidth-1:0]   shift;
    logic                    sec_wipe;
  } sweep_tags_t;

  // ===========================================================================
  // Sample counter and input FIFO
  // ===========================================================================
  logic          [SampleCountWidth-1:0] sample_count_q;
  logic                                 overflow_q;
  logic                                 fifo_push;
  logic                                 fifo_pop_s0;
  logic                                 fifo_full;
  logic                                 fifo_empty;
  logic          [  FifoCountWidth-1:0] fifo_count;
  input_sample_t                        fifo_push_sample;
  input_sample_t                        fifo_head_s0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_count_q <= '0;
    end else if (sample_valid_i) begin
      sample_count_q <= sample_count_q + 1'b1;
    end
  end

  // A sample that finds the FIFO full is counted and dropped, even when a pop
  // frees an entry in the same cycle.
  assign fifo_push        = sample_valid_i && !fifo_full;
  assign fifo_push_sample = '{i: sample_i_i, q: sample_q_i, index: sample_count_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= sample_valid_i && fifo_full;
    end
  end

  bba_fifo #(
      .Width(InputSampleWidth),
      .Depth(InputFifoDepth)
  ) u_input_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (fifo_push),
      .push_data_i(fifo_push_sample),
      .full_o     (fifo_full),
      .pop_i      (fifo_pop_s0),
      .pop_data_o (fifo_head_s0),
      .empty_o    (fifo_empty),
      .count_o    (fifo_count)
  );

  // ===========================================================================
  // Sweep period timer
  // ===========================================================================
  logic [PeriodWidth-1:0] period_remaining_q;
  logic                   period_idle;

  assign period_idle = period_remaining_q == '0;
  assign fifo_pop_s0 = period_idle && !fifo_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_remaining_q <= '0;
    end else if (fifo_pop_s0) begin
      period_remaining_q <= PeriodLast;
    end else if (!period_idle) begin
      period_remaining_q <= period_remaining_q - 1'b1;
    end
  end

  // ===========================================================================
  // Stop request
  // ===========================================================================
  // A request waits for the next pop. It ends the running job before the
  // popped sample unless that sample is the job's last, and is dropped at the
  // pop either way.
  logic                   stop_pending_q;
  logic [RecordWidth-1:0] stop_record_q;
  logic                   stop_s0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_pending_q <= 1'b0;
    end else if (sequencer_ingress_stop_i.valid || fifo_pop_s0) begin
      stop_pending_q <= sequencer_ingress_stop_i.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_record_q <= '0;
    end else if (sequencer_ingress_stop_i.valid) begin
      stop_record_q <= sequencer_ingress_stop_i.record;
    end
  end

  // ===========================================================================
  // Stage 0: head view of the popped sample
  // ===========================================================================
  // The head is taken into a register with the sample, so the decision sees
  // one consistent head even if the sequencer updates it in the next cycle.
  job_desc_t                         head_desc;
  head_view_t                        head_view_s0;
  logic       [SampleCountWidth-1:0] time_difference_s0;
  logic                              time_equal_s0;
  logic                              time_passed_s0;
  logic                              preload_match_s0;
  logic                              preloaded_s0;

  assign head_desc          = sequencer_ingress_head_i.desc;
  assign time_difference_s0 = fifo_head_s0.index - head_desc.start_time;
  assign time_equal_s0      = fifo_head_s0.index == head_desc.start_time;
  assign time_passed_s0     = !time_difference_s0[SampleCountWidth-1] && !time_equal_s0;
  assign preload_match_s0   = window_ingress_preload_record_i == sequencer_ingress_head_i.record;
  assign preloaded_s0       = window_ingress_preload_done_i && preload_match_s0;

  always_comb begin
    head_view_s0.valid           = sequencer_ingress_head_i.valid;
    head_view_s0.immediate       = head_desc.immediate;
    head_view_s0.preloaded       = preloaded_s0;
    head_view_s0.time_equal      = time_equal_s0;
    head_view_s0.time_passed     = time_passed_s0;
    head_view_s0.params.record   = sequencer_ingress_head_i.record;
    head_view_s0.params.m_last   = head_desc.m - 1'b1;
    head_view_s0.params.l32      = head_desc.l32;
    head_view_s0.params.k_last   = SegmentWidth'(head_desc.k - 1'b1);
    head_view_s0.params.shift    = dump_shift(head_desc.m);
    head_view_s0.params.sec_wipe = head_desc.sec_wipe;
    head_view_s0.carrier_freq    = head_desc.carrier_freq;
    head_view_s0.doppler_rate    = head_desc.doppler_rate;
  end

  logic unused_head;
  assign unused_head = ^{head_desc.tag, head_desc.slot, head_desc.chip, head_desc.half,
                         head_desc.sec_pos, head_desc.sec_index, head_desc.code_rate,
                         head_desc.threshold};

  logic unused_fifo_count;
  assign unused_fifo_count = ^fifo_count;

  logic          popped_s1;
  input_sample_t sample_s1;
  head_view_t    head_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_s1 <= 1'b0;
    end else begin
      popped_s1 <= fifo_pop_s0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_s1 <= '0;
      head_s1   <= '0;
    end else if (fifo_pop_s0) begin
      sample_s1 <= fifo_head_s0;
      head_s1   <= head_view_s0;
    end
  end

  // ===========================================================================
  // Stage 1: start rule
  // ===========================================================================
  logic running_q;
  logic can_start_s1;
  logic timed_s1;
  logic time_missed_s1;
  logic start_s1;
  logic late_s1;

  assign can_start_s1   = head_s1.valid && head_s1.preloaded && !running_q;
  assign timed_s1       = head_s1.valid && !head_s1.immediate;
  assign time_missed_s1 = head_s1.time_passed || (head_s1.time_equal && !can_start_s1);
  assign start_s1       = popped_s1 && can_start_s1 && (head_s1.immediate || head_s1.time_equal);
  assign late_s1        = popped_s1 && timed_s1 && time_missed_s1;

  // ===========================================================================
  // Stage 1: job position and tags
  // ===========================================================================
  job_params_t   params_q;
  job_position_t position_q;
  job_params_t   params_s1;
  job_position_t position_s1;
  job_position_t position_next_s1;
  logic          in_job_s1;
  logic          dump_first_s1;
  logic          dump_last_s1;
  logic          segment_end_s1;
  logic          segment_last_s1;
  logic          job_last_s1;
  logic          job_end_s1;

  assign in_job_s1       = popped_s1 && (running_q || start_s1);
  assign params_s1       = start_s1 ? head_s1.params : params_q;
  assign position_s1     = start_s1 ? '0 : position_q;

  assign dump_first_s1   = position_s1.dump_sample == '0;
  assign dump_last_s1    = position_s1.dump_sample == params_s1.m_last;
  assign segment_end_s1  = position_s1.dump == (params_s1.l32 ? DumpLast32 : DumpLast16);
  assign segment_last_s1 = position_s1.segment == params_s1.k_last;
  assign job_last_s1     = dump_last_s1 && segment_end_s1 && segment_last_s1;

  // Job end
  assign job_end_s1      = in_job_s1 && job_last_s1;

  always_comb begin
    position_next_s1     = position_s1;
    position_next_s1.odd = !position_s1.odd;
    if (!dump_last_s1) begin
      position_next_s1.dump_sample = position_s1.dump_sample + 1'b1;
    end else begin
      position_next_s1.dump_sample = '0;
      if (!segment_end_s1) begin
        position_next_s1.dump = position_s1.dump + 1'b1;
      end else begin
        position_next_s1.dump    = '0;
        position_next_s1.segment = position_s1.segment + 1'b1;
      end
    end
  end

  // Stop at the pop, before the popped sample, even when it is the job's last
  assign stop_s0 = fifo_pop_s0 && stop_pending_q && running_q && params_q.record == stop_record_q;

  // Job state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else if (stop_s0 || start_s1 || job_end_s1) begin
      running_q <= !(stop_s0 || job_end_s1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      params_q <= '0;
    end else if (start_s1) begin
      params_q <= head_s1.params;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
    end else if (in_job_s1) begin
      position_q <= position_next_s1;
    end
  end

  // ===========================================================================
  // Stage 2: tags and sample held for the mix
  // ===========================================================================
  sweep_tags_t                   tags_s2;
  logic                          mix_valid_s2;
  logic signed [SampleWidth-1:0] mix_i_s2;
  logic signed [SampleWidth-1:0] mix_q_s2;
  logic                          mix_odd_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mix_valid_s2 <= 1'b0;
    end else begin
      mix_valid_s2 <= in_job_s1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tags_s2 <= '0;
      mix_i_s2 <= '0;
      mix_q_s2 <= '0;
      mix_odd_s2 <= 1'b0;
    end else if (in_job_s1) begin
      tags_s2.record       <= params_s1.record;
      tags_s2.job_first    <= start_s1;
      tags_s2.job_last     <= job_last_s1;
      tags_s2.dump_first   <= dump_first_s1;
      tags_s2.dump_last    <= dump_last_s1;
      tags_s2.dump         <= position_s1.dump;
      tags_s2.segment      <= position_s1.segment;
      tags_s2.segment_last <= segment_last_s1;
      tags_s2.l32          <= params_s1.l32;
      tags_s2.shift        <= params_s1.shift;
      tags_s2.sec_wipe     <= params_s1.sec_wipe;
      mix_i_s2             <= sample_s1.i;
      mix_q_s2             <= sample_s1.q;
      mix_odd_s2           <= position_s1.odd;
    end
  end

  // ===========================================================================
  // Carrier NCO and mixer
  // ===========================================================================
  logic        [TableAddrWidth-1:0] nco_mixer_phase_s2;
  logic                             mixer_valid_s5;
  logic signed [      MixWidth-1:0] mixer_i_s5;
  logic signed [      MixWidth-1:0] mixer_q_s5;

  bba_carrier_nco #(
      .DopplerRateEnable(DopplerRateEnable)
  ) u_carrier_nco (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ingress_nco_load_i(start_s1),
      .ingress_nco_step_i(in_job_s1),
      .ingress_nco_freq_i(head_s1.carrier_freq),
      .ingress_nco_rate_i(head_s1.doppler_rate),
      .nco_mixer_phase_o (nco_mixer_phase_s2)
  );

  bba_mixer u_mixer (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ingress_mixer_valid_i(mix_valid_s2),
      .nco_mixer_phase_i    (nco_mixer_phase_s2),
      .ingress_mixer_i_i    (mix_i_s2),
      .ingress_mixer_q_i    (mix_q_s2),
      .ingress_mixer_odd_i  (mix_odd_s2),
      .mixer_ingress_valid_o(mixer_valid_s5),
      .mixer_ingress_i_o    (mixer_i_s5),
      .mixer_ingress_q_o    (mixer_q_s5)
  );

  // ===========================================================================
  // Sweep register
  // ===========================================================================
  sweep_t sweep_q;
  logic   sweep_end;

  assign sweep_end = sweep_q.valid && (sweep_q.slot == SlotLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
    end else if (mixer_valid_s5) begin
      sweep_q.valid        <= 1'b1;
      sweep_q.slot         <= '0;
      sweep_q.i            <= mixer_i_s5;
      sweep_q.q            <= mixer_q_s5;
      sweep_q.record       <= tags_s2.record;
      sweep_q.job_first    <= tags_s2.job_first;
      sweep_q.job_last     <= tags_s2.job_last;
      sweep_q.dump_first   <= tags_s2.dump_first;
      sweep_q.dump_last    <= tags_s2.dump_last;
      sweep_q.dump         <= tags_s2.dump;
      sweep_q.segment      <= tags_s2.segment;
      sweep_q.segment_last <= tags_s2.segment_last;
      sweep_q.l32          <= tags_s2.l32;
      sweep_q.shift        <= tags_s2.shift;
      sweep_q.sec_wipe     <= tags_s2.sec_wipe;
    end else if (sweep_end) begin
      sweep_q.valid <= 1'b0;
    end else if (sweep_q.valid) begin
      sweep_q.slot <= sweep_q.slot + 1'b1;
    end
  end

  // The code window selects the replica RAM address with these copies. They
  // have no asynchronous reset, so a reset assertion cannot move that address
  // while the RAM enable falls.
  logic                 sweep_valid_copy_q;
  logic [SlotWidth-1:0] sweep_slot_copy_q;
  logic                 sweep_job_first_copy_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sweep_valid_copy_q     <= 1'b0;
      sweep_slot_copy_q      <= '0;
      sweep_job_first_copy_q <= 1'b0;
    end else if (mixer_valid_s5) begin
      sweep_valid_copy_q     <= 1'b1;
      sweep_slot_copy_q      <= '0;
      sweep_job_first_copy_q <= tags_s2.job_first;
    end else if (sweep_end) begin
      sweep_valid_copy_q <= 1'b0;
    end else if (sweep_q.valid) begin
      sweep_slot_copy_q <= sweep_q.slot + 1'b1;
    end
  end

  // ===========================================================================
  // Job events
  // ===========================================================================
  // A LATE decision for the head and the last sample of the running job can
  // fall on one sample, and the event carries one record, so the last pulse
  // follows one cycle after the decision pulse of the same sample. A stopped
  // last is decided at the pop and goes out one cycle ahead of the decision.
  job_event_t                        event_q;
  logic                              last_pending_q;
  logic       [     RecordWidth-1:0] last_record_q;
  logic       [SampleCountWidth-1:0] last_index_q;
  logic                              running_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pending_q <= 1'b0;
    end else begin
      last_pending_q <= job_end_s1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_record_q <= '0;
      last_index_q  <= '0;
    end else if (job_end_s1) begin
      last_record_q <= params_s1.record;
      last_index_q  <= sample_s1.index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else if (stop_s0) begin
      event_q <= '{
          start: 1'b0,
          late: 1'b0,
          last: 1'b1,
          stopped: 1'b1,
          record: params_q.record,
          sample_index: fifo_head_s0.index
      };
    end else if (start_s1 || late_s1) begin
      event_q <= '{
          start: start_s1,
          late: late_s1,
          last: 1'b0,
          stopped: 1'b0,
          record: head_s1.params.record,
          sample_index: sample_s1.index
      };
    end else if (last_pending_q) begin
      event_q <= '{
          start: 1'b0,
          late: 1'b0,
          last: 1'b1,
          stopped: 1'b0,
          record: last_record_q,
          sample_index: last_index_q
      };
    end else begin
      event_q <= '0;
    end
  end

  // Start and record of the event again, without asynchronous reset
  logic                   event_start_copy_q;
  logic [RecordWidth-1:0] event_record_copy_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      event_start_copy_q  <= 1'b0;
      event_record_copy_q <= '0;
    end else if (stop_s0) begin
      event_start_copy_q  <= 1'b0;
      event_record_copy_q <= params_q.record;
    end else if (start_s1 || late_s1) begin
      event_start_copy_q  <= start_s1;
      event_record_copy_q <= head_s1.params.record;
    end else if (last_pending_q) begin
      event_start_copy_q  <= 1'b0;
      event_record_copy_q <= last_record_q;
    end else begin
      event_start_copy_q  <= 1'b0;
      event_record_copy_q <= '0;
    end
  end

  // Running follows the start and last pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_out_q <= 1'b0;
    end else if (stop_s0 || start_s1 || last_pending_q) begin
      running_out_q <= start_s1;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign ingress_job_event_o          = event_q;
  assign ingress_sweep_o              = sweep_q;
  assign ingress_sequencer_count_o    = sample_count_q;
  assign ingress_sequencer_overflow_o = overflow_q;
  assign ingress_sequencer_running_o  = running_out_q;

  always_comb begin
    ingress_window_swap_copy_o.sweep_valid     = sweep_valid_copy_q;
    ingress_window_swap_copy_o.sweep_slot      = sweep_slot_copy_q;
    ingress_window_swap_copy_o.sweep_job_first = sweep_job_first_copy_q;
    ingress_window_swap_copy_o.event_start     = event_start_copy_q;
    ingress_window_swap_copy_o.event_record    = event_record_copy_q;
  end

endmodule
