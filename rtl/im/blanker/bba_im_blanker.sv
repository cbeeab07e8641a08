// =============================================================================
// bba_im_blanker.sv : pulse blanker with entry decision and delay line
// =============================================================================

module bba_im_blanker
  import bba_im_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sweep_t       ingress_blanker_sweep_i,
    input bank_t  [1:0] control_units_banks_i,

    output blank_sample_t                  blanker_notch_sample_o,
    output logic          [PowerWidth-1:0] blanker_monitor_floor_o
);

  logic                         entry_line_write;
  blank_sample_t                entry_line_sample;
  logic                         entry_line_mark;
  logic          [PreWidth-1:0] entry_line_pre;

  // ===========================================================================
  // Entry decision
  // ===========================================================================
  bba_im_blanker_entry u_entry (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .ingress_blanker_sweep_i(ingress_blanker_sweep_i),
      .control_units_banks_i  (control_units_banks_i),
      .entry_line_write_o     (entry_line_write),
      .entry_line_sample_o    (entry_line_sample),
      .entry_line_mark_o      (entry_line_mark),
      .entry_line_pre_o       (entry_line_pre),
      .blanker_monitor_floor_o(blanker_monitor_floor_o)
  );

  // ===========================================================================
  // Delay line
  // ===========================================================================
  bba_im_delay_line u_delay_line (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .ingress_line_slot_i   (ingress_blanker_sweep_i.slot),
      .entry_line_write_i    (entry_line_write),
      .entry_line_sample_i   (entry_line_sample),
      .entry_line_mark_i     (entry_line_mark),
      .entry_line_pre_i      (entry_line_pre),
      .blanker_notch_sample_o(blanker_notch_sample_o)
  );

endmodule
