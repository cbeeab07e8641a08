// =============================================================================
// bba_axis_checker.sv : AXI4-Stream master assertions
// =============================================================================

module bba_axis_checker
  import bba_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 tvalid_o,
    input logic                 tready_i,
    input logic [BeatWidth-1:0] tdata_o,
    input logic                 tlast_o
);

  // The first edge of a reset from a random start is not checked
  property idle_in_reset_p;
    @(posedge clk_i) !rst_ni [* 2] |-> !tvalid_o;
  endproperty
  assert property (idle_in_reset_p)
  else $error("AXIS: TVALID while in reset");

  property valid_held_p;
    @(posedge clk_i) disable iff (!rst_ni) tvalid_o && !tready_i |=> tvalid_o;
  endproperty
  assert property (valid_held_p)
  else $error("AXIS: TVALID dropped before TREADY");

  property data_stable_p;
    @(posedge clk_i) disable iff (!rst_ni) tvalid_o && !tready_i |=> $stable(
        tdata_o
    ) && $stable(
        tlast_o
    );
  endproperty
  assert property (data_stable_p)
  else $error("AXIS: TDATA or TLAST changed before TREADY");

endmodule
