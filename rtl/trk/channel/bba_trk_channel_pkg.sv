// =============================================================================
// bba_trk_channel_pkg.sv : channel pipeline states and stage formats
// =============================================================================

package bba_trk_channel_pkg;

  import bba_trk_pkg::*;

  // ===========================================================================
  // Pipeline and serial remainder
  // ===========================================================================
  localparam int unsigned MixPhaseWidth = 8;
  localparam int unsigned LoadCountWidth = 3;
  localparam logic [LoadCountWidth-1:0] LoadCount = LoadCountWidth'(WindowChips);
  localparam int unsigned BaseWidth = WordWidth + 2;
  localparam int unsigned CodeSumWidth = WordWidth + 3;
  localparam int unsigned RemainderWidth = NWidth;
  localparam int unsigned DigitWidth = 4;
  localparam int unsigned DigitCount = EpochWidth / DigitWidth;
  localparam int unsigned DigitCountWidth = 3;

  // ===========================================================================
  // Channel phases
  // ===========================================================================
  // The stopping phases record whether the run had begun and whether the
  // STOPPED op has left, so the register view maps all three to STOPPING.
  typedef enum logic [2:0] {
    PhaseIdle        = 3'd0,
    PhasePending     = 3'd1,
    PhaseRunning     = 3'd2,
    PhaseStopPending = 3'd3,
    PhaseStopRunning = 3'd4,
    PhaseStopSent    = 3'd5
  } phase_e;

  typedef struct packed {
    logic                    valid;
    logic [ChannelWidth-1:0] channel;
  } channel_event_t;

  // ===========================================================================
  // Stage 0 decisions
  // ===========================================================================
  typedef struct packed {
    logic [WordWidth-1:0] carrier;
    logic [RateWidth-1:0] rate;
    logic [WordWidth-1:0] code;
  } aid_words_t;

  typedef struct packed {
    logic [WordWidth-1:0] carrier_loop;
    logic [WordWidth-1:0] code_loop;
  } loop_words_t;

  typedef struct packed {
    logic        process;
    logic        start;
    logic        aid_apply;
    logic        update_apply;
    aid_words_t  aid;
    loop_words_t update;
  } front_t;

  // ===========================================================================
  // Per-channel NCO state
  // ===========================================================================
  // Written back once the sample's update is known
  typedef struct packed {
    logic [FreqWidth-1:0]     freq;
    logic [PhaseWidth-1:0]    phase;
    logic [CycleWidth-1:0]    cycles;
    logic [ChipWidth-1:0]     chip;
    logic [WordWidth-1:0]     frac;
    logic [EpochWidth-1:0]    epoch;
    logic [SecIndexWidth-1:0] sec_index;
    logic                     fresh;
    logic                     sample_lost;
    logic                     first_dump;
  } nco_late_t;

  // Changed only by a start, an aiding commit or a loop update
  typedef struct packed {
    logic [RateWidth-1:0] rate;
    logic [WordWidth-1:0] code_offset;
    logic [WordWidth-1:0] carrier_loop;
    logic [WordWidth-1:0] code_loop;
  } nco_slow_t;

  typedef struct packed {
    nco_late_t late;
    nco_slow_t slow;
  } nco_state_t;

  // ===========================================================================
  // Stage 1 and later
  // ===========================================================================
  typedef struct packed {
    logic                          process;
    logic                          stop;
    logic [ChannelWidth-1:0]       channel;
    logic [GenerationWidth-1:0]    generation;
    logic [SampleCountWidth-1:0]   number;
    logic                          gap;
    logic signed [SampleWidth-1:0] sample_i;
    logic signed [SampleWidth-1:0] sample_q;
    logic                          pilot;
    logic [NWidth-1:0]             n;
    run_cfg_t                      run_next;
  } ctrl_t;

  typedef struct packed {
    logic [RatioWidth-1:0]     ratio;
    logic [WordWidth-1:0]      code_word;
    logic [WordWidth-1:0]      spacing;
    logic [ChipWidth-1:0]      length;
    logic [SecLengthWidth-1:0] sec_length;
    logic [SecCodeMax-1:0]     sec_code;
    logic [WindowChips-1:0]    window;
    logic [RemainderWidth-1:0] remainder;
  } stage_cfg_t;

  typedef struct packed {
    logic signed [MixWidth-1:0] i;
    logic signed [MixWidth-1:0] q;
  } mix_t;

  typedef struct packed {
    logic early;
    logic prompt;
    logic late;
  } negate_t;

  typedef struct packed {
    logic [FreqWidth-1:0]  freq;
    logic [PhaseWidth-1:0] phase;
    logic [CycleWidth-1:0] cycles;
  } carrier_next_t;

  typedef struct packed {
    logic                        valid;
    logic [ChannelWidth-1:0]     channel;
    logic                        advance;
    logic                        dump;
    logic                        recompute;
    logic [SampleCountWidth-1:0] number;
    logic [RemainderWidth-1:0]   remainder;
    run_cfg_t                    run_next;
    nco_late_t                   late;
  } writeback_t;

endpackage
