// =============================================================================
// bba_fifo_checker.sv : FIFO protocol and ordering assertions
// =============================================================================

module bba_fifo_checker #(
    parameter  int unsigned Width      = 8,
    parameter  int unsigned Depth      = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  push_i,
    input logic [     Width-1:0] push_data_i,
    input logic                  full_o,
    input logic                  pop_i,
    input logic [     Width-1:0] pop_data_o,
    input logic                  empty_o,
    input logic [CountWidth-1:0] count_o
);

  logic checker_rst_n;

  assign checker_rst_n = rst_ni;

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
      if (pop_i && expected_q.size() != 0) begin
        void'(expected_q.pop_front());
      end
      if (push_i && !full_o) begin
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
  // Protocol
  // ===========================================================================
  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) push_i |-> !full_o)
  else $error("push while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) pop_i |-> !empty_o)
  else $error("pop while empty");

  // ===========================================================================
  // Count and flags
  // ===========================================================================
  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) 32'(count_o) == expected_count)
  else $error("count %0d, expected %0d", count_o, expected_count);

  a_full_flag :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) full_o == (32'(count_o) == Depth))
  else $error("full flag does not match the count");

  a_empty_flag :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) empty_o == (count_o == '0))
  else $error("empty flag does not match the count");

  // ===========================================================================
  // Order
  // ===========================================================================
  a_head_in_order :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) !empty_o |-> pop_data_o == expected_head)
  else $error("head does not match the oldest push");

endmodule
