// =============================================================================
// bba_cover.sv : test plan cover points on bba_top
// =============================================================================

module bba_cover
  import bba_pkg::*;
  import bba_code_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input logic                 psel_i,
    input logic                 penable_i,
    input logic                 pready_o,
    input logic                 pslverr_o,
    input logic                 m_axis_tvalid_o,
    input logic                 m_axis_tready_i,
    input logic [BeatWidth-1:0] m_axis_tdata_o,
    input logic                 m_axis_tlast_o,
    input logic                 irq_o,

    // Job control
    input queue_head_t                        sequencer_head,
    input job_event_t                         ingress_job_event,
    input sweep_t                             ingress_sweep,
    input logic                               input_fifo_full,
    input logic        [RecordCount-1:0][1:0] record_status,

    // Code window
    input logic         walk_produce,
    input chip_pos_t    walk_pos,
    input logic         walk_last,
    input logic         fetch_consume,
    input chip_pos_t    fetch_pos,
    input slot_config_t fetch_setup
);

  localparam int unsigned HoldCycles = 100;
  localparam int unsigned HoldWidth = 8;

  // ===========================================================================
  // Report framing at the port
  // ===========================================================================
  logic           beat_taken;
  logic           beat_first_q;
  report_status_e report_status;
  logic           report_first;

  assign beat_taken = m_axis_tvalid_o && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_first_q <= 1'b1;
    end else if (beat_taken) begin
      beat_first_q <= m_axis_tlast_o;
    end
  end

  assign report_first  = beat_taken && beat_first_q;
  assign report_status = report_status_e'(m_axis_tdata_o[15:14]);

  // ===========================================================================
  // Result stream held
  // ===========================================================================
  logic                 beat_held;
  logic [HoldWidth-1:0] hold_count_q;

  assign beat_held = m_axis_tvalid_o && !m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_count_q <= '0;
    end else if (!beat_held) begin
      hold_count_q <= '0;
    end else if (hold_count_q != '1) begin
      hold_count_q <= hold_count_q + 1'b1;
    end
  end

  // ===========================================================================
  // Job starts and back-to-back dwells
  // ===========================================================================
  logic                        start_head;
  logic                        last_normal;
  logic                        last_seen_q;
  logic [SampleCountWidth-1:0] last_index_q;
  logic                        running_l32_q;
  logic                        start_adjacent;

  assign start_head  = ingress_job_event.start && sequencer_head.valid
                    && sequencer_head.record == ingress_job_event.record;
  assign last_normal = ingress_job_event.last && !ingress_job_event.stopped;

  // The start that follows the previous job's last sample directly
  assign start_adjacent = start_head && last_seen_q
                       && ingress_job_event.sample_index == last_index_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seen_q   <= 1'b0;
      last_index_q  <= '0;
      running_l32_q <= 1'b0;
    end else begin
      if (last_normal) begin
        last_seen_q  <= 1'b1;
        last_index_q <= ingress_job_event.sample_index;
      end else if (ingress_job_event.last) begin
        last_seen_q <= 1'b0;
      end
      if (start_head) begin
        running_l32_q <= sequencer_head.desc.l32;
      end
    end
  end

  // ===========================================================================
  // Code window wrap and secondary chip change
  // ===========================================================================
  chip_pos_t fetch_next;
  logic      unused_bits;

  assign fetch_next = chip_forward(
      fetch_pos, fetch_setup.code_length, fetch_setup.sec_chip_length, fetch_setup.sec_length
  );

  assign unused_bits = ^{m_axis_tdata_o[BeatWidth-1:16], m_axis_tdata_o[13:0], ingress_sweep,
                         walk_pos.sec_pos, walk_pos.sec_index, fetch_next.sec_pos};

  // ===========================================================================
  // Cover points
  // ===========================================================================
  // Report status
  cover_report_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  report_first && report_status == StatusDone);
  cover_report_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  report_first && report_status == StatusAborted);
  cover_report_late :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  report_first && report_status == StatusLate);
  cover_report_overrun :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  report_first && report_status == StatusOverrun);

  // Dwell shapes
  cover_job_l16 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_head && !sequencer_head.desc.l32);
  cover_job_l32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_head && sequencer_head.desc.l32);
  cover_job_k1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  start_head && sequencer_head.desc.k == KWidth'(1));
  cover_job_k_many :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  start_head && sequencer_head.desc.k > KWidth'(1));
  cover_segment_later :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  ingress_sweep.valid && ingress_sweep.dump_first && ingress_sweep.slot == '0
                  && ingress_sweep.segment != '0);

  // Back-to-back dwells
  cover_start_after_last :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_adjacent);
  cover_back_to_back_l_change :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  start_adjacent && sequencer_head.desc.l32 != running_l32_q);

  // Code window
  cover_window_wrap_preload :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  walk_produce && !walk_last && walk_pos.chip == '0);
  cover_window_wrap_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fetch_consume && fetch_next.chip == '0);
  cover_secondary_change :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  fetch_consume && fetch_next.sec_index != fetch_pos.sec_index
                  && fetch_setup.sec_code[fetch_next.sec_index]
                     != fetch_setup.sec_code[fetch_pos.sec_index]);

  // Input and output flow
  cover_input_fifo_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) input_fifo_full);
  cover_result_held_long :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  beat_held && hold_count_q > HoldWidth'(HoldCycles));

  // Job ends
  cover_abort_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  ingress_job_event.last && ingress_job_event.stopped
                  && record_status[ingress_job_event.record] == StatusAborted);
  cover_late_decision :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_job_event.late);

  // Registers and interrupt
  cover_apb_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  psel_i && penable_i && pready_o && pslverr_o);
  cover_irq_rise :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(irq_o));

endmodule
