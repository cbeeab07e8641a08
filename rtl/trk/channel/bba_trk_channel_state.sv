// =============================================================================
// bba_trk_channel_state.sv : per-channel NCO state and stage 1 registers
// =============================================================================

module bba_trk_channel_state
  import bba_trk_pkg::*;
  import bba_trk_channel_pkg::*;
(
    input logic clk_i,

    input sweep_t                          ingress_channel_sweep_i,
    input chan_cfg_t  [    ChannelMax-1:0] control_channel_cfg_i,
    input slot_cfg_t  [     SlotCount-1:0] control_channel_slots_i,
    input front_t                          table_state_front_i,
    input logic       [   WindowChips-1:0] fetch_state_window_i,
    input logic       [RemainderWidth-1:0] remainder_state_value_i,
    input writeback_t                      dump_state_writeback_i,
    input logic       [  ChannelWidth-1:0] remainder_state_channel_i,

    output logic       [EpochWidth-1:0] state_remainder_epoch_o,
    output nco_state_t                  state_pipe_nco_o,
    output stage_cfg_t                  state_pipe_cfg_o
);

  localparam logic [FreqFracWidth-1:0] FreqFracZero = '0;

  nco_state_t [  ChannelMax-1:0] nco_q;

  // ===========================================================================
  // Stage 0: state of the slot's channel
  // ===========================================================================
  logic       [ChannelWidth-1:0] slot;
  chan_cfg_t                     cfg;
  slot_cfg_t                     slot_cfg;
  nco_state_t                    stored;
  front_t                        front;
  nco_state_t                    nco;

  assign slot = ingress_channel_sweep_i.slot;
  // Decoded reads, so that five index bits never pass the 24 entries
  always_comb begin
    cfg    = '0;
    stored = '0;
    for (int unsigned ch = 0; ch < ChannelMax; ch++) begin
      if (slot == ChannelWidth'(ch)) begin
        cfg    = control_channel_cfg_i[ch];
        stored = nco_q[ch];
      end
    end
  end

  assign slot_cfg = control_channel_slots_i[cfg.slot];
  assign front    = table_state_front_i;

  // Start values first, then a due aiding commit and loop update on top
  always_comb begin
    nco = stored;

    if (front.start) begin
      nco.late.freq         = {cfg.carrier, FreqFracZero};
      nco.late.phase        = '0;
      nco.late.cycles       = '0;
      nco.late.chip         = cfg.chip;
      nco.late.frac         = cfg.frac;
      nco.late.epoch        = cfg.epoch;
      nco.late.sec_index    = cfg.sec_index;
      nco.late.fresh        = 1'b1;
      nco.late.sample_lost  = 1'b0;
      nco.late.first_dump   = 1'b1;
      nco.slow.rate         = cfg.rate;
      nco.slow.code_offset  = '0;
      nco.slow.carrier_loop = '0;
      nco.slow.code_loop    = '0;
    end

    if (front.aid_apply) begin
      nco.late.freq        = {front.aid.carrier, FreqFracZero};
      nco.slow.rate        = front.aid.rate;
      nco.slow.code_offset = front.aid.code;
    end

    if (front.update_apply) begin
      nco.slow.carrier_loop = front.update.carrier_loop;
      nco.slow.code_loop    = front.update.code_loop;
    end
  end

  // ===========================================================================
  // Stage 1 registers
  // ===========================================================================
  nco_state_t nco_s1;
  stage_cfg_t cfg_s1;

  always_ff @(posedge clk_i) begin
    if (front.process) begin
      nco_s1 <= nco;
      cfg_s1 <= '{
          ratio: cfg.ratio,
          code_word: cfg.code_word,
          spacing: cfg.spacing,
          length: slot_cfg.length,
          sec_length: slot_cfg.sec_length,
          sec_code: slot_cfg.sec_code,
          window: fetch_state_window_i,
          remainder: remainder_state_value_i
      };
    end
  end

  assign state_pipe_nco_o = nco_s1;
  assign state_pipe_cfg_o = cfg_s1;

  // ===========================================================================
  // Write-back
  // ===========================================================================
  // Slow fields are written in stage 0 and the rest after the update, both
  // well inside the 24 cycles before the channel's next read.
  writeback_t writeback;

  assign writeback = dump_state_writeback_i;

  always_ff @(posedge clk_i) begin
    for (int unsigned ch = 0; ch < ChannelMax; ch++) begin
      if (front.process && (slot == ChannelWidth'(ch))) begin
        nco_q[ch].slow <= nco.slow;
      end
      if (writeback.valid && (writeback.channel == ChannelWidth'(ch))) begin
        nco_q[ch].late <= writeback.late;
      end
    end
  end

  always_comb begin
    state_remainder_epoch_o = '0;
    for (int unsigned ch = 0; ch < ChannelMax; ch++) begin
      if (remainder_state_channel_i == ChannelWidth'(ch)) begin
        state_remainder_epoch_o = nco_q[ch].late.epoch;
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{
      ingress_channel_sweep_i.valid,
      ingress_channel_sweep_i.number,
      ingress_channel_sweep_i.gap,
      ingress_channel_sweep_i.i,
      ingress_channel_sweep_i.q,
      cfg.tag,
      cfg.pilot,
      writeback.advance,
      writeback.dump,
      writeback.recompute,
      writeback.number,
      writeback.remainder,
      writeback.run_next
  };

endmodule
