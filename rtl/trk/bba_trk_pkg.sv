// =============================================================================
// bba_trk_pkg.sv : tracking bank widths, formats and unit interfaces
// =============================================================================

package bba_trk_pkg;

  // ===========================================================================
  // Schedule and sample stream
  // ===========================================================================
  localparam int unsigned ChannelMax = 24;
  localparam int unsigned ChannelWidth = 5;
  localparam int unsigned SweepCycles = 24;
  localparam int unsigned SampleWidth = 4;
  localparam int unsigned SampleCountWidth = 32;
  localparam int unsigned InputFifoDepth = 4;
  localparam int unsigned MinLead = 8;
  localparam int unsigned UpdateDelay = 128;

  // ===========================================================================
  // Carrier
  // ===========================================================================
  localparam int unsigned WordWidth = 32;
  localparam int unsigned RateWidth = 24;
  localparam int unsigned FreqFracWidth = 24;
  localparam int unsigned FreqWidth = WordWidth + FreqFracWidth;
  localparam int unsigned PhaseWidth = 32;
  localparam int unsigned CycleWidth = 32;
  localparam int unsigned MixWidth = 6;

  // ===========================================================================
  // Code
  // ===========================================================================
  localparam int unsigned SlotCount = 32;
  localparam int unsigned SlotWidth = 5;
  localparam int unsigned ChipWidth = 11;
  localparam int unsigned CodeLengthMin = 127;
  localparam int unsigned CodeLengthMax = 2046;
  localparam int unsigned SecCodeMax = 32;
  localparam int unsigned SecLengthWidth = 6;
  localparam int unsigned SecIndexWidth = 5;
  localparam int unsigned RatioWidth = 24;
  localparam int unsigned CodeWordMax = 32'h4000_0000;
  localparam int unsigned SpacingMax = 32'h8000_0000;
  localparam int unsigned EpochWidth = 32;
  localparam int unsigned WindowChips = 4;
  localparam int unsigned CodeWordsPerSlot = 64;
  localparam int unsigned CodeWordIndexWidth = 6;
  localparam int unsigned StoreDepth = 256;
  localparam int unsigned StoreWidth = 256;
  localparam int unsigned StoreAddrWidth = 8;
  localparam int unsigned FetchLatency = 2;

  // ===========================================================================
  // Correlators and dump queue
  // ===========================================================================
  localparam int unsigned AccWidth = 26;
  localparam int unsigned CorrCount = 3;
  localparam int unsigned DumpQueueDepth = 48;
  localparam int unsigned NWidth = 5;
  localparam int unsigned NMax = 20;

  // ===========================================================================
  // Loop processor
  // ===========================================================================
  localparam int unsigned NormWidth = 16;
  localparam int unsigned DiscWidth = 16;
  localparam int unsigned CordicSteps = 16;
  localparam int unsigned CordicAngleWidth = 20;
  localparam int unsigned IntegratorWidth = 64;
  localparam int unsigned MantissaWidth = 16;
  localparam int unsigned CoeffShiftWidth = 6;
  localparam int unsigned CoeffCount = 7;
  localparam int unsigned ProfileCount = 4;
  localparam int unsigned ProfileWidth = 2;
  localparam int unsigned LockInputShift = 8;
  localparam int unsigned LockWidth = 32;
  localparam int unsigned LockFreqWidth = 24;
  localparam int unsigned LockCountWidth = 8;
  localparam int unsigned FilterShiftWidth = 4;
  localparam int unsigned UpdateInterval = 64;
  localparam int unsigned UpdateLatencyMax = 512;

  // ===========================================================================
  // Records
  // ===========================================================================
  localparam int unsigned BeatWidth = 64;
  localparam int unsigned DumpBeats = 10;
  localparam int unsigned StoppedBeats = 2;
  localparam int unsigned RecordFifoBeats = 256;
  localparam int unsigned RecordCountWidth = 9;
  localparam int unsigned SequenceWidth = 8;
  localparam int unsigned GenerationWidth = 8;
  localparam int unsigned DropWidth = 8;
  localparam int unsigned TagWidth = 16;
  localparam logic [15:0] StartCode = 16'hBBA7;

  // ===========================================================================
  // Registers
  // ===========================================================================
  localparam int unsigned ApbAddrWidth = 14;
  localparam int unsigned ApbDataWidth = 32;
  localparam logic [15:0] BlockId = 16'hBBA1;
  localparam logic [7:0] Version = 8'h10;  // release 1.0
  localparam int unsigned StatusWidth = 5;

  // ===========================================================================
  // Coefficient indexes of a profile
  // ===========================================================================
  typedef enum logic [2:0] {
    CoeffK1p = 3'd0,
    CoeffK2p = 3'd1,
    CoeffK3p = 3'd2,
    CoeffK1f = 3'd3,
    CoeffK2f = 3'd4,
    CoeffK1d = 3'd5,
    CoeffK2d = 3'd6
  } coeff_index_e;

  // ===========================================================================
  // Channel states and commands
  // ===========================================================================
  typedef enum logic [1:0] {
    ChanIdle     = 2'd0,
    ChanPending  = 2'd1,
    ChanRunning  = 2'd2,
    ChanStopping = 2'd3
  } chan_state_e;

  typedef enum logic [1:0] {
    CmdStart = 2'd0,
    CmdStop  = 2'd1,
    CmdAid   = 2'd2
  } command_kind_e;

  typedef enum logic {
    StagePullIn = 1'b0,
    StageLock   = 1'b1
  } stage_e;

  typedef enum logic {
    EntryDump    = 1'b0,
    EntryStopped = 1'b1
  } entry_kind_e;

  // ===========================================================================
  // Register contents seen by the units
  // ===========================================================================
  // Start fields of one channel, stable while the channel is not IDLE
  typedef struct packed {
    logic [TagWidth-1:0]       tag;
    logic [SlotWidth-1:0]      slot;
    logic                      pilot;
    logic [ChipWidth-1:0]      chip;
    logic [SecIndexWidth-1:0]  sec_index;
    logic [WordWidth-1:0]      frac;
    logic [WordWidth-1:0]      code_word;
    logic [RatioWidth-1:0]     ratio;
    logic [WordWidth-1:0]      spacing;
    logic [EpochWidth-1:0]     epoch;
    logic [WordWidth-1:0]      carrier;
    logic [RateWidth-1:0]      rate;
  } chan_cfg_t;

  // Run-time fields of one channel, latched at the start and at every dump
  typedef struct packed {
    logic [NWidth-1:0]           n;
    logic [ProfileWidth-1:0]     pull_profile;
    logic [ProfileWidth-1:0]     lock_profile;
    logic                        auto_stage;
    logic                        force_stage;
    logic                        carrier_open;
    logic                        code_open;
    logic [FilterShiftWidth-1:0] filter_shift;
    logic [7:0]                  phase_fraction;
    logic [LockCountWidth-1:0]   promote;
    logic [LockCountWidth-1:0]   demote;
    logic [15:0]                 freq_level;
    logic [LockWidth-1:0]        signal_level;
  } run_cfg_t;

  typedef struct packed {
    logic [ChipWidth-1:0]      length;
    logic [SecLengthWidth-1:0] sec_length;
    logic [SecCodeMax-1:0]     sec_code;
  } slot_cfg_t;

  typedef struct packed {
    logic [MantissaWidth-1:0]   mantissa;
    logic [CoeffShiftWidth-1:0] shift;
  } coeff_t;

  typedef coeff_t [CoeffCount-1:0] profile_t;

  // ===========================================================================
  // Ingress to channel pipeline
  // ===========================================================================
  // Held for the 24 cycles of a sweep; slot counts the cycles 0 to 23. A
  // sweep without a sample carries the sample count of its first cycle as its
  // number, so that stops can be decided on it.
  typedef struct packed {
    logic                               valid;
    logic [ChannelWidth-1:0]            slot;
    logic [SampleCountWidth-1:0]        number;
    logic                               gap;
    logic signed [SampleWidth-1:0]      i;
    logic signed [SampleWidth-1:0]      q;
  } sweep_t;

  // ===========================================================================
  // Control to channel pipeline
  // ===========================================================================
  // One command per APB access; time is T for a start or aiding, C for a stop
  typedef struct packed {
    logic                          valid;
    logic [ChannelWidth-1:0]       channel;
    command_kind_e                 kind;
    logic [SampleCountWidth-1:0]   time_stamp;
    logic [WordWidth-1:0]          aid_carrier;
    logic [RateWidth-1:0]          aid_rate;
    logic [WordWidth-1:0]          aid_code;
  } command_t;

  // ===========================================================================
  // Channel pipeline and code store
  // ===========================================================================
  // select is valid again, from a flop without asynchronous reset
  typedef struct packed {
    logic                 valid;
    logic                 select;
    logic [SlotWidth-1:0] slot;
    logic [ChipWidth-1:0] chip;
  } fetch_req_t;

  // The chip of a request, exactly FetchLatency cycles after it
  typedef struct packed {
    logic valid;
    logic chip;
  } fetch_rsp_t;

  // APB access to the code store window, held until ready
  typedef struct packed {
    logic                          valid;
    logic                          write;
    logic [SlotWidth-1:0]          slot;
    logic [CodeWordIndexWidth-1:0] word;
    logic [ApbDataWidth-1:0]       wdata;
    logic [3:0]                    strb;
  } code_access_t;

  // ===========================================================================
  // Channel pipeline to correlators
  // ===========================================================================
  // Everything but the sums that a dump hands to the loop update
  typedef struct packed {
    logic [GenerationWidth-1:0]  generation;
    logic                        first;
    logic                        pilot;
    logic                        sample_lost;
    logic [SampleCountWidth-1:0] sample;
    logic [EpochWidth-1:0]       epoch;
    logic [SecIndexWidth-1:0]    sec_index;
    logic [PhaseWidth-1:0]       phase;
    logic [CycleWidth-1:0]       cycles;
    logic [WordWidth-1:0]        frac;
    run_cfg_t                    run;
  } dump_info_t;

  // One per cycle. accumulate adds the sample's products for the channel,
  // first clears the sums before the add, dump closes the integration with
  // info, and stop pushes the channel's STOPPED entry with info.sample = C.
  typedef struct packed {
    logic                        accumulate;
    logic                        first;
    logic                        dump;
    logic                        stop;
    logic [ChannelWidth-1:0]     channel;
    logic signed [MixWidth-1:0]  yi;
    logic signed [MixWidth-1:0]  yq;
    logic                        early_neg;
    logic                        prompt_neg;
    logic                        late_neg;
    dump_info_t                  info;
  } corr_op_t;

  typedef struct packed {
    logic signed [AccWidth-1:0] i;
    logic signed [AccWidth-1:0] q;
  } sum_t;

  // Early, prompt and late, in that order from index 0
  typedef sum_t [CorrCount-1:0] sums_t;

  typedef struct packed {
    entry_kind_e             kind;
    logic [ChannelWidth-1:0] channel;
    sums_t                   sums;
    logic [CorrCount-1:0]    saturated;
    dump_info_t              info;
  } queue_entry_t;

  // ===========================================================================
  // Loop processor outputs
  // ===========================================================================
  typedef struct packed {
    logic                        valid;
    logic [ChannelWidth-1:0]     channel;
    logic [GenerationWidth-1:0]  generation;
    logic [WordWidth-1:0]        carrier_loop;
    logic [WordWidth-1:0]        code_loop;
    logic [SampleCountWidth-1:0] effective;
  } update_t;

  typedef struct packed {
    logic stage;
    logic phase_lock;
    logic freq_lock;
    logic signal_lost;
  } lock_status_t;

  // Fields of one record except tag, sequence and drops, which the record
  // unit adds. For a STOPPED entry only kind, channel, generation and
  // sample (the stop sample C) are meaningful.
  typedef struct packed {
    entry_kind_e                    kind;
    logic [ChannelWidth-1:0]        channel;
    logic [GenerationWidth-1:0]     generation;
    logic [SampleCountWidth-1:0]    sample;
    logic [EpochWidth-1:0]          epoch;
    sums_t                          sums;
    logic signed [DiscWidth-1:0]    pll;
    logic signed [DiscWidth-1:0]    fll;
    logic signed [DiscWidth-1:0]    dll;
    logic [CorrCount-1:0]           saturated;
    logic                           sample_lost;
    lock_status_t                   status;
    logic                           fll_valid;
    logic                           carrier_open;
    logic                           code_open;
    logic [NWidth-1:0]              n;
    logic signed [LockWidth-1:0]    lock_diff;
    logic [LockWidth-1:0]           lock_power;
    logic [15:0]                    lock_freq;
    logic [SecIndexWidth-1:0]       sec_index;
    logic [WordWidth-1:0]           code_loop;
    logic [PhaseWidth-1:0]          phase;
    logic [CycleWidth-1:0]          cycles;
    logic [WordWidth-1:0]           frac;
    logic [WordWidth-1:0]           carrier_loop;
  } record_t;

endpackage
