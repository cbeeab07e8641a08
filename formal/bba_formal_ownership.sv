// =============================================================================
// bba_formal_ownership.sv : corner-turn buffer ownership proof harness
// =============================================================================

module bba_formal_ownership
  import bba_pkg::*;
  import bba_corner_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dump_t      dump_i,
    input job_event_t event_i,
    input job_flush_t flush_i,
    input logic       map_busy_i
);

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  // The proof starts from this initial value, which holds reset in the
  // first cycle. Nothing in the design relies on it.
  // verilator lint_off PROCASSINIT
  logic first_cycle_q = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  a_reset_first :
  assume property (@(posedge clk_i) !first_cycle_q || !rst_ni);

  // ===========================================================================
  // Corner turn, buffer macros with free read data
  // ===========================================================================
  point_t                   point;
  logic                     map_take;
  logic   [RecordWidth-1:0] map_record;
  logic                     overrun;
  logic   [RecordWidth-1:0] overrun_record;

  bba_corner_turn u_dut (
      .clk_i                            (clk_i),
      .rst_ni                           (rst_ni),
      .correlator_corner_dump_i         (dump_i),
      .ingress_corner_event_i           (event_i),
      .sequencer_corner_flush_i         (flush_i),
      .corner_fft_point_o               (point),
      .detector_corner_map_busy_i       (map_busy_i),
      .corner_detector_map_take_o       (map_take),
      .corner_detector_map_record_o     (map_record),
      .corner_sequencer_overrun_o       (overrun),
      .corner_sequencer_overrun_record_o(overrun_record)
  );

  logic unused_outputs;

  assign unused_outputs = ^{point, map_take, map_record, overrun, overrun_record};

  // ===========================================================================
  // Exclusive ownership
  // ===========================================================================
  buffer_state_e [BufferCount-1:0] state;
  logic [BufferCount-1:0][BlockCount-1:0][HalfCount-1:0] ram_req;
  logic [BufferCount-1:0][BlockCount-1:0][HalfCount-1:0] ram_we;
  exponent_update_t exponent_update;
  logic owned;
  logic [BufferIndexWidth-1:0] owned_buffer;
  logic busy;
  logic [BufferIndexWidth-1:0] busy_buffer;

  assign state           = u_dut.u_state.state_q;
  assign ram_req         = u_dut.ram_req;
  assign ram_we          = u_dut.ram_we;
  assign exponent_update = u_dut.writer_exponent_update;
  assign owned           = u_dut.u_writer.owned_q;
  assign owned_buffer    = u_dut.u_writer.buffer_q;
  assign busy            = u_dut.reader_state_busy;
  assign busy_buffer     = u_dut.reader_state_busy_buffer;

  logic unused_update;

  assign unused_update = ^{exponent_update.slot, exponent_update.first, exponent_update.exponent};

  logic [BufferCount-1:0] buffer_in_write;
  logic [BufferCount-1:0] buffer_written;
  logic [BufferCount-1:0] buffer_read;
  logic                   ownership_exclusive;

  for (genvar buffer = 0; buffer < BufferCount; buffer++) begin : g_buffer
    assign buffer_in_write[buffer] = state[buffer] == BufferWrite;
    assign buffer_written[buffer] = |(ram_req[buffer] & ram_we[buffer]) ||
        exponent_update.valid && exponent_update.buffer == BufferIndexWidth'(buffer);
    assign buffer_read[buffer] = |(ram_req[buffer] & ~ram_we[buffer]);
  end

  always_comb begin
    ownership_exclusive = $countones(buffer_in_write) <= 1;
    for (int unsigned buffer = 0; buffer < BufferCount; buffer++) begin
      ownership_exclusive &= state[buffer] == BufferFree || state[buffer] == BufferWrite ||
                             state[buffer] == BufferRead;
      ownership_exclusive &= !buffer_written[buffer] || state[buffer] == BufferWrite;
      ownership_exclusive &= !buffer_read[buffer] || state[buffer] == BufferRead;
      ownership_exclusive &= (state[buffer] == BufferWrite) ==
                             (owned && owned_buffer == BufferIndexWidth'(buffer));
      ownership_exclusive &= !(busy && busy_buffer == BufferIndexWidth'(buffer)) ||
                             state[buffer] == BufferRead;
    end
  end

  a_ownership_exclusive :
  assert property (@(posedge clk_i) !rst_ni || ownership_exclusive);

endmodule
