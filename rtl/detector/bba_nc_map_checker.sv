// =============================================================================
// bba_nc_map_checker.sv : map bank port exclusion assertions
// =============================================================================

module bba_nc_map_checker
  import bba_detector_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [BankCount-1:0] bank_read_i,
    input logic [BankCount-1:0] bank_write_i,
    input logic [BankCount-1:0] bank_sweep_i
);

  // ===========================================================================
  // One access per bank and cycle
  // ===========================================================================
  for (genvar bank = 0; bank < BankCount; bank++) begin : g_bank
    bank_accessed_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {bank_read_i[bank], bank_write_i[bank], bank_sweep_i[bank]}
    ))
    else $error("map bank %0d accessed twice in one cycle", bank);
  end

endmodule
