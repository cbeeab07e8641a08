// =============================================================================
// bba_im_blanker_checker.sv : blanker latency, window, suspension and floor assertions
// =============================================================================

module bba_im_blanker_checker
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sweep_t       ingress_blanker_sweep_i,
    input bank_t  [1:0] control_units_banks_i,

    input logic                         entry_line_write,
    input blank_sample_t                entry_line_sample,
    input logic                         entry_line_mark,
    input logic          [PreWidth-1:0] entry_line_pre,

    input logic [ FloorWidth-1:0] floor_q,
    input logic                   suspended_q,
    input logic [RunLimitMax-1:0] run_count_q,
    input logic                   post_open_q,

    input blank_sample_t                  blanker_notch_sample_o,
    input logic          [PowerWidth-1:0] blanker_monitor_floor_o
);

  localparam int unsigned ExitCycles = NotchEntryCycle;
  localparam logic [SlotWidth-1:0] SlotLast = SlotWidth'(SweepCycles - 1);
  localparam int unsigned LineIndexWidth = $clog2(2 * DelaySweeps);
  localparam logic [FloorWidth-1:0] FloorLimit = FloorWidth'(1) <<
      (2 * InputWidth - 1 + FloorFracWidth);

  typedef struct packed {
    tag_t                         tag;
    logic signed [InputWidth-1:0] i;
    logic signed [InputWidth-1:0] q;
  } carried_t;

  typedef struct packed {
    longint unsigned cycle;
    carried_t        carried;
  } entered_t;

  logic checker_rst_n;

  assign checker_rst_n = rst_ni;

  sweep_t          sweep;
  blank_sample_t   exiting;
  blank_cfg_t      cfg;
  longint unsigned cycle_q;

  assign sweep   = ingress_blanker_sweep_i;
  assign exiting = blanker_notch_sample_o;
  assign cfg     = control_units_banks_i[sweep.tag.bank].blank;

  // The thresholds are checked against the model, not here
  logic unused_cfg;
  assign unused_cfg = ^{cfg.absolute, cfg.factor, cfg.level};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
    end
  end

  // ===========================================================================
  // Exit exactly NotchEntryCycle after the sweep start
  // ===========================================================================
  entered_t entered_q   [$];
  entered_t oldest;
  logic     expect_exit;

  always_comb begin
    oldest      = '0;
    expect_exit = 1'b0;
    if (entered_q.size() != 0) begin
      oldest      = entered_q[0];
      expect_exit = cycle_q == oldest.cycle + 64'(ExitCycles);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q.delete();
    end else begin
      if (exiting.valid && entered_q.size() != 0) begin
        void'(entered_q.pop_front());
      end
      if (sweep.valid && sweep.slot == '0) begin
        entered_q.push_back('{cycle: cycle_q,
                            carried: '{tag: sweep.tag, i: sweep.i, q: sweep.q}});
      end
    end
  end

  a_exit_at_latency :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) exiting.valid == expect_exit)
  else $error("delay line exit %0b, expected %0b", exiting.valid, expect_exit);

  a_exit_carries_sample :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      exiting.valid |-> exiting.tag == oldest.carried.tag &&
      exiting.i == oldest.carried.i && exiting.q == oldest.carried.q)
  else $error("delay line exit differs from the sample that entered");

  a_exit_single_cycle :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) exiting.valid |=> !exiting.valid)
  else $error("delay line exit valid for two cycles");

  a_exit_power :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      exiting.valid |-> 32'(exiting.power) == 32'(exiting.i * exiting.i) + 32'(exiting.q * exiting.q))
  else $error("exit power %0d is not I^2 + Q^2", exiting.power);

  // ===========================================================================
  // Suspension and marks at the exit
  // ===========================================================================
  a_suspended_never_blank :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      exiting.valid && exiting.suspended |-> !exiting.blank)
  else $error("suspended sample leaves blanked");

  a_start_is_suspended :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      exiting.valid && exiting.suspension_start |-> exiting.suspended)
  else $error("suspension mark on a sample that is not suspended");

  // ===========================================================================
  // Run count and suspension at the entry
  // ===========================================================================
  // Reference counts from the written entries: consecutive samples blanked at
  // entry, and samples of the running suspension.
  int unsigned run_q;
  int unsigned suspension_q;
  logic        expect_start_q;
  logic        last_suspended_q;
  int unsigned run_limit;
  int unsigned suspension_floor;
  logic        run_ends;

  assign run_limit        = 1 << cfg.run_limit;
  assign suspension_floor = 4 << cfg.floor_shift;
  assign run_ends         = entry_line_write && entry_line_sample.blank && run_q + 1 >= run_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q            <= 0;
      suspension_q     <= 0;
      expect_start_q   <= 1'b0;
      last_suspended_q <= 1'b0;
    end else if (entry_line_write) begin
      expect_start_q   <= run_ends;
      last_suspended_q <= entry_line_sample.suspended;
      if (entry_line_sample.blank && !run_ends) begin
        run_q <= run_q + 1;
      end else begin
        run_q <= 0;
      end
      if (entry_line_sample.suspension_start) begin
        suspension_q <= 1;
      end else if (entry_line_sample.suspended) begin
        suspension_q <= suspension_q + 1;
      end
    end
  end

  a_run_limit_starts_suspension :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      entry_line_write |-> entry_line_sample.suspension_start == expect_start_q)
  else
    $error(
        "suspension start %0b, expected %0b", entry_line_sample.suspension_start, expect_start_q
    );

  a_suspension_lasts :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      entry_line_write && last_suspended_q && !entry_line_sample.suspended |->
      suspension_q >= suspension_floor)
  else $error("suspension ended after %0d samples", suspension_q);

  a_suspended_not_blanked :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      entry_line_write && entry_line_sample.suspended |->
      !entry_line_sample.blank)
  else $error("suspended sample blanked at entry");

  a_suspended_state :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      suspended_q |-> run_count_q == '0 && !post_open_q)
  else $error("run count or post window live during a suspension");

  a_run_below_limit :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      entry_line_write |=> 32'(run_count_q) < run_limit)
  else $error("run count %0d at or past its limit", run_count_q);

  a_entry_carries_sweep :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      entry_line_write |-> sweep.valid && entry_line_sample.valid &&
      entry_line_sample.tag == sweep.tag && entry_line_sample.i == sweep.i &&
      entry_line_sample.q == sweep.q &&
      32'(entry_line_sample.power) == 32'(sweep.i * sweep.i) + 32'(sweep.q * sweep.q))
  else $error("line entry differs from the sample of its sweep");

  a_blank_needs_enable :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      entry_line_write && entry_line_sample.blank |-> cfg.enable)
  else $error("sample blanked at entry with blanking off");

  a_marks_pre_window :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      entry_line_mark |-> entry_line_write && entry_line_sample.blank && entry_line_pre == cfg.pre)
  else $error("marks without a blanked exceeding sample");

  c_suspension_ends :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n)
      entry_line_write && last_suspended_q && !entry_line_sample.suspended);

  c_pre_marks :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n)
      entry_line_mark && entry_line_pre != '0);

  // ===========================================================================
  // Pre- and post-blanking windows
  // ===========================================================================
  // Reference line by sweep index, empty sweeps included. A sample enters
  // with its entry flags, and an exceeding sample of sweep s blanks the
  // entries of sweeps s - PRE to s - 1 that hold a sample not suspended.
  typedef struct packed {
    logic valid;
    logic blank;
    logic suspended;
    logic suspension_start;
  } line_flags_t;

  longint unsigned                      sweep_index_q;
  line_flags_t                          line_q          [2*DelaySweeps];
  logic            [LineIndexWidth-1:0] entry_index;
  logic            [LineIndexWidth-1:0] exit_index;
  line_flags_t                          exit_expected;
  logic                                 post_open_ref_q;
  longint unsigned                      post_end_q;
  logic                                 in_post_window;
  logic                                 blank_expected;

  assign entry_index = LineIndexWidth'(sweep_index_q);
  assign exit_index = LineIndexWidth'(sweep_index_q - DelaySweeps);
  assign exit_expected = line_q[exit_index];
  assign in_post_window = post_open_ref_q && sweep_index_q <= post_end_q;
  assign blank_expected = !entry_line_sample.suspended && cfg.enable &&
      (entry_line_mark || in_post_window);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_index_q   <= 0;
      post_open_ref_q <= 1'b0;
      post_end_q      <= 0;
      for (int unsigned k = 0; k < 2 * DelaySweeps; k++) begin
        line_q[k] <= '0;
      end
    end else begin
      if (sweep.slot == SlotLast) begin
        sweep_index_q            <= sweep_index_q + 1;
        line_q[entry_index+1'b1] <= '0;
      end
      if (entry_line_write) begin
        line_q[entry_index] <= '{
            valid: 1'b1,
            blank: entry_line_sample.blank,
            suspended: entry_line_sample.suspended,
            suspension_start: entry_line_sample.suspension_start
        };
      end
      if (entry_line_mark) begin
        for (int unsigned back = 1; back <= 32'(entry_line_pre); back++) begin
          if (line_q[entry_index-LineIndexWidth'(back)].valid &&
              !line_q[entry_index-LineIndexWidth'(back)].suspended) begin
            line_q[entry_index-LineIndexWidth'(back)].blank <= 1'b1;
          end
        end
      end
      if (run_ends) begin
        post_open_ref_q <= 1'b0;
      end else if (entry_line_mark) begin
        post_open_ref_q <= 1'b1;
        post_end_q      <= sweep_index_q + 64'(cfg.post);
      end
    end
  end

  a_entry_blank :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      entry_line_write |-> entry_line_sample.blank == blank_expected)
  else
    $error(
        "entry blank %0b, expected %0b (mark %0b, post window %0b)",
        entry_line_sample.blank,
        blank_expected,
        entry_line_mark,
        in_post_window
    );

  a_exit_flags :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      exiting.valid |-> exit_expected.valid && exiting.blank == exit_expected.blank &&
      exiting.suspended == exit_expected.suspended &&
      exiting.suspension_start == exit_expected.suspension_start)
  else
    $error(
        "exit blank %0b suspended %0b start %0b, expected %0b %0b %0b",
        exiting.blank,
        exiting.suspended,
        exiting.suspension_start,
        exit_expected.blank,
        exit_expected.suspended,
        exit_expected.suspension_start
    );

  c_mark_oldest :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n)
      entry_line_mark && entry_line_pre == '1 &&
      line_q[entry_index-LineIndexWidth'(DelaySweeps-1)].valid);

  c_mark_over_empty :
  cover property (@(posedge clk_i) disable iff (!checker_rst_n)
      entry_line_mark && entry_line_pre != '0 && !line_q[entry_index-1'b1].valid);

  // ===========================================================================
  // Floor width
  // ===========================================================================
  a_floor_in_range :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) floor_q <= FloorLimit)
  else $error("floor %0d above P x 2^16 for the largest P", floor_q);

  a_monitor_floor_in_range :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      32'(blanker_monitor_floor_o) <= 32'(FloorLimit >> FloorFracWidth))
  else $error("monitor floor %0d out of range", blanker_monitor_floor_o);

endmodule
