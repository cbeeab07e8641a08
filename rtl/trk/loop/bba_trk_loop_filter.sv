// =============================================================================
// bba_trk_loop_filter.sv : carrier and code loop filters
// =============================================================================

module bba_trk_loop_filter
  import bba_trk_pkg::*;
  import bba_trk_loop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic  active_i,
    input step_t step_i,

    input profile_t                          profile_i,
    input logic                              carrier_open_i,
    input logic                              code_open_i,
    input logic signed [      DiscWidth-1:0] pll_i,
    input logic signed [      DiscWidth-1:0] fll_i,
    input logic signed [      DiscWidth-1:0] dll_i,
    input logic signed [IntegratorWidth-1:0] a_i,
    input logic signed [IntegratorWidth-1:0] v_i,
    input logic signed [IntegratorWidth-1:0] u_i,

    output logic signed [IntegratorWidth-1:0] a_o,
    output logic signed [IntegratorWidth-1:0] v_o,
    output logic signed [IntegratorWidth-1:0] u_o,
    output logic signed [      WordWidth-1:0] carrier_loop_o,
    output logic signed [      WordWidth-1:0] code_loop_o
);

  localparam int unsigned LineOperands = 4;
  localparam int unsigned LowSumWidth = LineHalfWidth + 2;

  typedef logic signed [IntegratorWidth-1:0] integrator_t;

  function automatic integrator_t saturate(input logic signed [LineWidth-1:0] value);
    if (value > LineWidth'(IntegratorMax)) begin
      return IntegratorMax;
    end else if (value < LineWidth'(IntegratorMin)) begin
      return IntegratorMin;
    end
    return IntegratorWidth'(value);
  endfunction

  // sat32((s + 2^31) >> 32), taken as the high word plus bit 31
  function automatic logic signed [WordWidth-1:0] round_word(input integrator_t value);
    logic signed [WordWidth:0] rounded;
    rounded = (WordWidth + 1)'($signed(value[IntegratorWidth-1:WordWidth])) +
        $signed((WordWidth + 1)'(value[WordWidth-1]));
    if (rounded > (WordWidth + 1)'(WordMax)) begin
      return WordMax;
    end
    return WordWidth'(rounded);
  endfunction

  // ===========================================================================
  // Terms
  // ===========================================================================
  // term(e, m, h) = (e m) 2^(32 - h), which is {e m, 32 zeros} >>> h for
  // every h from 0 to 63
  logic                               term_issue;
  coeff_index_e                       term_index;
  coeff_t                             term_coeff;
  logic signed  [      DiscWidth-1:0] term_error;
  logic                               term_issue_q;
  coeff_index_e                       term_index_q;
  logic signed  [   ProductWidth-1:0] term_product_q;
  logic         [CoeffShiftWidth-1:0] term_shift_q;
  integrator_t                        term_shifted;
  integrator_t                        term_q         [CoeffCount];

  always_comb begin
    term_issue = active_i;
    term_index = CoeffK1p;
    term_error = pll_i;
    case (step_i)
      StepTermK3p: term_index = CoeffK3p;
      StepTermK2p: term_index = CoeffK2p;
      StepTermK1p: term_index = CoeffK1p;
      StepTermK2f: begin
        term_index = CoeffK2f;
        term_error = fll_i;
      end
      StepTermK1f: begin
        term_index = CoeffK1f;
        term_error = fll_i;
      end
      StepTermK2d: begin
        term_index = CoeffK2d;
        term_error = dll_i;
      end
      StepTermK1d: begin
        term_index = CoeffK1d;
        term_error = dll_i;
      end
      default: term_issue = 1'b0;
    endcase
  end

  always_comb begin
    term_coeff = profile_i[CoeffK1p];
    for (int unsigned index = 0; index < CoeffCount; index++) begin
      if (term_index == coeff_index_e'(index)) begin
        term_coeff = profile_i[index];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_issue_q <= 1'b0;
    end else begin
      term_issue_q <= term_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (term_issue) begin
      term_index_q <= term_index;
      term_product_q <= ProductWidth'(term_error) * ProductWidth'($signed(
          {1'b0, term_coeff.mantissa}
      ));
      term_shift_q <= term_coeff.shift;
    end
  end

  assign term_shifted = $signed({term_product_q, {WordWidth{1'b0}}}) >>> term_shift_q;

  for (genvar index = 0; index < CoeffCount; index++) begin : g_term
    always_ff @(posedge clk_i) begin
      if (term_issue_q && (term_index_q == coeff_index_e'(index))) begin
        term_q[index] <= term_shifted;
      end
    end
  end

  // ===========================================================================
  // Lines
  // ===========================================================================
  // Each line is an exact sum of up to four values, added as a low half in
  // its first step and a high half with the carry in its second, then
  // saturated once.
  typedef enum logic [2:0] {
    LineNone,
    LineA,
    LineV,
    LineW,
    LineU,
    LineC
  } line_e;

  line_e                           line;
  logic                            line_low;
  logic                            line_high;
  integrator_t                     line_operand  [LineOperands];
  logic        [LineHalfWidth-1:0] line_low_sum;
  logic        [  LowSumWidth-1:0] line_low_full;
  logic        [LineHalfWidth-1:0] line_high_sum;
  logic        [LineHalfWidth-1:0] line_low_q;
  logic        [              1:0] line_carry_q;
  logic signed [    LineWidth-1:0] line_sum;
  integrator_t                     line_result;
  integrator_t                     carrier_sum_q;
  integrator_t                     code_sum_q;

  always_comb begin
    line     = LineNone;
    line_low = 1'b0;
    case (step_i)
      StepLineA: {line, line_low} = {LineA, 1'b1};
      StepLineV: {line, line_low} = {LineV, 1'b1};
      StepLineW: {line, line_low} = {LineW, 1'b1};
      StepLineU: {line, line_low} = {LineU, 1'b1};
      StepLineC: {line, line_low} = {LineC, 1'b1};
      StepLineA + 6'd1: line = LineA;
      StepLineV + 6'd1: line = LineV;
      StepLineW + 6'd1: line = LineW;
      StepLineU + 6'd1: line = LineU;
      StepLineC + 6'd1: line = LineC;
      default: line = LineNone;
    endcase
    if (!active_i) begin
      line = LineNone;
    end
    line_high = (line != LineNone) && !line_low;
    line_low  = (line != LineNone) && line_low;
  end

  always_comb begin
    for (int unsigned operand = 0; operand < LineOperands; operand++) begin
      line_operand[operand] = '0;
    end
    case (line)
      LineA: begin
        line_operand[0] = a_i;
        line_operand[1] = term_q[CoeffK3p];
        line_operand[2] = term_q[CoeffK2f];
      end
      LineV: begin
        line_operand[0] = v_i;
        line_operand[1] = a_o;
        line_operand[2] = term_q[CoeffK2p];
        line_operand[3] = term_q[CoeffK1f];
      end
      LineW: begin
        line_operand[0] = v_o;
        line_operand[1] = term_q[CoeffK1p];
      end
      LineU: begin
        line_operand[0] = u_i;
        line_operand[1] = term_q[CoeffK2d];
      end
      LineC: begin
        line_operand[0] = u_o;
        line_operand[1] = term_q[CoeffK1d];
      end
      default: begin
        line_operand[0] = '0;
      end
    endcase
  end

  // Halves of the operands sign-extended to the line width
  always_comb begin
    line_low_full = '0;
    line_high_sum = LineHalfWidth'(line_carry_q);
    for (int unsigned operand = 0; operand < LineOperands; operand++) begin
      line_low_full += LowSumWidth'(line_operand[operand][LineHalfWidth-1:0]);
      line_high_sum += LineHalfWidth'($signed(
          line_operand[operand][IntegratorWidth-1:LineHalfWidth]
      ));
    end
    line_low_sum = line_low_full[LineHalfWidth-1:0];
    line_sum     = {line_high_sum, line_low_q};
    line_result  = saturate(line_sum);
  end

  always_ff @(posedge clk_i) begin
    if (line_low) begin
      line_low_q   <= line_low_sum;
      line_carry_q <= line_low_full[LowSumWidth-1:LineHalfWidth];
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_high && (line == LineA)) begin
      a_o <= carrier_open_i ? '0 : line_result;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_high && (line == LineV)) begin
      v_o <= carrier_open_i ? '0 : line_result;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_high && (line == LineW)) begin
      carrier_sum_q <= carrier_open_i ? '0 : line_result;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_high && (line == LineU)) begin
      u_o <= code_open_i ? '0 : line_result;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_high && (line == LineC)) begin
      code_sum_q <= code_open_i ? '0 : line_result;
    end
  end

  // ===========================================================================
  // Loop words
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepRoundW)) begin
      carrier_loop_o <= round_word(carrier_sum_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepRoundV)) begin
      code_loop_o <= round_word(code_sum_q);
    end
  end

endmodule
