// =============================================================================
// bba_fifo.sv : flop FIFO with occupancy count
// =============================================================================

module bba_fifo #(
    parameter  int unsigned Width      = 8,
    parameter  int unsigned Depth      = 4,
    localparam int unsigned PtrWidth   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             push_i,
    input  logic [Width-1:0] push_data_i,
    output logic             full_o,

    input  logic             pop_i,
    output logic [Width-1:0] pop_data_o,
    output logic             empty_o,

    output logic [CountWidth-1:0] count_o
);

  // ===========================================================================
  // Pointers and count
  // ===========================================================================
  localparam logic [PtrWidth-1:0] LastEntry = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic [  PtrWidth-1:0] write_ptr_q;
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic                  push_accept;
  logic                  pop_accept;

  assign full_o      = count_q == FullCount;
  assign empty_o     = count_q == '0;
  assign count_o     = count_q;

  // Overflow and underflow are dropped here and flagged by the checker
  assign push_accept = push_i && !full_o;
  assign pop_accept  = pop_i && !empty_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
    end else if (push_accept) begin
      write_ptr_q <= (write_ptr_q == LastEntry) ? '0 : write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
    end else if (pop_accept) begin
      read_ptr_q <= (read_ptr_q == LastEntry) ? '0 : read_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push_accept != pop_accept) begin
      count_q <= push_accept ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  logic [Width-1:0] entry_q[Depth];

  always_ff @(posedge clk_i) begin
    if (push_accept) begin
      entry_q[write_ptr_q] <= push_data_i;
    end
  end

  assign pop_data_o = entry_q[read_ptr_q];

endmodule
