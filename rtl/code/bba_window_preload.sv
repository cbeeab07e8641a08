// =============================================================================
// bba_window_preload.sv : shadow window preload for the queue head
// =============================================================================

module bba_window_preload
  import bba_pkg::*;
  import bba_code_pkg::*;
#(
    parameter bit SecondaryEnable = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input queue_head_t                      sequencer_preload_head_i,
    input job_event_t                       ingress_preload_event_i,
    input slot_config_t [CodeSlotCount-1:0] sequencer_preload_slots_i,

    // Shadow becomes active this cycle
    input logic window_preload_swap_i,

    // Start event from flops without reset
    input logic                   ingress_preload_start_copy_i,
    input logic [RecordWidth-1:0] ingress_preload_record_copy_i,

    // Replica RAM
    output logic                        preload_port_req_o,
    output logic [ReplicaAddrWidth-1:0] preload_port_addr_o,
    input  logic                        port_preload_grant_i,
    input  logic [ReplicaWordWidth-1:0] port_preload_rdata_i,

    // Shadow contents
    output logic                        preload_window_claimed_o,
    output logic                        preload_window_claimed_copy_o,
    output window_ctx_t                 preload_window_ctx_o,
    output window_cell_t [HypCount-1:0] preload_window_cells_o,

    output logic                   preload_ingress_done_o,
    output logic [RecordWidth-1:0] preload_ingress_record_o
);

  localparam int unsigned CountWidth = $clog2(PreloadChips + 2);
  localparam int unsigned HeadSettleCycles = 6;
  localparam int unsigned SettleWidth = $clog2(HeadSettleCycles + 1);

  shadow_state_e                        shadow_state_q;
  shadow_state_e                        shadow_state_d;
  window_ctx_t                          shadow_ctx_q;
  window_cell_t  [        HypCount-1:0] shadow_cells_q;
  logic                                 shadow_load;
  logic                                 head_match;
  logic                                 claim;
  logic                                 late_hit;

  chip_pos_t                            walk_pos_q;
  chip_pos_t                            walk_back;
  logic          [ReplicaWordWidth-1:0] walk_word_q;
  logic          [ReplicaWordWidth-1:0] walk_word;
  logic                                 walk_have_q;
  logic                                 walk_inflight_q;
  logic          [      CountWidth-1:0] walk_count_q;
  logic          [      CountWidth-1:0] walk_target;
  window_cell_t                         walk_cell;
  window_cell_t                         walk_prev_q;
  window_cell_t                         walk_first;
  logic                                 walk_loading;
  logic                                 walk_produce;
  logic                                 walk_cross;
  logic                                 walk_last;
  logic                                 walk_shift;
  logic                                 unused_event;
  logic          [     SettleWidth-1:0] settle_q;
  logic                                 head_settled;

  shadow_state_e                        state_copy_q;
  logic          [     RecordWidth-1:0] record_copy_q;
  logic          [   CodeSlotWidth-1:0] slot_copy_q;
  logic                                 half_copy_q;
  logic          [       ChipWidth-1:0] code_length_copy_q;
  logic          [       ChipWidth-1:0] walk_chip_copy_q;
  logic                                 walk_have_copy_q;
  logic                                 walk_inflight_copy_q;
  logic          [      CountWidth-1:0] walk_count_copy_q;
  logic          [       ChipWidth-1:0] back_chip_copy;
  logic                                 loading_copy;
  logic                                 produce_copy;
  logic                                 cross_copy;
  logic                                 last_copy;
  logic                                 claim_copy;
  logic                                 unused_back_copy;
  logic          [       ChipWidth-1:0] head_code_length;

  // ===========================================================================
  // Shadow state
  // ===========================================================================
  assign head_match = sequencer_preload_head_i.valid
                   && (sequencer_preload_head_i.record == shadow_ctx_q.record);
  assign claim = ingress_preload_event_i.start
              && (ingress_preload_event_i.record == shadow_ctx_q.record)
              && (shadow_state_q == ShadowReady);
  assign late_hit = ingress_preload_event_i.late
                 && (ingress_preload_event_i.record == shadow_ctx_q.record);

  assign unused_event = ingress_preload_event_i.last ^ ingress_preload_event_i.stopped ^
                        (^ingress_preload_event_i.sample_index);

  always_comb begin
    shadow_state_d = shadow_state_q;
    shadow_load    = 1'b0;
    if (shadow_state_q == ShadowClaimed) begin
      if (window_preload_swap_i) begin
        shadow_state_d = ShadowEmpty;
      end
    end else if (claim) begin
      shadow_state_d = window_preload_swap_i ? ShadowEmpty : ShadowClaimed;
    end else if (late_hit || (!sequencer_preload_head_i.valid && head_settled)) begin
      shadow_state_d = ShadowEmpty;
    end else if ((shadow_state_q == ShadowEmpty && sequencer_preload_head_i.valid)
                 || (!head_match && head_settled)) begin
      shadow_state_d = ShadowLoading;
      shadow_load    = 1'b1;
    end else if (walk_last) begin
      shadow_state_d = ShadowReady;
    end
  end

  // A start decided on the previous head can arrive a few cycles after the head
  // has moved on, for example when the head job is aborted, so the shadow keeps
  // its record claimable until the new head has held for HeadSettleCycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (head_match || shadow_state_q == ShadowEmpty) begin
      settle_q <= '0;
    end else if (!head_settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign head_settled = settle_q == SettleWidth'(HeadSettleCycles);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_state_q <= ShadowEmpty;
    end else begin
      shadow_state_q <= shadow_state_d;
    end
  end

  // Context of the head job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_ctx_q <= '0;
    end else if (shadow_load) begin
      shadow_ctx_q.record          <= sequencer_preload_head_i.record;
      shadow_ctx_q.slot            <= sequencer_preload_head_i.desc.slot;
      shadow_ctx_q.half            <= sequencer_preload_head_i.desc.half;
      shadow_ctx_q.start.chip      <= sequencer_preload_head_i.desc.chip;
      shadow_ctx_q.start.sec_pos   <= sequencer_preload_head_i.desc.sec_pos;
      shadow_ctx_q.start.sec_index <= sequencer_preload_head_i.desc.sec_index;
      shadow_ctx_q.code_rate       <= sequencer_preload_head_i.desc.code_rate;
      shadow_ctx_q.slot_config     <= sequencer_preload_slots_i[sequencer_preload_head_i.desc.slot];
    end
  end

  // ===========================================================================
  // Code walk, one chip back per cycle from the window start
  // ===========================================================================
  assign walk_loading = (shadow_state_q == ShadowLoading);
  assign walk_word = walk_inflight_q ? port_preload_rdata_i : walk_word_q;
  assign walk_produce = walk_loading && (walk_have_q || walk_inflight_q);
  assign walk_back = chip_back(
      walk_pos_q,
      shadow_ctx_q.slot_config.code_length,
      shadow_ctx_q.slot_config.sec_chip_length,
      shadow_ctx_q.slot_config.sec_length
  );
  assign walk_cross   = walk_back.chip[ChipWidth-1:WordChipWidth]
                     != walk_pos_q.chip[ChipWidth-1:WordChipWidth];
  assign walk_target  = shadow_ctx_q.half ? CountWidth'(PreloadChips)
                                          : CountWidth'(PreloadChips + 1);
  assign walk_last = walk_produce && (walk_count_q == walk_target - 1'b1);

  assign walk_cell.code = walk_word[walk_pos_q.chip[WordChipWidth-1:0]];
  assign walk_cell.sec = SecondaryEnable && shadow_ctx_q.slot_config.sec_code[walk_pos_q.sec_index];

  // Fetch the next word while the last chip of the current one is taken. The
  // request and address are formed from the copies without reset.
  assign loading_copy = (state_copy_q == ShadowLoading);
  assign produce_copy = loading_copy && (walk_have_copy_q || walk_inflight_copy_q);
  assign back_chip_copy = chip_back(
      '{chip: walk_chip_copy_q, default: '0}, code_length_copy_q, '0, '0
  ).chip;
  assign unused_back_copy = ^back_chip_copy[WordChipWidth-1:0];
  assign cross_copy = back_chip_copy[ChipWidth-1:WordChipWidth]
                   != walk_chip_copy_q[ChipWidth-1:WordChipWidth];
  assign last_copy = produce_copy
                  && (walk_count_copy_q == (half_copy_q ? CountWidth'(PreloadChips - 1)
                                                        : CountWidth'(PreloadChips)));

  always_comb begin
    preload_port_req_o  = 1'b0;
    preload_port_addr_o = {slot_copy_q, walk_chip_copy_q[ChipWidth-1:WordChipWidth]};
    if (produce_copy) begin
      preload_port_req_o  = cross_copy && !last_copy;
      preload_port_addr_o = {slot_copy_q, back_chip_copy[ChipWidth-1:WordChipWidth]};
    end else if (loading_copy) begin
      preload_port_req_o = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_pos_q      <= '0;
      walk_have_q     <= 1'b0;
      walk_inflight_q <= 1'b0;
      walk_count_q    <= '0;
    end else if (shadow_load) begin
      walk_pos_q.chip      <= sequencer_preload_head_i.desc.chip;
      walk_pos_q.sec_pos   <= sequencer_preload_head_i.desc.sec_pos;
      walk_pos_q.sec_index <= sequencer_preload_head_i.desc.sec_index;
      walk_have_q          <= 1'b0;
      walk_inflight_q      <= 1'b0;
      walk_count_q         <= '0;
    end else if (walk_produce) begin
      walk_pos_q      <= walk_back;
      walk_have_q     <= !walk_cross;
      walk_inflight_q <= preload_port_req_o && port_preload_grant_i;
      walk_count_q    <= walk_count_q + 1'b1;
    end else if (walk_loading) begin
      walk_inflight_q <= port_preload_grant_i;
    end
  end

  // ===========================================================================
  // Request state again, without asynchronous reset
  // ===========================================================================
  // The replica RAM address and enables follow these copies, and a reset
  // could otherwise move the address while the RAM enable falls.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_copy_q <= ShadowEmpty;
    end else begin
      state_copy_q <= shadow_state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      record_copy_q      <= '0;
      slot_copy_q        <= '0;
      half_copy_q        <= 1'b0;
      code_length_copy_q <= '0;
    end else if (shadow_load) begin
      record_copy_q      <= sequencer_preload_head_i.record;
      slot_copy_q        <= sequencer_preload_head_i.desc.slot;
      half_copy_q        <= sequencer_preload_head_i.desc.half;
      code_length_copy_q <= head_code_length;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_chip_copy_q     <= '0;
      walk_have_copy_q     <= 1'b0;
      walk_inflight_copy_q <= 1'b0;
      walk_count_copy_q    <= '0;
    end else if (shadow_load) begin
      walk_chip_copy_q     <= sequencer_preload_head_i.desc.chip;
      walk_have_copy_q     <= 1'b0;
      walk_inflight_copy_q <= 1'b0;
      walk_count_copy_q    <= '0;
    end else if (walk_produce) begin
      walk_chip_copy_q     <= walk_back.chip;
      walk_have_copy_q     <= !walk_cross;
      walk_inflight_copy_q <= preload_port_req_o && port_preload_grant_i;
      walk_count_copy_q    <= walk_count_q + 1'b1;
    end else if (walk_loading) begin
      walk_inflight_copy_q <= port_preload_grant_i;
    end
  end

  assign head_code_length =
      sequencer_preload_slots_i[sequencer_preload_head_i.desc.slot].code_length;

  assign claim_copy = ingress_preload_start_copy_i
                   && (ingress_preload_record_copy_i == record_copy_q)
                   && (state_copy_q == ShadowReady);

  always_ff @(posedge clk_i) begin
    if (walk_produce) begin
      walk_word_q <= walk_word;
      walk_prev_q <= walk_cell;
    end
  end

  // ===========================================================================
  // Shadow window, filled two positions per cycle from the far end
  // ===========================================================================
  // A window that starts on half 0 has each pair of positions straddle two
  // chips, so its first chip only primes the pair.
  assign walk_shift = walk_produce && (shadow_ctx_q.half || (walk_count_q != '0));
  assign walk_first = shadow_ctx_q.half ? walk_cell : walk_prev_q;

  always_ff @(posedge clk_i) begin
    if (walk_shift) begin
      shadow_cells_q <= {walk_cell, walk_first, shadow_cells_q[HypCount-1:2]};
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign preload_window_claimed_o      = (shadow_state_q == ShadowClaimed) || claim;
  assign preload_window_claimed_copy_o = (state_copy_q == ShadowClaimed) || claim_copy;
  assign preload_window_ctx_o          = shadow_ctx_q;
  assign preload_window_cells_o        = shadow_cells_q;
  assign preload_ingress_done_o        = (shadow_state_q == ShadowReady) && head_match;
  assign preload_ingress_record_o      = shadow_ctx_q.record;

endmodule
