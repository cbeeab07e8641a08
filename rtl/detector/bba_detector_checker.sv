// =============================================================================
// bba_detector_checker.sv : report, map token and flush assertions
// =============================================================================

module bba_detector_checker
  import bba_pkg::*;
  import bba_detector_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               spectrum_valid_i,
    input logic                               spectrum_first_i,
    input logic             [RecordWidth-1:0] spectrum_record_i,
    input logic             [  LaneWidth-1:0] spectrum_lane_i,
    input logic                               kept_valid_i,
    input logic                               power_valid_i,
    input logic             [RecordWidth-1:0] power_record_i,
    input logic                               start_i,
    input logic             [RecordWidth-1:0] start_record_i,
    input job_flush_t                         flush_i,
    input logic                               map_take_i,
    input logic                               map_busy_i,
    input logic             [RecordWidth-1:0] map_record_i,
    input logic                               map_write_i,
    input logic                               sweep_active_i,
    input logic                               sweep_map_req_i,
    input logic                               result_valid_i,
    input logic                               result_ready_i,
    input detector_result_t                   result_i
);

  localparam int unsigned PowerLatency = 3;
  localparam int unsigned OwedWidth = 4;

  // Rest of a frame, power and accumulator pipeline, and margin
  localparam int unsigned ReleaseBound = LMax + 16;

  // ===========================================================================
  // Report register
  // ===========================================================================
  logic result_flushed;

  assign result_flushed = flush_i.valid && (flush_i.record == result_i.record);

  result_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_i && !result_ready_i && !result_flushed |=> result_valid_i && $stable(
      result_i
  ))
  else $error("detector result dropped or changed before it was taken");

  // ===========================================================================
  // Map token
  // ===========================================================================
  token_taken_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) map_take_i |-> !map_busy_i)
  else $error("map token taken while busy");

  frames_hold_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept_valid_i |-> map_busy_i)
  else $error("spectrum point reached the map without the token");

  sweep_holds_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_map_req_i |-> map_busy_i)
  else $error("map swept without the token");

  // ===========================================================================
  // Dropped records
  // ===========================================================================
  // The mask and the frame decision are rebuilt from the flush and start
  // events, each frame kept or dropped on its first point.
  logic [RecordCount-1:0] dropped_q;
  logic [RecordCount-1:0] record_flush;
  logic [RecordCount-1:0] dropped;
  logic                   frame_dropped_q;
  logic                   entry_dropped;
  logic                   entry_kept;

  for (genvar record = 0; record < RecordCount; record++) begin : g_record
    assign record_flush[record] = flush_i.valid && (flush_i.record == RecordWidth'(record));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dropped_q[record] <= 1'b0;
      end else if (record_flush[record]) begin
        dropped_q[record] <= 1'b1;
      end else if (start_i && (start_record_i == RecordWidth'(record))) begin
        dropped_q[record] <= 1'b0;
      end
    end
  end

  assign dropped = dropped_q | record_flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_dropped_q <= 1'b1;
    end else if (spectrum_valid_i && spectrum_first_i) begin
      frame_dropped_q <= dropped[spectrum_record_i];
    end
  end

  assign entry_dropped = spectrum_valid_i
                      && (spectrum_first_i ? dropped[spectrum_record_i] : frame_dropped_q);
  assign entry_kept = spectrum_valid_i && !entry_dropped;

  logic [PowerLatency-1:0] kept_delay_q;
  logic [PowerLatency-1:0] dropped_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_delay_q    <= '0;
      dropped_delay_q <= '0;
    end else begin
      kept_delay_q    <= {kept_delay_q[PowerLatency-2:0], entry_kept};
      dropped_delay_q <= {dropped_delay_q[PowerLatency-2:0], entry_dropped};
    end
  end

  dropped_frame_not_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    power_valid_i |-> !dropped_delay_q[PowerLatency-1])
  else $error("frame of dropped record %0d reached power_check", power_record_i);

  kept_point_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kept_delay_q[PowerLatency-1] |-> power_valid_i)
  else $error("point of a kept frame did not reach power_check");

  // ===========================================================================
  // Map writes owed at a release
  // ===========================================================================
  // Every kept point on the last lane of a map word owes one write.
  logic [OwedWidth-1:0] owed_q;
  logic                 owed_add;

  assign owed_add = entry_kept && (&spectrum_lane_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OwedWidth'(owed_add) - OwedWidth'(map_write_i);
    end
  end

  write_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) map_write_i |-> owed_q != '0)
  else $error("map word written with no point owing it");

  token_released_after_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(map_busy_i) |-> owed_q == '0)
  else $error("map token released with %0d map writes still to come", owed_q);

  flushed_token_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    map_busy_i && !sweep_active_i && flush_i.valid && (flush_i.record == map_record_i)
      |-> ##[1:ReleaseBound] !map_busy_i)
  else $error("map token of flushed record %0d not released", map_record_i);

endmodule
