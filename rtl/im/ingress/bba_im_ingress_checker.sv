// =============================================================================
// bba_im_ingress_checker.sv : ingress FIFO, sweep, loss and tag assertions
// =============================================================================

module bba_im_ingress_checker
  import bba_im_pkg::*;
#(
    localparam int unsigned FifoCountWidth = $clog2(InputFifoDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  sample_valid_i,
    input logic [InputWidth-1:0] sample_i_i,
    input logic [InputWidth-1:0] sample_q_i,

    input logic           control_ingress_bank_i,
    input logic           control_ingress_commit_i,
    input restart_t       control_ingress_restart_i,
    input bank_t    [1:0] control_units_banks_i,

    input logic                      fifo_push,
    input logic                      fifo_pop,
    input logic                      fifo_full,
    input logic                      fifo_empty,
    input logic [FifoCountWidth-1:0] fifo_count,
    input logic                      sweep_load,
    input logic [     LostWidth-1:0] lost_count_q,

    input sweep_t                        ingress_blanker_sweep_o,
    input logic   [SampleCountWidth-1:0] ingress_control_count_o,
    input logic                          ingress_control_lost_o
);

  localparam logic [SlotWidth-1:0] SlotLast = SlotWidth'(SweepCycles - 1);
  localparam int unsigned LostMax = SweepCycles;

  typedef struct packed {
    logic                         valid;
    tag_t                         tag;
    logic signed [InputWidth-1:0] i;
    logic signed [InputWidth-1:0] q;
  } sweep_fields_t;

  logic checker_rst_n;

  assign checker_rst_n = rst_ni;

  sweep_t        sweep;
  sweep_fields_t sweep_fields;

  assign sweep = ingress_blanker_sweep_o;
  assign sweep_fields = '{valid: sweep.valid, tag: sweep.tag, i: sweep.i, q: sweep.q};

  // ===========================================================================
  // Reference ingress
  // ===========================================================================
  // Samples waiting at the start of a cycle are the queue. The sweep starting
  // in cycle t + 1 takes the oldest at the end of cycle t, after a sample
  // arriving in t has joined the queue.
  sweep_fields_t                        waiting_q            [$];
  sweep_fields_t                        expected_sweep_q;
  logic          [SampleCountWidth-1:0] count_q;
  int unsigned                          lost_q;
  restart_t                             restart_q;
  int unsigned                          window_q;
  logic          [       SlotWidth-1:0] slot_q;
  sweep_fields_t                        sweep_fields_q;
  sweep_fields_t                        arriving;
  logic                                 waiting_full;
  logic                                 arriving_lost;
  logic                                 arriving_kept;
  logic                                 arriving_window_last;
  int unsigned                          clips;
  int unsigned                          window_size;

  always_comb begin
    waiting_full = waiting_q.size() == InputFifoDepth;
    arriving_lost = sample_valid_i && waiting_full;
    arriving_kept = sample_valid_i && !waiting_full;
    clips = 0;
    if (sample_i_i == 12'h800 || sample_i_i == 12'h7FF) begin
      clips++;
    end
    if (sample_q_i == 12'h800 || sample_q_i == 12'h7FF) begin
      clips++;
    end
    window_size = 1 << control_units_banks_i[control_ingress_bank_i].mon_window;
    arriving_window_last = window_q + 1 >= window_size;
    arriving = '{
        valid: 1'b1,
        tag: '{
            bank: control_ingress_bank_i,
            restart: restart_q,
            lost: LostWidth'(lost_q),
            clips: ClipCountWidth'(clips),
            window_last: arriving_window_last
        },
        i: sample_i_i,
        q: sample_q_i
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q.delete();
      expected_sweep_q <= '0;
      count_q          <= '0;
      lost_q           <= 0;
      restart_q        <= '0;
      window_q         <= 0;
      slot_q           <= '0;
      sweep_fields_q   <= '0;
    end else begin
      if (sample_valid_i) begin
        count_q <= count_q + 1'b1;
      end
      if (arriving_lost) begin
        lost_q <= lost_q + 1;
      end
      if (arriving_kept) begin
        lost_q   <= 0;
        window_q <= arriving_window_last ? 0 : window_q + 1;
      end
      restart_q <= (arriving_kept ? '0 : restart_q) |
          (control_ingress_commit_i ? control_ingress_restart_i : '0);
      slot_q <= (slot_q == SlotLast) ? '0 : slot_q + 1'b1;
      sweep_fields_q <= sweep_fields;

      if (arriving_kept) begin
        waiting_q.push_back(arriving);
      end
      if (slot_q == SlotLast) begin
        expected_sweep_q <= '0;
        if (waiting_q.size() != 0 || arriving_kept) begin
          expected_sweep_q <= (waiting_q.size() != 0) ? waiting_q[0] : arriving;
          void'(waiting_q.pop_front());
        end
      end
    end
  end

  // ===========================================================================
  // Sample counter and loss
  // ===========================================================================
  a_count_every_sample :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) ingress_control_count_o == count_q)
  else $error("sample count %0d, expected %0d", ingress_control_count_o, count_q);

  a_lost_rule :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) ingress_control_lost_o == arriving_lost)
  else $error("lost pulse %0b, expected %0b", ingress_control_lost_o, arriving_lost);

  a_lost_not_stored :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) ingress_control_lost_o |-> !fifo_push)
  else $error("lost sample written into the FIFO");

  a_lost_count_bound :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) 32'(lost_count_q) <= LostMax)
  else $error("lost count %0d, more than %0d since the last kept sample", lost_count_q, LostMax);

  a_tag_lost_bound :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      sweep.valid |-> 32'(sweep.tag.lost) <= LostMax)
  else $error("sample carries %0d lost samples, more than %0d", sweep.tag.lost, LostMax);

  c_lost_at_sweep_load :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n) sweep_load && arriving_lost);

  c_bypass :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n)
      sweep_load && fifo_empty && sample_valid_i);

  // ===========================================================================
  // FIFO use
  // ===========================================================================
  a_fifo_count :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      32'(fifo_count) == waiting_q.size())
  else $error("FIFO holds %0d, expected %0d waiting", fifo_count, waiting_q.size());

  a_push_not_full :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) fifo_push |-> !fifo_full)
  else $error("FIFO written while full");

  a_pop_at_sweep_load :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      fifo_pop == (sweep_load && !fifo_empty))
  else $error("FIFO popped outside the last slot of a sweep");

  // ===========================================================================
  // Sweep slots and fields
  // ===========================================================================
  a_slot_progression :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) sweep.slot == slot_q)
  else $error("slot %0d, expected %0d", sweep.slot, slot_q);

  a_load_at_last_slot :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) sweep_load == (sweep.slot == SlotLast))
  else $error("sweep loaded outside slot %0d", SlotLast);

  a_fields_stable :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      sweep.slot != '0 |-> sweep_fields == sweep_fields_q)
  else $error("sweep fields changed in slot %0d", sweep.slot);

  a_empty_sweep_clear :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) !sweep.valid |-> sweep_fields == '0)
  else $error("empty sweep carries fields");

  a_sweep_takes_oldest :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      sweep.slot == '0 |-> sweep_fields.valid == expected_sweep_q.valid &&
      sweep_fields.i == expected_sweep_q.i && sweep_fields.q == expected_sweep_q.q)
  else $error("sweep sample differs from the oldest waiting sample");

  // ===========================================================================
  // Tags
  // ===========================================================================
  a_tag_bank_at_arrival :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      sweep.slot == '0 && sweep.valid |-> sweep.tag.bank == expected_sweep_q.tag.bank)
  else $error("tag bank %0b, expected %0b", sweep.tag.bank, expected_sweep_q.tag.bank);

  a_tag_lost :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      sweep.slot == '0 && sweep.valid |-> sweep.tag.lost == expected_sweep_q.tag.lost)
  else $error("tag lost %0d, expected %0d", sweep.tag.lost, expected_sweep_q.tag.lost);

  a_tag_restart :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      sweep.slot == '0 && sweep.valid |-> sweep.tag.restart == expected_sweep_q.tag.restart)
  else $error("tag restart set differs from the pending set at arrival");

  a_tag_clips :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      sweep.slot == '0 && sweep.valid |-> sweep.tag.clips == expected_sweep_q.tag.clips)
  else $error("tag clips %0d, expected %0d", sweep.tag.clips, expected_sweep_q.tag.clips);

  a_tag_window_last :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      sweep.slot == '0 && sweep.valid |-> sweep.tag.window_last == expected_sweep_q.tag.window_last)
  else $error("tag window end differs from the reference window count");

  c_commit_meets_arrival :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n)
      control_ingress_commit_i && sample_valid_i);

endmodule
