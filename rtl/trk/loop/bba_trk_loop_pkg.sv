// =============================================================================
// bba_trk_loop_pkg.sv : loop processor state, widths and schedule
// =============================================================================

package bba_trk_loop_pkg;

  import bba_trk_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int unsigned NormShiftWidth = 4;
  localparam int unsigned FllShiftWidth = 5;
  localparam int unsigned DotWidth = 2 * NormWidth + 1;
  localparam int unsigned CordicWidth = NormWidth + 2;
  localparam int unsigned MagnitudeWidth = NormWidth + 1;
  localparam int unsigned DenominatorWidth = MagnitudeWidth + 1;
  localparam int unsigned RemainderWidth = DenominatorWidth + 2;
  localparam int unsigned QuotientWidth = DiscWidth;
  localparam int unsigned ProductWidth = DiscWidth + MantissaWidth;
  localparam int unsigned LineWidth = IntegratorWidth + 4;
  localparam int unsigned LineHalfWidth = LineWidth / 2;
  localparam int unsigned LockSquareWidth = 2 * NormWidth;
  localparam int unsigned LockStepWidth = LockWidth + 2;
  localparam int unsigned LockFreqStepWidth = LockFreqWidth + 2;
  localparam int unsigned PhaseCompareWidth = LockWidth + 10;

  localparam logic signed [IntegratorWidth-1:0] IntegratorMax = {
    1'b0, {(IntegratorWidth - 1) {1'b1}}
  };
  localparam logic signed [IntegratorWidth-1:0] IntegratorMin = {
    1'b1, {(IntegratorWidth - 1) {1'b0}}
  };
  localparam logic signed [WordWidth-1:0] WordMax = {1'b0, {(WordWidth - 1) {1'b1}}};
  localparam logic [LockCountWidth-1:0] CountMax = '1;

  // ===========================================================================
  // CORDIC
  // ===========================================================================
  // Two iterations per stage behind an input stage, and an output stage that
  // rounds the angle
  localparam int unsigned CordicStepsPerStage = 2;
  localparam int unsigned CordicStages = CordicSteps / CordicStepsPerStage;
  localparam int unsigned CordicLatency = CordicStages + 2;

  // A[i] = floor(2^20 atan(2^-i) / (2 pi) + 0.5)
  localparam logic [CordicAngleWidth-1:0] CordicAngle[CordicSteps] = '{
      20'd131072,
      20'd77376,
      20'd40884,
      20'd20753,
      20'd10417,
      20'd5213,
      20'd2607,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41,
      20'd20,
      20'd10,
      20'd5
  };

  localparam logic [CordicAngleWidth-1:0] CordicHalfCycle = 20'h8_0000;
  localparam logic [CordicAngleWidth-1:0] CordicRound = 20'd8;

  // ===========================================================================
  // Loop state of one channel
  // ===========================================================================
  typedef struct packed {
    logic signed [IntegratorWidth-1:0] a;
    logic signed [IntegratorWidth-1:0] v;
    logic signed [IntegratorWidth-1:0] u;
    logic signed [LockWidth-1:0]       ld;
    logic [LockWidth-1:0]              lp;
    logic [LockFreqWidth-1:0]          lf;
    logic                              stage;
    logic [LockCountWidth-1:0]         cp;
    logic [LockCountWidth-1:0]         cd;
    logic [LockCountWidth-1:0]         cl;
    logic                              lost;
    logic signed [AccWidth-1:0]        prompt_i;
    logic signed [AccWidth-1:0]        prompt_q;
    logic [NWidth-1:0]                 prompt_n;
    logic                              prompt_valid;
  } loop_state_t;

  localparam int unsigned LoopStateWidth = $bits(loop_state_t);

  // A queue entry of kind dump, as held for its update
  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    sums_t                   sums;
    logic [CorrCount-1:0]    saturated;
    dump_info_t              info;
  } dump_entry_t;

  // ===========================================================================
  // Update schedule
  // ===========================================================================
  // Step 0 is the cycle after the pop, when the state read returns. Every
  // step below is fixed, so each result is read at a known step.
  localparam int unsigned StepWidth = 6;

  typedef logic [StepWidth-1:0] step_t;

  // Load, normalization and CORDIC issue
  localparam step_t StepLoad = 6'd0;
  localparam step_t StepScale = 6'd1;
  localparam step_t StepNorm = 6'd2;
  localparam step_t StepIssueP = 6'd3;
  localparam step_t StepIssueE = 6'd4;
  localparam step_t StepIssueL = 6'd5;
  localparam step_t StepFllNorm = 6'd6;
  localparam step_t StepIssueF = 6'd7;

  // CORDIC results
  localparam step_t StepAngleP = StepIssueP + step_t'(CordicLatency);
  localparam step_t StepMagE = StepIssueE + step_t'(CordicLatency);
  localparam step_t StepMagL = StepIssueL + step_t'(CordicLatency);
  localparam step_t StepAngleF = StepIssueF + step_t'(CordicLatency);

  // DLL ratio, one quotient bit a step
  localparam step_t StepDivide = StepMagL + 6'd1;
  localparam step_t StepDllSign = StepDivide + step_t'(QuotientWidth);

  // Lock detectors and stage machine
  localparam step_t StepFreqDiff = StepAngleF + 6'd1;
  localparam step_t StepFreqUpdate = StepFreqDiff + 6'd1;
  localparam step_t StepFreqLock = StepFreqUpdate + 6'd1;
  localparam step_t StepStage = StepFreqLock + 6'd1;

  // Filter terms, each read two steps after its issue
  localparam step_t TermLatency = 6'd2;
  localparam step_t StepTermK3p = StepAngleP + 6'd1;
  localparam step_t StepTermK2p = StepTermK3p + 6'd1;
  localparam step_t StepTermK1p = StepTermK2p + 6'd1;
  localparam step_t StepTermK2f = StepAngleF + 6'd1;
  localparam step_t StepTermK1f = StepTermK2f + 6'd1;
  localparam step_t StepTermK2d = StepDllSign + 6'd1;
  localparam step_t StepTermK1d = StepTermK2d + 6'd1;

  // Filter lines, a low and a high half step each
  localparam step_t StepLineA = StepTermK2f + TermLatency;
  localparam step_t StepLineV = StepLineA + 6'd2;
  localparam step_t StepLineW = StepLineV + 6'd2;
  localparam step_t StepRoundW = StepLineW + 6'd2;
  localparam step_t StepLineU = StepTermK2d + TermLatency;
  localparam step_t StepLineC = StepLineU + 6'd2;
  localparam step_t StepRoundV = StepLineC + 6'd2;

  localparam step_t StepWrite = StepRoundV + 6'd1;

  function automatic logic step_at(input logic active, input step_t step, input step_t target);
    return active && (step == target);
  endfunction

endpackage
