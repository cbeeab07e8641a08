// =============================================================================
// bba_im_notch_pkg.sv : notch bank schedule, widths and local types
// =============================================================================

package bba_im_notch_pkg;

  import bba_im_pkg::*;

  // ===========================================================================
  // Schedule
  // ===========================================================================
  // Phases count the cycles after a sample's entry cycle. Stage k runs step j
  // in phase j + k, so the four stages take their multiplier slots in turn.
  localparam int unsigned LastPhase = SweepCycles - 1;
  localparam int unsigned MultLatency = 3;
  localparam int unsigned RatioLatency = 4;
  localparam int unsigned AverageLatency = 1;

  // Each step follows the step whose result it reads. The four multiplier
  // slots of a stage sit StageCount steps apart, so the stages interleave.
  localparam int unsigned StepPrepare = 1;
  localparam int unsigned StepCascade = StepPrepare + 1;
  localparam int unsigned StepAdapt = StepCascade + 1;
  localparam int unsigned StepShift = StepAdapt + MultLatency;
  localparam int unsigned StepCandidate = StepShift + 1;
  localparam int unsigned StepSquaresXy = StepAdapt + StageCount;
  localparam int unsigned StepPowerSum = StepSquaresXy + MultLatency;
  localparam int unsigned StepAverageX = StepPowerSum + 1;
  localparam int unsigned StepAverageXDone = StepAverageX + AverageLatency;
  localparam int unsigned StepAverageY = StepAverageX + 1;
  localparam int unsigned StepAverageYDone = StepAverageY + AverageLatency;
  localparam int unsigned StepRatio = StepAverageYDone + 1;
  localparam int unsigned StepDecide = StepRatio + RatioLatency;
  localparam int unsigned StepSquaresZa = StepSquaresXy + StageCount;
  localparam int unsigned StepLimit = StepSquaresZa + MultLatency;
  localparam int unsigned StepAccumulate = StepLimit + 1;
  localparam int unsigned StepAccumulateDone = StepAccumulate + AverageLatency;
  localparam int unsigned StepFilter = StepSquaresZa + StageCount;
  localparam int unsigned StepPredict = StepFilter + MultLatency;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int unsigned MultLanes = 4;
  localparam int unsigned OperandWidth = 24;
  localparam int unsigned OperandSplit = 12;
  localparam int unsigned ProductWidth = 2 * OperandWidth;
  localparam int unsigned PartialWidth = OperandWidth + OperandSplit + 1;
  localparam int unsigned ProductSumWidth = ProductWidth + 1;
  localparam int unsigned ShiftWidth = 6;
  localparam int unsigned TermWidth = ZeroWidth + 3;
  localparam int unsigned CandidateWidth = TermWidth + 1;
  localparam int unsigned PredictShift = ZeroFracWidth;
  localparam int unsigned StepBase = ZeroFracWidth;
  localparam int unsigned RatioProductWidth = AvgWidth + RatioWidth;
  localparam int unsigned ZeroPowerWidth = 2 * ZeroWidth;
  localparam logic [ZeroPowerWidth-1:0] ZeroPowerLimit = ZeroPowerWidth'(1) << (2 * ZeroFracWidth);

  // ===========================================================================
  // Complex values
  // ===========================================================================
  typedef struct packed {
    logic signed [StageWidth-1:0] re;
    logic signed [StageWidth-1:0] im;
  } stage_value_t;

  typedef struct packed {
    logic signed [AccWidth-1:0] re;
    logic signed [AccWidth-1:0] im;
  } acc_value_t;

  typedef struct packed {
    logic signed [ZeroWidth-1:0] re;
    logic signed [ZeroWidth-1:0] im;
  } zero_value_t;

  // ===========================================================================
  // Shared multiplier
  // ===========================================================================
  localparam int unsigned MultSums = 2;

  typedef logic signed [OperandWidth-1:0] operand_t;
  typedef logic signed [ProductSumWidth-1:0] product_sum_t;

  // Sum j is the product of lane 2j plus that of lane 2j + 1, or their
  // difference when subtract[j] is set. round adds 2^21 to both sums.
  typedef struct packed {
    logic                     valid;
    logic [MultSums-1:0]      subtract;
    logic                     round;
    operand_t [MultLanes-1:0] left;
    operand_t [MultLanes-1:0] right;
  } mult_request_t;

  typedef struct packed {
    logic                        valid;
    product_sum_t [MultSums-1:0] sum;
  } mult_result_t;

  // ===========================================================================
  // Ratio multiplier
  // ===========================================================================
  typedef struct packed {
    logic                  valid;
    logic [AvgWidth-1:0]   avg_x;
    logic [AvgWidth-1:0]   avg_y;
    logic [RatioWidth-1:0] ratio;
  } ratio_request_t;

  // above: 256 Ax > ratio Ay, below: 256 Ax < ratio Ay
  typedef struct packed {
    logic valid;
    logic above;
    logic below;
  } ratio_result_t;

  // ===========================================================================
  // Stage state seen by the bank
  // ===========================================================================
  typedef struct packed {
    zero_value_t         zero;
    logic                engaged;
    logic                change;
    logic [AvgWidth-1:0] avg_x;
    logic [AvgWidth-1:0] avg_y;
  } stage_state_t;

endpackage
