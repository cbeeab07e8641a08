// =============================================================================
// bba_trk_ingress_checker.sv : ingress FIFO, counter and sweep assertions
// =============================================================================

module bba_trk_ingress_checker
  import bba_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                   sample_valid_i,
    input logic [SampleWidth-1:0] sample_i_i,
    input logic [SampleWidth-1:0] sample_q_i,

    input logic fifo_push,
    input logic fifo_pop,
    input logic fifo_full,
    input logic fifo_empty,
    input logic sweep_load,

    input sweep_t                        ingress_channel_sweep_o,
    input logic   [SampleCountWidth-1:0] ingress_control_count_o,
    input logic                          ingress_control_lost_o
);

  localparam logic [ChannelWidth-1:0] SlotLast = ChannelWidth'(SweepCycles - 1);

  typedef struct packed {
    logic                          valid;
    logic [SampleCountWidth-1:0]   number;
    logic                          gap;
    logic signed [SampleWidth-1:0] i;
    logic signed [SampleWidth-1:0] q;
  } sweep_fields_t;

  logic checker_rst_n;

  assign checker_rst_n = rst_ni;

  sweep_t        sweep;
  sweep_fields_t sweep_fields;

  assign sweep = ingress_channel_sweep_o;
  assign sweep_fields = '{
          valid: sweep.valid,
          number: sweep.number,
          gap: sweep.gap,
          i: sweep.i,
          q: sweep.q
      };

  // ===========================================================================
  // Reference ingress
  // ===========================================================================
  // A sample is lost when four taken samples wait at the start of its cycle.
  // The sweep whose slot 0 falls in cycle t + 1 may take a sample that
  // arrived in cycle t.
  sweep_fields_t                        expected_q     [$];
  logic          [SampleCountWidth-1:0] count_q;
  logic                                 gap_q;
  logic          [    ChannelWidth-1:0] slot_q;
  sweep_fields_t                        next_sweep_q;
  sweep_fields_t                        sweep_fields_q;
  sweep_fields_t                        arriving;
  logic                                 arriving_lost;
  logic                                 arriving_taken;

  always_comb begin
    arriving_lost  = sample_valid_i && (expected_q.size() == InputFifoDepth);
    arriving_taken = sample_valid_i && !arriving_lost;
    arriving       = '{valid: 1'b1, number: count_q, gap: gap_q, i: sample_i_i, q: sample_q_i};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q.delete();
      count_q        <= '0;
      gap_q          <= 1'b0;
      slot_q         <= '0;
      next_sweep_q   <= '0;
      sweep_fields_q <= '0;
    end else begin
      if (sample_valid_i) begin
        count_q <= count_q + 1'b1;
        gap_q   <= arriving_lost;
      end
      slot_q         <= (slot_q == SlotLast) ? '0 : slot_q + 1'b1;
      sweep_fields_q <= sweep_fields;

      if (arriving_taken) begin
        expected_q.push_back(arriving);
      end
      if (slot_q == SlotLast) begin
        if (expected_q.size() != 0 || arriving_taken) begin
          next_sweep_q <= (expected_q.size() != 0) ? expected_q[0] : arriving;
          void'(expected_q.pop_front());
        end else begin
          next_sweep_q <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Sample counter and loss
  // ===========================================================================
  count_every_sample :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) ingress_control_count_o == count_q)
  else $error("sample count %0d, expected %0d", ingress_control_count_o, count_q);

  push_never_full :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) fifo_push |-> !fifo_full)
  else $error("FIFO written while full");

  full_only_when_counted :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      fifo_full == (expected_q.size() == InputFifoDepth))
  else $error("FIFO full flag differs from the reference occupancy");

  lost_pulse :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) ingress_control_lost_o == arriving_lost)
  else $error("lost pulse is not in the cycle of the lost sample");

  pop_only_at_sweep_start :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      fifo_pop |-> sweep_load && !fifo_empty)
  else $error("FIFO popped outside the last cycle of a sweep");

  // ===========================================================================
  // Sweep
  // ===========================================================================
  slot_counts :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) sweep.slot == slot_q)
  else $error("slot %0d, expected %0d", sweep.slot, slot_q);

  load_at_last_slot :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      sweep_load == (sweep.slot == SlotLast))
  else $error("sweep load outside slot 23");

  sweep_takes_oldest :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      sweep.slot == '0 |-> sweep_fields == next_sweep_q)
  else $error("sweep sample %0d, expected %0d", sweep.number, next_sweep_q.number);

  sweep_fields_stable :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      sweep.slot != '0 |-> sweep_fields == sweep_fields_q)
  else $error("sweep fields changed within a sweep");

endmodule
