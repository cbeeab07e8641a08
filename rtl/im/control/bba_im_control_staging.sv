// =============================================================================
// bba_im_control_staging.sv : staging registers and their range checks
// =============================================================================

module bba_im_control_staging
  import bba_im_pkg::*;
  import bba_im_control_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     apb_capture_i,
    input word_t                    apb_word_i,
    input logic                     apb_write_i,
    input logic  [ApbDataWidth-1:0] apb_wdata_i,
    input logic  [ApbDataWidth-1:0] apb_mask_i,

    input logic banks_staging_commit_i,

    output bank_t                       staging_bank_o,
    output restart_t                    staging_restart_o,
    output logic                        staging_refused_o,
    output logic     [ApbDataWidth-1:0] staging_read_o
);

  // ===========================================================================
  // Register words
  // ===========================================================================
  bank_t    staging_q;
  restart_t restart_q;

  function automatic word_t notch_word_of(input int unsigned stage, input int unsigned register);
    return WordNotchBase + word_t'(stage * NotchStride + register);
  endfunction

  function automatic logic [ApbDataWidth-1:0] staging_word(
      input bank_t bank, input restart_t restart, input word_t word);
    logic [ApbDataWidth-1:0] value;
    value = '0;
    case (word)
      WordBlankCtrl: begin
        value[BlankEnable]                         = bank.blank.enable;
        value[BlankAbsolute]                       = bank.blank.absolute;
        value[BlankFloorShiftLsb+:ShiftFieldWidth] = bank.blank.floor_shift;
        value[BlankRunLimitLsb+:ShiftFieldWidth]   = bank.blank.run_limit;
        value[BlankPreLsb+:PreWidth]               = bank.blank.pre;
      end
      WordBlankThreshold: value[FactorWidth-1:0] = bank.blank.factor;
      WordBlankAbsolute:  value[AbsoluteWidth-1:0] = bank.blank.level;
      WordBlankPost:      value[PostWidth-1:0] = bank.blank.post;
      WordAgcCtrl: begin
        value[AgcAuto]                       = bank.agc.auto_gain;
        value[AgcWindowLsb+:ShiftFieldWidth] = bank.agc.window;
        value[AgcStepLsb+:AgcStepWidth]      = bank.agc.step;
        value[AgcLevelLsb+:LevelWidth]       = bank.agc.level;
      end
      WordAgcTarget:      value[TargetWidth-1:0] = bank.agc.target;
      WordGain:           value = gain_word(bank.agc.gain);
      WordGainMin:        value = gain_word(bank.agc.gain_min);
      WordGainMax:        value = gain_word(bank.agc.gain_max);
      WordMonCtrl:        value[MonWindowFieldWidth-1:0] = bank.mon_window;
      WordRestart: begin
        value[RestartStageLsb+:StageCount] = restart.stage;
        value[RestartAgc]                  = restart.agc;
      end
      default:            ;
    endcase

    for (int unsigned stage = 0; stage < StageCount; stage++) begin
      if (word == notch_word_of(stage, NotchCtrl)) begin
        value[NotchModeLsb+:ModeWidth]          = bank.notch[stage].mode;
        value[NotchWidthLsb+:WidthFieldWidth]   = bank.notch[stage].width;
        value[NotchStepLsb+:StepFieldWidth]     = bank.notch[stage].step;
        value[NotchAverageLsb+:ShiftFieldWidth] = bank.notch[stage].average;
      end
      if (word == notch_word_of(stage, NotchRatio)) begin
        value[NotchEngageLsb+:RatioWidth]  = bank.notch[stage].engage;
        value[NotchReleaseLsb+:RatioWidth] = bank.notch[stage].release_ratio;
      end
      if (word == notch_word_of(stage, NotchZero)) begin
        value[NotchRealLsb+:SeedWidth] = bank.notch[stage].zero_i;
        value[NotchImagLsb+:SeedWidth] = bank.notch[stage].zero_q;
      end
    end
    return value;
  endfunction

  // ===========================================================================
  // Range checks on the value merged in the setup cycle
  // ===========================================================================
  // The setup cycle carries the address and pwdata of the access cycle, and
  // the staging registers change only in access cycles, so the merged value
  // is taken one cycle early and only the field checks sit in front of
  // PSLVERR. The word is data and is loaded in every setup cycle, those in
  // the reset included, so it has no reset.
  logic [ApbDataWidth-1:0] merged;
  logic [ApbDataWidth-1:0] setup_merged_q;
  logic                    setup_in_range;

  assign merged = merge_word(
      staging_word(staging_q, restart_q, apb_word_i), apb_wdata_i, apb_mask_i
  );

  always_ff @(posedge clk_i) begin
    if (apb_capture_i) begin
      setup_merged_q <= merged;
    end
  end

  // Field checks, each read at the field's place in its own register
  logic floor_shift_ok;
  logic run_limit_ok;
  logic factor_ok;
  logic agc_window_ok;
  logic agc_step_ok;
  logic agc_level_ok;
  logic mon_window_ok;
  logic mode_ok;
  logic width_ok;
  logic step_ok;
  logic average_ok;
  logic ratios_ok;

  assign floor_shift_ok = field_in_range(
      setup_merged_q[BlankFloorShiftLsb+:ShiftFieldWidth], FloorShiftMin, FloorShiftMax
  );
  assign run_limit_ok = field_in_range(
      setup_merged_q[BlankRunLimitLsb+:ShiftFieldWidth], RunLimitMin, RunLimitMax
  );
  assign factor_ok = setup_merged_q[FactorWidth-1:0] >= FactorMin;
  assign agc_window_ok = field_in_range(
      setup_merged_q[AgcWindowLsb+:ShiftFieldWidth], AgcWindowMin, AgcWindowMax
  );
  assign agc_step_ok = field_in_range(
      ShiftFieldWidth'(setup_merged_q[AgcStepLsb+:AgcStepWidth]), AgcStepMin, AgcStepMax
  );
  assign agc_level_ok = setup_merged_q[AgcLevelLsb+:LevelWidth] >= LevelWidth'(AgcLevelMin);
  assign mon_window_ok = field_in_range(
      setup_merged_q[MonWindowFieldWidth-1:0], MonWindowMin, MonWindowMax
  );
  assign mode_ok = setup_merged_q[NotchModeLsb+:ModeWidth] != ModeUnused;
  assign width_ok = field_in_range(
      ShiftFieldWidth'(setup_merged_q[NotchWidthLsb+:WidthFieldWidth]), NotchWidthMin, NotchWidthMax
  );
  assign step_ok = setup_merged_q[NotchStepLsb+:StepFieldWidth] >= StepFieldWidth'(NotchStepMin);
  assign average_ok = field_in_range(
      setup_merged_q[NotchAverageLsb+:ShiftFieldWidth], AverageMin, AverageMax
  );
  assign ratios_ok = setup_merged_q[NotchEngageLsb+:RatioWidth] >= RatioMin
                     && setup_merged_q[NotchReleaseLsb+:RatioWidth] >= RatioMin;

  always_comb begin
    case (apb_word_i)
      WordBlankCtrl: setup_in_range = floor_shift_ok && run_limit_ok;
      WordBlankThreshold: setup_in_range = factor_ok;
      WordAgcCtrl: setup_in_range = agc_window_ok && agc_step_ok && agc_level_ok;
      WordGain, WordGainMin, WordGainMax: setup_in_range = gain_in_range(setup_merged_q);
      WordMonCtrl: setup_in_range = mon_window_ok;
      default: setup_in_range = 1'b1;
    endcase

    for (int unsigned stage = 0; stage < StageCount; stage++) begin
      if (apb_word_i == notch_word_of(stage, NotchCtrl)) begin
        setup_in_range = mode_ok && width_ok && step_ok && average_ok;
      end
      if (apb_word_i == notch_word_of(stage, NotchRatio)) begin
        setup_in_range = ratios_ok;
      end
    end
  end

  // ===========================================================================
  // Seed zero radius
  // ===========================================================================
  // |z0|^2 of a 16-bit seed is split into 8-bit products in the setup cycle:
  // with each part v = 2^8 h + l, v^2 = 2^16 h^2 + 2^9 h l + l^2. The access
  // cycle adds the six products and compares, so no 16 x 16 square sits in
  // front of PSLVERR. The products are data, loaded like the merged word.
  localparam int unsigned HalfWidth = SeedWidth / 2;
  localparam int unsigned HalfSquareWidth = 2 * HalfWidth;
  localparam int unsigned CrossWidth = 2 * HalfWidth + 1;
  localparam int unsigned SumWidth = SeedSquareWidth + 2;

  logic                                         zero_word;
  logic [ApbDataWidth-1:0]                      setup_zero_merged;
  logic [             1:0][      SeedWidth-1:0] setup_parts;
  logic [             1:0][HalfSquareWidth-1:0] high_square_q;
  logic [             1:0][     CrossWidth-1:0] cross_q;
  logic [             1:0][HalfSquareWidth-1:0] low_square_q;

  always_comb begin
    zero_word         = 1'b0;
    setup_zero_merged = '0;
    for (int unsigned stage = 0; stage < StageCount; stage++) begin
      if (apb_word_i == notch_word_of(stage, NotchZero)) begin
        zero_word = 1'b1;
        setup_zero_merged = merge_word({staging_q.notch[stage].zero_q,
                                        staging_q.notch[stage].zero_i}, apb_wdata_i, apb_mask_i);
      end
    end
  end

  assign setup_parts[0] = setup_zero_merged[NotchRealLsb+:SeedWidth];
  assign setup_parts[1] = setup_zero_merged[NotchImagLsb+:SeedWidth];

  for (genvar part = 0; part < 2; part++) begin : g_part
    logic signed [HalfWidth-1:0] high;
    logic        [HalfWidth-1:0] low;

    assign high = setup_parts[part][SeedWidth-1:HalfWidth];
    assign low  = setup_parts[part][HalfWidth-1:0];

    always_ff @(posedge clk_i) begin
      if (apb_capture_i) begin
        high_square_q[part] <= HalfSquareWidth'(high * high);
        cross_q[part]       <= high * $signed({1'b0, low});
        low_square_q[part]  <= low * low;
      end
    end
  end

  logic signed [SumWidth-1:0] high_sum;
  logic signed [SumWidth-1:0] cross_sum;
  logic signed [SumWidth-1:0] low_sum;
  logic signed [SumWidth-1:0] zero_square;

  assign high_sum = $signed(SumWidth'(high_square_q[0]) + SumWidth'(high_square_q[1]));
  assign cross_sum = SumWidth'($signed(cross_q[0])) + SumWidth'($signed(cross_q[1]));
  assign low_sum = $signed(SumWidth'(low_square_q[0]) + SumWidth'(low_square_q[1]));
  assign zero_square = (high_sum <<< (2 * HalfWidth)) + (cross_sum <<< (HalfWidth + 1)) + low_sum;

  assign staging_refused_o = !setup_in_range || (zero_word && zero_square > $signed(
      SumWidth'(SeedSquareMax)
  ));

  // ===========================================================================
  // Staging writes
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q <= BankReset;
    end else if (apb_write_i) begin
      case (apb_word_i)
        WordBlankCtrl: begin
          staging_q.blank.enable      <= merged[BlankEnable];
          staging_q.blank.absolute    <= merged[BlankAbsolute];
          staging_q.blank.floor_shift <= merged[BlankFloorShiftLsb+:ShiftFieldWidth];
          staging_q.blank.run_limit   <= merged[BlankRunLimitLsb+:ShiftFieldWidth];
          staging_q.blank.pre         <= merged[BlankPreLsb+:PreWidth];
        end
        WordBlankThreshold: staging_q.blank.factor <= merged[FactorWidth-1:0];
        WordBlankAbsolute:  staging_q.blank.level <= merged[AbsoluteWidth-1:0];
        WordBlankPost:      staging_q.blank.post <= merged[PostWidth-1:0];
        WordAgcCtrl: begin
          staging_q.agc.auto_gain <= merged[AgcAuto];
          staging_q.agc.window    <= merged[AgcWindowLsb+:ShiftFieldWidth];
          staging_q.agc.step      <= merged[AgcStepLsb+:AgcStepWidth];
          staging_q.agc.level     <= merged[AgcLevelLsb+:LevelWidth];
        end
        WordAgcTarget:      staging_q.agc.target <= merged[TargetWidth-1:0];
        WordGain:           staging_q.agc.gain <= gain_from_word(merged);
        WordGainMin:        staging_q.agc.gain_min <= gain_from_word(merged);
        WordGainMax:        staging_q.agc.gain_max <= gain_from_word(merged);
        WordMonCtrl:        staging_q.mon_window <= merged[MonWindowFieldWidth-1:0];
        default:            ;
      endcase

      for (int unsigned stage = 0; stage < StageCount; stage++) begin
        if (apb_word_i == notch_word_of(stage, NotchCtrl)) begin
          staging_q.notch[stage].mode    <= notch_mode_e'(merged[NotchModeLsb+:ModeWidth]);
          staging_q.notch[stage].width   <= merged[NotchWidthLsb+:WidthFieldWidth];
          staging_q.notch[stage].step    <= merged[NotchStepLsb+:StepFieldWidth];
          staging_q.notch[stage].average <= merged[NotchAverageLsb+:ShiftFieldWidth];
        end
        if (apb_word_i == notch_word_of(stage, NotchRatio)) begin
          staging_q.notch[stage].engage        <= merged[NotchEngageLsb+:RatioWidth];
          staging_q.notch[stage].release_ratio <= merged[NotchReleaseLsb+:RatioWidth];
        end
        if (apb_word_i == notch_word_of(stage, NotchZero)) begin
          staging_q.notch[stage].zero_i <= merged[NotchRealLsb+:SeedWidth];
          staging_q.notch[stage].zero_q <= merged[NotchImagLsb+:SeedWidth];
        end
      end
    end
  end

  // An accepted commit and a RESTART write are separate transfers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= '0;
    end else if (apb_write_i && apb_word_i == WordRestart) begin
      restart_q.stage <= merged[RestartStageLsb+:StageCount];
      restart_q.agc   <= merged[RestartAgc];
    end else if (banks_staging_commit_i) begin
      restart_q <= '0;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign staging_bank_o    = staging_q;
  assign staging_restart_o = restart_q;
  assign staging_read_o    = staging_word(staging_q, restart_q, apb_word_i);

endmodule
