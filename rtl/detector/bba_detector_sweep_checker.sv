// =============================================================================
// bba_detector_sweep_checker.sv : sweep start and count assertions
// =============================================================================

module bba_detector_sweep_checker
  import bba_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  start_i,
    input logic                  idle_i,
    input logic                  count_valid_i,
    input logic [CrossWidth-1:0] crossings_i
);

  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_i)
  else $error("sweep started while the previous one is in progress");

  crossings_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_valid_i |=> crossings_i >= $past(
      crossings_i
  ))
  else $error("crossing count wrapped");

endmodule
