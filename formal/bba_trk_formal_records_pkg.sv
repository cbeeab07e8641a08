// =============================================================================
// bba_trk_formal_records_pkg.sv : entry positions of the records harness
// =============================================================================

package bba_trk_formal_records_pkg;

  import bba_trk_pkg::*;
  import bba_trk_loop_pkg::*;

  // ===========================================================================
  // Labels and positions
  // ===========================================================================
  // Each channel numbers its entries in the low bits of the sample field
  localparam int unsigned LabelWidth = 3;

  // Record slot, loop entry, queue head, spare, read in flight, then the RAM
  localparam int unsigned PositionSlot = 0;
  localparam int unsigned PositionLoop = 1;
  localparam int unsigned PositionHead = 2;
  localparam int unsigned PositionSpare = 3;
  localparam int unsigned PositionRead = 4;
  localparam int unsigned PositionRam = 5;

  typedef struct packed {
    logic                                valid;
    entry_kind_e                         kind;
    logic [ChannelWidth-1:0]             channel;
    logic [SampleCountWidth-1:0] sample;
  } position_t;

  // ===========================================================================
  // Service times
  // ===========================================================================
  // A popped dump sends its update UpdateLatency cycles later and frees the
  // loop processor one cycle after that. The costs below bound the cycles an
  // entry still in the queue adds to the wait of every entry behind it,
  // including the cycle the queue may need to present the next entry.
  localparam int unsigned UpdateLatency = int'(StepWrite) + 2;
  localparam int unsigned RecordWait = DumpBeats + 1;
  localparam int unsigned DumpService = UpdateLatency + 1;
  localparam int unsigned StoppedService = RecordWait + 2;
  localparam int unsigned DumpCost = DumpService + 1;
  localparam int unsigned StoppedCost = StoppedService;
  localparam int unsigned QueuePipe = 2;

  localparam int unsigned WaitWidth = 10;
  localparam int unsigned BeatIndexWidth = 4;

endpackage
