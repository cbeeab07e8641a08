// =============================================================================
// bba_trk_control_config.sv : slot, profile, aiding and IF registers
// =============================================================================

module bba_trk_control_config
  import bba_trk_pkg::*;
  import bba_trk_control_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input apb_decode_t                    apb_decode_i,
    input logic                           apb_write_i,
    input logic        [ApbDataWidth-1:0] apb_wdata_i,
    input logic        [ApbDataWidth-1:0] apb_mask_i,

    output slot_cfg_t [       SlotCount-1:0] config_slots_o,
    output profile_t  [    ProfileCount-1:0] config_profiles_o,
    output logic      [       WordWidth-1:0] config_if_word_o,
    output logic      [       WordWidth-1:0] config_aid_carrier_o,
    output logic      [       RateWidth-1:0] config_aid_rate_o,
    output logic      [       WordWidth-1:0] config_aid_code_o,
    output logic      [SampleCountWidth-1:0] config_aid_time_o,
    output logic      [    ApbDataWidth-1:0] config_read_o
);

  // Decode fields of the other pages
  logic unused_decode;
  assign unused_decode = ^apb_decode_i;

  logic global_write;
  logic slot_write;

  assign global_write = apb_write_i && apb_decode_i.region == RegionGlobal;
  assign slot_write   = apb_write_i && apb_decode_i.region == RegionSlot;

  // ===========================================================================
  // IF word and aiding staging
  // ===========================================================================
  logic [       WordWidth-1:0] if_word_q;
  logic [       WordWidth-1:0] aid_carrier_q;
  logic [       RateWidth-1:0] aid_rate_q;
  logic [       WordWidth-1:0] aid_code_q;
  logic [SampleCountWidth-1:0] aid_time_q;
  logic [    ApbDataWidth-1:0] merged_if_word;
  logic [    ApbDataWidth-1:0] merged_aid_carrier;
  logic [    ApbDataWidth-1:0] merged_aid_rate;
  logic [    ApbDataWidth-1:0] merged_aid_code;
  logic [    ApbDataWidth-1:0] merged_aid_time;

  assign merged_if_word     = merge_word(if_word_q, apb_wdata_i, apb_mask_i);
  assign merged_aid_carrier = merge_word(aid_carrier_q, apb_wdata_i, apb_mask_i);
  assign merged_aid_rate    = merge_word(ApbDataWidth'(aid_rate_q), apb_wdata_i, apb_mask_i);
  assign merged_aid_code    = merge_word(aid_code_q, apb_wdata_i, apb_mask_i);
  assign merged_aid_time    = merge_word(aid_time_q, apb_wdata_i, apb_mask_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if_word_q     <= '0;
      aid_carrier_q <= '0;
      aid_rate_q    <= '0;
      aid_code_q    <= '0;
      aid_time_q    <= '0;
    end else if (global_write) begin
      case (apb_decode_i.word)
        WordIfWord:     if_word_q <= merged_if_word;
        WordAidCarrier: aid_carrier_q <= merged_aid_carrier;
        WordAidRate:    aid_rate_q <= merged_aid_rate[RateWidth-1:0];
        WordAidCode:    aid_code_q <= merged_aid_code;
        WordAidTime:    aid_time_q <= merged_aid_time;
        default:        ;
      endcase
    end
  end

  logic unused_aid_rate_bits;
  assign unused_aid_rate_bits = ^merged_aid_rate[ApbDataWidth-1:RateWidth];

  assign config_if_word_o     = if_word_q;
  assign config_aid_carrier_o = aid_carrier_q;
  assign config_aid_rate_o    = aid_rate_q;
  assign config_aid_code_o    = aid_code_q;
  assign config_aid_time_o    = aid_time_q;

  // ===========================================================================
  // Profile staging and commit
  // ===========================================================================
  profile_t                    stage_q;
  profile_t [ProfileCount-1:0] profiles_q;
  logic                        commit;

  assign commit = global_write && apb_decode_i.word == WordProfileCommit;

  for (genvar coeff = 0; coeff < CoeffCount; coeff++) begin : g_stage
    logic                    stage_write;
    logic [ApbDataWidth-1:0] merged_stage;

    assign stage_write = global_write
                         && apb_decode_i.word == WordProfileStage + WordIndexWidth'(coeff);
    assign merged_stage = merge_word(coeff_word(stage_q[coeff]), apb_wdata_i, apb_mask_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q[coeff] <= CoeffReset;
      end else if (stage_write) begin
        stage_q[coeff] <= coeff_from_word(merged_stage);
      end
    end
  end

  // Any write commits, whatever the strobes
  for (genvar profile = 0; profile < ProfileCount; profile++) begin : g_profile
    logic profile_commit;

    assign profile_commit = commit && apb_wdata_i[ProfileWidth-1:0] == ProfileWidth'(profile);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        profiles_q[profile] <= {CoeffCount{CoeffReset}};
      end else if (profile_commit) begin
        profiles_q[profile] <= stage_q;
      end
    end
  end

  assign config_profiles_o = profiles_q;

  // ===========================================================================
  // Code slots
  // ===========================================================================
  slot_cfg_t [SlotCount-1:0] slots_q;

  for (genvar slot = 0; slot < SlotCount; slot++) begin : g_slot
    logic                    write;
    logic [ApbDataWidth-1:0] merged_cfg;
    logic [ApbDataWidth-1:0] merged_sec_code;

    assign write = slot_write && apb_decode_i.slot == SlotWidth'(slot);
    assign merged_cfg = merge_word(slot_cfg_word(slots_q[slot]), apb_wdata_i, apb_mask_i);
    assign merged_sec_code = merge_word(slots_q[slot].sec_code, apb_wdata_i, apb_mask_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slots_q[slot] <= '0;
      end else if (write) begin
        if (apb_decode_i.slot_sec_code) begin
          slots_q[slot].sec_code <= merged_sec_code;
        end else begin
          slots_q[slot].length     <= merged_cfg[SlotLengthLsb+:ChipWidth];
          slots_q[slot].sec_length <= merged_cfg[SlotSecLengthLsb+:SecLengthWidth];
        end
      end
    end

    logic unused_slot_bits;
    assign unused_slot_bits = ^{merged_cfg[31:22], merged_cfg[15:11]};
  end

  assign config_slots_o = slots_q;

  // ===========================================================================
  // Read data
  // ===========================================================================
  slot_cfg_t read_slot;
  profile_t  read_profile;
  coeff_t    read_profile_coeff;
  coeff_t    read_stage_coeff;

  assign read_slot    = slots_q[apb_decode_i.slot];
  assign read_profile = profiles_q[apb_decode_i.profile];

  always_comb begin
    read_profile_coeff = '0;
    read_stage_coeff   = '0;
    for (int unsigned coeff = 0; coeff < CoeffCount; coeff++) begin
      read_profile_coeff = read_profile_coeff |
          ({$bits(coeff_t) {apb_decode_i.coeff == CoeffIndexWidth'(coeff)}} & read_profile[coeff]);
      read_stage_coeff = read_stage_coeff |
          ({$bits(coeff_t) {apb_decode_i.word == WordProfileStage + WordIndexWidth'(coeff)}} &
           stage_q[coeff]);
    end
  end

  always_comb begin
    config_read_o = '0;
    case (apb_decode_i.region)
      RegionGlobal: begin
        if (is_stage_word(apb_decode_i.word)) begin
          config_read_o = coeff_word(read_stage_coeff);
        end else begin
          case (apb_decode_i.word)
            WordIfWord:     config_read_o = if_word_q;
            WordAidCarrier: config_read_o = aid_carrier_q;
            WordAidRate:    config_read_o = ApbDataWidth'(aid_rate_q);
            WordAidCode:    config_read_o = aid_code_q;
            WordAidTime:    config_read_o = aid_time_q;
            default:        config_read_o = '0;
          endcase
        end
      end
      RegionProfile: config_read_o = coeff_word(read_profile_coeff);
      RegionSlot: begin
        config_read_o = apb_decode_i.slot_sec_code ? read_slot.sec_code : slot_cfg_word(read_slot);
      end
      default: config_read_o = '0;
    endcase
  end

endmodule
