// =============================================================================
// bba_trk_code_store.sv : replica chip store, fetches and APB window
// =============================================================================

module bba_trk_code_store
  import bba_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  fetch_req_t channel_store_fetch_i,
    output fetch_rsp_t store_channel_fetch_o,

    input  code_access_t                    control_store_access_i,
    output logic                            store_control_ready_o,
    output logic         [ApbDataWidth-1:0] store_control_rdata_o
);

  localparam int unsigned RowChipWidth = $clog2(StoreWidth);
  localparam int unsigned WordSelectWidth = $clog2(StoreWidth / ApbDataWidth);
  localparam int unsigned WordsPerRow = StoreWidth / ApbDataWidth;
  localparam int unsigned ByteCount = ApbDataWidth / 8;

  // ===========================================================================
  // Local types
  // ===========================================================================
  typedef enum logic [1:0] {
    AccessIdle  = 2'd0,
    AccessRead  = 2'd1,
    AccessWrite = 2'd2,
    AccessDone  = 2'd3
  } access_state_e;

  typedef logic [WordsPerRow-1:0][ApbDataWidth-1:0] store_row_t;

  fetch_req_t                          fetch;
  code_access_t                        access;

  logic                                ram_req;
  logic                                ram_write;
  logic          [ StoreAddrWidth-1:0] ram_addr;
  logic          [     StoreWidth-1:0] ram_wdata;
  logic          [     StoreWidth-1:0] ram_rdata;
  store_row_t                          ram_rdata_words;

  access_state_e                       access_state_q;
  access_state_e                       access_state_copy_q;
  access_state_e                       access_state_next;
  logic                                access_write_q;
  logic                                access_read_issue;
  logic                                access_write_issue;
  logic                                macro_read;
  logic                                macro_write;
  logic          [ StoreAddrWidth-1:0] access_row;
  logic          [WordSelectWidth-1:0] access_word_select;

  assign fetch = channel_store_fetch_i;
  assign access = control_store_access_i;
  assign access_row = {access.slot, access.word[CodeWordIndexWidth-1:WordSelectWidth]};
  assign access_word_select = access.word[WordSelectWidth-1:0];

  // ===========================================================================
  // Macro port
  // ===========================================================================
  // A fetch always owns the port. The APB access uses only cycles without one.
  assign access_read_issue = (access_state_q == AccessIdle) && access.valid && !fetch.valid;
  assign access_write_issue = (access_state_q == AccessWrite) && !fetch.valid;

  // A reset between edges may only drop the enables, so the address, data and
  // select come from flops without reset. Each enable term is one flop that
  // the reset clears, gated by flops without reset.
  assign macro_read = access.valid && (access_state_copy_q == AccessIdle) && !fetch.select;
  assign macro_write = access_write_q && !fetch.select;

  assign ram_req = fetch.valid || macro_read || macro_write;
  assign ram_write = macro_write;
  assign ram_addr = fetch.select ? {fetch.slot, fetch.chip[ChipWidth-1:RowChipWidth]} : access_row;

  bba_ram_sp #(
      .Depth(StoreDepth),
      .Width(StoreWidth)
  ) u_store_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign ram_rdata_words = ram_rdata;

  // ===========================================================================
  // Fetch pipeline
  // ===========================================================================
  logic                    fetch_valid_s1;
  logic [RowChipWidth-1:0] fetch_bit_s1;
  logic                    fetch_valid_s2;
  logic                    fetch_chip_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_s1 <= 1'b0;
      fetch_valid_s2 <= 1'b0;
    end else begin
      fetch_valid_s1 <= fetch.valid;
      fetch_valid_s2 <= fetch_valid_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch.valid) begin
      fetch_bit_s1 <= fetch.chip[RowChipWidth-1:0];
    end
  end

  // The macro output is sampled only in the cycle after its read, because a
  // later APB read or write-back may change it.
  always_ff @(posedge clk_i) begin
    if (fetch_valid_s1) begin
      fetch_chip_s2 <= ram_rdata[fetch_bit_s1];
    end
  end

  assign store_channel_fetch_o = '{valid: fetch_valid_s2, chip: fetch_chip_s2};

  // ===========================================================================
  // APB access
  // ===========================================================================
  always_comb begin
    access_state_next = access_state_q;
    case (access_state_q)
      AccessIdle: begin
        if (access_read_issue) begin
          access_state_next = AccessRead;
        end
      end
      AccessRead: begin
        access_state_next = access.write ? AccessWrite : AccessDone;
      end
      AccessWrite: begin
        if (access_write_issue) begin
          access_state_next = AccessDone;
        end
      end
      AccessDone: begin
        access_state_next = AccessIdle;
      end
      default: begin
        access_state_next = AccessIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_state_q <= AccessIdle;
      access_write_q <= 1'b0;
    end else begin
      access_state_q <= access_state_next;
      access_write_q <= access_state_next == AccessWrite;
    end
  end

  // This copy of the state gates the macro read enable. It has no
  // asynchronous reset, because a reset back to idle could raise the enable
  // between edges.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      access_state_copy_q <= AccessIdle;
    end else begin
      access_state_copy_q <= access_state_next;
    end
  end

  // Read data and the merged row
  logic                          access_data_s1;
  logic       [ApbDataWidth-1:0] access_rdata_q;
  store_row_t                    merge_row;
  store_row_t                    merge_row_q;

  assign access_data_s1 = access_state_q == AccessRead;

  always_comb begin
    merge_row = ram_rdata_words;
    for (int unsigned b = 0; b < ByteCount; b++) begin
      if (access.strb[b]) begin
        merge_row[access_word_select][8*b+:8] = access.wdata[8*b+:8];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_data_s1) begin
      access_rdata_q <= access.write ? '0 : ram_rdata_words[access_word_select];
    end
  end

  // The merged row is held here until a free cycle, so a fetch between the
  // read and the write-back neither sees nor disturbs it.
  always_ff @(posedge clk_i) begin
    if (access_data_s1 && access.write) begin
      merge_row_q <= merge_row;
    end
  end

  assign ram_wdata             = merge_row_q;
  assign store_control_ready_o = access_state_q == AccessDone;
  assign store_control_rdata_o = access_rdata_q;

endmodule
