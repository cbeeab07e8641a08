// =============================================================================
// bba_apb_checker.sv : APB4 slave and replica request assertions
// =============================================================================

module bba_apb_checker
  import bba_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            psel_i,
    input logic                            penable_i,
    input logic                            pwrite_i,
    input logic         [ApbAddrWidth-1:0] paddr_i,
    input logic         [ApbDataWidth-1:0] pwdata_i,
    input logic         [ApbStrbWidth-1:0] pstrb_i,
    input logic         [ApbDataWidth-1:0] prdata_o,
    input logic                            pready_o,
    input logic                            pslverr_o,
    input replica_req_t                    replica_req_o,
    input logic                            replica_ack_i
);

  // ===========================================================================
  // Reset
  // ===========================================================================
  // The first edge of a reset from a random start is not checked
  property idle_in_reset_p;
    @(posedge clk_i) !rst_ni [* 2] |-> !pready_o && !pslverr_o;
  endproperty
  assert property (idle_in_reset_p)
  else $error("APB: response while in reset");

  // ===========================================================================
  // Bus protocol
  // ===========================================================================
  bba_apb_protocol_checker #(
      .AddrWidth (ApbAddrWidth),
      .DataWidth (ApbDataWidth),
      .StrbWidth (ApbStrbWidth),
      .WaitStates(1'b1),
      .Label     ("APB")
  ) u_protocol (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .prdata_o (prdata_o),
      .pready_o (pready_o),
      .pslverr_o(pslverr_o)
  );

  // ===========================================================================
  // Replica requests
  // ===========================================================================
  property replica_held_p;
    @(posedge clk_i) disable iff (!rst_ni)
      replica_req_o.valid && !replica_ack_i |=> replica_req_o.valid && $stable(
        replica_req_o
    );
  endproperty
  assert property (replica_held_p)
  else $error("APB: replica request dropped or changed before its acknowledge");

  property replica_ack_with_request_p;
    @(posedge clk_i) disable iff (!rst_ni) replica_ack_i |-> replica_req_o.valid;
  endproperty
  assert property (replica_ack_with_request_p)
  else $error("APB: replica acknowledge without a request");

  property replica_in_access_p;
    @(posedge clk_i) disable iff (!rst_ni)
      replica_req_o.valid |-> psel_i && penable_i && paddr_i[ApbAddrWidth-1];
  endproperty
  assert property (replica_in_access_p)
  else $error("APB: replica request outside its transfer");

endmodule
