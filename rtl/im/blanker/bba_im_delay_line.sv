// =============================================================================
// bba_im_delay_line.sv : 16-sweep sample delay with pre-blanking marks
// =============================================================================

module bba_im_delay_line
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [SlotWidth-1:0] ingress_line_slot_i,

    input logic                         entry_line_write_i,
    input blank_sample_t                entry_line_sample_i,
    input logic                         entry_line_mark_i,
    input logic          [PreWidth-1:0] entry_line_pre_i,

    output blank_sample_t blanker_notch_sample_o
);

  localparam logic [SlotWidth-1:0] SlotLast = SlotWidth'(SweepCycles - 1);
  localparam int unsigned LastEntry = DelaySweeps - 1;

  // ===========================================================================
  // Entries
  // ===========================================================================
  // Entry 0 holds the sample of the current sweep from its decision on, and
  // entry k the sample of k sweeps before. Flags are reset, values are not.
  typedef struct packed {
    logic valid;
    logic blank;
    logic suspended;
    logic suspension_start;
  } line_flags_t;

  typedef struct packed {
    tag_t                         tag;
    logic [PowerWidth-1:0]        power;
    logic signed [InputWidth-1:0] i;
    logic signed [InputWidth-1:0] q;
  } line_values_t;

  line_flags_t  [DelaySweeps-1:0] flags_q;
  line_values_t [DelaySweeps-1:0] values_q;
  logic                           shift;
  logic         [DelaySweeps-1:0] mark;
  line_flags_t                    written_flags;
  line_values_t                   written_values;

  assign shift = ingress_line_slot_i == SlotLast;

  assign written_flags = '{
          valid: entry_line_sample_i.valid,
          blank: entry_line_sample_i.blank,
          suspended: entry_line_sample_i.suspended,
          suspension_start: entry_line_sample_i.suspension_start
      };

  assign written_values = '{
          tag: entry_line_sample_i.tag,
          power: entry_line_sample_i.power,
          i: entry_line_sample_i.i,
          q: entry_line_sample_i.q
      };

  // Marks reach the samples of the PRE sweeps before the exceeding sample,
  // except those taken during a suspension
  always_comb begin
    mark = '0;
    for (int unsigned k = 1; k < DelaySweeps; k++) begin
      mark[k] = entry_line_mark_i && k <= 32'(entry_line_pre_i) && flags_q[k].valid &&
          !flags_q[k].suspended;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else if (shift) begin
      flags_q <= {flags_q[DelaySweeps-2:0], line_flags_t'('0)};
    end else begin
      if (entry_line_write_i) begin
        flags_q[0] <= written_flags;
      end
      for (int unsigned k = 1; k < DelaySweeps; k++) begin
        if (mark[k]) begin
          flags_q[k].blank <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift) begin
      values_q[DelaySweeps-1:1] <= values_q[DelaySweeps-2:0];
    end else if (entry_line_write_i) begin
      values_q[0] <= written_values;
    end
  end

  // ===========================================================================
  // Exit register
  // ===========================================================================
  // The oldest entry leaves in the first cycle of the sweep 16 sweeps after
  // its own, valid for that cycle only.
  logic         exit_valid_q;
  logic         exit_blank_q;
  logic         exit_suspended_q;
  logic         exit_suspension_start_q;
  line_values_t exit_values_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exit_valid_q            <= 1'b0;
      exit_blank_q            <= 1'b0;
      exit_suspended_q        <= 1'b0;
      exit_suspension_start_q <= 1'b0;
    end else begin
      exit_valid_q <= shift && flags_q[LastEntry].valid;
      if (shift) begin
        exit_blank_q            <= flags_q[LastEntry].blank;
        exit_suspended_q        <= flags_q[LastEntry].suspended;
        exit_suspension_start_q <= flags_q[LastEntry].suspension_start;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift) begin
      exit_values_q <= values_q[LastEntry];
    end
  end

  assign blanker_notch_sample_o = '{
          valid: exit_valid_q,
          tag: exit_values_q.tag,
          blank: exit_blank_q,
          suspended: exit_suspended_q,
          suspension_start: exit_suspension_start_q,
          power: exit_values_q.power,
          i: exit_values_q.i,
          q: exit_values_q.q
      };

endmodule
