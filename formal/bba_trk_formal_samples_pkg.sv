// =============================================================================
// bba_trk_formal_samples_pkg.sv : watched sample classes of the proof
// =============================================================================

package bba_trk_formal_samples_pkg;

  // Kept arrivals of the watched number, by their place in the run window
  typedef enum logic [1:0] {
    WatchAbsent = 2'd0,
    WatchEarly  = 2'd1,
    WatchInside = 2'd2,
    WatchLate   = 2'd3
  } watch_e;

endpackage
