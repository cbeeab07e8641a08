// =============================================================================
// bba_formal_fifo_order.sv : FIFO order, loss and duplication proof harness
// =============================================================================

module bba_formal_fifo_order
  import bba_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic push_i,
    input logic push_data_i,
    input logic pop_i,
    input logic watch_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1) + 1;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  // The proof starts from this initial value, which holds reset in the
  // first cycle. Nothing in the design relies on it.
  // verilator lint_off PROCASSINIT
  logic first_cycle_q = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  a_reset_first :
  assume property (@(posedge clk_i) !first_cycle_q || !rst_ni);

  // ===========================================================================
  // FIFO, one data bit
  // ===========================================================================
  // Every data bit takes the same path, so one bit that marks a single
  // watched entry stands for the whole word.
  logic                       full;
  logic                       empty;
  logic                       pop_data;
  logic [$clog2(Depth+1)-1:0] count;

  bba_fifo #(
      .Width(1),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .push_data_i(push_data_i),
      .full_o     (full),
      .pop_i      (pop_i),
      .pop_data_o (pop_data),
      .empty_o    (empty),
      .count_o    (count)
  );

  // ===========================================================================
  // Watched entry
  // ===========================================================================
  logic                  push_accept;
  logic                  pop_accept;
  logic                  watch_now;
  logic                  watched_q;
  logic                  watched_gone_q;
  logic                  watched_pending;
  logic [CountWidth-1:0] watched_index_q;
  logic [CountWidth-1:0] pushed_q;
  logic [CountWidth-1:0] popped_q;

  assign push_accept = push_i && !full;
  assign pop_accept  = pop_i && !empty;
  assign watch_now   = push_accept && watch_i && !watched_q;

  a_mark_only_watched :
  assume property (@(posedge clk_i) !rst_ni || !push_accept || push_data_i == watch_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else begin
      pushed_q <= pushed_q + CountWidth'(push_accept);
      popped_q <= popped_q + CountWidth'(pop_accept);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q       <= 1'b0;
      watched_index_q <= '0;
    end else if (watch_now) begin
      watched_q       <= 1'b1;
      watched_index_q <= pushed_q;
    end
  end

  // The counters wrap, so the watched entry is expected once only
  assign watched_pending = watched_q && !watched_gone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_gone_q <= 1'b0;
    end else if (pop_accept && watched_pending && popped_q == watched_index_q) begin
      watched_gone_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Entries leave in order, each once
  // ===========================================================================
  a_pop_in_order :
  assert property (@(posedge clk_i)
      !rst_ni || !pop_accept || pop_data == (watched_pending && popped_q == watched_index_q));

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  logic [CountWidth-1:0] held;

  assign held = pushed_q - popped_q;

  a_count_matches :
  assert property (@(posedge clk_i)
      !rst_ni || held <= CountWidth'(Depth) && 32'(count) == 32'(held));

endmodule
