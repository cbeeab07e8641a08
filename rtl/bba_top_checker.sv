// =============================================================================
// bba_top_checker.sv : job report and start bound assertions
// =============================================================================

module bba_top_checker
  import bba_pkg::*;
#(
    parameter bit          NeighborhoodEnable = 1'b1,
    parameter int unsigned StartBound         = 256,
    parameter int unsigned DrainBound         = 14064
) (
    input logic clk_i,
    input logic rst_ni,

    input logic sample_valid_i,

    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [ApbAddrWidth-1:0] paddr_i,
    input logic [ApbDataWidth-1:0] pwdata_i,
    input logic [ApbStrbWidth-1:0] pstrb_i,
    input logic                    pready_o,
    input logic                    pslverr_o,

    input logic                 m_axis_tvalid_o,
    input logic                 m_axis_tready_i,
    input logic [BeatWidth-1:0] m_axis_tdata_o,
    input logic                 m_axis_tlast_o,

    input queue_head_t sequencer_head,
    input job_event_t  ingress_job_event,
    input logic        ingress_sequencer_running
);

  // Every property below is one clocked expression over the auxiliary state
  // of this module, so that the formal flow can take it as it is.

  localparam int unsigned ReportBeats = NeighborhoodEnable ? ReportBeatsFull : ReportBeatsShort;
  localparam int unsigned BeatIndexWidth = $clog2(ReportBeatsFull);
  localparam int unsigned TagDepth = 32;
  localparam int unsigned TagPointerWidth = $clog2(TagDepth);
  localparam int unsigned CountWidth = 32;
  localparam int unsigned OutstandingMax = RecordCount + ResultFifoDepth / ReportBeats;
  localparam int unsigned GapWidth = $clog2(CyclesPerSample + 1);
  localparam int unsigned WaitWidth = $clog2(StartBound + 2);

  localparam logic [ApbAddrWidth-1:0] OffsetJobTag = 12'h020;
  localparam logic [ApbAddrWidth-1:0] OffsetJobSubmit = 12'h044;

  // ===========================================================================
  // Checking window
  // ===========================================================================
  logic checking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Submitted jobs
  // ===========================================================================
  logic                                    apb_write_done;
  logic                                    submit;
  logic [JobTagWidth-1:0]                  staged_tag_q;
  logic [   TagDepth-1:0][JobTagWidth-1:0] tags_q;
  logic [ CountWidth-1:0]                  submitted_q;

  assign apb_write_done = psel_i && penable_i && pwrite_i && pready_o && !pslverr_o;
  assign submit = apb_write_done && paddr_i == OffsetJobSubmit;

  // Tag staging register, as software wrote it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_tag_q <= '0;
    end else if (apb_write_done && paddr_i == OffsetJobTag) begin
      if (pstrb_i[0]) begin
        staged_tag_q[7:0] <= pwdata_i[7:0];
      end
      if (pstrb_i[1]) begin
        staged_tag_q[15:8] <= pwdata_i[15:8];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tags_q      <= '0;
      submitted_q <= '0;
    end else if (submit) begin
      tags_q[submitted_q[TagPointerWidth-1:0]] <= staged_tag_q;
      submitted_q                              <= submitted_q + 1'b1;
    end
  end

  // ===========================================================================
  // Reports on the stream
  // ===========================================================================
  logic                      beat_taken;
  logic                      report_first;
  logic [BeatIndexWidth-1:0] beat_q;
  logic [    CountWidth-1:0] reported_q;
  logic [    CountWidth-1:0] outstanding;
  logic [   JobTagWidth-1:0] report_tag;
  logic [      SeqWidth-1:0] report_sequence;

  assign beat_taken      = m_axis_tvalid_o && m_axis_tready_i;
  assign report_first    = beat_taken && beat_q == '0;
  assign report_tag      = m_axis_tdata_o[31:16];
  assign report_sequence = m_axis_tdata_o[39:32];
  assign outstanding     = submitted_q - reported_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q     <= '0;
      reported_q <= '0;
    end else if (beat_taken) begin
      beat_q     <= m_axis_tlast_o ? '0 : beat_q + 1'b1;
      reported_q <= reported_q + CountWidth'(report_first);
    end
  end

  logic unused_bits;
  assign unused_bits = ^{m_axis_tdata_o[BeatWidth-1:40], m_axis_tdata_o[15:0], pwdata_i[31:16],
                         pstrb_i[3:2], ingress_job_event.last, ingress_job_event.stopped,
                         ingress_job_event.sample_index};

  // ===========================================================================
  // Each job yields exactly one report, in submission order
  // ===========================================================================
  report_of_submitted_job :
  assert property (@(posedge clk_i) disable iff (!checking_q) !report_first || outstanding != '0);

  report_in_submission_order :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      !report_first || report_tag == tags_q[reported_q[TagPointerWidth-1:0]]);

  report_sequence_counts_jobs :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      !report_first || report_sequence == reported_q[SeqWidth-1:0]);

  // Records and the result FIFO bound the jobs in flight, which also keeps
  // the tag ring above from wrapping
  outstanding_bounded :
  assert property (@(posedge clk_i) disable iff (!checking_q) outstanding <= OutstandingMax);

  // A report is never lost: once nothing is queued or taking samples and no
  // beat waits, every job has reported within the report bound. After a beat
  // has waited, the map can still have its own sweep to finish and each
  // corner-turn buffer a segment that needs a whole pass once the map is
  // released, so the held bound adds those to the result FIFO drain.
  localparam int unsigned SweepCycles = HypCount * LMax / bba_detector_pkg::SweepCells;
  localparam int unsigned HeldDrainBound = ResultFifoDepth + SweepCycles + BufferCount * DrainBound;
  localparam int unsigned IdleWidth = $clog2(HeldDrainBound + 1);

  logic                 beat_waiting;
  logic                 held_q;
  logic [IdleWidth-1:0] idle_q;
  logic                 idle;

  assign beat_waiting = m_axis_tvalid_o && !m_axis_tready_i;
  assign idle = !sequencer_head.valid && !ingress_sequencer_running && !beat_waiting && !submit;

  // Held stream flag, cleared once every job has reported
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (beat_waiting) begin
      held_q <= 1'b1;
    end else if (outstanding == '0) begin
      held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
    end else if (!idle) begin
      idle_q <= '0;
    end else if (idle_q != IdleWidth'(HeldDrainBound)) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  every_job_reported :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      held_q || idle_q < IdleWidth'(DrainBound) || outstanding == '0);

  every_job_reported_after_hold :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      idle_q != IdleWidth'(HeldDrainBound) || outstanding == '0);

  // ===========================================================================
  // A queued job starts within the start bound
  // ===========================================================================
  // The bound holds for an immediate job at the head while no job takes
  // samples and samples keep coming no more than one sample period apart.
  // The wait restarts when any of these breaks or the head changes.
  logic [   GapWidth-1:0] gap_q;
  logic                   samples_flowing;
  logic                   head_waiting;
  logic                   head_decided;
  logic [  WaitWidth-1:0] wait_q;
  logic [RecordWidth-1:0] wait_record_q;

  assign samples_flowing = gap_q < GapWidth'(CyclesPerSample);
  assign head_decided = (ingress_job_event.start || ingress_job_event.late)
                        && ingress_job_event.record == sequencer_head.record;
  assign head_waiting = sequencer_head.valid && sequencer_head.desc.immediate
                        && !ingress_sequencer_running && samples_flowing && !head_decided;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= GapWidth'(CyclesPerSample);
    end else if (sample_valid_i) begin
      gap_q <= '0;
    end else if (samples_flowing) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q        <= '0;
      wait_record_q <= '0;
    end else begin
      wait_record_q <= sequencer_head.record;
      if (!head_waiting) begin
        wait_q <= '0;
      end else if (wait_q == '0 || sequencer_head.record != wait_record_q) begin
        wait_q <= WaitWidth'(1);
      end else if (wait_q <= WaitWidth'(StartBound)) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  immediate_start_bounded :
  assert property (@(posedge clk_i) disable iff (!checking_q) wait_q <= WaitWidth'(StartBound));

endmodule
