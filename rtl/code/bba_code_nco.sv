// =============================================================================
// bba_code_nco.sv : fractional code NCO of the running job
// =============================================================================

module bba_code_nco
  import bba_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     window_nco_swap_i,
    input logic [CodeRateWidth-1:0] preload_nco_rate_i,
    input logic                     ingress_nco_valid_i,
    input logic [    SlotWidth-1:0] ingress_nco_slot_i,

    // One step forward at the end of this sweep
    output logic nco_window_step_o
);

  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(SlotCount - 1);

  logic [CodeRateWidth-1:0] phase_q;
  logic [CodeRateWidth-1:0] rate_q;
  logic [  CodeRateWidth:0] sum_q;
  logic                     sample_end;

  assign sample_end = ingress_nco_valid_i && (ingress_nco_slot_i == LastSlot);

  // The sum is formed a cycle ahead, so the carry reaches the window enables
  // through no adder.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      rate_q  <= '0;
      sum_q   <= '0;
    end else begin
      sum_q <= {1'b0, phase_q} + {1'b0, rate_q};
      if (window_nco_swap_i) begin
        phase_q <= '0;
        rate_q  <= preload_nco_rate_i;
      end else if (sample_end) begin
        phase_q <= sum_q[CodeRateWidth-1:0];
      end
    end
  end

  assign nco_window_step_o = sample_end && sum_q[CodeRateWidth];

endmodule
