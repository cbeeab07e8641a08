// =============================================================================
// bba_code_window_checker.sv : code window protocol assertions
// =============================================================================

// Checkers take whole structs and look at some of their fields. Their
// disable iff samples the reset that the design uses asynchronously.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
module bba_code_window_checker
  import bba_pkg::*;
  import bba_code_pkg::*;
#(
    // Widths of the copies as the bind concatenates them
    localparam int unsigned FetchCopyWidth = WordIndexWidth + 3,
    localparam int unsigned WalkCountWidth = $clog2(PreloadChips + 2),
    localparam int unsigned PreloadCopyWidth = 2 * ChipWidth + RecordWidth + CodeSlotWidth
                                               + WalkCountWidth + 5
) (
    input logic clk_i,
    input logic rst_ni,

    input queue_head_t                    sequencer_window_head_i,
    input job_event_t                     ingress_window_event_i,
    input sweep_t                         ingress_window_sweep_i,
    input replica_req_t                   sequencer_window_replica_i,
    input logic                           window_sequencer_replica_ack_o,
    input logic                           window_ingress_preload_done_o,
    input logic         [RecordWidth-1:0] window_ingress_preload_record_o,
    input code_bits_t                     window_correlator_bits_o,

    // Internal state
    input logic                                         swap,
    input logic                                         shadow_claimed,
    input window_ctx_t                                  shadow_ctx,
    input shadow_state_e                                shadow_state,
    input logic                                         shadow_load,
    input window_cell_t  [SlotCount-1:0][LaneCount-1:0] active_rows,
    input window_cell_t  [ HypCount-1:0]                shadow_cells,
    input logic                                         consume,
    input logic                                         next_pending,

    // Flops without reset beside the replica RAM and their originals
    input swap_copy_t                        swap_copy,
    input logic       [  FetchCopyWidth-1:0] fetch_copy,
    input logic       [  FetchCopyWidth-1:0] fetch_original,
    input logic       [PreloadCopyWidth-1:0] preload_copy,
    input logic       [PreloadCopyWidth-1:0] preload_original,
    input logic       [                 1:0] access_state_copy,
    input logic       [                 1:0] access_state,
    input logic       [ReplicaAddrWidth-1:0] access_addr
);

  localparam int unsigned ReplicaWaitMax = 64;
  // The start bound takes a preload within 230 cycles of a new head, and a few
  // of those pass before the load begins.
  localparam int unsigned PreloadCyclesMax = 226;
  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(SlotCount - 1);

  code_bits_t expected_bits;
  swap_copy_t swap_original;
  int unsigned replica_wait_q;
  int unsigned preload_cycles_q;

  logic checker_rst_n;

  assign checker_rst_n = rst_ni;

  // ===========================================================================
  // Sweep input
  // ===========================================================================
  sweep_slot_order :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      ingress_window_sweep_i.valid && (ingress_window_sweep_i.slot != LastSlot)
      |=> ingress_window_sweep_i.valid
          && (ingress_window_sweep_i.slot == $past(
      ingress_window_sweep_i.slot
  ) + 1'b1));

  sweep_slot_start :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) $rose(
      ingress_window_sweep_i.valid
  ) |-> (ingress_window_sweep_i.slot == '0));

  // ===========================================================================
  // Code bits one cycle after each sweep cycle
  // ===========================================================================
  always_comb begin
    expected_bits = '0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (swap) begin
        expected_bits.code[lane] = shadow_cells[lane].code;
        expected_bits.sec[lane]  = shadow_cells[lane].sec;
      end else begin
        expected_bits.code[lane] = active_rows[ingress_window_sweep_i.slot][lane].code;
        expected_bits.sec[lane]  = active_rows[ingress_window_sweep_i.slot][lane].sec;
      end
    end
  end

  bits_follow_sweep :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      ingress_window_sweep_i.valid |=> (window_correlator_bits_o == $past(
      expected_bits
  )));

  bits_hold_between_sweeps :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) !ingress_window_sweep_i.valid |=> $stable(
      window_correlator_bits_o
  ));

  // ===========================================================================
  // Preload and swap
  // ===========================================================================
  done_for_head :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      window_ingress_preload_done_o
      |-> sequencer_window_head_i.valid
          && (sequencer_window_head_i.record == window_ingress_preload_record_o));

  start_after_done :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      ingress_window_event_i.start |-> (shadow_state == ShadowReady)
          && (ingress_window_event_i.record == shadow_ctx.record));

  swap_claimed :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      ingress_window_sweep_i.valid && ingress_window_sweep_i.job_first
      && (ingress_window_sweep_i.slot == '0)
      |-> swap && shadow_claimed && (ingress_window_sweep_i.record == shadow_ctx.record));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preload_cycles_q <= 0;
    end else if (shadow_load) begin
      preload_cycles_q <= 1;
    end else if (shadow_state == ShadowLoading) begin
      preload_cycles_q <= preload_cycles_q + 1;
    end else begin
      preload_cycles_q <= 0;
    end
  end

  preload_time :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) preload_cycles_q < PreloadCyclesMax);

  next_chip_ready :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) consume |-> !next_pending);

  // ===========================================================================
  // Replica access
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replica_wait_q <= 0;
    end else if (sequencer_window_replica_i.valid && !window_sequencer_replica_ack_o) begin
      replica_wait_q <= replica_wait_q + 1;
    end else begin
      replica_wait_q <= 0;
    end
  end

  replica_ack_time :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) replica_wait_q < ReplicaWaitMax);

  replica_ack_with_request :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      window_sequencer_replica_ack_o |-> sequencer_window_replica_i.valid);

  // ===========================================================================
  // Copies without reset
  // ===========================================================================
  always_comb begin
    swap_original.sweep_valid     = ingress_window_sweep_i.valid;
    swap_original.sweep_slot      = ingress_window_sweep_i.slot;
    swap_original.sweep_job_first = ingress_window_sweep_i.job_first;
    swap_original.event_start     = ingress_window_event_i.start;
    swap_original.event_record    = ingress_window_event_i.record;
  end

  swap_copy_follows :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) swap_copy == swap_original);

  fetch_copy_follows :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) fetch_copy == fetch_original);

  preload_copy_follows :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) preload_copy == preload_original);

  access_copy_follows :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) access_state_copy == access_state);

  // Bit 0 of the access state marks the read and write states
  access_addr_follows :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      access_state[0] |-> access_addr == {
        sequencer_window_replica_i.slot, sequencer_window_replica_i.word[ReplicaApbWordWidth-1:1]
      });

endmodule

// verilator lint_on SYNCASYNCNET
// verilator lint_on UNUSEDSIGNAL
