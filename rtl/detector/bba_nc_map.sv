// =============================================================================
// bba_nc_map.sv : two-bank noncoherent map in single-port macros
// =============================================================================

module bba_nc_map
  import bba_pkg::*;
  import bba_detector_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input map_access_t accum_map_read_i,
    input map_access_t accum_map_write_i,
    input map_word_t   accum_map_wdata_i,

    input logic                     sweep_map_req_i,
    input logic [BankAddrWidth-1:0] sweep_map_addr_i,

    output map_word_t [BankCount-1:0] map_rdata_o
);

  // ===========================================================================
  // Bank ports
  // ===========================================================================
  // The schedules of the accumulator and the sweep never meet on one bank, so
  // the port is a plain select.
  logic [BankCount-1:0]                    bank_read;
  logic [BankCount-1:0]                    bank_write;
  logic [BankCount-1:0]                    bank_sweep;
  logic [BankCount-1:0]                    bank_req;
  logic [BankCount-1:0][BankAddrWidth-1:0] bank_addr;

  for (genvar bank = 0; bank < BankCount; bank++) begin : g_bank_port
    assign bank_read[bank]  = accum_map_read_i.req && (accum_map_read_i.bank == 1'(bank));
    assign bank_write[bank] = accum_map_write_i.req && (accum_map_write_i.bank == 1'(bank));
    assign bank_sweep[bank] = sweep_map_req_i;
    assign bank_req[bank]   = bank_read[bank] || bank_write[bank] || bank_sweep[bank];

    always_comb begin
      if (bank_write[bank]) begin
        bank_addr[bank] = accum_map_write_i.addr;
      end else if (bank_read[bank]) begin
        bank_addr[bank] = accum_map_read_i.addr;
      end else begin
        bank_addr[bank] = sweep_map_addr_i;
      end
    end
  end

  // ===========================================================================
  // Macros
  // ===========================================================================
  // Rows 128 m to 128 m + 127 of a bank sit in macro m.
  for (genvar bank = 0; bank < BankCount; bank++) begin : g_bank
    logic [MacroSelWidth-1:0] macro_sel;
    logic [MacroSelWidth-1:0] read_macro_q;
    map_word_t [MacrosPerBank-1:0] macro_rdata;

    assign macro_sel = bank_addr[bank][BankAddrWidth-1-:MacroSelWidth];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_macro_q <= '0;
      end else if (bank_req[bank] && !bank_write[bank]) begin
        read_macro_q <= macro_sel;
      end
    end

    for (genvar macro = 0; macro < MacrosPerBank; macro++) begin : g_macro
      bba_ram_sp #(
          .Depth(MacroDepth),
          .Width(WordWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (bank_req[bank] && (macro_sel == MacroSelWidth'(macro))),
          .we_i   (bank_write[bank]),
          .addr_i (bank_addr[bank][MacroAddrWidth-1:0]),
          .wdata_i(accum_map_wdata_i),
          .rdata_o(macro_rdata[macro])
      );
    end

    always_comb begin
      map_rdata_o[bank] = macro_rdata[0];
      for (int unsigned macro = 1; macro < MacrosPerBank; macro++) begin
        if (read_macro_q == MacroSelWidth'(macro)) begin
          map_rdata_o[bank] = macro_rdata[macro];
        end
      end
    end
  end

endmodule
