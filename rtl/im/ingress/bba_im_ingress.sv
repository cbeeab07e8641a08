// =============================================================================
// bba_im_ingress.sv : input FIFO, sample counter, sweep and tags
// =============================================================================

module bba_im_ingress
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  sample_valid_i,
    input logic [InputWidth-1:0] sample_i_i,
    input logic [InputWidth-1:0] sample_q_i,

    input logic           control_ingress_bank_i,
    input logic           control_ingress_commit_i,
    input restart_t       control_ingress_restart_i,
    input bank_t    [1:0] control_units_banks_i,

    output sweep_t                        ingress_blanker_sweep_o,
    output logic   [SampleCountWidth-1:0] ingress_control_count_o,
    output logic                          ingress_control_lost_o
);

  localparam int unsigned FifoCountWidth = $clog2(InputFifoDepth + 1);
  localparam logic [SlotWidth-1:0] SlotLast = SlotWidth'(SweepCycles - 1);
  localparam logic signed [InputWidth-1:0] PartMin = {1'b1, {(InputWidth - 1) {1'b0}}};
  localparam logic signed [InputWidth-1:0] PartMax = {1'b0, {(InputWidth - 1) {1'b1}}};
  localparam logic [WindowCountWidth-1:0] WindowCountOne = WindowCountWidth'(1);

  // ===========================================================================
  // Local types
  // ===========================================================================
  typedef struct packed {
    tag_t                         tag;
    logic signed [InputWidth-1:0] i;
    logic signed [InputWidth-1:0] q;
  } port_sample_t;

  localparam int unsigned PortSampleWidth = $bits(port_sample_t);

  logic         [SampleCountWidth-1:0] sample_count_q;
  logic         [       LostWidth-1:0] lost_count_q;
  restart_t                            restart_pending_q;
  logic         [WindowCountWidth-1:0] window_count_q;
  logic         [ ShiftFieldWidth-1:0] window_shift;
  logic                                window_end;
  logic         [  ClipCountWidth-1:0] port_clips;
  logic                                sample_lost;
  logic                                sample_taken;
  port_sample_t                        port_sample;

  logic                                fifo_push;
  logic                                fifo_pop;
  logic                                fifo_full;
  logic                                fifo_empty;
  logic         [  FifoCountWidth-1:0] fifo_count;
  port_sample_t                        fifo_head;

  sweep_t                              sweep_q;
  sweep_t                              next_sweep;
  logic                                sweep_load;

  // ===========================================================================
  // Sample counter and loss
  // ===========================================================================
  // A sample meeting four waiting samples is lost, even in the cycle in which
  // the next sweep takes one of them.
  assign sample_lost  = sample_valid_i && fifo_full;
  assign sample_taken = sample_valid_i && !fifo_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_count_q <= '0;
    end else if (sample_valid_i) begin
      sample_count_q <= sample_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_count_q <= '0;
    end else if (sample_valid_i) begin
      lost_count_q <= sample_lost ? lost_count_q + 1'b1 : '0;
    end
  end

  // ===========================================================================
  // Restart set
  // ===========================================================================
  // A sample in the commit's access cycle takes the older pending set, and the
  // commit's set waits for the next sample that is kept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_pending_q <= '0;
    end else if (sample_taken || control_ingress_commit_i) begin
      restart_pending_q <= (sample_taken ? '0 : restart_pending_q) |
          (control_ingress_commit_i ? control_ingress_restart_i : '0);
    end
  end

  // ===========================================================================
  // Monitor window
  // ===========================================================================
  // Taken as reached at or past 2^W, so a commit that shortens the window ends
  // the running one at the next sample. The count is compared before its
  // increment to keep the adder off the path.
  assign window_shift = control_units_banks_i[control_ingress_bank_i].mon_window;
  assign window_end   = window_count_q >= (WindowCountOne << window_shift) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= '0;
    end else if (sample_taken) begin
      window_count_q <= window_end ? '0 : window_count_q + 1'b1;
    end
  end

  // ===========================================================================
  // Tags of the arriving sample
  // ===========================================================================
  always_comb begin
    port_clips = '0;
    if ($signed(sample_i_i) == PartMin || $signed(sample_i_i) == PartMax) begin
      port_clips = port_clips + 1'b1;
    end
    if ($signed(sample_q_i) == PartMin || $signed(sample_q_i) == PartMax) begin
      port_clips = port_clips + 1'b1;
    end
  end

  assign port_sample = '{
          tag: '{
              bank: control_ingress_bank_i,
              restart: restart_pending_q,
              lost: lost_count_q,
              clips: port_clips,
              window_last: window_end
          },
          i: sample_i_i,
          q: sample_q_i
      };

  // ===========================================================================
  // Input FIFO
  // ===========================================================================
  // A sample that arrives at an empty FIFO in the last cycle of a sweep goes
  // straight into the next sweep.
  assign fifo_pop = sweep_load && !fifo_empty;
  assign fifo_push = sample_taken && !(sweep_load && fifo_empty);

  bba_fifo #(
      .Width(PortSampleWidth),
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
    next_sweep = '0;
    if (!fifo_empty) begin
      next_sweep.valid = 1'b1;
      next_sweep.tag   = fifo_head.tag;
      next_sweep.i     = fifo_head.i;
      next_sweep.q     = fifo_head.q;
    end else if (sample_valid_i) begin
      next_sweep.valid = 1'b1;
      next_sweep.tag   = port_sample.tag;
      next_sweep.i     = port_sample.i;
      next_sweep.q     = port_sample.q;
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
  assign ingress_blanker_sweep_o = sweep_q;
  assign ingress_control_count_o = sample_count_q;
  assign ingress_control_lost_o  = sample_lost;

  // The occupancy is read by the checker only
  logic unused_fifo_count;
  assign unused_fifo_count = ^fifo_count;

endmodule
