// =============================================================================
// bba_nc_accum_checker.sv : word read, write and overflow assertions
// =============================================================================

module bba_nc_accum_checker
  import bba_pkg::*;
  import bba_detector_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input map_access_t               read_access_i,
    input map_access_t               write_access_i,
    input logic                      align_valid_i,
    input logic                      align_lane_last_i,
    input logic                      align_first_i,
    input logic        [CellWidth:0] update_sum_i
);

  localparam int unsigned ReadToWrite = 11;

  // Segment of the word being written, taken with its last lane
  logic write_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_first_q <= 1'b0;
    end else if (align_valid_i && align_lane_last_i) begin
      write_first_q <= align_first_i;
    end
  end

  // Reads delayed to the cycle of their write
  map_access_t read_delay_q[ReadToWrite];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < ReadToWrite; stage++) begin
        read_delay_q[stage] <= '0;
      end
    end else begin
      read_delay_q[0] <= read_access_i;
      for (int unsigned stage = 1; stage < ReadToWrite; stage++) begin
        read_delay_q[stage] <= read_delay_q[stage-1];
      end
    end
  end

  map_access_t read_due;
  logic        same_word;

  assign read_due = read_delay_q[ReadToWrite-1];
  assign same_word = (read_due.bank == write_access_i.bank)
                  && (read_due.addr == write_access_i.addr);

  // ===========================================================================
  // Row writes follow their reads
  // ===========================================================================
  write_follows_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_access_i.req && !write_first_q |-> read_due.req && same_word)
  else $error("map word written without its read");

  read_followed_by_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_due.req |-> write_access_i.req && same_word)
  else $error("map word read but not written back");

  // ===========================================================================
  // Cell range
  // ===========================================================================
  cell_within_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) align_valid_i |-> !update_sum_i[CellWidth])
  else $error("map cell overflowed 24 bits");

endmodule
