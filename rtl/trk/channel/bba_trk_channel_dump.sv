// =============================================================================
// bba_trk_channel_dump.sv : code phase update, epochs, dumps and ops
// =============================================================================

module bba_trk_channel_dump
  import bba_trk_pkg::*;
  import bba_trk_channel_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctrl_t                          table_dump_ctrl_i,
    input nco_state_t                     state_dump_nco_i,
    input stage_cfg_t                     state_dump_cfg_i,
    input mix_t                           carrier_dump_mix_i,
    input carrier_next_t                  carrier_dump_next_i,
    input negate_t                        code_dump_negate_i,
    input logic          [ WordWidth-1:0] code_dump_word_i,
    input run_cfg_t      [ChannelMax-1:0] table_run_i,

    output corr_op_t   channel_corr_op_o,
    output writeback_t dump_writeback_o
);

  localparam logic [ChipWidth-1:0] ChipOne = ChipWidth'(1);
  localparam logic [SecLengthWidth-1:0] SecOne = SecLengthWidth'(1);
  localparam logic [RemainderWidth-1:0] RemainderOne = RemainderWidth'(1);

  // Code state on its way to the phase update
  typedef struct packed {
    logic [ChipWidth-1:0]      chip;
    logic [ChipWidth-1:0]      chip_next;
    logic                      chip_wrap;
    logic [WordWidth-1:0]      frac;
    logic [EpochWidth-1:0]     epoch;
    logic [EpochWidth-1:0]     epoch_next;
    logic [SecIndexWidth-1:0]  sec_index;
    logic [SecIndexWidth-1:0]  sec_index_next;
    logic [RemainderWidth-1:0] remainder;
    logic [RemainderWidth-1:0] remainder_next;
    logic                      fresh;
    logic                      sample_lost;
    logic                      first_dump;
  } code_state_t;

  // ===========================================================================
  // Valid chain
  // ===========================================================================
  logic process_s1;
  logic stop_s1;
  logic process_s2;
  logic process_s3;
  logic process_s4;
  logic process_s5;
  logic process_s6;
  logic stop_s2;
  logic stop_s3;
  logic stop_s4;
  logic stop_s5;
  logic stop_s6;
  logic active_s1;
  logic active_s2;
  logic active_s3;
  logic active_s4;
  logic active_s5;

  assign process_s1 = table_dump_ctrl_i.process;
  assign stop_s1    = table_dump_ctrl_i.stop;
  assign active_s1  = process_s1 || stop_s1;
  assign active_s2  = process_s2 || stop_s2;
  assign active_s3  = process_s3 || stop_s3;
  assign active_s4  = process_s4 || stop_s4;
  assign active_s5  = process_s5 || stop_s5;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      process_s2 <= 1'b0;
      process_s3 <= 1'b0;
      process_s4 <= 1'b0;
      process_s5 <= 1'b0;
      process_s6 <= 1'b0;
      stop_s2    <= 1'b0;
      stop_s3    <= 1'b0;
      stop_s4    <= 1'b0;
      stop_s5    <= 1'b0;
      stop_s6    <= 1'b0;
    end else begin
      process_s2 <= process_s1;
      process_s3 <= process_s2;
      process_s4 <= process_s3;
      process_s5 <= process_s4;
      process_s6 <= process_s5;
      stop_s2    <= stop_s1;
      stop_s3    <= stop_s2;
      stop_s4    <= stop_s3;
      stop_s5    <= stop_s4;
      stop_s6    <= stop_s5;
    end
  end

  // ===========================================================================
  // Stage 1: every increment the phase update may take
  // ===========================================================================
  nco_state_t                       nco;
  stage_cfg_t                       cfg;
  ctrl_t                            ctrl_s1;
  logic        [     ChipWidth-1:0] chip_increment;
  logic        [SecLengthWidth-1:0] sec_increment;
  logic        [RemainderWidth-1:0] remainder_increment;
  logic        [    EpochWidth-1:0] epoch_increment;
  logic                             epoch_wrap;
  code_state_t                      code;

  assign nco                 = state_dump_nco_i;
  assign cfg                 = state_dump_cfg_i;
  assign ctrl_s1             = table_dump_ctrl_i;

  assign chip_increment      = nco.late.chip + ChipOne;
  assign sec_increment       = SecLengthWidth'(nco.late.sec_index) + SecOne;
  assign remainder_increment = cfg.remainder + RemainderOne;
  assign epoch_increment     = nco.late.epoch + 1'b1;
  assign epoch_wrap          = epoch_increment == '0;

  // An epoch counter that wraps to 0 is a multiple of every N, whatever the
  // running remainder says.
  always_comb begin
    code.chip = nco.late.chip;
    code.chip_wrap = chip_increment == cfg.length;
    code.chip_next = code.chip_wrap ? '0 : chip_increment;
    code.frac = nco.late.frac;
    code.epoch = nco.late.epoch;
    code.epoch_next = epoch_increment;
    code.sec_index = nco.late.sec_index;
    code.sec_index_next = (sec_increment == cfg.sec_length) ? '0 : sec_increment[SecIndexWidth-1:0];
    code.remainder = cfg.remainder;
    code.remainder_next = (epoch_wrap || (remainder_increment == ctrl_s1.n)) ? '0
                                                                             : remainder_increment;
    code.fresh = nco.late.fresh;
    code.sample_lost = nco.late.sample_lost || ctrl_s1.gap;
    code.first_dump = nco.late.first_dump;
  end

  // ===========================================================================
  // Stages 2 to 6: control and code state in step with the datapath
  // ===========================================================================
  ctrl_t         ctrl_s2;
  ctrl_t         ctrl_s3;
  ctrl_t         ctrl_s4;
  ctrl_t         ctrl_s5;
  ctrl_t         ctrl_s6;
  code_state_t   code_s2;
  code_state_t   code_s3;
  code_state_t   code_s4;
  code_state_t   code_s5;
  code_state_t   code_s6;
  mix_t          mix_s5;
  mix_t          mix_s6;
  carrier_next_t next_s6;

  always_ff @(posedge clk_i) begin
    if (active_s1) begin
      ctrl_s2 <= ctrl_s1;
      code_s2 <= code;
    end
    if (active_s2) begin
      ctrl_s3 <= ctrl_s2;
      code_s3 <= code_s2;
    end
    if (active_s3) begin
      ctrl_s4 <= ctrl_s3;
      code_s4 <= code_s3;
    end
    if (active_s4) begin
      ctrl_s5 <= ctrl_s4;
      code_s5 <= code_s4;
      mix_s5  <= carrier_dump_mix_i;
    end
    if (active_s5) begin
      ctrl_s6 <= ctrl_s5;
      code_s6 <= code_s5;
      mix_s6  <= mix_s5;
      next_s6 <= carrier_dump_next_i;
    end
  end

  // ===========================================================================
  // Stage 6: code phase update, epoch and dump
  // ===========================================================================
  logic      [       WordWidth:0] frac_sum;
  logic                           advance;
  logic                           epoch;
  logic                           dump;
  logic                           recompute;
  nco_late_t                      late;
  logic      [RemainderWidth-1:0] remainder;
  run_cfg_t                       run;

  assign frac_sum  = {1'b0, code_s6.frac} + {1'b0, code_dump_word_i};
  assign advance   = frac_sum[WordWidth];
  assign epoch     = advance && code_s6.chip_wrap;
  assign dump      = process_s6 && epoch && (code_s6.remainder_next == '0);
  assign recompute = dump && (ctrl_s6.run_next.n != ctrl_s6.n);
  assign remainder = epoch ? code_s6.remainder_next : code_s6.remainder;

  always_comb begin
    run = '0;
    for (int unsigned ch = 0; ch < ChannelMax; ch++) begin
      if (ctrl_s6.channel == ChannelWidth'(ch)) begin
        run = table_run_i[ch];
      end
    end
  end

  always_comb begin
    late.freq        = next_s6.freq;
    late.phase       = next_s6.phase;
    late.cycles      = next_s6.cycles;
    late.chip        = advance ? code_s6.chip_next : code_s6.chip;
    late.frac        = frac_sum[WordWidth-1:0];
    late.epoch       = epoch ? code_s6.epoch_next : code_s6.epoch;
    late.sec_index   = epoch ? code_s6.sec_index_next : code_s6.sec_index;
    late.fresh       = dump;
    late.sample_lost = code_s6.sample_lost && !dump;
    late.first_dump  = code_s6.first_dump && !dump;
  end

  // ===========================================================================
  // Stage 7: correlator op and write-back
  // ===========================================================================
  logic       accumulate_s7;
  logic       first_s7;
  logic       dump_s7;
  logic       stop_s7;
  logic       advance_s7;
  logic       recompute_s7;
  corr_op_t   op_s7;
  writeback_t writeback_s7;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accumulate_s7 <= 1'b0;
      first_s7      <= 1'b0;
      dump_s7       <= 1'b0;
      stop_s7       <= 1'b0;
      advance_s7    <= 1'b0;
      recompute_s7  <= 1'b0;
    end else begin
      accumulate_s7 <= process_s6;
      first_s7      <= process_s6 && code_s6.fresh;
      dump_s7       <= dump;
      stop_s7       <= stop_s6;
      advance_s7    <= process_s6 && advance;
      recompute_s7  <= recompute;
    end
  end

  always_ff @(posedge clk_i) begin
    if (process_s6 || stop_s6) begin
      op_s7.accumulate       <= process_s6;
      op_s7.first            <= code_s6.fresh;
      op_s7.dump             <= dump;
      op_s7.stop             <= stop_s6;
      op_s7.channel          <= ctrl_s6.channel;
      op_s7.yi               <= mix_s6.i;
      op_s7.yq               <= mix_s6.q;
      op_s7.early_neg        <= code_dump_negate_i.early;
      op_s7.prompt_neg       <= code_dump_negate_i.prompt;
      op_s7.late_neg         <= code_dump_negate_i.late;
      op_s7.info.generation  <= ctrl_s6.generation;
      op_s7.info.first       <= code_s6.first_dump;
      op_s7.info.pilot       <= ctrl_s6.pilot;
      op_s7.info.sample_lost <= code_s6.sample_lost;
      op_s7.info.sample      <= ctrl_s6.number;
      op_s7.info.epoch       <= late.epoch;
      op_s7.info.sec_index   <= late.sec_index;
      op_s7.info.phase       <= late.phase;
      op_s7.info.cycles      <= late.cycles;
      op_s7.info.frac        <= late.frac;
      op_s7.info.run         <= run;
      writeback_s7.valid     <= process_s6;
      writeback_s7.channel   <= ctrl_s6.channel;
      writeback_s7.advance   <= advance;
      writeback_s7.dump      <= dump;
      writeback_s7.recompute <= recompute;
      writeback_s7.number    <= ctrl_s6.number;
      writeback_s7.remainder <= remainder;
      writeback_s7.run_next  <= ctrl_s6.run_next;
      writeback_s7.late      <= late;
    end
  end

  always_comb begin
    channel_corr_op_o            = op_s7;
    channel_corr_op_o.accumulate = accumulate_s7;
    channel_corr_op_o.first      = first_s7;
    channel_corr_op_o.dump       = dump_s7;
    channel_corr_op_o.stop       = stop_s7;

    dump_writeback_o             = writeback_s7;
    dump_writeback_o.valid       = accumulate_s7;
    dump_writeback_o.advance     = advance_s7;
    dump_writeback_o.dump        = dump_s7;
    dump_writeback_o.recompute   = recompute_s7;
  end

  logic unused_inputs;
  assign unused_inputs = ^{
      ctrl_s6.process,
      ctrl_s6.stop,
      ctrl_s6.gap,
      ctrl_s6.sample_i,
      ctrl_s6.sample_q,
      nco.late.freq,
      nco.late.phase,
      nco.late.cycles,
      nco.slow,
      cfg.ratio,
      cfg.code_word,
      cfg.spacing,
      cfg.sec_code,
      cfg.window
  };

endmodule
