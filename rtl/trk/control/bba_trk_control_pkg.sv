// =============================================================================
// bba_trk_control_pkg.sv : tracking register map, fields and decode
// =============================================================================

package bba_trk_control_pkg;

  import bba_trk_pkg::*;
  import bba_apb_pkg::strobe_mask;
  import bba_apb_pkg::merge_word;

  // Exported, so that every module importing this package sees them
  export bba_apb_pkg::strobe_mask; export bba_apb_pkg::merge_word;

  // ===========================================================================
  // Address pages
  // ===========================================================================
  localparam int unsigned StrbWidth = ApbDataWidth / 8;
  localparam int unsigned WordIndexWidth = 5;
  localparam int unsigned CoeffIndexWidth = 3;

  typedef enum logic [2:0] {
    RegionNone    = 3'd0,
    RegionGlobal  = 3'd1,
    RegionProfile = 3'd2,
    RegionSlot    = 3'd3,
    RegionChannel = 3'd4,
    RegionCode    = 3'd5
  } region_e;

  // Words of the global page, paddr[6:2] below 0x0080
  localparam logic [WordIndexWidth-1:0] WordId = 5'd0;
  localparam logic [WordIndexWidth-1:0] WordStatus = 5'd1;
  localparam logic [WordIndexWidth-1:0] WordIrqEnable = 5'd2;
  localparam logic [WordIndexWidth-1:0] WordSampleCount = 5'd3;
  localparam logic [WordIndexWidth-1:0] WordIfWord = 5'd4;
  localparam logic [WordIndexWidth-1:0] WordRecordStatus = 5'd5;
  localparam logic [WordIndexWidth-1:0] WordWatermark = 5'd6;
  localparam logic [WordIndexWidth-1:0] WordChange = 5'd7;
  localparam logic [WordIndexWidth-1:0] WordActive = 5'd8;
  localparam logic [WordIndexWidth-1:0] WordAidCarrier = 5'd12;
  localparam logic [WordIndexWidth-1:0] WordAidRate = 5'd13;
  localparam logic [WordIndexWidth-1:0] WordAidCode = 5'd14;
  localparam logic [WordIndexWidth-1:0] WordAidTime = 5'd15;
  localparam logic [WordIndexWidth-1:0] WordProfileStage = 5'd16;
  localparam logic [WordIndexWidth-1:0] WordProfileCommit = 5'd23;

  // Registers of a channel block, paddr[5:2]
  typedef enum logic [3:0] {
    ChanRegCommand     = 4'd0,
    ChanRegStatus      = 4'd1,
    ChanRegSetup       = 4'd2,
    ChanRegCodeStart   = 4'd3,
    ChanRegCodeFrac    = 4'd4,
    ChanRegCodeWord    = 4'd5,
    ChanRegRatio       = 4'd6,
    ChanRegSpacing     = 4'd7,
    ChanRegEpoch       = 4'd8,
    ChanRegCarrier     = 4'd9,
    ChanRegRate        = 4'd10,
    ChanRegStartTime   = 4'd11,
    ChanRegLoop        = 4'd12,
    ChanRegLock        = 4'd13,
    ChanRegFreqLevel   = 4'd14,
    ChanRegSignalLevel = 4'd15
  } chan_reg_e;

  typedef struct packed {
    logic                          mapped;
    region_e                       region;
    logic [WordIndexWidth-1:0]     word;
    logic [ProfileWidth-1:0]       profile;
    logic [CoeffIndexWidth-1:0]    coeff;
    logic [SlotWidth-1:0]          slot;
    logic                          slot_sec_code;
    logic [ChannelWidth-1:0]       channel;
    chan_reg_e                     channel_reg;
    logic [CodeWordIndexWidth-1:0] code_word;
  } apb_decode_t;

  // ===========================================================================
  // Register fields
  // ===========================================================================
  // ID
  localparam int unsigned IdChannelsLsb = 0;
  localparam int unsigned IdVersionLsb = 8;
  localparam int unsigned IdBlockLsb = 16;

  // STATUS and IRQ_ENABLE
  localparam int unsigned StatusWatermark = 0;
  localparam int unsigned StatusChannelChange = 1;
  localparam int unsigned StatusRecordDropped = 2;
  localparam int unsigned StatusSampleLost = 3;
  localparam int unsigned StatusInternalError = 4;

  // PROFILE_STAGE and PROFILE
  localparam int unsigned CoeffMantissaLsb = 0;
  localparam int unsigned CoeffShiftLsb = 16;

  // SLOT_CFG
  localparam int unsigned SlotLengthLsb = 0;
  localparam int unsigned SlotSecLengthLsb = 16;

  // CH_COMMAND
  localparam int unsigned CommandStart = 0;
  localparam int unsigned CommandTimed = 1;
  localparam int unsigned CommandStop = 2;
  localparam int unsigned CommandAid = 3;

  // Lead window of CH_START_TIME and AID_TIME. A kept sample can trail the
  // count by 120 while samples are lost, so the top keeps 128 below 2^31.
  localparam int unsigned LeadMargin = 128;
  localparam logic [SampleCountWidth-1:0] LeadMax = (1 << (SampleCountWidth - 1)) - LeadMargin;

  // CH_STATUS
  localparam int unsigned ChanStatusStateLsb = 0;
  localparam int unsigned ChanStatusStage = 2;
  localparam int unsigned ChanStatusPhaseLock = 3;
  localparam int unsigned ChanStatusFreqLock = 4;
  localparam int unsigned ChanStatusSignalLost = 5;
  localparam int unsigned ChanStatusGenerationLsb = 8;

  // CH_SETUP
  localparam int unsigned SetupTagLsb = 0;
  localparam int unsigned SetupSlotLsb = 16;
  localparam int unsigned SetupPilot = 24;

  // CH_CODE_START
  localparam int unsigned CodeStartChipLsb = 0;
  localparam int unsigned CodeStartSecIndexLsb = 16;

  // CH_LOOP
  localparam int unsigned LoopNLsb = 0;
  localparam int unsigned LoopPullProfileLsb = 8;
  localparam int unsigned LoopLockProfileLsb = 12;
  localparam int unsigned LoopAuto = 16;
  localparam int unsigned LoopForceStage = 17;
  localparam int unsigned LoopCarrierOpen = 18;
  localparam int unsigned LoopCodeOpen = 19;
  localparam int unsigned LoopFilterShiftLsb = 24;

  // CH_LOCK
  localparam int unsigned LockPhaseFractionLsb = 0;
  localparam int unsigned LockPromoteLsb = 8;
  localparam int unsigned LockDemoteLsb = 16;

  // Widths of the fields that have no package name
  localparam int unsigned PhaseFractionWidth = 8;
  localparam int unsigned FreqLevelWidth = 16;
  localparam int unsigned WatermarkWidth = RecordCountWidth;

  // ===========================================================================
  // Reset values
  // ===========================================================================
  localparam coeff_t CoeffReset = '{mantissa: '0, shift: '1};

  localparam run_cfg_t RunReset = '{
      n: NWidth'(1),
      pull_profile: '0,
      lock_profile: '0,
      auto_stage: 1'b1,
      force_stage: 1'b0,
      carrier_open: 1'b0,
      code_open: 1'b0,
      filter_shift: '0,
      phase_fraction: '0,
      promote: '0,
      demote: '0,
      freq_level: '0,
      signal_level: '0
  };

  // ===========================================================================
  // Address decode
  // ===========================================================================
  function automatic logic global_word_mapped(input logic [WordIndexWidth-1:0] word);
    return word <= WordActive || (word >= WordAidCarrier && word <= WordProfileCommit);
  endfunction

  function automatic apb_decode_t decode_address(input logic [ApbAddrWidth-1:0] addr,
                                                 input int unsigned channel_count);
    apb_decode_t decode;
    logic        aligned;

    aligned              = addr[1:0] == 2'b00;
    decode.word          = addr[6:2];
    decode.profile       = addr[6:5];
    decode.coeff         = addr[4:2];
    decode.slot          = addr[13] ? addr[12:8] : addr[7:3];
    decode.slot_sec_code = addr[2];
    decode.channel       = addr[10:6];
    decode.channel_reg   = chan_reg_e'(addr[5:2]);
    decode.code_word     = addr[7:2];

    if (addr[13]) begin
      decode.region = RegionCode;
      decode.mapped = aligned;
    end else if (addr[13:11] == 3'b001) begin
      decode.region = RegionChannel;
      decode.mapped = aligned && 32'(addr[10:6]) < channel_count;
    end else if (addr[13:8] == 6'h01) begin
      decode.region = RegionSlot;
      decode.mapped = aligned;
    end else if (addr[13:7] == 7'h01) begin
      decode.region = RegionProfile;
      decode.mapped = aligned && 32'(addr[4:2]) < CoeffCount;
    end else if (addr[13:7] == 7'h00) begin
      decode.region = RegionGlobal;
      decode.mapped = aligned && global_word_mapped(addr[6:2]);
    end else begin
      decode.region = RegionNone;
      decode.mapped = 1'b0;
    end
    return decode;
  endfunction

  function automatic logic is_start_field(input chan_reg_e channel_reg);
    return channel_reg >= ChanRegSetup && channel_reg <= ChanRegStartTime;
  endfunction

  function automatic logic is_stage_word(input logic [WordIndexWidth-1:0] word);
    return word >= WordProfileStage && 32'(word) < 32'(WordProfileStage) + CoeffCount;
  endfunction

  // ===========================================================================
  // Register words
  // ===========================================================================
  // The word helpers take whole structs and pack only a few of their fields
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [ApbDataWidth-1:0] coeff_word(input coeff_t coeff);
    logic [ApbDataWidth-1:0] word;
    word                                  = '0;
    word[CoeffMantissaLsb+:MantissaWidth] = coeff.mantissa;
    word[CoeffShiftLsb+:CoeffShiftWidth]  = coeff.shift;
    return word;
  endfunction

  function automatic coeff_t coeff_from_word(input logic [ApbDataWidth-1:0] word);
    coeff_t coeff;
    coeff.mantissa = word[CoeffMantissaLsb+:MantissaWidth];
    coeff.shift    = word[CoeffShiftLsb+:CoeffShiftWidth];
    return coeff;
  endfunction

  function automatic logic [ApbDataWidth-1:0] slot_cfg_word(input slot_cfg_t slot);
    logic [ApbDataWidth-1:0] word;
    word                                   = '0;
    word[SlotLengthLsb+:ChipWidth]         = slot.length;
    word[SlotSecLengthLsb+:SecLengthWidth] = slot.sec_length;
    return word;
  endfunction

  function automatic logic [ApbDataWidth-1:0] setup_word(input chan_cfg_t cfg);
    logic [ApbDataWidth-1:0] word;
    word                          = '0;
    word[SetupTagLsb+:TagWidth]   = cfg.tag;
    word[SetupSlotLsb+:SlotWidth] = cfg.slot;
    word[SetupPilot]              = cfg.pilot;
    return word;
  endfunction

  function automatic logic [ApbDataWidth-1:0] code_start_word(input chan_cfg_t cfg);
    logic [ApbDataWidth-1:0] word;
    word                                      = '0;
    word[CodeStartChipLsb+:ChipWidth]         = cfg.chip;
    word[CodeStartSecIndexLsb+:SecIndexWidth] = cfg.sec_index;
    return word;
  endfunction

  function automatic logic [ApbDataWidth-1:0] loop_word(input run_cfg_t run);
    logic [ApbDataWidth-1:0] word;
    word                                       = '0;
    word[LoopNLsb+:NWidth]                     = run.n;
    word[LoopPullProfileLsb+:ProfileWidth]     = run.pull_profile;
    word[LoopLockProfileLsb+:ProfileWidth]     = run.lock_profile;
    word[LoopAuto]                             = run.auto_stage;
    word[LoopForceStage]                       = run.force_stage;
    word[LoopCarrierOpen]                      = run.carrier_open;
    word[LoopCodeOpen]                         = run.code_open;
    word[LoopFilterShiftLsb+:FilterShiftWidth] = run.filter_shift;
    return word;
  endfunction

  function automatic logic [ApbDataWidth-1:0] lock_word(input run_cfg_t run);
    logic [ApbDataWidth-1:0] word;
    word                                           = '0;
    word[LockPhaseFractionLsb+:PhaseFractionWidth] = run.phase_fraction;
    word[LockPromoteLsb+:LockCountWidth]           = run.promote;
    word[LockDemoteLsb+:LockCountWidth]            = run.demote;
    return word;
  endfunction

  // Static read words of the first cycle after reset
  function automatic logic [ApbDataWidth-1:0] reset_read_word(input apb_decode_t decode);
    logic [ApbDataWidth-1:0] word;
    word = '0;
    if (decode.region == RegionChannel && decode.channel_reg == ChanRegLoop) begin
      word = loop_word(RunReset);
    end else if (decode.region == RegionProfile || (decode.region == RegionGlobal && is_stage_word(
            decode.word
        ))) begin
      word = coeff_word(CoeffReset);
    end
    return word;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
