// =============================================================================
// bba_trk_ingress.sv : input FIFO, sample counter and sweep
// =============================================================================

module bba_trk_ingress
  import bba_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                   sample_valid_i,
    input logic [SampleWidth-1:0] sample_i_i,
    input logic [SampleWidth-1:0] sample_q_i,

    output sweep_t                        ingress_channel_sweep_o,
    output logic   [SampleCountWidth-1:0] ingress_control_count_o,
    output logic                          ingress_control_lost_o
);

  localparam int unsigned FifoCountWidth = $clog2(InputFifoDepth + 1);
  localparam logic [ChannelWidth-1:0] SlotLast = ChannelWidth'(SweepCycles - 1);
  localparam logic [FifoCountWidth-1:0] FifoCountLast = FifoCountWidth'(InputFifoDepth - 1);

  // ===========================================================================
  // Local types
  // ===========================================================================
  typedef struct packed {
    logic [SampleCountWidth-1:0]   number;
    logic                          gap;
    logic signed [SampleWidth-1:0] i;
    logic signed [SampleWidth-1:0] q;
  } input_sample_t;

  localparam int unsigned InputSampleWidth = $bits(input_sample_t);

  logic          [SampleCountWidth-1:0] sample_count_q;
  logic                                 gap_pending_q;
  logic                                 sample_taken;
  logic                                 sample_lost;
  logic                                 fifo_held_full;
  input_sample_t                        port_sample;

  logic                                 fifo_push;
  logic                                 fifo_pop;
  logic                                 fifo_full;
  logic                                 fifo_empty;
  logic          [  FifoCountWidth-1:0] fifo_count;
  input_sample_t                        fifo_head;

  sweep_t                               sweep_q;
  sweep_t                               next_sweep;
  logic                                 sweep_load;

  // ===========================================================================
  // Sample counter and gap mark
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_count_q <= '0;
    end else if (sample_valid_i) begin
      sample_count_q <= sample_count_q + 1'b1;
    end
  end

  // The sweep pops its sample one cycle before it starts, but that sample
  // still counts as held in the first cycle of the sweep. Four are held then
  // when three remain in the FIFO, and a sample arriving in that cycle is lost.
  assign fifo_held_full = fifo_full ||
      (sweep_q.slot == '0 && sweep_q.valid && fifo_count == FifoCountLast);
  assign sample_lost = sample_valid_i && fifo_held_full;
  assign sample_taken = sample_valid_i && !fifo_held_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_pending_q <= 1'b0;
    end else if (sample_valid_i) begin
      gap_pending_q <= sample_lost;
    end
  end

  assign port_sample = '{
          number: sample_count_q,
          gap: gap_pending_q,
          i: sample_i_i,
          q: sample_q_i
      };

  // ===========================================================================
  // Input FIFO
  // ===========================================================================
  // A sample that arrives at an empty FIFO in the last cycle of a sweep goes
  // straight to the next sweep, so it waits no more than 24 cycles.
  assign fifo_pop = sweep_load && !fifo_empty;
  assign fifo_push = sample_taken && !(sweep_load && fifo_empty);

  bba_fifo #(
      .Width(InputSampleWidth),
      .Depth(InputFifoDepth)
  ) u_input_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (fifo_push),
      .push_data_i(port_sample),
      .full_o     (fifo_full),
      .pop_i      (fifo_pop),
      .pop_data_o (fifo_head),
      .empty_o    (fifo_empty),
      .count_o    (fifo_count)
  );

  // ===========================================================================
  // Sweep
  // ===========================================================================
  assign sweep_load = sweep_q.slot == SlotLast;

  always_comb begin
    next_sweep = '{valid: 1'b0, slot: '0, number: sample_count_q, gap: 1'b0, i: '0, q: '0};
    if (!fifo_empty) begin
      next_sweep.valid  = 1'b1;
      next_sweep.number = fifo_head.number;
      next_sweep.gap    = fifo_head.gap;
      next_sweep.i      = fifo_head.i;
      next_sweep.q      = fifo_head.q;
    end else if (sample_valid_i) begin
      next_sweep.valid  = 1'b1;
      next_sweep.number = port_sample.number;
      next_sweep.gap    = port_sample.gap;
      next_sweep.i      = port_sample.i;
      next_sweep.q      = port_sample.q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
    end else if (sweep_load) begin
      sweep_q <= next_sweep;
    end else begin
      sweep_q.slot <= sweep_q.slot + 1'b1;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign ingress_channel_sweep_o = sweep_q;
  assign ingress_control_count_o = sample_count_q;
  assign ingress_control_lost_o  = sample_lost;

endmodule
