// =============================================================================
// bba_trk_ingress_checker.sv : ingress FIFO, counter and sweep assertions
// =============================================================================

module bba_trk_ingress_checker
  import bba_trk_pkg::*;
#(
    localparam int unsigned FifoCountWidth = $clog2(InputFifoDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   sample_valid_i,
    input logic [SampleWidth-1:0] sample_i_i,
    input logic [SampleWidth-1:0] sample_q_i,

    input logic fifo_push,
    input logic fifo_pop,
    input logic fifo_full,
    input logic fifo_empty,
    input logic [FifoCountWidth-1:0] fifo_count,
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
  // Occupancy is taken at the start of the cycle. The sweep starting in cycle t
  // takes the oldest sample held then, which leaves the FIFO in cycle t, so a
  // sample arriving in t sees it still held. A sample taken in cycle t is held
  // from cycle t + 1.
  sweep_fields_t                        held_q          [$];
  logic          [SampleCountWidth-1:0] count_q;
  logic                                 gap_q;
  logic          [    ChannelWidth-1:0] slot_q;
  sweep_fields_t                        sweep_fields_q;
  sweep_fields_t                        arriving;
  sweep_fields_t                        oldest;
  logic                                 held_full;
  logic                                 arriving_lost;
  logic                                 arriving_taken;
  logic          [  FifoCountWidth-1:0] held_count;
  logic          [  FifoCountWidth-1:0] fifo_held_count;

  always_comb begin
    held_count     = FifoCountWidth'(held_q.size());
    held_full      = held_q.size() == InputFifoDepth;
    arriving_lost  = sample_valid_i && held_full;
    arriving_taken = sample_valid_i && !arriving_lost;
    arriving       = '{valid: 1'b1, number: count_q, gap: gap_q, i: sample_i_i, q: sample_q_i};
    oldest         = '{valid: 1'b0, number: count_q, gap: 1'b0, i: '0, q: '0};
    if (held_q.size() != 0) begin
      oldest = held_q[0];
    end
  end

  // The design pops in slot 23 and holds the popped sample in the sweep
  assign fifo_held_count = fifo_count + FifoCountWidth'(sweep.slot == '0 && sweep.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q.delete();
      count_q        <= '0;
      gap_q          <= 1'b0;
      slot_q         <= '0;
      sweep_fields_q <= '0;
    end else begin
      if (sample_valid_i) begin
        count_q <= count_q + 1'b1;
        gap_q   <= arriving_lost;
      end
      slot_q         <= (slot_q == SlotLast) ? '0 : slot_q + 1'b1;
      sweep_fields_q <= sweep_fields;

      if (slot_q == '0 && held_q.size() != 0) begin
        void'(held_q.pop_front());
      end
      if (arriving_taken) begin
        held_q.push_back(arriving);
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

  held_count_matches :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) fifo_held_count == held_count)
  else $error("FIFO and sweep occupancy differs from the reference");

  full_only_when_held :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) fifo_full |-> held_full)
  else $error("FIFO full flag without four held samples");

  lost_pulse :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) ingress_control_lost_o == arriving_lost)
  else $error("lost pulse is not in the cycle of the lost sample");

  lost_at_sweep_start :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      sample_valid_i && slot_q == '0 && held_full |-> ingress_control_lost_o && !fifo_push)
  else $error("sample kept in the first cycle of a sweep with four held");

  lost_at_sweep_start_seen :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n)
      sample_valid_i && slot_q == '0 && held_full);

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
      sweep.slot == '0 |-> sweep_fields == oldest)
  else $error("sweep sample %0d, expected %0d", sweep.number, oldest.number);

  empty_sweep_count :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      sweep.slot == '0 && !sweep.valid |-> sweep.number == count_q)
  else $error("empty sweep number %0d, count %0d", sweep.number, count_q);

  sweep_fields_stable :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      sweep.slot != '0 |-> sweep_fields == sweep_fields_q)
  else $error("sweep fields changed within a sweep");

endmodule
