// =============================================================================
// bba_trk_record_fifo.sv : record beat FIFO and AXI4-Stream output
// =============================================================================

module bba_trk_record_fifo
  import bba_trk_pkg::*;
#(
    parameter  int unsigned Depth      = RecordFifoBeats,
    localparam int unsigned PtrWidth   = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 push_i,
    input logic [BeatWidth-1:0] push_data_i,
    input logic                 push_last_i,

    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [BeatWidth-1:0] m_axis_tdata_o,
    output logic                 m_axis_tlast_o,

    output logic [CountWidth-1:0] beats_o
);

  typedef struct packed {
    logic                 last;
    logic [BeatWidth-1:0] data;
  } beat_t;

  localparam logic [PtrWidth-1:0] LastEntry = PtrWidth'(Depth - 1);

  logic  [  PtrWidth-1:0] write_ptr_q;
  logic  [  PtrWidth-1:0] read_ptr_q;
  logic  [CountWidth-1:0] stored_q;
  logic  [CountWidth-1:0] beats_q;
  logic                   read_en;
  logic                   read_pending_q;
  beat_t                  read_beat;
  logic                   pop;

  logic                   head_valid_q;
  logic                   head_last_q;
  logic  [ BeatWidth-1:0] head_data_q;
  logic                   spare_valid_q;
  beat_t                  spare_q;
  logic                   head_load;
  logic                   head_valid_next;
  logic                   spare_valid_next;
  logic                   spare_load;
  logic  [           1:0] held_after_pop;

  assign pop = head_valid_q && m_axis_tready_i;

  // ===========================================================================
  // Storage
  // ===========================================================================
  bba_ram_2p #(
      .Depth(Depth),
      .Width(BeatWidth)
  ) u_data_ram (
      .clk_i       (clk_i),
      .write_en_i  (push_i),
      .write_addr_i(write_ptr_q),
      .write_data_i(push_data_i),
      .read_en_i   (read_en),
      .read_addr_i (read_ptr_q),
      .read_data_o (read_beat.data)
  );

  bba_ram_2p #(
      .Depth(Depth),
      .Width(1)
  ) u_last_ram (
      .clk_i       (clk_i),
      .write_en_i  (push_i),
      .write_addr_i(write_ptr_q),
      .write_data_i(push_last_i),
      .read_en_i   (read_en),
      .read_addr_i (read_ptr_q),
      .read_data_o (read_beat.last)
  );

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

  // Beats still in the RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= '0;
    end else if (push_i != read_en) begin
      stored_q <= push_i ? stored_q + 1'b1 : stored_q - 1'b1;
    end
  end

  // Beats not yet sent, output stage included
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
    end else if (push_i != pop) begin
      beats_q <= push_i ? beats_q + 1'b1 : beats_q - 1'b1;
    end
  end

  assign beats_o = beats_q;

  // ===========================================================================
  // Prefetch
  // ===========================================================================
  // Two output registers let a read be issued every cycle, so the stream
  // sends a beat in every cycle with TREADY high.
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

  // The head's last flag is control seen at the port, so it is reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_last_q <= 1'b0;
    end else if (head_load) begin
      head_last_q <= head_valid_next && (spare_valid_q ? spare_q.last : read_beat.last);
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load && head_valid_next) begin
      head_data_q <= spare_valid_q ? spare_q.data : read_beat.data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (spare_load) begin
      spare_q <= read_beat;
    end
  end

  assign m_axis_tvalid_o = head_valid_q;
  assign m_axis_tdata_o  = head_data_q;
  assign m_axis_tlast_o  = head_last_q && head_valid_q;

endmodule
