// =============================================================================
// bba_trk_corr_tb.sv : correlator unit testbench, scripted op player
// =============================================================================

module bba_trk_corr_tb
  import bba_trk_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax,
    parameter realtime     ClockHalf    = 1.273ns,

    // Script and capture sizes
    localparam int unsigned ScriptDepth = 4096,
    localparam int unsigned ScriptIndexWidth = 12,
    localparam int unsigned PopDepth = 4096,
    localparam int unsigned PopIndexWidth = 12,
    localparam int unsigned CountWidth = 21,
    localparam int unsigned RepeatWidth = 16,
    localparam int unsigned BlockWidth = 8,
    localparam int unsigned PeriodWidth = 16,
    localparam int unsigned StepWidth        = RepeatWidth + BlockWidth + CountWidth + 4 +
        ChannelWidth + 2 * MixWidth + CorrCount + $bits(
        dump_info_t
    ),
    localparam int unsigned EntryWidth = $bits(queue_entry_t)
) (
    output logic clk_o,
    input  logic rst_ni,

    // Script load
    input logic                        load_valid_i,
    input logic [ScriptIndexWidth-1:0] load_index_i,
    input logic [       StepWidth-1:0] load_step_i,

    // Run control
    input  logic                      start_i,
    input  logic [ScriptIndexWidth:0] script_length_i,
    input  logic [               1:0] ready_mode_i,
    input  logic [               7:0] ready_threshold_i,
    input  logic [   PeriodWidth-1:0] ready_period_i,
    input  logic [   PeriodWidth-1:0] ready_hold_i,
    input  logic [              31:0] ready_seed_i,
    output logic                      done_o,
    output logic                      error_o,
    output logic [              31:0] cycle_count_o,
    output logic [              31:0] op_count_o,
    output logic [              31:0] stall_count_o,
    output logic [              31:0] wait_count_o,

    // Popped entries
    output logic [  PopIndexWidth:0] pop_count_o,
    input  logic [PopIndexWidth-1:0] pop_index_i,
    output logic [   EntryWidth-1:0] pop_entry_o
);

  // ===========================================================================
  // Script format
  // ===========================================================================
  localparam int unsigned PendingWidth = 1 << ChannelWidth;

  localparam logic [1:0] ReadyRandom = 2'd1;
  localparam logic [1:0] ReadyPeriodic = 2'd2;

  // A step plays count ops on one channel. first marks its first op, dump
  // and stop its last. A step with block_repeat above 1 opens a block of
  // block_length steps, itself included, that is played block_repeat times.
  // Blocks do not nest.
  typedef struct packed {
    logic [RepeatWidth-1:0]     block_repeat;
    logic [BlockWidth-1:0]      block_length;
    logic [CountWidth-1:0]      count;
    logic                       accumulate;
    logic                       first;
    logic                       dump;
    logic                       stop;
    logic [ChannelWidth-1:0]    channel;
    logic signed [MixWidth-1:0] yi;
    logic signed [MixWidth-1:0] yq;
    logic                       early_neg;
    logic                       prompt_neg;
    logic                       late_neg;
    dump_info_t                 info;
  } step_t;

  if ($bits(step_t) != StepWidth) begin : g_step_width
    $error("step_t is %0d bits, StepWidth %0d", $bits(step_t), StepWidth);
  end

  step_t                             script_q        [ScriptDepth];
  queue_entry_t                      pop_q           [   PopDepth];

  step_t                             step;
  corr_op_t                          op;
  corr_op_t                          op_q;
  logic                              running_q;
  logic         [ScriptIndexWidth:0] index_q;
  logic         [    CountWidth-1:0] issued_q;
  logic                              block_active_q;
  logic         [ScriptIndexWidth:0] block_start_q;
  logic         [ScriptIndexWidth:0] block_last_q;
  logic         [   RepeatWidth-1:0] block_left_q;
  logic                              op_first;
  logic                              op_last;
  logic                              stall;
  logic                              issue;
  logic                              opening;
  logic                              block_active;
  logic         [ScriptIndexWidth:0] block_start;
  logic         [ScriptIndexWidth:0] block_last;
  logic         [   RepeatWidth-1:0] block_left;
  logic         [  PendingWidth-1:0] dump_pending_q;
  logic         [  PendingWidth-1:0] stop_pending_q;
  logic         [  PendingWidth-1:0] dump_in;
  logic         [  PendingWidth-1:0] stop_in;
  logic         [  PendingWidth-1:0] dump_out;
  logic         [  PendingWidth-1:0] stop_out;
  logic                              pending_any;
  logic                              corr_loop_valid;
  queue_entry_t                      corr_loop_entry;
  logic                              ready_q;
  logic                              pop;
  logic         [              31:0] lfsr_q;
  logic         [   PeriodWidth-1:0] phase_q;
  logic         [   PopIndexWidth:0] pop_count_q;
  logic                              error_q;

  // ===========================================================================
  // Clock
  // ===========================================================================
  // The clock runs here rather than from the test, which keeps the simulator
  // out of a callback every edge and makes million-cycle runs affordable.
  initial begin
    clk_o = 1'b0;
    forever #(ClockHalf) clk_o = ~clk_o;
  end

  // ===========================================================================
  // Script memory
  // ===========================================================================
  always_ff @(posedge clk_o) begin
    if (load_valid_i) begin
      script_q[load_index_i] <= step_t'(load_step_i);
    end
  end

  // ===========================================================================
  // Op of the current step
  // ===========================================================================
  always_comb begin
    step = script_q[index_q[ScriptIndexWidth-1:0]];
    op_first = issued_q == '0;
    op_last = issued_q + 1'b1 >= step.count;

    op = '0;
    op.accumulate = step.accumulate;
    op.first = step.first && op_first;
    op.dump = step.dump && op_last;
    op.stop = step.stop && op_last;
    op.channel = step.channel;
    op.yi = step.yi;
    op.yq = step.yq;
    op.early_neg = step.early_neg;
    op.prompt_neg = step.prompt_neg;
    op.late_neg = step.late_neg;
    op.info = step.info;

    // At most one dump and one STOPPED entry outstanding per channel
    stall = (op.dump && dump_pending_q[op.channel]) || (op.stop && stop_pending_q[op.channel]);

    issue = running_q && !stall && !start_i;

    opening = op_first && step.block_repeat > 1 && !(block_active_q && block_start_q == index_q);
    block_active = opening || block_active_q;
    block_start = opening ? index_q : block_start_q;
    block_last = opening ? index_q + (ScriptIndexWidth + 1)'(step.block_length) - 1'b1 : block_last_q;
    block_left = opening ? step.block_repeat - 1'b1 : block_left_q;
  end

  // ===========================================================================
  // Player
  // ===========================================================================
  always_ff @(posedge clk_o or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q      <= 1'b0;
      index_q        <= '0;
      issued_q       <= '0;
      block_active_q <= 1'b0;
      block_start_q  <= '0;
      block_last_q   <= '0;
      block_left_q   <= '0;
      op_q           <= '0;
    end else if (start_i) begin
      running_q      <= script_length_i != '0;
      index_q        <= '0;
      issued_q       <= '0;
      block_active_q <= 1'b0;
      op_q           <= '0;
    end else if (!running_q || stall) begin
      op_q <= '0;
    end else begin
      op_q <= op;
      if (opening) begin
        block_active_q <= 1'b1;
        block_start_q  <= block_start;
        block_last_q   <= block_last;
        block_left_q   <= block_left;
      end
      if (!op_last) begin
        issued_q <= issued_q + 1'b1;
      end else begin
        issued_q <= '0;
        if (block_active && index_q == block_last && block_left != '0) begin
          index_q      <= block_start;
          block_left_q <= block_left - 1'b1;
        end else begin
          if (block_active && index_q == block_last) begin
            block_active_q <= 1'b0;
          end
          index_q <= index_q + 1'b1;
          if (index_q + 1'b1 >= script_length_i) begin
            running_q <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Queue pop pattern
  // ===========================================================================
  always_ff @(posedge clk_o or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q  <= 32'h1;
      phase_q <= '0;
      ready_q <= 1'b0;
    end else if (start_i) begin
      lfsr_q  <= ready_seed_i | 32'h1;
      phase_q <= '0;
      ready_q <= 1'b0;
    end else begin
      lfsr_q  <= {1'b0, lfsr_q[31:1]} ^ (lfsr_q[0] ? 32'h8020_0003 : 32'h0);
      phase_q <= phase_q + 1'b1 >= ready_period_i ? '0 : phase_q + 1'b1;
      // Any other mode pops every cycle
      unique case (ready_mode_i)
        ReadyRandom:   ready_q <= lfsr_q[7:0] < ready_threshold_i;
        ReadyPeriodic: ready_q <= phase_q >= ready_hold_i;
        default:       ready_q <= 1'b1;
      endcase
    end
  end

  assign pop = corr_loop_valid && ready_q;

  // ===========================================================================
  // Outstanding entries
  // ===========================================================================
  // An entry counts as outstanding from the edge that issues its op. The
  // stall then keeps each channel at one entry of a kind, so a bit per
  // channel is enough, and an entry never leaves in its push cycle.
  always_comb begin
    dump_in = '0;
    stop_in = '0;
    dump_out = '0;
    stop_out = '0;
    dump_in[op.channel] = issue && op.dump;
    stop_in[op.channel] = issue && op.stop;
    dump_out[corr_loop_entry.channel] = pop && corr_loop_entry.kind == EntryDump;
    stop_out[corr_loop_entry.channel] = pop && corr_loop_entry.kind == EntryStopped;
  end

  always_ff @(posedge clk_o or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_pending_q <= '0;
      stop_pending_q <= '0;
      error_q        <= 1'b0;
    end else begin
      dump_pending_q <= (dump_pending_q | dump_in) & ~dump_out;
      stop_pending_q <= (stop_pending_q | stop_in) & ~stop_out;
      if ((dump_out & ~dump_pending_q) != '0 || (stop_out & ~stop_pending_q) != '0 ||
          (pop && 32'(pop_count_q) >= PopDepth)) begin
        error_q <= 1'b1;
      end
    end
  end

  assign pending_any = dump_pending_q != '0 || stop_pending_q != '0;

  // ===========================================================================
  // Popped entries and counters
  // ===========================================================================
  always_ff @(posedge clk_o) begin
    if (pop && 32'(pop_count_q) < PopDepth) begin
      pop_q[pop_count_q[PopIndexWidth-1:0]] <= corr_loop_entry;
    end
  end

  always_ff @(posedge clk_o or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_count_q   <= '0;
      cycle_count_o <= '0;
      op_count_o    <= '0;
      stall_count_o <= '0;
      wait_count_o  <= '0;
    end else if (start_i) begin
      pop_count_q   <= '0;
      cycle_count_o <= '0;
      op_count_o    <= '0;
      stall_count_o <= '0;
      wait_count_o  <= '0;
    end else begin
      if (pop && 32'(pop_count_q) < PopDepth) begin
        pop_count_q <= pop_count_q + 1'b1;
      end
      if (!done_o) begin
        cycle_count_o <= cycle_count_o + 1;
      end
      if (running_q && !stall) begin
        op_count_o <= op_count_o + 1;
      end
      if (running_q && stall) begin
        stall_count_o <= stall_count_o + 1;
      end
      if (corr_loop_valid && !ready_q) begin
        wait_count_o <= wait_count_o + 1;
      end
    end
  end

  assign done_o      = !running_q && op_q == '0 && !pending_any && !corr_loop_valid;
  assign error_o     = error_q;
  assign pop_count_o = pop_count_q;
  assign pop_entry_o = pop_q[pop_index_i];

  // ===========================================================================
  // Correlators
  // ===========================================================================
  bba_trk_correlator #(
      .ChannelCount(ChannelCount)
  ) u_dut (
      .clk_i            (clk_o),
      .rst_ni           (rst_ni),
      .channel_corr_op_i(op_q),
      .corr_loop_valid_o(corr_loop_valid),
      .corr_loop_entry_o(corr_loop_entry),
      .loop_corr_ready_i(ready_q)
  );

endmodule
