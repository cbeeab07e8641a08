// =============================================================================
// bba_detector_checker.sv : report handshake and map token assertions
// =============================================================================

module bba_detector_checker
  import bba_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             fft_valid_i,
    input logic             map_take_i,
    input logic             map_busy_i,
    input logic             sweep_map_req_i,
    input logic             result_valid_i,
    input logic             result_ready_i,
    input detector_result_t result_i
);

  // ===========================================================================
  // Report register
  // ===========================================================================
  result_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_i && !result_ready_i |=> result_valid_i && $stable(
      result_i
  ))
  else $error("detector result dropped or changed before it was taken");

  // ===========================================================================
  // Map token
  // ===========================================================================
  token_taken_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) map_take_i |-> !map_busy_i)
  else $error("map token taken while busy");

  frames_hold_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fft_valid_i |-> map_busy_i)
  else $error("spectrum point reached the map without the token");

  sweep_holds_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_map_req_i |-> map_busy_i)
  else $error("map swept without the token");

endmodule
