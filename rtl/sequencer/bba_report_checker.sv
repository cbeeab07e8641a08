// =============================================================================
// bba_report_checker.sv : report order and framing assertions
// =============================================================================

module bba_report_checker
  import bba_pkg::*;
#(
    parameter bit NeighborhoodEnable = 1'b1
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   submit_i,
    input logic [JobTagWidth-1:0] submit_tag_i,
    input logic                   free_i,
    input logic                   tvalid_i,
    input logic                   tready_i,
    input logic [  BeatWidth-1:0] tdata_i,
    input logic                   tlast_i
);

  localparam int unsigned ReportBeats = NeighborhoodEnable ? ReportBeatsFull : ReportBeatsShort;

  // ===========================================================================
  // Reference order
  // ===========================================================================
  // A report can start to leave before its last beat is written, so at most
  // one report is seen on the stream ahead of its record being freed.
  logic        [JobTagWidth-1:0] submitted_q[$];
  int unsigned                   beat_q;
  int unsigned                   freed_q;
  int unsigned                   left_q;
  logic        [   SeqWidth-1:0] sequence_q;
  logic                          beat_taken;

  assign beat_taken = tvalid_i && tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      submitted_q.delete();
      beat_q     <= 0;
      freed_q    <= 0;
      left_q     <= 0;
      sequence_q <= '0;
    end else begin
      if (submit_i) begin
        submitted_q.push_back(submit_tag_i);
      end
      if (free_i) begin
        freed_q <= freed_q + 1;
      end
      if (beat_taken) begin
        if (beat_q == 0) begin
          assert (tdata_i[63:48] == ReportStartCode
                  && tdata_i[47:40] == BeatCountWidth'(ReportBeats)
                  && tdata_i[39:32] == sequence_q)
          else $error("report: bad first beat %h", tdata_i);
          assert (submitted_q.size() != 0 && left_q <= freed_q)
          else $error("report: a report left for no submitted job");
          if (submitted_q.size() != 0) begin
            assert (tdata_i[31:16] == submitted_q[0])
            else
              $error(
                  "report: tag %h out of submission order, expected %h",
                  tdata_i[31:16],
                  submitted_q[0]
              );
            void'(submitted_q.pop_front());
          end
          left_q     <= left_q + 1;
          sequence_q <= sequence_q + 1'b1;
        end
        assert (tlast_i == (beat_q == ReportBeats - 1))
        else $error("report: TLAST on beat %0d", beat_q);
        beat_q <= (beat_q == ReportBeats - 1) ? 0 : beat_q + 1;
      end
    end
  end

  // Every freed record has a report in the FIFO or on the stream
  property freed_reported_p;
    @(posedge clk_i) disable iff (!rst_ni) freed_q <= left_q + ResultFifoDepth / ReportBeats;
  endproperty
  assert property (freed_reported_p)
  else $error("report: more records freed than reports written");

endmodule
