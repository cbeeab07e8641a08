// =============================================================================
// bba_ram_fifo.sv : FIFO in the RAM wrapper with a prefetching head
// =============================================================================

module bba_ram_fifo #(
    parameter  int unsigned Depth      = 64,
    parameter  int unsigned Width      = 64,
    parameter  int unsigned FlagWidth  = 0,
    localparam int unsigned PtrWidth   = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             push_i,
    input logic [Width-1:0] push_data_i,

    output logic             pop_valid_o,
    output logic [Width-1:0] pop_data_o,
    input  logic             pop_ready_i,

    output logic [CountWidth-1:0] count_o
);

  // The top FlagWidth bits of an entry sit in a flop array of their own, so a
  // flag beside a payload of whole macro tiles costs no extra tile. Their
  // head register is reset, because such a flag is control at the port.
  localparam int unsigned MainWidth = Width - FlagWidth;
  localparam logic [PtrWidth-1:0] LastEntry = PtrWidth'(Depth - 1);

  logic [  PtrWidth-1:0] write_ptr_q;
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] stored_q;
  logic [CountWidth-1:0] count_q;
  logic                  read_en;
  logic                  read_pending_q;
  logic [     Width-1:0] read_data;
  logic                  pop;

  logic                  head_valid_q;
  logic [ MainWidth-1:0] head_q;
  logic [     Width-1:0] head_next;
  logic                  spare_valid_q;
  logic [     Width-1:0] spare_q;
  logic                  head_load;
  logic                  head_valid_next;
  logic                  spare_valid_next;
  logic                  spare_load;
  logic [           1:0] held_after_pop;

  assign pop = head_valid_q && pop_ready_i;

  // ===========================================================================
  // Storage
  // ===========================================================================
  bba_ram_2p #(
      .Depth(Depth),
      .Width(MainWidth)
  ) u_ram (
      .clk_i       (clk_i),
      .write_en_i  (push_i),
      .write_addr_i(write_ptr_q),
      .write_data_i(push_data_i[MainWidth-1:0]),
      .read_en_i   (read_en),
      .read_addr_i (read_ptr_q),
      .read_data_o (read_data[MainWidth-1:0])
  );

  if (FlagWidth > 0) begin : g_flag_ram
    bba_ram_2p #(
        .Depth(Depth),
        .Width(FlagWidth)
    ) u_flag_ram (
        .clk_i       (clk_i),
        .write_en_i  (push_i),
        .write_addr_i(write_ptr_q),
        .write_data_i(push_data_i[Width-1:MainWidth]),
        .read_en_i   (read_en),
        .read_addr_i (read_ptr_q),
        .read_data_o (read_data[Width-1:MainWidth])
    );
  end

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
    end else if (push_i) begin
      write_ptr_q <= (write_ptr_q == LastEntry) ? '0 : write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
    end else if (read_en) begin
      read_ptr_q <= (read_ptr_q == LastEntry) ? '0 : read_ptr_q + 1'b1;
    end
  end

  // Entries still in the RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= '0;
    end else if (push_i != read_en) begin
      stored_q <= push_i ? stored_q + 1'b1 : stored_q - 1'b1;
    end
  end

  // Entries in the FIFO, output stage included
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push_i != pop) begin
      count_q <= push_i ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign count_o = count_q;

  // ===========================================================================
  // Prefetch
  // ===========================================================================
  // The output stage holds two entries, so a read issued now always has a
  // place when its data returns and the FIFO pops one entry every cycle.
  assign held_after_pop = 2'(head_valid_q) + 2'(spare_valid_q) + 2'(read_pending_q) - 2'(pop);
  assign read_en = (stored_q != '0) && (held_after_pop < 2'd2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read_en;
    end
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================
  assign head_load = !head_valid_q || pop;

  always_comb begin
    if (head_load) begin
      head_valid_next  = spare_valid_q || read_pending_q;
      spare_valid_next = spare_valid_q && read_pending_q;
      spare_load       = spare_valid_q && read_pending_q;
    end else begin
      head_valid_next  = 1'b1;
      spare_valid_next = spare_valid_q || read_pending_q;
      spare_load       = read_pending_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      head_valid_q  <= head_valid_next;
      spare_valid_q <= spare_valid_next;
    end
  end

  assign head_next = spare_valid_q ? spare_q : read_data;

  always_ff @(posedge clk_i) begin
    if (head_load && head_valid_next) begin
      head_q <= head_next[MainWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (spare_load) begin
      spare_q <= read_data;
    end
  end

  assign pop_valid_o = head_valid_q;
  assign pop_data_o[MainWidth-1:0] = head_q;

  if (FlagWidth > 0) begin : g_flag_head
    logic [FlagWidth-1:0] flag_head_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flag_head_q <= '0;
      end else if (head_load && head_valid_next) begin
        flag_head_q <= head_next[Width-1:MainWidth];
      end
    end

    assign pop_data_o[Width-1:MainWidth] = flag_head_q;
  end

endmodule
