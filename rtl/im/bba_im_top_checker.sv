// =============================================================================
// bba_im_top_checker.sv : port, reset and latency assertions
// =============================================================================

module bba_im_top_checker
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic psel_i,
    input logic penable_i,
    input logic pready_o,
    input logic pslverr_o,

    input logic                   sample_valid_o,
    input logic [OutputWidth-1:0] sample_i_o,
    input logic [OutputWidth-1:0] sample_q_o,
    input logic                   irq_o,

    input logic sweep_start
);

  // -8, the one value that the symmetric range leaves out
  localparam logic [OutputWidth-1:0] OutputForbidden = {1'b1, {(OutputWidth - 1) {1'b0}}};

  // ===========================================================================
  // Outputs in reset
  // ===========================================================================
  // Checked from the second edge of a reset, because a start state that
  // begins in reset without an edge on rst_ni is cleared only by the first.
  logic reset_seen_q;

  always_ff @(posedge clk_i) begin
    reset_seen_q <= !rst_ni;
  end

  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_seen_q |->
      !pready_o && !pslverr_o && !sample_valid_o && !irq_o);

  // ===========================================================================
  // APB handshake
  // ===========================================================================
  // The reset is taken as sampled, not through disable iff, because disable
  // iff sees the released reset already at its releasing edge.
  a_no_wait_state :
  assert property (@(posedge clk_i) rst_ni && psel_i && penable_i |-> pready_o);

  a_error_with_ready :
  assert property (@(posedge clk_i) rst_ni && pslverr_o |-> pready_o && psel_i && penable_i);

  // ===========================================================================
  // Output samples
  // ===========================================================================
  a_output_range :
  assert property (@(posedge clk_i) rst_ni && sample_valid_o |->
      sample_i_o != OutputForbidden && sample_q_o != OutputForbidden);

  a_output_zero_when_idle :
  assert property (@(posedge clk_i) rst_ni && !sample_valid_o |->
      sample_i_o == '0 && sample_q_o == '0);

  // ===========================================================================
  // Fixed latency: every accepted sample leaves LatencyCycles after its sweep
  // ===========================================================================
  // A shift register of sweep starts with a sample, cleared by reset, so the
  // output valid of every cycle is predicted exactly.
  logic [LatencyCycles-1:0] accepted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
    end else begin
      accepted_q <= {accepted_q[LatencyCycles-2:0], sweep_start};
    end
  end

  a_output_at_latency :
  assert property (@(posedge clk_i) rst_ni |-> sample_valid_o == accepted_q[LatencyCycles-1]);

endmodule
