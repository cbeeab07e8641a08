// =============================================================================
// bba_im_control_pkg.sv : front end register map, fields and checks
// =============================================================================

package bba_im_control_pkg;

  import bba_im_pkg::*;
  import bba_apb_pkg::strobe_mask;
  import bba_apb_pkg::merge_word;

  // Exported, so that every module importing this package sees them
  export bba_apb_pkg::strobe_mask; export bba_apb_pkg::merge_word;

  // ===========================================================================
  // Register words, paddr[9:2]
  // ===========================================================================
  localparam int unsigned StrbWidth = ApbDataWidth / 8;
  localparam int unsigned WordIndexWidth = ApbAddrWidth - 2;

  typedef logic [WordIndexWidth-1:0] word_t;

  localparam word_t WordId = 8'd0;
  localparam word_t WordStatus = 8'd1;
  localparam word_t WordIrqStatus = 8'd2;
  localparam word_t WordIrqEnable = 8'd3;
  localparam word_t WordCommit = 8'd4;
  localparam word_t WordSampleCount = 8'd5;
  localparam word_t WordMissedCount = 8'd6;

  localparam word_t WordBlankCtrl = 8'd16;
  localparam word_t WordBlankThreshold = 8'd17;
  localparam word_t WordBlankAbsolute = 8'd18;
  localparam word_t WordBlankPost = 8'd19;
  localparam word_t WordAgcCtrl = 8'd20;
  localparam word_t WordAgcTarget = 8'd21;
  localparam word_t WordGain = 8'd22;
  localparam word_t WordGainMin = 8'd23;
  localparam word_t WordGainMax = 8'd24;
  localparam word_t WordMonCtrl = 8'd25;
  localparam word_t WordRestart = 8'd26;

  // Stage k of the notch page holds its words at 4k, 4k + 1 and 4k + 2
  localparam word_t WordNotchBase = 8'd32;
  localparam int unsigned NotchStride = 4;
  localparam int unsigned NotchCtrl = 0;
  localparam int unsigned NotchRatio = 1;
  localparam int unsigned NotchZero = 2;

  localparam word_t WordMonIndex = 8'd64;
  localparam word_t WordMonInPowerLo = 8'd65;
  localparam word_t WordMonInPowerHi = 8'd66;
  localparam word_t WordMonRqPowerLo = 8'd67;
  localparam word_t WordMonRqPowerHi = 8'd68;
  localparam word_t WordMonOutPower = 8'd69;
  localparam word_t WordMonBlanked = 8'd70;
  localparam word_t WordMonPulses = 8'd71;
  localparam word_t WordMonSuspensions = 8'd72;
  localparam word_t WordMonInClips = 8'd73;
  localparam word_t WordMonOutClips = 8'd74;
  localparam word_t WordMonLost = 8'd75;
  localparam word_t WordMonFloor = 8'd76;
  localparam word_t WordMonGain = 8'd77;

  // Stage k of the snapshot page holds its words at 8k to 8k + 4
  localparam word_t WordMonStageBase = 8'd80;
  localparam int unsigned MonStageStride = 8;
  localparam int unsigned MonStageZeroI = 0;
  localparam int unsigned MonStageZeroQ = 1;
  localparam int unsigned MonStageState = 2;
  localparam int unsigned MonStageAvgX = 3;
  localparam int unsigned MonStageAvgY = 4;

  // Transfer decode, registered in the setup cycle
  typedef struct packed {
    logic  mapped;
    logic  read_only;
    word_t word;
  } apb_decode_t;

  // ===========================================================================
  // Register fields
  // ===========================================================================
  // ID
  localparam int unsigned IdVersionLsb = 0;
  localparam int unsigned IdBlockLsb = 16;

  // STATUS
  localparam int unsigned StatusBank = 0;
  localparam int unsigned StatusLockout = 1;
  localparam int unsigned StatusSuspended = 2;
  localparam int unsigned StatusAgcLimit = 3;
  localparam int unsigned StatusEngagedLsb = 4;

  // COMMIT
  localparam int unsigned CommitGo = 0;

  // BLANK_CTRL
  localparam int unsigned BlankEnable = 0;
  localparam int unsigned BlankAbsolute = 1;
  localparam int unsigned BlankFloorShiftLsb = 8;
  localparam int unsigned BlankRunLimitLsb = 16;
  localparam int unsigned BlankPreLsb = 24;

  // AGC_CTRL
  localparam int unsigned AgcAuto = 0;
  localparam int unsigned AgcWindowLsb = 8;
  localparam int unsigned AgcStepLsb = 16;
  localparam int unsigned AgcLevelLsb = 24;

  // GAIN, GAIN_MIN, GAIN_MAX and MON_GAIN
  localparam int unsigned GainMantissaLsb = 0;
  localparam int unsigned GainShiftLsb = 16;

  // RESTART
  localparam int unsigned RestartStageLsb = 0;
  localparam int unsigned RestartAgc = 4;

  // NOTCH_CTRL, NOTCH_RATIO and NOTCH_ZERO
  localparam int unsigned NotchModeLsb = 0;
  localparam int unsigned NotchWidthLsb = 4;
  localparam int unsigned NotchStepLsb = 8;
  localparam int unsigned NotchAverageLsb = 16;
  localparam int unsigned NotchEngageLsb = 0;
  localparam int unsigned NotchReleaseLsb = 16;
  localparam int unsigned NotchRealLsb = 0;
  localparam int unsigned NotchImagLsb = 16;

  // MON_STAGE
  localparam int unsigned MonStageModeLsb = 0;
  localparam int unsigned MonStageEngaged = 4;

  // ===========================================================================
  // Ranges
  // ===========================================================================
  localparam int unsigned MonWindowFieldWidth = ShiftFieldWidth;
  localparam int unsigned AgcLevelMin = 1;
  localparam int unsigned NotchStepMin = 1;
  localparam logic [ModeWidth-1:0] ModeUnused = 2'd3;

  // A seed zero may lie on the unit circle
  localparam int unsigned SeedSquareWidth = 2 * SeedWidth;
  localparam logic [SeedSquareWidth-1:0] SeedSquareMax = 1 << (2 * SeedFracWidth);

  // ===========================================================================
  // Reset values
  // ===========================================================================
  localparam gain_t GainMinReset = '{mantissa: 16'h8000, shift: 5'd31};
  localparam gain_t GainMaxReset = '{mantissa: 16'h8000, shift: 5'd9};

  localparam blank_cfg_t BlankReset = '{
      enable: 1'b0,
      absolute: 1'b0,
      floor_shift: 5'd10,
      run_limit: 5'd12,
      pre: 4'd2,
      post: 10'd32,
      factor: 16'h0800,
      level: '0
  };

  localparam notch_cfg_t NotchReset = '{
      mode: ModeOff,
      width: 4'd6,
      step: 4'd6,
      average: 5'd8,
      engage: 16'h0180,
      release_ratio: 16'h0140,
      zero_i: '0,
      zero_q: '0
  };

  localparam agc_cfg_t AgcReset = '{
      auto_gain: 1'b1,
      window: 5'd10,
      step: 4'd5,
      level: 3'd4,
      target: 16'h3753,
      gain: GainReset,
      gain_min: GainMinReset,
      gain_max: GainMaxReset
  };

  localparam bank_t BankReset = '{
      blank: BlankReset,
      notch: {StageCount{NotchReset}},
      agc: AgcReset,
      mon_window: 5'd16
  };

  // ===========================================================================
  // Address decode
  // ===========================================================================
  function automatic logic notch_word(input word_t word);
    return word >= WordNotchBase && word < WordNotchBase + word_t'(StageCount * NotchStride)
           && word[1:0] <= 2'(NotchZero);
  endfunction

  function automatic logic mon_stage_word(input word_t word);
    word_t offset;
    offset = word - WordMonStageBase;
    return word >= WordMonStageBase
           && offset < word_t'(StageCount * MonStageStride)
           && offset[2:0] <= 3'(MonStageAvgY);
  endfunction

  function automatic apb_decode_t decode_address(input logic [ApbAddrWidth-1:0] addr);
    apb_decode_t decode;
    logic        staging;
    logic        read_only;
    word_t       word;

    word = addr[ApbAddrWidth-1:2];
    staging = (word >= WordBlankCtrl && word <= WordRestart) || notch_word(word);
    read_only = word == WordId || word == WordStatus || word == WordSampleCount
                || word == WordMissedCount || (word >= WordMonIndex && word <= WordMonGain)
                || mon_stage_word(word);

    decode.word = word;
    decode.read_only = read_only;
    decode.mapped = addr[1:0] == 2'b00
                    && (read_only || staging || word == WordIrqStatus || word == WordIrqEnable
                        || word == WordCommit);
    return decode;
  endfunction

  // ===========================================================================
  // Register words
  // ===========================================================================
  // The word helpers take whole words and read only a few of their bits
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [ApbDataWidth-1:0] gain_word(input gain_t gain);
    logic [ApbDataWidth-1:0] word;
    word                                 = '0;
    word[GainMantissaLsb+:MantissaWidth] = gain.mantissa;
    word[GainShiftLsb+:GainShiftWidth]   = gain.shift;
    return word;
  endfunction

  function automatic gain_t gain_from_word(input logic [ApbDataWidth-1:0] word);
    gain_t gain;
    gain.mantissa = word[GainMantissaLsb+:MantissaWidth];
    gain.shift    = word[GainShiftLsb+:GainShiftWidth];
    return gain;
  endfunction

  function automatic logic gain_in_range(input logic [ApbDataWidth-1:0] word);
    return word[GainMantissaLsb+MantissaWidth-1];
  endfunction

  function automatic logic field_in_range(input logic [ShiftFieldWidth-1:0] value,
                                          input int unsigned low, input int unsigned high);
    return 32'(value) >= low && 32'(value) <= high;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
