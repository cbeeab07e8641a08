// =============================================================================
// bba_trk_control_channels.sv : channel start and run-time registers
// =============================================================================

module bba_trk_control_channels
  import bba_trk_pkg::*;
  import bba_trk_control_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
) (
    input logic clk_i,
    input logic rst_ni,

    input apb_decode_t                    apb_decode_i,
    input logic                           apb_write_i,
    input logic        [ApbDataWidth-1:0] apb_wdata_i,
    input logic        [ApbDataWidth-1:0] apb_mask_i,

    output chan_cfg_t [  ChannelMax-1:0]                       channels_cfg_o,
    output run_cfg_t  [  ChannelMax-1:0]                       channels_run_o,
    output logic      [  ChannelMax-1:0][SampleCountWidth-1:0] channels_start_time_o,
    output logic      [ApbDataWidth-1:0]                       channels_read_o
);

  // Decode fields of the other pages
  logic unused_decode;
  assign unused_decode = ^apb_decode_i;

  // ===========================================================================
  // Register file
  // ===========================================================================
  for (genvar channel = 0; channel < ChannelMax; channel++) begin : g_channel
    if (channel < ChannelCount) begin : g_present
      chan_cfg_t                        cfg_q;
      run_cfg_t                         run_q;
      logic      [SampleCountWidth-1:0] start_time_q;
      logic                             write;
      logic      [    ApbDataWidth-1:0] merged_setup;
      logic      [    ApbDataWidth-1:0] merged_code_start;
      logic      [    ApbDataWidth-1:0] merged_frac;
      logic      [    ApbDataWidth-1:0] merged_code_word;
      logic      [    ApbDataWidth-1:0] merged_ratio;
      logic      [    ApbDataWidth-1:0] merged_spacing;
      logic      [    ApbDataWidth-1:0] merged_epoch;
      logic      [    ApbDataWidth-1:0] merged_carrier;
      logic      [    ApbDataWidth-1:0] merged_rate;
      logic      [    ApbDataWidth-1:0] merged_start_time;
      logic      [    ApbDataWidth-1:0] merged_loop;
      logic      [    ApbDataWidth-1:0] merged_lock;
      logic      [    ApbDataWidth-1:0] merged_freq_level;
      logic      [    ApbDataWidth-1:0] merged_signal_level;

      assign write = apb_write_i && apb_decode_i.region == RegionChannel
                     && apb_decode_i.channel == ChannelWidth'(channel);

      assign merged_setup = merge_word(setup_word(cfg_q), apb_wdata_i, apb_mask_i);
      assign merged_code_start = merge_word(code_start_word(cfg_q), apb_wdata_i, apb_mask_i);
      assign merged_frac = merge_word(cfg_q.frac, apb_wdata_i, apb_mask_i);
      assign merged_code_word = merge_word(cfg_q.code_word, apb_wdata_i, apb_mask_i);
      assign merged_ratio = merge_word(ApbDataWidth'(cfg_q.ratio), apb_wdata_i, apb_mask_i);
      assign merged_spacing = merge_word(cfg_q.spacing, apb_wdata_i, apb_mask_i);
      assign merged_epoch = merge_word(cfg_q.epoch, apb_wdata_i, apb_mask_i);
      assign merged_carrier = merge_word(cfg_q.carrier, apb_wdata_i, apb_mask_i);
      assign merged_rate = merge_word(ApbDataWidth'(cfg_q.rate), apb_wdata_i, apb_mask_i);
      assign merged_start_time = merge_word(start_time_q, apb_wdata_i, apb_mask_i);
      assign merged_loop = merge_word(loop_word(run_q), apb_wdata_i, apb_mask_i);
      assign merged_lock = merge_word(lock_word(run_q), apb_wdata_i, apb_mask_i);
      assign merged_freq_level = merge_word(
          ApbDataWidth'(run_q.freq_level), apb_wdata_i, apb_mask_i
      );
      assign merged_signal_level = merge_word(run_q.signal_level, apb_wdata_i, apb_mask_i);

      // Start fields
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cfg_q        <= '0;
          start_time_q <= '0;
        end else if (write) begin
          case (apb_decode_i.channel_reg)
            ChanRegSetup: begin
              cfg_q.tag   <= merged_setup[SetupTagLsb+:TagWidth];
              cfg_q.slot  <= merged_setup[SetupSlotLsb+:SlotWidth];
              cfg_q.pilot <= merged_setup[SetupPilot];
            end
            ChanRegCodeStart: begin
              cfg_q.chip      <= merged_code_start[CodeStartChipLsb+:ChipWidth];
              cfg_q.sec_index <= merged_code_start[CodeStartSecIndexLsb+:SecIndexWidth];
            end
            ChanRegCodeFrac:  cfg_q.frac <= merged_frac;
            ChanRegCodeWord:  cfg_q.code_word <= merged_code_word;
            ChanRegRatio:     cfg_q.ratio <= merged_ratio[RatioWidth-1:0];
            ChanRegSpacing:   cfg_q.spacing <= merged_spacing;
            ChanRegEpoch:     cfg_q.epoch <= merged_epoch;
            ChanRegCarrier:   cfg_q.carrier <= merged_carrier;
            ChanRegRate:      cfg_q.rate <= merged_rate[RateWidth-1:0];
            ChanRegStartTime: start_time_q <= merged_start_time;
            default:          ;
          endcase
        end
      end

      // Run-time fields
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          run_q <= RunReset;
        end else if (write) begin
          case (apb_decode_i.channel_reg)
            ChanRegLoop: begin
              run_q.n            <= merged_loop[LoopNLsb+:NWidth];
              run_q.pull_profile <= merged_loop[LoopPullProfileLsb+:ProfileWidth];
              run_q.lock_profile <= merged_loop[LoopLockProfileLsb+:ProfileWidth];
              run_q.auto_stage   <= merged_loop[LoopAuto];
              run_q.force_stage  <= merged_loop[LoopForceStage];
              run_q.carrier_open <= merged_loop[LoopCarrierOpen];
              run_q.code_open    <= merged_loop[LoopCodeOpen];
              run_q.filter_shift <= merged_loop[LoopFilterShiftLsb+:FilterShiftWidth];
            end
            ChanRegLock: begin
              run_q.phase_fraction <= merged_lock[LockPhaseFractionLsb+:PhaseFractionWidth];
              run_q.promote        <= merged_lock[LockPromoteLsb+:LockCountWidth];
              run_q.demote         <= merged_lock[LockDemoteLsb+:LockCountWidth];
            end
            ChanRegFreqLevel:   run_q.freq_level <= merged_freq_level[FreqLevelWidth-1:0];
            ChanRegSignalLevel: run_q.signal_level <= merged_signal_level;
            default:            ;
          endcase
        end
      end

      // Reserved bits of the written words
      logic unused_merged_bits;
      assign unused_merged_bits = ^{
        merged_setup[31:25],
        merged_setup[23:21],
        merged_code_start[31:21],
        merged_code_start[15:11],
        merged_ratio[31:24],
        merged_rate[31:24],
        merged_loop[31:28],
        merged_loop[23:20],
        merged_loop[15:14],
        merged_loop[11:10],
        merged_loop[7:5],
        merged_lock[31:24],
        merged_freq_level[31:16]
      };

      assign channels_cfg_o[channel] = cfg_q;
      assign channels_run_o[channel] = run_q;
      assign channels_start_time_o[channel] = start_time_q;
    end else begin : g_absent
      assign channels_cfg_o[channel]        = '0;
      assign channels_run_o[channel]        = '0;
      assign channels_start_time_o[channel] = '0;
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  chan_cfg_t                        read_cfg;
  run_cfg_t                         read_run;
  logic      [SampleCountWidth-1:0] read_start_time;

  // One-hot select, so the read mux is a balanced AND-OR tree
  logic      [      ChannelMax-1:0] read_select;

  always_comb begin
    for (int unsigned channel = 0; channel < ChannelMax; channel++) begin
      read_select[channel] = channel < ChannelCount
                             && apb_decode_i.channel == ChannelWidth'(channel);
    end
  end

  always_comb begin
    read_cfg        = '0;
    read_run        = '0;
    read_start_time = '0;
    for (int unsigned channel = 0; channel < ChannelCount; channel++) begin
      read_cfg = read_cfg | ({$bits(chan_cfg_t) {read_select[channel]}} & channels_cfg_o[channel]);
      read_run = read_run | ({$bits(run_cfg_t) {read_select[channel]}} & channels_run_o[channel]);
      read_start_time = read_start_time
                        | ({SampleCountWidth{read_select[channel]}} & channels_start_time_o[channel]);
    end
  end

  always_comb begin
    channels_read_o = '0;
    if (apb_decode_i.region == RegionChannel) begin
      case (apb_decode_i.channel_reg)
        ChanRegSetup:       channels_read_o = setup_word(read_cfg);
        ChanRegCodeStart:   channels_read_o = code_start_word(read_cfg);
        ChanRegCodeFrac:    channels_read_o = read_cfg.frac;
        ChanRegCodeWord:    channels_read_o = read_cfg.code_word;
        ChanRegRatio:       channels_read_o = ApbDataWidth'(read_cfg.ratio);
        ChanRegSpacing:     channels_read_o = read_cfg.spacing;
        ChanRegEpoch:       channels_read_o = read_cfg.epoch;
        ChanRegCarrier:     channels_read_o = read_cfg.carrier;
        ChanRegRate:        channels_read_o = ApbDataWidth'(read_cfg.rate);
        ChanRegStartTime:   channels_read_o = read_start_time;
        ChanRegLoop:        channels_read_o = loop_word(read_run);
        ChanRegLock:        channels_read_o = lock_word(read_run);
        ChanRegFreqLevel:   channels_read_o = ApbDataWidth'(read_run.freq_level);
        ChanRegSignalLevel: channels_read_o = read_run.signal_level;
        default:            channels_read_o = '0;
      endcase
    end
  end

endmodule
