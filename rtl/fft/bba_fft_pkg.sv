// =============================================================================
// bba_fft_pkg.sv : FFT datapath formats
// =============================================================================

package bba_fft_pkg;

  import bba_pkg::*;

  // ===========================================================================
  // Pipeline
  // ===========================================================================
  // Spans 16, 8, 4, 2 and 1, each stage with one output register
  localparam int unsigned ScaleStages = 1;
  localparam int unsigned ButterflyStages = 5;
  localparam int unsigned SpanTotal = 31;
  localparam int unsigned RotatorStages = 3;

  localparam int unsigned StageLatency = SpanTotal + ButterflyStages + 2 * RotatorStages;
  localparam int unsigned FftLatency = ScaleStages + StageLatency;

  localparam int unsigned LatencyWidth = $clog2(FftLatency + 1);

  // ===========================================================================
  // Frame tag slots
  // ===========================================================================
  // A slot is reused once enough frames have started that its own frame has
  // left, counting every frame at the shortest length.
  localparam int unsigned FrameMin = LMax / 2;

  localparam int unsigned TagSlotWidth = $clog2((FftLatency + 2 * (FrameMin - 1)) / FrameMin);

  localparam int unsigned TagSlotCount = 2 ** TagSlotWidth;

  // ===========================================================================
  // Twiddles
  // ===========================================================================
  localparam int unsigned TwiddleIndexWidth = 5;
  localparam int unsigned TwiddleCount = 2 ** TwiddleIndexWidth;
  localparam int unsigned TwiddleLowWidth = 9;
  localparam int unsigned TwiddleHighWidth = TwiddleWidth - TwiddleLowWidth;
  localparam int unsigned ProductWidth = FftWidth + TwiddleWidth;

  localparam logic signed [FftWidth-1:0] FftMax = {1'b0, {(FftWidth - 1) {1'b1}}};
  localparam logic signed [FftWidth-1:0] FftMin = {1'b1, {(FftWidth - 1) {1'b0}}};

  typedef struct packed {
    logic signed [TwiddleWidth-1:0] re;
    logic signed [TwiddleWidth-1:0] im;
  } twiddle_t;

  // ===========================================================================
  // Pipeline word
  // ===========================================================================
  // Fields fixed for a whole frame, held in a slot
  typedef struct packed {
    logic [RecordWidth-1:0] record;
    logic [HypWidth-1:0]    hyp;
    logic [ExpWidth-1:0]    exponent;
    logic [ExpWidth-1:0]    dwell_scale;
    logic                   l32;
  } frame_fields_t;

  // Fields carried with every point
  typedef struct packed {
    logic [TagSlotWidth-1:0] slot;
    logic [PointWidth-1:0]   point;
    logic                    frame_first;
    logic                    frame_last;
    logic                    segment_first;
    logic                    segment_last;
  } point_tag_t;

  typedef struct packed {
    logic signed [FftWidth-1:0] i;
    logic signed [FftWidth-1:0] q;
  } fft_value_t;

  typedef struct packed {
    fft_value_t value;
    point_tag_t tag;
  } fft_word_t;

endpackage
