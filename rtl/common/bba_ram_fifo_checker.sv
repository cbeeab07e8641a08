// =============================================================================
// bba_ram_fifo_checker.sv : RAM FIFO order, count and handshake assertions
// =============================================================================

// The disable iff samples the reset that the design uses asynchronously
// verilator lint_off SYNCASYNCNET
module bba_ram_fifo_checker #(
    parameter  int unsigned Depth      = 64,
    parameter  int unsigned Width      = 64,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  push_i,
    input logic [     Width-1:0] push_data_i,
    input logic                  pop_valid_o,
    input logic [     Width-1:0] pop_data_o,
    input logic                  pop_ready_i,
    input logic [CountWidth-1:0] count_o,
    input logic [CountWidth-1:0] stored_q,
    input logic                  read_en,
    input logic                  read_pending_q,
    input logic                  head_valid_q,
    input logic                  spare_valid_q
);

  logic checker_rst_n;
  logic pop;
  logic full;

  assign checker_rst_n = rst_ni;
  assign pop = pop_valid_o && pop_ready_i;
  assign full = 32'(count_o) == Depth;

  // ===========================================================================
  // Reference queue
  // ===========================================================================
  logic        [Width-1:0] expected_q     [$];
  logic        [Width-1:0] expected_head;
  int unsigned             expected_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q.delete();
    end else begin
      if (pop && expected_q.size() != 0) begin
        void'(expected_q.pop_front());
      end
      if (push_i) begin
        expected_q.push_back(push_data_i);
      end
    end
  end

  always_comb begin
    expected_count = expected_q.size();
    expected_head  = '0;
    if (expected_count != 0) begin
      expected_head = expected_q[0];
    end
  end

  // ===========================================================================
  // Capacity
  // ===========================================================================
  // A full FIFO takes a push only in the cycle in which it pops
  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) push_i && full |-> pop)
  else $error("push while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) pop |-> count_o != '0)
  else $error("pop while empty");

  a_no_read_when_empty :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) read_en |-> stored_q != '0)
  else $error("RAM read with no stored entry");

  a_no_output_overflow :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      read_pending_q && head_valid_q && !pop_ready_i |-> !spare_valid_q)
  else $error("read data has no place in the output stage");

  // ===========================================================================
  // Counts
  // ===========================================================================
  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) 32'(count_o) == expected_count)
  else $error("count %0d, expected %0d", count_o, expected_count);

  a_count_bounded :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) 32'(count_o) <= Depth)
  else $error("count %0d above the depth", count_o);

  a_count_consistent :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      32'(count_o) == 32'(stored_q) + 32'(read_pending_q) + 32'(head_valid_q) + 32'(spare_valid_q))
  else $error("count does not match the RAM and output stage");

  a_spare_behind_head :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) spare_valid_q |-> head_valid_q)
  else $error("spare entry without a head");

  a_valid_when_not_empty :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) pop_valid_o |-> count_o != '0)
  else $error("valid while empty");

  // ===========================================================================
  // Handshake, order and throughput
  // ===========================================================================
  a_entry_stable :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(
      pop_data_o
  ))
  else $error("entry changed while waiting");

  a_head_in_order :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      pop_valid_o |-> pop_data_o == expected_head)
  else $error("head does not match the oldest push");

  a_prefetch_progress :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      count_o != '0 |-> ##[0:2] pop_valid_o)
  else $error("entry not presented within two cycles");

  a_full_rate :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      pop && count_o > CountWidth'(2) |=> pop_valid_o)
  else $error("bubble in the output with entries waiting");

endmodule
