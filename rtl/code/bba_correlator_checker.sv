// =============================================================================
// bba_correlator_checker.sv : correlator dump stream assertions
// =============================================================================

// Checkers take whole structs and look at some of their fields. Their
// disable iff samples the reset that the design uses asynchronously.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
module bba_correlator_checker
  import bba_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input sweep_t ingress_correlator_sweep_i,
    input dump_t  correlator_corner_dump_o
);

  // Sweep cycle to dump output
  localparam int unsigned DumpLatency = 3;
  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(SlotCount - 1);

  logic checker_rst_n;

  assign checker_rst_n = rst_ni;

  sweep_slot_order :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      ingress_correlator_sweep_i.valid && (ingress_correlator_sweep_i.slot != LastSlot)
      |=> ingress_correlator_sweep_i.valid
          && (ingress_correlator_sweep_i.slot == $past(
      ingress_correlator_sweep_i.slot
  ) + 1'b1));

  sweep_slot_start :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) $rose(
      ingress_correlator_sweep_i.valid
  ) |-> (ingress_correlator_sweep_i.slot == '0));

  dump_slot_order :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      correlator_corner_dump_o.valid && (correlator_corner_dump_o.slot != LastSlot)
      |=> correlator_corner_dump_o.valid
          && (correlator_corner_dump_o.slot == $past(
      correlator_corner_dump_o.slot
  ) + 1'b1));

  dump_slot_start :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) $rose(
      correlator_corner_dump_o.valid
  ) |-> (correlator_corner_dump_o.slot == '0));

  dump_on_last_sample :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) correlator_corner_dump_o.valid |-> $past(
      ingress_correlator_sweep_i.valid, DumpLatency
  ) && $past(
      ingress_correlator_sweep_i.dump_last, DumpLatency
  ) && (correlator_corner_dump_o.slot == $past(
      ingress_correlator_sweep_i.slot, DumpLatency
  )) && (correlator_corner_dump_o.record == $past(
      ingress_correlator_sweep_i.record, DumpLatency
  )));

  dump_follows_last_sample :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      ingress_correlator_sweep_i.valid && ingress_correlator_sweep_i.dump_last
      |-> ##DumpLatency correlator_corner_dump_o.valid);

endmodule

// verilator lint_on SYNCASYNCNET
// verilator lint_on UNUSEDSIGNAL
