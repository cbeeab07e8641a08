// =============================================================================
// bba_trk_channel_remainder.sv : serial epoch remainder and remainder table
// =============================================================================

module bba_trk_channel_remainder
  import bba_trk_pkg::*;
  import bba_trk_channel_pkg::*;
#(
    parameter int unsigned ChannelCount = ChannelMax
) (
    input logic clk_i,
    input logic rst_ni,

    input logic           [ChannelWidth-1:0]                 ingress_remainder_slot_i,
    input logic           [  ChannelMax-1:0][EpochWidth-1:0] control_remainder_epoch_i,
    input logic           [  ChannelMax-1:0][    NWidth-1:0] table_remainder_n_i,
    input channel_event_t                                    table_start_i,
    input logic           [  EpochWidth-1:0]                 state_remainder_epoch_i,
    input writeback_t                                        dump_remainder_writeback_i,

    output logic [  ChannelWidth-1:0] remainder_state_channel_o,
    output logic [RemainderWidth-1:0] remainder_state_value_o
);

  localparam logic [DigitCountWidth-1:0] LastDigit = DigitCountWidth'(DigitCount - 1);

  logic [  ChannelMax-1:0][RemainderWidth-1:0] remainder_q;
  logic [  ChannelMax-1:0]                     start_request_q;
  logic [  ChannelMax-1:0]                     recompute_request_q;

  // ===========================================================================
  // Job selection, starts ahead of N changes
  // ===========================================================================
  logic                                        busy_q;
  logic [  ChannelMax-1:0]                     requests;
  logic                                        pick_start;
  logic                                        pick_valid;
  logic [ChannelWidth-1:0]                     pick;
  logic                                        launch;

  assign pick_start = start_request_q != '0;
  assign requests   = pick_start ? start_request_q : recompute_request_q;
  assign pick_valid = requests != '0;

  always_comb begin
    pick = '0;
    for (int ch = ChannelMax - 1; ch >= 0; ch--) begin
      if (requests[ch]) begin
        pick = ChannelWidth'(ch);
      end
    end
  end

  assign launch = !busy_q && pick_valid;

  logic [EpochWidth-1:0] pick_epoch;
  logic [    NWidth-1:0] pick_n;

  always_comb begin
    pick_epoch = '0;
    pick_n     = '0;
    for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
      if (pick == ChannelWidth'(ch)) begin
        pick_epoch = control_remainder_epoch_i[ch];
        pick_n     = table_remainder_n_i[ch];
      end
    end
  end

  assign remainder_state_channel_o = pick;

  // ===========================================================================
  // Shift-subtract, four dividend bits a cycle
  // ===========================================================================
  logic [DigitCountWidth-1:0] digit_q;
  logic [   ChannelWidth-1:0] job_channel_q;
  logic [     EpochWidth-1:0] dividend_q;
  logic [         NWidth-1:0] divisor_q;
  logic [ RemainderWidth-1:0] partial_q;
  logic [ RemainderWidth-1:0] partial_next;
  logic                       done;

  always_comb begin
    logic [RemainderWidth:0] trial;
    partial_next = partial_q;
    for (int unsigned bit_index = 0; bit_index < DigitWidth; bit_index++) begin
      trial = {partial_next, dividend_q[EpochWidth-1-bit_index]};
      if (trial >= {1'b0, divisor_q}) begin
        trial = trial - {1'b0, divisor_q};
      end
      partial_next = trial[RemainderWidth-1:0];
    end
  end

  assign done = busy_q && (digit_q == LastDigit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      digit_q <= '0;
    end else if (launch) begin
      busy_q  <= 1'b1;
      digit_q <= '0;
    end else if (busy_q) begin
      busy_q  <= !done;
      digit_q <= digit_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch) begin
      job_channel_q <= pick;
      dividend_q    <= pick_start ? pick_epoch : state_remainder_epoch_i;
      divisor_q     <= pick_n;
      partial_q     <= '0;
    end else if (busy_q) begin
      dividend_q <= dividend_q << DigitWidth;
      partial_q  <= partial_next;
    end
  end

  // ===========================================================================
  // Requests and remainder table
  // ===========================================================================
  writeback_t writeback;

  assign writeback = dump_remainder_writeback_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_request_q     <= '0;
      recompute_request_q <= '0;
    end else begin
      for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
        if (table_start_i.valid && (table_start_i.channel == ChannelWidth'(ch))) begin
          start_request_q[ch] <= 1'b1;
        end else if (launch && pick_start && (pick == ChannelWidth'(ch))) begin
          start_request_q[ch] <= 1'b0;
        end

        if (table_start_i.valid && (table_start_i.channel == ChannelWidth'(ch))) begin
          recompute_request_q[ch] <= 1'b0;
        end else if (writeback.valid && writeback.recompute
                     && (writeback.channel == ChannelWidth'(ch))) begin
          recompute_request_q[ch] <= 1'b1;
        end else if (launch && !pick_start && (pick == ChannelWidth'(ch))) begin
          recompute_request_q[ch] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
      if (done && (job_channel_q == ChannelWidth'(ch))) begin
        remainder_q[ch] <= partial_next;
      end else if (writeback.valid && (writeback.channel == ChannelWidth'(ch))) begin
        remainder_q[ch] <= writeback.remainder;
      end
    end
  end

  always_comb begin
    remainder_state_value_o = '0;
    for (int unsigned ch = 0; ch < ChannelCount; ch++) begin
      if (ingress_remainder_slot_i == ChannelWidth'(ch)) begin
        remainder_state_value_o = remainder_q[ch];
      end
    end
  end

  logic unused_writeback_bits;
  assign unused_writeback_bits = ^{
      writeback.advance, writeback.dump, writeback.number, writeback.run_next, writeback.late
  };

endmodule
