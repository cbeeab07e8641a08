// =============================================================================
// bba_trk_record_fifo_checker.sv : record FIFO order and count assertions
// =============================================================================

// The disable iff samples the reset that the design uses asynchronously
// verilator lint_off SYNCASYNCNET
module bba_trk_record_fifo_checker
  import bba_trk_pkg::*;
#(
    parameter  int unsigned Depth      = RecordFifoBeats,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  push_i,
    input logic [ BeatWidth-1:0] push_data_i,
    input logic                  push_last_i,
    input logic                  m_axis_tvalid_o,
    input logic                  m_axis_tready_i,
    input logic [ BeatWidth-1:0] m_axis_tdata_o,
    input logic                  m_axis_tlast_o,
    input logic [CountWidth-1:0] beats_o,
    input logic [CountWidth-1:0] stored_q,
    input logic                  read_en,
    input logic                  read_pending_q,
    input logic                  head_valid_q,
    input logic                  spare_valid_q
);

  logic checker_rst_n;
  logic transfer;

  assign checker_rst_n = rst_ni;
  assign transfer = m_axis_tvalid_o && m_axis_tready_i;

  // ===========================================================================
  // Reference queue
  // ===========================================================================
  logic        [BeatWidth:0] expected_q     [$];
  logic        [BeatWidth:0] expected_head;
  int unsigned               expected_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q.delete();
    end else begin
      if (transfer && expected_q.size() != 0) begin
        void'(expected_q.pop_front());
      end
      if (push_i) begin
        expected_q.push_back({push_last_i, push_data_i});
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
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      push_i |-> (32'(beats_o) < Depth) || transfer)
  else $error("record FIFO overflow");

  a_no_read_when_empty :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) read_en |-> stored_q != '0)
  else $error("RAM read with no stored beat");

  a_no_output_overflow :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      read_pending_q && head_valid_q && !m_axis_tready_i |-> !spare_valid_q)
  else $error("read data has no place in the output stage");

  // ===========================================================================
  // Counts
  // ===========================================================================
  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) 32'(beats_o) == expected_count)
  else $error("beat count %0d, expected %0d", beats_o, expected_count);

  a_count_consistent :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      32'(beats_o) == 32'(stored_q) + 32'(read_pending_q) + 32'(head_valid_q) + 32'(spare_valid_q))
  else $error("beat count does not match the RAM and output stage");

  // ===========================================================================
  // Order and throughput
  // ===========================================================================
  a_head_in_order :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      m_axis_tvalid_o |-> {m_axis_tlast_o, m_axis_tdata_o} == expected_head)
  else $error("head does not match the oldest push");

  a_full_rate :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      transfer && beats_o > CountWidth'(2) |=> m_axis_tvalid_o)
  else $error("bubble in the stream with beats waiting");

endmodule
