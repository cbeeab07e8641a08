// =============================================================================
// bba_trk_channel_fetch.sv : chip windows, loads and chip fetches
// =============================================================================

module bba_trk_channel_fetch
  import bba_trk_pkg::*;
  import bba_trk_channel_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
) (
    input logic clk_i,
    input logic rst_ni,

    input logic           [ChannelWidth-1:0]                ingress_fetch_slot_i,
    input logic           [  ChannelMax-1:0][SlotWidth-1:0] control_fetch_slot_i,
    input logic           [  ChannelMax-1:0][ChipWidth-1:0] control_fetch_chip_i,
    input slot_cfg_t      [   SlotCount-1:0]                control_channel_slots_i,
    input channel_event_t                                   table_start_i,
    input phase_e         [  ChannelMax-1:0]                table_fetch_phase_i,
    input writeback_t                                       dump_fetch_writeback_i,
    input fetch_rsp_t                                       store_channel_fetch_i,

    output fetch_req_t                   channel_store_fetch_o,
    output logic       [WindowChips-1:0] fetch_state_window_o
);

  localparam logic [ChannelWidth-1:0] LastChannel = ChannelWidth'(ChannelMax - 1);
  localparam logic [ChipWidth-1:0] ChipOne = ChipWidth'(1);

  // Window bit 0 holds chip c - 1 and bit 3 chip c + 2
  logic           [ChannelMax-1:0][   WindowChips-1:0] window_q;
  logic           [ChannelMax-1:0][LoadCountWidth-1:0] load_count_q;
  logic           [ChannelMax-1:0]                     fetch_pending_q;
  logic           [ChannelMax-1:0][     ChipWidth-1:0] ahead_q;

  // ===========================================================================
  // Start: first chip to load is c - 1
  // ===========================================================================
  // The start is taken a cycle after the command, which keeps the APB decode
  // and the slot length lookup in separate cycles. The channel's first load
  // waits for it, so a load never reads a stale first chip.
  channel_event_t                                      start_q;
  logic           [ SlotWidth-1:0]                     start_slot;
  logic           [ ChipWidth-1:0]                     start_chip;
  logic           [ ChipWidth-1:0]                     start_length;
  logic           [ ChipWidth-1:0]                     start_ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q.valid <= 1'b0;
    end else begin
      start_q.valid <= table_start_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_start_i.valid) begin
      start_q.channel <= table_start_i.channel;
    end
  end

  // Decoded reads, so that five index bits never pass the 24 entries
  always_comb begin
    start_slot = '0;
    start_chip = '0;
    for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
      if (start_q.channel == ChannelWidth'(ch)) begin
        start_slot = control_fetch_slot_i[ch];
        start_chip = control_fetch_chip_i[ch];
      end
    end
  end

  assign start_length = control_channel_slots_i[start_slot].length;
  assign start_ahead  = (start_chip == '0) ? start_length - ChipOne : start_chip - ChipOne;

  // ===========================================================================
  // Fetch issue, decided a cycle ahead of the channel's own slot
  // ===========================================================================
  logic   [ChannelWidth-1:0] next;
  phase_e                    next_phase;
  logic   [   SlotWidth-1:0] next_slot;
  logic   [   ChipWidth-1:0] next_length;
  logic   [   ChipWidth-1:0] next_ahead;
  logic   [   ChipWidth-1:0] next_ahead_step;
  logic                      load_issue;
  logic                      advance_issue;
  logic                      issue;

  assign next = (ingress_fetch_slot_i == LastChannel) ? '0 : ingress_fetch_slot_i + 1'b1;
  logic                      next_pending;
  logic [LoadCountWidth-1:0] next_load_count;

  always_comb begin
    next_phase      = PhaseIdle;
    next_slot       = '0;
    next_ahead      = '0;
    next_load_count = '0;
    next_pending    = 1'b0;
    for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
      if (next == ChannelWidth'(ch)) begin
        next_phase      = table_fetch_phase_i[ch];
        next_slot       = control_fetch_slot_i[ch];
        next_ahead      = ahead_q[ch];
        next_load_count = load_count_q[ch];
        next_pending    = fetch_pending_q[ch];
      end
    end
  end

  assign next_length = control_channel_slots_i[next_slot].length;

  assign next_ahead_step = (next_ahead + ChipOne == next_length) ? '0 : next_ahead + ChipOne;

  assign load_issue = ((next_phase == PhasePending) || (next_phase == PhaseStopPending))
      && (next_load_count != LoadCount) && !(start_q.valid && start_q.channel == next);
  assign advance_issue = next_pending
      && ((next_phase == PhaseRunning) || (next_phase == PhaseStopRunning));
  assign issue = load_issue || advance_issue;

  logic                    fetch_valid_q;
  logic [   SlotWidth-1:0] fetch_slot_q;
  logic [   ChipWidth-1:0] fetch_chip_q;
  logic [ChannelWidth-1:0] fetch_channel_q;
  logic                    fetch_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= issue;
    end
  end

  // This copy of fetch_valid_q selects the code store macro address. It has no
  // asynchronous reset, because clearing it between edges would move the
  // address under a write.
  logic fetch_select_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fetch_select_q <= 1'b0;
    end else begin
      fetch_select_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      fetch_slot_q    <= next_slot;
      fetch_chip_q    <= next_ahead;
      fetch_channel_q <= next;
      fetch_load_q    <= load_issue;
    end
  end

  assign channel_store_fetch_o = '{
          valid: fetch_valid_q,
          select: fetch_select_q,
          slot: fetch_slot_q,
          chip: fetch_chip_q
      };

  // ===========================================================================
  // Response tracking
  // ===========================================================================
  logic                    response_valid_s1;
  logic                    response_valid_s2;
  logic [ChannelWidth-1:0] response_channel_s1;
  logic [ChannelWidth-1:0] response_channel_s2;
  logic                    response_load_s1;
  logic                    response_load_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_valid_s1 <= 1'b0;
      response_valid_s2 <= 1'b0;
    end else begin
      response_valid_s1 <= fetch_valid_q;
      response_valid_s2 <= response_valid_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      response_channel_s1 <= fetch_channel_q;
      response_load_s1    <= fetch_load_q;
    end
    if (response_valid_s1) begin
      response_channel_s2 <= response_channel_s1;
      response_load_s2    <= response_load_s1;
    end
  end

  // ===========================================================================
  // Per-channel fetch state
  // ===========================================================================
  writeback_t writeback;
  logic       advance_here;

  assign writeback = dump_fetch_writeback_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_count_q    <= '0;
      fetch_pending_q <= '0;
    end else begin
      for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
        if (table_start_i.valid && (table_start_i.channel == ChannelWidth'(ch))) begin
          load_count_q[ch] <= '0;
        end else if (load_issue && (next == ChannelWidth'(ch))) begin
          load_count_q[ch] <= load_count_q[ch] + 1'b1;
        end

        if (table_start_i.valid && (table_start_i.channel == ChannelWidth'(ch))) begin
          fetch_pending_q[ch] <= 1'b0;
        end else if (advance_here && (writeback.channel == ChannelWidth'(ch))) begin
          fetch_pending_q[ch] <= 1'b1;
        end else if (advance_issue && (next == ChannelWidth'(ch))) begin
          fetch_pending_q[ch] <= 1'b0;
        end
      end
    end
  end

  assign advance_here = writeback.valid && writeback.advance;

  // A load shifts the new chip in at the top. An advance shifts the window in
  // stage 7 and its fetched chip fills the top some cycles into the next sweep.
  always_ff @(posedge clk_i) begin
    for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
      if (start_q.valid && (start_q.channel == ChannelWidth'(ch))) begin
        ahead_q[ch] <= start_ahead;
      end else if (issue && (next == ChannelWidth'(ch))) begin
        ahead_q[ch] <= next_ahead_step;
      end

      if (response_valid_s2 && (response_channel_s2 == ChannelWidth'(ch))) begin
        if (response_load_s2) begin
          window_q[ch] <= {store_channel_fetch_i.chip, window_q[ch][WindowChips-1:1]};
        end else begin
          window_q[ch][WindowChips-1] <= store_channel_fetch_i.chip;
        end
      end else if (advance_here && (writeback.channel == ChannelWidth'(ch))) begin
        window_q[ch][WindowChips-2:0] <= window_q[ch][WindowChips-1:1];
      end
    end
  end

  always_comb begin
    fetch_state_window_o = '0;
    for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
      if (ingress_fetch_slot_i == ChannelWidth'(ch)) begin
        fetch_state_window_o = window_q[ch];
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{
      store_channel_fetch_i.valid,
      writeback.dump,
      writeback.recompute,
      writeback.number,
      writeback.remainder,
      writeback.run_next,
      writeback.late
  };

endmodule
