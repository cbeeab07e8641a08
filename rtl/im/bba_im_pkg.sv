// =============================================================================
// bba_im_pkg.sv : front end widths, settings and unit interfaces
// =============================================================================

package bba_im_pkg;

  // ===========================================================================
  // Schedule and streams
  // ===========================================================================
  localparam int unsigned SweepCycles = 24;
  localparam int unsigned SlotWidth = 5;
  localparam int unsigned InputWidth = 12;
  localparam int unsigned OutputWidth = 4;
  localparam int unsigned SampleCountWidth = 32;
  localparam int unsigned InputFifoDepth = 4;
  localparam int unsigned LostWidth = 5;
  localparam int unsigned ClipCountWidth = 2;
  localparam int unsigned DelaySweeps = 16;

  // Cycles from the first cycle of a sample's sweep to each hand-over
  localparam int unsigned NotchEntryCycle = DelaySweeps * SweepCycles;
  localparam int unsigned RequantSteps = 8;
  localparam int unsigned RequantEntryCycle = NotchEntryCycle + SweepCycles;
  localparam int unsigned LatencyCycles = RequantEntryCycle + RequantSteps;
  localparam int unsigned LockoutCycles = 576;
  localparam int unsigned LockoutWidth = 10;

  // ===========================================================================
  // Pulse blanker
  // ===========================================================================
  localparam int unsigned PowerWidth = 24;
  localparam int unsigned FloorFracWidth = 16;
  localparam int unsigned FloorWidth = PowerWidth + FloorFracWidth;
  localparam int unsigned FactorWidth = 16;
  localparam int unsigned FactorFracWidth = 8;
  localparam int unsigned AbsoluteWidth = 24;
  localparam int unsigned ShiftFieldWidth = 5;
  localparam int unsigned PreWidth = 4;
  localparam int unsigned PostWidth = 10;
  localparam int unsigned FloorShiftMin = 4;
  localparam int unsigned FloorShiftMax = 16;
  localparam int unsigned RunLimitMin = 8;
  localparam int unsigned RunLimitMax = 16;
  localparam logic [FactorWidth-1:0] FactorMin = 16'h0400;

  // ===========================================================================
  // Notch stages
  // ===========================================================================
  localparam int unsigned StageCount = 4;
  localparam int unsigned StageWidth = 18;
  localparam int unsigned AccWidth = 24;
  localparam int unsigned ZeroWidth = 24;
  localparam int unsigned ZeroFracWidth = 22;
  localparam int unsigned SeedWidth = 16;
  localparam int unsigned SeedFracWidth = 14;
  localparam int unsigned SeedShift = ZeroFracWidth - SeedFracWidth;
  localparam int unsigned ShrinkShift = 16;
  localparam int unsigned AvgFracWidth = 16;
  localparam int unsigned StagePowerWidth = 36;
  localparam int unsigned AvgWidth = StagePowerWidth + AvgFracWidth;
  localparam int unsigned AccPowerWidth = 48;
  localparam int unsigned AccAvgWidth = AccPowerWidth + AvgFracWidth;
  localparam int unsigned RatioWidth = 16;
  localparam int unsigned RatioFracWidth = 8;
  localparam int unsigned WarmWidth = 19;
  localparam int unsigned ModeWidth = 2;
  localparam int unsigned WidthFieldWidth = 4;
  localparam int unsigned StepFieldWidth = 4;
  localparam int unsigned NotchWidthMin = 2;
  localparam int unsigned NotchWidthMax = 8;
  localparam int unsigned AverageMin = 4;
  localparam int unsigned AverageMax = 16;
  localparam logic [RatioWidth-1:0] RatioMin = 16'h0100;

  // ===========================================================================
  // Requantizer and AGC
  // ===========================================================================
  localparam int unsigned MantissaWidth = 16;
  localparam int unsigned GainShiftWidth = 5;
  localparam int unsigned LevelWidth = 3;
  localparam int unsigned AgcStepWidth = 4;
  localparam int unsigned TargetWidth = 16;
  localparam int unsigned AgcWindowMin = 6;
  localparam int unsigned AgcWindowMax = 16;
  localparam int unsigned AgcStepMin = 2;
  localparam int unsigned AgcStepMax = 10;
  localparam int signed OutputMax = 7;
  localparam int unsigned RqPowerWidth = 36;
  localparam int unsigned OutPowerWidth = 7;

  // ===========================================================================
  // Monitor
  // ===========================================================================
  localparam int unsigned MonWindowMin = 10;
  localparam int unsigned MonWindowMax = 24;
  localparam int unsigned WindowCountWidth = 25;
  localparam int unsigned InPowerSumWidth = 48;
  localparam int unsigned RqPowerSumWidth = 64;
  localparam int unsigned CountWidth = 32;

  // ===========================================================================
  // Registers
  // ===========================================================================
  localparam int unsigned ApbAddrWidth = 10;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned ApbStrbWidth = ApbDataWidth / 8;
  localparam int unsigned ApbProtWidth = 3;
  localparam logic [15:0] BlockId = 16'hBBA2;
  localparam logic [7:0] Version = 8'h10;
  localparam int unsigned IrqCount = 9;

  // ===========================================================================
  // Settings of one bank
  // ===========================================================================
  typedef enum logic [ModeWidth-1:0] {
    ModeOff  = 2'd0,
    ModeOn   = 2'd1,
    ModeAuto = 2'd2
  } notch_mode_e;

  typedef struct packed {
    logic                       enable;
    logic                       absolute;
    logic [ShiftFieldWidth-1:0] floor_shift;
    logic [ShiftFieldWidth-1:0] run_limit;
    logic [PreWidth-1:0]        pre;
    logic [PostWidth-1:0]       post;
    logic [FactorWidth-1:0]     factor;
    logic [AbsoluteWidth-1:0]   level;
  } blank_cfg_t;

  typedef struct packed {
    notch_mode_e                 mode;
    logic [WidthFieldWidth-1:0]  width;
    logic [StepFieldWidth-1:0]   step;
    logic [ShiftFieldWidth-1:0]  average;
    logic [RatioWidth-1:0]       engage;
    logic [RatioWidth-1:0]       release_ratio;
    logic signed [SeedWidth-1:0] zero_i;
    logic signed [SeedWidth-1:0] zero_q;
  } notch_cfg_t;

  typedef struct packed {
    logic [MantissaWidth-1:0]  mantissa;
    logic [GainShiftWidth-1:0] shift;
  } gain_t;

  // Reset gain 1.0 x 2^-15, loaded by the AGC restart as well
  localparam gain_t GainReset = '{
      mantissa: {1'b1, {(MantissaWidth - 1) {1'b0}}},
      shift: GainShiftWidth'(15)
  };

  typedef struct packed {
    logic                       auto_gain;
    logic [ShiftFieldWidth-1:0] window;
    logic [AgcStepWidth-1:0]    step;
    logic [LevelWidth-1:0]      level;
    logic [TargetWidth-1:0]     target;
    gain_t                      gain;
    gain_t                      gain_min;
    gain_t                      gain_max;
  } agc_cfg_t;

  typedef struct packed {
    blank_cfg_t                  blank;
    notch_cfg_t [StageCount-1:0] notch;
    agc_cfg_t                    agc;
    logic [ShiftFieldWidth-1:0]  mon_window;
  } bank_t;

  typedef struct packed {
    logic                  agc;
    logic [StageCount-1:0] stage;
  } restart_t;

  // ===========================================================================
  // Sample tags, fixed at the ingress
  // ===========================================================================
  typedef struct packed {
    logic                      bank;
    restart_t                  restart;
    logic [LostWidth-1:0]      lost;
    logic [ClipCountWidth-1:0] clips;
    logic                      window_last;
  } tag_t;

  // ===========================================================================
  // Ingress to blanker: held for the 24 cycles of a sweep, slot 0 first
  // ===========================================================================
  typedef struct packed {
    logic                         valid;
    logic [SlotWidth-1:0]         slot;
    tag_t                         tag;
    logic signed [InputWidth-1:0] i;
    logic signed [InputWidth-1:0] q;
  } sweep_t;

  // ===========================================================================
  // Blanker to notch bank: one cycle, NotchEntryCycle after the sweep start
  // ===========================================================================
  typedef struct packed {
    logic                         valid;
    tag_t                         tag;
    logic                         blank;
    logic                         suspended;
    logic                         suspension_start;
    logic [PowerWidth-1:0]        power;
    logic signed [InputWidth-1:0] i;
    logic signed [InputWidth-1:0] q;
  } blank_sample_t;

  // ===========================================================================
  // Notch bank to requantizer: one cycle, RequantEntryCycle after the start
  // ===========================================================================
  typedef struct packed {
    logic                         valid;
    tag_t                         tag;
    logic                         blank;
    logic                         suspended;
    logic                         suspension_start;
    logic [PowerWidth-1:0]        power;
    logic [StageCount-1:0]        engaged;
    logic [StageCount-1:0]        change;
    logic signed [StageWidth-1:0] i;
    logic signed [StageWidth-1:0] q;
  } notch_sample_t;

  // Stage state after a window's last sample
  typedef struct packed {
    logic signed [ZeroWidth-1:0] zero_i;
    logic signed [ZeroWidth-1:0] zero_q;
    notch_mode_e                 mode;
    logic                        engaged;
    logic [CountWidth-1:0]       avg_x;
    logic [CountWidth-1:0]       avg_y;
  } stage_snapshot_t;

  // ===========================================================================
  // Requantizer to monitor: one cycle, the output cycle of the sample
  // ===========================================================================
  typedef struct packed {
    logic                      valid;
    tag_t                      tag;
    logic                      blank;
    logic                      suspended;
    logic                      suspension_start;
    logic [PowerWidth-1:0]     in_power;
    logic [RqPowerWidth-1:0]   rq_power;
    logic [OutPowerWidth-1:0]  out_power;
    logic [ClipCountWidth-1:0] out_clips;
    logic [StageCount-1:0]     engaged;
    logic [StageCount-1:0]     change;
    logic                      agc_limit;
    logic                      agc_limit_event;
    gain_t                     gain;
  } out_sample_t;

  // ===========================================================================
  // Monitor to control
  // ===========================================================================
  typedef struct packed {
    logic [CountWidth-1:0]            index;
    logic [InPowerSumWidth-1:0]       in_power;
    logic [RqPowerSumWidth-1:0]       rq_power;
    logic [CountWidth-1:0]            out_power;
    logic [CountWidth-1:0]            blanked;
    logic [CountWidth-1:0]            pulses;
    logic [CountWidth-1:0]            suspensions;
    logic [CountWidth-1:0]            in_clips;
    logic [CountWidth-1:0]            out_clips;
    logic [CountWidth-1:0]            lost;
    logic [PowerWidth-1:0]            floor_level;
    gain_t                            gain;
    stage_snapshot_t [StageCount-1:0] stage;
  } snapshot_t;

  // Events of the output cycle, set into IRQ_STATUS at its end
  typedef struct packed {
    logic                  published;
    logic                  missed;
    logic                  suspension;
    logic [StageCount-1:0] change;
    logic                  agc_limit;
  } monitor_events_t;

  // Live STATUS fields after the last output sample
  typedef struct packed {
    logic                  suspended;
    logic                  agc_limit;
    logic [StageCount-1:0] engaged;
  } live_status_t;

  // ===========================================================================
  // Interrupt bits of IRQ_STATUS and IRQ_ENABLE
  // ===========================================================================
  localparam int unsigned IrqWindow = 0;
  localparam int unsigned IrqMissed = 1;
  localparam int unsigned IrqLost = 2;
  localparam int unsigned IrqSuspension = 3;
  localparam int unsigned IrqChange = 4;
  localparam int unsigned IrqAgcLimit = 8;

endpackage
