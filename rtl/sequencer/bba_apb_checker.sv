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
  // Slave response
  // ===========================================================================
  property ready_in_access_p;
    @(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i;
  endproperty
  assert property (ready_in_access_p)
  else $error("APB: PREADY outside an access phase");

  property error_with_ready_p;
    @(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o;
  endproperty
  assert property (error_with_ready_p)
  else $error("APB: PSLVERR without PREADY");

  property error_reads_zero_p;
    @(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> prdata_o == '0;
  endproperty
  assert property (error_reads_zero_p)
  else $error("APB: error transfer with read data");

  property idle_reads_zero_p;
    @(posedge clk_i) disable iff (!rst_ni) !pready_o |-> prdata_o == '0;
  endproperty
  assert property (idle_reads_zero_p)
  else $error("APB: read data outside a completed transfer");

  // ===========================================================================
  // Master protocol
  // ===========================================================================
  property enable_with_select_p;
    @(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i;
  endproperty
  assert property (enable_with_select_p)
  else $error("APB: PENABLE without PSEL");

  property setup_then_access_p;
    @(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> psel_i && penable_i;
  endproperty
  assert property (setup_then_access_p)
  else $error("APB: setup phase not followed by an access phase");

  property access_ends_p;
    @(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && pready_o |=> !penable_i;
  endproperty
  assert property (access_ends_p)
  else $error("APB: access phase not followed by setup or idle");

  property stable_while_waiting_p;
    @(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o |=> psel_i && penable_i
                                           && $stable(
        pwrite_i
    ) && $stable(
        paddr_i
    ) && $stable(
        pwdata_i
    ) && $stable(
        pstrb_i
    );
  endproperty
  assert property (stable_while_waiting_p)
  else $error("APB: transfer changed during a wait state");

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
