// =============================================================================
// bba_trk_corr_cover.sv : test plan cover points on bba_trk_correlator
// =============================================================================

module bba_trk_corr_cover
  import bba_trk_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 accumulate_s1,
    input logic [CorrCount-1:0] clip_i,
    input logic [CorrCount-1:0] clip_q
);

  // Same point as on bba_trk_top, which a top-level run cannot reach
  cover_accumulator_clip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accumulate_s1 && |{clip_i, clip_q});

endmodule
