// =============================================================================
// bba_chip_fetch.sv : next chip prefetch for the active window
// =============================================================================

module bba_chip_fetch
  import bba_pkg::*;
  import bba_code_pkg::*;
#(
    parameter bit SecondaryEnable = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Window swap and chip consumption
    input logic                             window_fetch_swap_i,
    input logic                             window_fetch_swap_copy_i,
    input chip_pos_t                        preload_fetch_start_i,
    input slot_config_t                     preload_fetch_setup_i,
    input logic         [CodeSlotWidth-1:0] window_fetch_slot_i,
    input slot_config_t                     window_fetch_setup_i,
    input logic                             window_fetch_consume_i,

    // Replica RAM
    output logic                        fetch_port_req_o,
    output logic [ReplicaAddrWidth-1:0] fetch_port_addr_o,
    input  logic                        port_fetch_grant_i,
    input  logic [ReplicaWordWidth-1:0] port_fetch_rdata_i,

    // Chip after the one at window position 0
    output window_cell_t fetch_window_cell_o
);

  chip_pos_t                        next_pos_q;
  chip_pos_t                        start_pos;
  chip_pos_t                        step_pos;
  logic                             next_code_q;
  logic                             next_pending_q;
  logic      [ReplicaWordWidth-1:0] word_q;
  logic      [  WordIndexWidth-1:0] word_index_q;
  logic                             word_valid_q;
  logic      [  WordIndexWidth-1:0] request_index_q;
  logic                             request_inflight_q;
  logic                             word_hit;
  logic      [  WordIndexWidth-1:0] next_index_copy_q;
  logic                             next_pending_copy_q;
  logic                             word_valid_copy_q;
  logic                             request_inflight_copy_q;
  logic                             word_hit_copy;
  logic                             request_grant;
  logic                             unused_setup;

  // ===========================================================================
  // Word buffer lookup
  // ===========================================================================
  assign word_hit = word_valid_q && (word_index_q == next_pos_q.chip[ChipWidth-1:WordChipWidth]);
  assign word_hit_copy = word_valid_copy_q && (word_index_q == next_index_copy_q);

  // Request and address come from the copies without reset
  assign fetch_port_req_o = next_pending_copy_q && !word_hit_copy && !request_inflight_copy_q
                         && !window_fetch_swap_copy_i;
  assign fetch_port_addr_o = {window_fetch_slot_i, next_index_copy_q};
  assign request_grant = fetch_port_req_o && port_fetch_grant_i;

  assign start_pos = chip_forward(
      preload_fetch_start_i,
      preload_fetch_setup_i.code_length,
      preload_fetch_setup_i.sec_chip_length,
      preload_fetch_setup_i.sec_length
  );
  assign step_pos = chip_forward(
      next_pos_q,
      window_fetch_setup_i.code_length,
      window_fetch_setup_i.sec_chip_length,
      window_fetch_setup_i.sec_length
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_pos_q         <= '0;
      next_pending_q     <= 1'b0;
      word_valid_q       <= 1'b0;
      request_inflight_q <= 1'b0;
    end else if (window_fetch_swap_i) begin
      next_pos_q <= start_pos;
      next_pending_q <= 1'b1;
      word_valid_q <= 1'b0;
      request_inflight_q <= 1'b0;
    end else begin
      request_inflight_q <= request_grant;
      if (request_inflight_q) begin
        word_valid_q <= 1'b1;
      end
      if (window_fetch_consume_i) begin
        next_pos_q <= step_pos;
        next_pending_q <= 1'b1;
      end else if (word_hit) begin
        next_pending_q <= 1'b0;
      end
    end
  end

  // Copies of the request state without asynchronous reset. The replica RAM
  // address and enables follow them, and a reset could otherwise move the
  // address while the RAM enable falls.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_index_copy_q       <= '0;
      next_pending_copy_q     <= 1'b0;
      word_valid_copy_q       <= 1'b0;
      request_inflight_copy_q <= 1'b0;
    end else if (window_fetch_swap_i) begin
      next_index_copy_q       <= start_pos.chip[ChipWidth-1:WordChipWidth];
      next_pending_copy_q     <= 1'b1;
      word_valid_copy_q       <= 1'b0;
      request_inflight_copy_q <= 1'b0;
    end else begin
      request_inflight_copy_q <= request_grant;
      if (request_inflight_q) begin
        word_valid_copy_q <= 1'b1;
      end
      if (window_fetch_consume_i) begin
        next_index_copy_q   <= step_pos.chip[ChipWidth-1:WordChipWidth];
        next_pending_copy_q <= 1'b1;
      end else if (word_hit) begin
        next_pending_copy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_grant) begin
      request_index_q <= next_pos_q.chip[ChipWidth-1:WordChipWidth];
    end
    if (request_inflight_q) begin
      word_q       <= port_fetch_rdata_i;
      word_index_q <= request_index_q;
    end
    if (next_pending_q && word_hit) begin
      next_code_q <= word_q[next_pos_q.chip[WordChipWidth-1:0]];
    end
  end

  // ===========================================================================
  // Next chip
  // ===========================================================================
  assign fetch_window_cell_o.code = next_code_q;
  assign fetch_window_cell_o.sec  = SecondaryEnable
                                 && window_fetch_setup_i.sec_code[next_pos_q.sec_index];

  // The secondary code of the next job is taken from the active context
  assign unused_setup = ^preload_fetch_setup_i.sec_code;

endmodule
