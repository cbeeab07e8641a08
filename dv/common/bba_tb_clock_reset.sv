// =============================================================================
// bba_tb_clock_reset.sv : harness clock, cycle count and programmed reset
// =============================================================================

module bba_tb_clock_reset #(
    parameter int unsigned CycleWidth = 64
) (
    output logic                  clk_o,
    output logic [CycleWidth-1:0] cycle_o,
    output logic                  rst_no,
    output logic                  in_reset_o
);

  // ===========================================================================
  // Clock and cycle count
  // ===========================================================================
  // The cycle of an edge is the value of cycle_o sampled at that edge. Every
  // time the harness records, and every time the test programs, is in these
  // units.
  initial clk_o = 1'b0;
  always #1 clk_o = ~clk_o;

  initial cycle_o = '0;
  always @(posedge clk_o) cycle_o <= cycle_o + 1;

  // ===========================================================================
  // Reset
  // ===========================================================================
  // The test programs both cycles, with no release at the start. rst_no falls
  // at 0.25 ns, so the random start state is reset before the first edge.
  // Later it changes at a falling edge, so the edge of the programmed cycle is
  // the first to see the new value.
  logic [CycleWidth-1:0] reset_assert_cycle;
  logic [CycleWidth-1:0] reset_release_cycle;

  initial begin
    reset_assert_cycle  = '0;
    reset_release_cycle = '1;
    rst_no              = 1'b1;
    #0.25 rst_no = 1'b0;
  end

  always @(negedge clk_o) begin
    if (cycle_o == reset_assert_cycle) rst_no = 1'b0;
    if (cycle_o == reset_release_cycle) rst_no = 1'b1;
  end

  // Internal reset as the two-stage synchronizer makes it: the edges of the
  // release cycle and the one after are still in reset. A release cycle of
  // all ones means none is programmed.
  assign in_reset_o = cycle_o >= reset_assert_cycle &&
                      (reset_release_cycle == '1 || reset_release_cycle < reset_assert_cycle ||
                       cycle_o < reset_release_cycle + 2);

endmodule
