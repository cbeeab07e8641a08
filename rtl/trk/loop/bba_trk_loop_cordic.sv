// =============================================================================
// bba_trk_loop_cordic.sv : pipelined vectoring CORDIC, angle and magnitude
// =============================================================================

module bba_trk_loop_cordic
  import bba_trk_pkg::*;
  import bba_trk_loop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        issue_valid_i,
    input logic signed [NormWidth-1:0] issue_x_i,
    input logic signed [NormWidth-1:0] issue_y_i,
    input logic                        issue_pilot_i,

    output logic signed [     DiscWidth-1:0] result_angle_o,
    output logic        [MagnitudeWidth-1:0] result_magnitude_o
);

  typedef struct packed {
    logic                          zero;
    logic signed [CordicWidth-1:0] x;
    logic signed [CordicWidth-1:0] y;
    logic [CordicAngleWidth-1:0]   z;
  } vector_t;

  // ===========================================================================
  // Input stage
  // ===========================================================================
  // A vector in the left half-plane is turned by half a cycle first. Data
  // mode does not count the turn, so its angle is modulo half a cycle.
  logic    input_valid_q;
  vector_t input_vector;
  vector_t input_vector_q;

  always_comb begin
    input_vector.zero = (issue_x_i == '0) && (issue_y_i == '0);
    input_vector.x    = CordicWidth'(issue_x_i);
    input_vector.y    = CordicWidth'(issue_y_i);
    input_vector.z    = '0;
    if (issue_x_i < 0) begin
      input_vector.x = -CordicWidth'(issue_x_i);
      input_vector.y = -CordicWidth'(issue_y_i);
      if (issue_pilot_i) begin
        input_vector.z = CordicHalfCycle;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_valid_q <= 1'b0;
    end else begin
      input_valid_q <= issue_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid_i) begin
      input_vector_q <= input_vector;
    end
  end

  // ===========================================================================
  // Iterations
  // ===========================================================================
  function automatic vector_t rotate(input vector_t vector, input int unsigned step);
    vector_t result;
    result = vector;
    if (vector.y >= 0) begin
      result.x = vector.x + (vector.y >>> step);
      result.y = vector.y - (vector.x >>> step);
      result.z = vector.z + CordicAngle[step];
    end else begin
      result.x = vector.x - (vector.y >>> step);
      result.y = vector.y + (vector.x >>> step);
      result.z = vector.z - CordicAngle[step];
    end
    return result;
  endfunction

  logic    [CordicStages:0] stage_valid;
  vector_t [CordicStages:0] stage_vector;

  assign stage_valid[0]  = input_valid_q;
  assign stage_vector[0] = input_vector_q;

  for (genvar stage = 0; stage < CordicStages; stage++) begin : g_stage
    localparam int unsigned FirstStep = stage * CordicStepsPerStage;

    vector_t stage_next;
    logic    stage_valid_q;
    vector_t stage_vector_q;

    always_comb begin
      stage_next = stage_vector[stage];
      for (int unsigned step = 0; step < CordicStepsPerStage; step++) begin
        stage_next = rotate(stage_next, FirstStep + step);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid_q <= 1'b0;
      end else begin
        stage_valid_q <= stage_valid[stage];
      end
    end

    always_ff @(posedge clk_i) begin
      if (stage_valid[stage]) begin
        stage_vector_q <= stage_next;
      end
    end

    assign stage_valid[stage+1]  = stage_valid_q;
    assign stage_vector[stage+1] = stage_vector_q;
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================
  vector_t                        final_vector;
  logic    [CordicAngleWidth-1:0] final_angle;

  assign final_vector = stage_vector[CordicStages];
  assign final_angle  = final_vector.z + CordicRound;

  logic unused_final;
  assign unused_final = ^{final_vector.y, final_angle[CordicAngleWidth-DiscWidth-1:0]};

  always_ff @(posedge clk_i) begin
    if (stage_valid[CordicStages]) begin
      result_angle_o     <= final_vector.zero ? '0 : final_angle[CordicAngleWidth-1-:DiscWidth];
      result_magnitude_o <= MagnitudeWidth'(final_vector.x);
    end
  end

endmodule
