// =============================================================================
// bba_apb_protocol_checker.sv : APB4 master and slave protocol assertions
// =============================================================================

module bba_apb_protocol_checker #(
    parameter int unsigned AddrWidth  = 12,
    parameter int unsigned DataWidth  = 32,
    parameter int unsigned StrbWidth  = DataWidth / 8,
    parameter bit          WaitStates = 1'b1,
    parameter string       Label      = "APB"
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 psel_i,
    input logic                 penable_i,
    input logic                 pwrite_i,
    input logic [AddrWidth-1:0] paddr_i,
    input logic [DataWidth-1:0] pwdata_i,
    input logic [StrbWidth-1:0] pstrb_i,
    input logic [DataWidth-1:0] prdata_o,
    input logic                 pready_o,
    input logic                 pslverr_o
);

  logic transfer_done;

  assign transfer_done = psel_i && penable_i && pready_o;

  // ===========================================================================
  // Master protocol
  // ===========================================================================
  property enable_with_select_p;
    @(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i;
  endproperty
  assert property (enable_with_select_p)
  else $error("%s: PENABLE without PSEL", Label);

  property setup_then_access_p;
    @(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> psel_i && penable_i;
  endproperty
  assert property (setup_then_access_p)
  else $error("%s: setup phase not followed by an access phase", Label);

  // A slave may decode the transfer in its setup cycle
  property setup_held_p;
    @(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> $stable(
        pwrite_i
    ) && $stable(
        paddr_i
    ) && $stable(
        pwdata_i
    ) && $stable(
        pstrb_i
    );
  endproperty
  assert property (setup_held_p)
  else $error("%s: transfer changed between its setup and access phases", Label);

  property access_ends_p;
    @(posedge clk_i) disable iff (!rst_ni) transfer_done |=> !penable_i;
  endproperty
  assert property (access_ends_p)
  else $error("%s: access phase not followed by setup or idle", Label);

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
  else $error("%s: transfer changed during a wait state", Label);

  // ===========================================================================
  // Slave response
  // ===========================================================================
  if (WaitStates) begin : g_wait_states
    property ready_in_access_p;
      @(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i;
    endproperty
    assert property (ready_in_access_p)
    else $error("%s: PREADY outside an access phase", Label);
  end else begin : g_no_wait_states
    // Gated by the sampled reset, so the edge that releases it is not checked
    property ready_out_of_reset_p;
      @(posedge clk_i) rst_ni |-> pready_o;
    endproperty
    assert property (ready_out_of_reset_p)
    else $error("%s: wait state", Label);
  end

  property error_in_transfer_p;
    @(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> transfer_done;
  endproperty
  assert property (error_in_transfer_p)
  else $error("%s: PSLVERR outside the last cycle of an access phase", Label);

  property error_reads_zero_p;
    @(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> prdata_o == '0;
  endproperty
  assert property (error_reads_zero_p)
  else $error("%s: error transfer with read data", Label);

  property idle_reads_zero_p;
    @(posedge clk_i) disable iff (!rst_ni) !transfer_done |-> prdata_o == '0;
  endproperty
  assert property (idle_reads_zero_p)
  else $error("%s: read data outside a completed transfer", Label);

  property write_reads_zero_p;
    @(posedge clk_i) disable iff (!rst_ni) transfer_done && pwrite_i |-> prdata_o == '0;
  endproperty
  assert property (write_reads_zero_p)
  else $error("%s: read data in a write transfer", Label);

endmodule
