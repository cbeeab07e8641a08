// =============================================================================
// bba_im_blanker_entry.sv : power, floor, threshold and entry decision
// =============================================================================

module bba_im_blanker_entry
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sweep_t       ingress_blanker_sweep_i,
    input bank_t  [1:0] control_units_banks_i,

    output logic                           entry_line_write_o,
    output blank_sample_t                  entry_line_sample_o,
    output logic                           entry_line_mark_o,
    output logic          [  PreWidth-1:0] entry_line_pre_o,
    output logic          [PowerWidth-1:0] blanker_monitor_floor_o
);

  // ===========================================================================
  // Schedule within the sweep
  // ===========================================================================
  // One sample per sweep, so every step has its own slot and the state loop
  // closes in slot 6, long before the next sample arrives in slot 0.
  localparam logic [SlotWidth-1:0] SlotSettings = SlotWidth'(0);
  localparam logic [SlotWidth-1:0] SlotProducts = SlotWidth'(1);
  localparam logic [SlotWidth-1:0] SlotPower = SlotWidth'(2);
  localparam logic [SlotWidth-1:0] SlotDelta = SlotWidth'(3);
  localparam logic [SlotWidth-1:0] SlotCompare = SlotWidth'(4);
  localparam logic [SlotWidth-1:0] SlotDecide = SlotWidth'(5);
  localparam logic [SlotWidth-1:0] SlotCommit = SlotWidth'(6);
  localparam logic [SlotWidth-1:0] SlotLast = SlotWidth'(SweepCycles - 1);

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int unsigned PieceWidth = 16;
  localparam int unsigned TopPieceWidth = FloorWidth - 2 * PieceWidth;
  localparam int unsigned PieceProductWidth = PieceWidth + FactorWidth;
  localparam int unsigned TopProductWidth = TopPieceWidth + FactorWidth;
  localparam int unsigned LowSumWidth = PieceProductWidth + 1;
  localparam int unsigned ProductWidth = FloorWidth + FactorWidth;
  localparam int unsigned ThresholdShift = FloorFracWidth + FactorFracWidth;
  localparam int unsigned QuotientLowBit = ThresholdShift - PieceWidth;
  localparam int unsigned QuotientWidth = ProductWidth - ThresholdShift;
  localparam int unsigned SquareWidth = 2 * InputWidth;
  localparam int unsigned DeltaWidth = FloorWidth + 1;
  localparam int unsigned HalfWidth = FloorWidth / 2;
  localparam int unsigned RunWidth = RunLimitMax;
  localparam int unsigned SuspendWidth = FloorShiftMax + 3;
  localparam logic [SuspendWidth-1:0] SuspendMax = SuspendWidth'(4) << FloorShiftMax;

  // ===========================================================================
  // Settings of the sample's bank
  // ===========================================================================
  sweep_t                     sweep;
  logic                       sample_valid;
  logic       [SlotWidth-1:0] slot;
  blank_cfg_t                 cfg_q;

  assign sweep        = ingress_blanker_sweep_i;
  assign sample_valid = sweep.valid;
  assign slot         = sweep.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (slot == SlotSettings) begin
      cfg_q <= control_units_banks_i[sweep.tag.bank].blank;
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================
  logic        [       FloorWidth-1:0] floor_q;
  logic                                suspended_q;
  logic        [     SuspendWidth-1:0] suspend_count_q;
  logic        [         RunWidth-1:0] run_count_q;
  logic                                post_open_q;
  logic        [        PostWidth-1:0] post_left_q;

  // ===========================================================================
  // Slot 1: squares and partial products of F x T
  // ===========================================================================
  logic        [      SquareWidth-1:0] square_i_q;
  logic        [      SquareWidth-1:0] square_q_q;
  logic        [       PieceWidth-1:0] product_low_q;
  logic        [PieceProductWidth-1:0] product_mid_q;
  logic        [  TopProductWidth-1:0] product_top_q;
  logic signed [      SquareWidth-1:0] square_i;
  logic signed [      SquareWidth-1:0] square_q;
  logic        [PieceProductWidth-1:0] product_low;

  assign square_i    = sweep.i * sweep.i;
  assign square_q    = sweep.q * sweep.q;
  assign product_low = floor_q[PieceWidth-1:0] * cfg_q.factor;

  always_ff @(posedge clk_i) begin
    if (slot == SlotProducts) begin
      square_i_q    <= square_i;
      square_q_q    <= square_q;
      product_low_q <= product_low[PieceProductWidth-1:PieceWidth];
      product_mid_q <= floor_q[2*PieceWidth-1:PieceWidth] * cfg_q.factor;
      product_top_q <= floor_q[FloorWidth-1:2*PieceWidth] * cfg_q.factor;
    end
  end

  // ===========================================================================
  // Slot 2: power and the low sum of the product
  // ===========================================================================
  // F x T is split at bits 16 and 32. Its bits below 24 only feed carries,
  // so the low sum keeps bits 24 to 48.
  logic [PowerWidth-1:0] power_q;
  logic [LowSumWidth-1:0] sum_high;
  logic [LowSumWidth-QuotientLowBit-1:0] sum_high_q;

  assign sum_high = LowSumWidth'(product_low_q) + LowSumWidth'(product_mid_q);

  always_ff @(posedge clk_i) begin
    if (slot == SlotPower) begin
      power_q    <= square_i_q + square_q_q;
      sum_high_q <= sum_high[LowSumWidth-1:QuotientLowBit];
    end
  end

  // Low product bits below bit 24 only feed carries
  logic unused_product_low;
  assign unused_product_low = ^{product_low[PieceWidth-1:0], sum_high[QuotientLowBit-1:0]};

  // ===========================================================================
  // Slot 3: product top, floor difference and the run and suspension limits
  // ===========================================================================
  // Only bits 55:24 of F x T are kept, because P x 2^24 > F x T exactly when
  // P is above F x T shifted down by 24.
  logic [            QuotientWidth-1:0] quotient_q;
  logic [               DeltaWidth-1:0] delta_q;
  logic                                 run_at_limit_q;
  logic                                 suspend_served_q;
  logic [          TopProductWidth-1:0] product_top;
  logic [           FloorFracWidth-1:0] delta_low;
  logic [DeltaWidth-FloorFracWidth-1:0] delta_high;

  assign product_top = product_top_q + TopProductWidth'(sum_high_q >> (PieceWidth - QuotientLowBit));

  // P x 2^16 - F, with the low half a plain negation and its borrow
  assign delta_low = -floor_q[FloorFracWidth-1:0];
  assign delta_high = {1'b0, power_q} - {1'b0, floor_q[FloorWidth-1:FloorFracWidth]} -
      (DeltaWidth - FloorFracWidth)'(floor_q[FloorFracWidth-1:0] != '0);

  always_ff @(posedge clk_i) begin
    if (slot == SlotDelta) begin
      quotient_q <= {product_top, sum_high_q[PieceWidth-QuotientLowBit-1:0]};
      delta_q    <= {delta_high, delta_low};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_at_limit_q   <= 1'b0;
      suspend_served_q <= 1'b0;
    end else if (slot == SlotDelta) begin
      run_at_limit_q   <= (RunWidth + 1)'(run_count_q) + 1'b1 >=
          ((RunWidth + 1)'(1) << cfg_q.run_limit);
      suspend_served_q <= suspend_count_q >= (SuspendWidth'(4) << cfg_q.floor_shift);
    end
  end

  // ===========================================================================
  // Slot 4: threshold test and the scaled difference
  // ===========================================================================
  logic                  exceeded_q;
  logic [FloorWidth-1:0] step_q;
  logic                  exceeded;

  always_comb begin
    if (cfg_q.absolute) begin
      exceeded = power_q > cfg_q.level;
    end else begin
      exceeded = QuotientWidth'(power_q) > quotient_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exceeded_q <= 1'b0;
    end else if (slot == SlotCompare) begin
      exceeded_q <= exceeded;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot == SlotCompare) begin
      step_q <= FloorWidth'($signed(delta_q) >>> cfg_q.floor_shift);
    end
  end

  // ===========================================================================
  // Slot 5: entry decision
  // ===========================================================================
  typedef struct packed {
    logic blank;
    logic suspended;
    logic suspension_start;
    logic mark;
    logic update;
  } decision_t;

  decision_t                 decision;
  decision_t                 decision_q;
  logic                      normal;
  logic                      suspension_ends;
  logic                      run_limit_hit;
  logic                      decide;
  logic      [HalfWidth-1:0] floor_low_q;
  logic                      floor_carry_q;
  logic      [  HalfWidth:0] floor_low_sum;

  assign decide = slot == SlotDecide && sample_valid;
  assign normal = !suspended_q;
  assign suspension_ends = suspended_q && suspend_served_q && !exceeded_q;

  always_comb begin
    decision.blank            = normal && cfg_q.enable && (exceeded_q || post_open_q);
    decision.mark             = normal && cfg_q.enable && exceeded_q;
    decision.suspended        = suspended_q && !suspension_ends;
    decision.suspension_start = decision.suspended && suspend_count_q == '0;
    decision.update           = !decision.blank;
  end

  assign run_limit_hit = decision.blank && run_at_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q <= '0;
    end else begin
      if (decide) begin
        decision_q <= decision;
      end
    end
  end

  // Run count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_count_q <= '0;
    end else if (decide) begin
      run_count_q <= (decision.blank && !run_at_limit_q) ? run_count_q + 1'b1 : '0;
    end
  end

  // Suspension and its sample count, which stops at the largest limit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      suspended_q <= 1'b0;
    end else if (decide && (run_limit_hit || suspension_ends)) begin
      suspended_q <= run_limit_hit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      suspend_count_q <= '0;
    end else if (decide && run_limit_hit) begin
      suspend_count_q <= '0;
    end else if (decide && decision.suspended && suspend_count_q != SuspendMax) begin
      suspend_count_q <= suspend_count_q + 1'b1;
    end
  end

  // Post-blanking window, counted down once per sweep, empty ones included
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_open_q <= 1'b0;
      post_left_q <= '0;
    end else if (decide && run_limit_hit) begin
      post_open_q <= 1'b0;
    end else if (decide && decision.mark) begin
      post_open_q <= 1'b1;
      post_left_q <= cfg_q.post;
    end else if (slot == SlotLast && post_open_q) begin
      post_open_q <= post_left_q != '0;
      post_left_q <= post_left_q - 1'b1;
    end
  end

  // Low half of the floor update
  assign floor_low_sum = {1'b0, floor_q[HalfWidth-1:0]} + {1'b0, step_q[HalfWidth-1:0]};

  always_ff @(posedge clk_i) begin
    if (slot == SlotDecide) begin
      floor_low_q   <= floor_low_sum[HalfWidth-1:0];
      floor_carry_q <= floor_low_sum[HalfWidth];
    end
  end

  // ===========================================================================
  // Slot 6: floor write, line entry and pre-blanking marks
  // ===========================================================================
  logic                  commit;
  logic [ HalfWidth-1:0] floor_high;
  logic [FloorWidth-1:0] floor_next;
  logic [PowerWidth-1:0] floor_level_q;

  assign commit = slot == SlotCommit && sample_valid;
  assign floor_high = floor_q[FloorWidth-1:HalfWidth] + step_q[FloorWidth-1:HalfWidth] +
      HalfWidth'(floor_carry_q);
  assign floor_next = decision_q.update ? {floor_high, floor_low_q} : floor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q <= '0;
    end else if (commit && decision_q.update) begin
      floor_q <= floor_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_level_q <= '0;
    end else if (commit && sweep.tag.window_last) begin
      floor_level_q <= floor_next[FloorWidth-1:FloorFracWidth];
    end
  end

  assign entry_line_write_o = commit;
  assign entry_line_sample_o = '{
          valid: 1'b1,
          tag: sweep.tag,
          blank: decision_q.blank,
          suspended: decision_q.suspended,
          suspension_start: decision_q.suspension_start,
          power: power_q,
          i: sweep.i,
          q: sweep.q
      };
  assign entry_line_mark_o = commit && decision_q.mark;
  assign entry_line_pre_o = cfg_q.pre;
  assign blanker_monitor_floor_o = floor_level_q;

endmodule
