// =============================================================================
// bba_detector_pkg.sv : map geometry and detector-internal formats
// =============================================================================

package bba_detector_pkg;

  import bba_pkg::*;

  // ===========================================================================
  // Map geometry
  // ===========================================================================
  localparam int unsigned WordCells = 8;
  localparam int unsigned LaneWidth = 3;
  localparam int unsigned WordWidth = WordCells * CellWidth;
  localparam int unsigned BankCount = 2;
  localparam int unsigned MacrosPerBank = 3;
  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroAddrWidth = 8;
  localparam int unsigned MacroSelWidth = 2;
  localparam int unsigned BankAddrWidth = HypWidth + 1;
  localparam int unsigned SweepCells = BankCount * WordCells;
  localparam int unsigned SweepLaneWidth = 4;

  // ===========================================================================
  // Detector arithmetic
  // ===========================================================================
  // 384 L x 2^16 is 3 x 2^(23 + log2 L)
  localparam int unsigned CellCountShift16 = 27;
  localparam int unsigned CellCountShift = 11;
  localparam int unsigned ProductWidth = ThresholdWidth + SumWidth;
  localparam int unsigned LimitWidth = ProductWidth - CellCountShift16;
  localparam int unsigned TripleWidth = CellWidth + 2;
  localparam int unsigned MeanWidth = SumWidth - CellCountShift;
  localparam int unsigned PartWidth = 13;

  // Rounded-up reciprocal of 3, exact for quotients of numbers below 2^27
  localparam int unsigned ThirdShift = 29;
  localparam int unsigned ThirdWidth = 28;
  localparam logic [ThirdWidth-1:0] Third = 28'd178956971;

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef logic [WordCells-1:0][CellWidth-1:0] map_word_t;
  typedef logic [SweepCells-1:0][CellWidth-1:0] sweep_cells_t;

  // One map access of the accumulator, addressed by bank and {row, half}
  typedef struct packed {
    logic                     req;
    logic                     bank;
    logic [BankAddrWidth-1:0] addr;
  } map_access_t;

  // Final value with its job markers
  typedef struct packed {
    logic                   valid;
    logic                   first;
    logic                   last;
    logic                   l32;
    logic [ExpWidth-1:0]    dwell_scale;
    logic [RecordWidth-1:0] record;
    logic [HypWidth-1:0]    hyp;
    logic [PointWidth-1:0]  position;
    logic [CellWidth-1:0]   value;
  } final_point_t;

  // Map cell of the running scan
  typedef struct packed {
    logic [HypWidth-1:0]   hyp;
    logic [PointWidth-1:0] position;
    logic [CellWidth-1:0]  value;
  } map_cell_t;

  // Job summary handed from the running scan to the sweep
  typedef struct packed {
    logic [RecordWidth-1:0] record;
    logic                   l32;
    logic [ExpWidth-1:0]    dwell_scale;
    map_cell_t              peak;
    logic [SumWidth-1:0]    sum;
  } scan_summary_t;

  // Sweep outcome, before bins are formed
  typedef struct packed {
    logic                                    detect;
    logic [CrossWidth-1:0]                   crossings;
    map_cell_t                               second;
    logic [CellWidth-1:0]                    floor_value;
    logic [NeighborCount-1:0][CellWidth-1:0] neighbor;
  } sweep_outcome_t;

endpackage
