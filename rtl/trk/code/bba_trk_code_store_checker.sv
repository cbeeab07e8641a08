// =============================================================================
// bba_trk_code_store_checker.sv : code store fetch and access assertions
// =============================================================================

module bba_trk_code_store_checker
  import bba_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input fetch_req_t channel_store_fetch_i,
    input fetch_rsp_t store_channel_fetch_o,

    input code_access_t                    control_store_access_i,
    input logic                            store_control_ready_o,
    input logic         [ApbDataWidth-1:0] store_control_rdata_o,

    input logic ram_req,
    input logic ram_write,
    input logic access_read_issue,
    input logic access_write_issue
);

  localparam int unsigned AccessWaitMax = 128;
  localparam int unsigned WordCount = SlotCount * CodeWordsPerSlot;
  localparam int unsigned WordIndexWidth = SlotWidth + CodeWordIndexWidth;
  localparam int unsigned ByteCount = ApbDataWidth / 8;
  localparam int unsigned ChipBitWidth = $clog2(ApbDataWidth);

  typedef struct packed {
    logic valid;
    logic known;
    logic chip;
  } expected_chip_t;

  logic checker_rst_n;

  assign checker_rst_n = rst_ni;

  fetch_req_t   fetch;
  code_access_t access;

  assign fetch  = channel_store_fetch_i;
  assign access = control_store_access_i;

  // ===========================================================================
  // Reference image of the APB window
  // ===========================================================================
  // Chip 32 w + i of a slot is bit i of its word w. A write counts from its
  // ready cycle on, because the write-back cycle never holds a fetch. A reset
  // forgets the image, so contents kept through it are left to the tests.
  logic           [  ApbDataWidth-1:0] image_q          [WordCount];
  logic           [     ByteCount-1:0] image_known_q    [WordCount];
  logic           [WordIndexWidth-1:0] access_index;
  logic           [WordIndexWidth-1:0] fetch_index;
  logic           [  ChipBitWidth-1:0] fetch_chip_bit;
  logic                                write_done;
  logic           [  ApbDataWidth-1:0] written_word;
  logic           [     ByteCount-1:0] written_known;
  expected_chip_t                      fetch_expected;
  expected_chip_t [  FetchLatency-1:0] fetch_expected_q;

  assign access_index   = {access.slot, access.word};
  assign fetch_index    = {fetch.slot, fetch.chip[ChipWidth-1:ChipBitWidth]};
  assign fetch_chip_bit = fetch.chip[ChipBitWidth-1:0];
  assign write_done     = store_control_ready_o && access.valid && access.write;

  always_comb begin
    written_word  = image_q[access_index];
    written_known = image_known_q[access_index];
    for (int unsigned b = 0; b < ByteCount; b++) begin
      if (access.strb[b]) begin
        written_word[8*b+:8] = access.wdata[8*b+:8];
        written_known[b]     = 1'b1;
      end
    end
  end

  always_comb begin
    fetch_expected.valid = fetch.valid;
    if (write_done && fetch_index == access_index) begin
      fetch_expected.chip  = written_word[fetch_chip_bit];
      fetch_expected.known = written_known[fetch_chip_bit/8];
    end else begin
      fetch_expected.chip  = image_q[fetch_index][fetch_chip_bit];
      fetch_expected.known = image_known_q[fetch_index][fetch_chip_bit/8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < WordCount; w++) begin
        image_known_q[w] <= '0;
      end
      fetch_expected_q <= '0;
    end else begin
      if (write_done) begin
        image_q[access_index]       <= written_word;
        image_known_q[access_index] <= written_known;
      end
      fetch_expected_q <= {fetch_expected_q[FetchLatency-2:0], fetch_expected};
    end
  end

  // ===========================================================================
  // Fetches
  // ===========================================================================
  fetch_latency :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      store_channel_fetch_o.valid == fetch_expected_q[FetchLatency-1].valid)
  else $error("fetch response not %0d cycles after its request", FetchLatency);

  fetch_chip :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      fetch_expected_q[FetchLatency-1].valid && fetch_expected_q[FetchLatency-1].known
      |-> store_channel_fetch_o.chip == fetch_expected_q[FetchLatency-1].chip)
  else $error("fetched chip differs from the written code");

  fetch_owns_port :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      fetch.valid |-> ram_req && !ram_write)
  else $error("fetch cycle lost the macro port");

  // ===========================================================================
  // Macro pins driven by flops without reset
  // ===========================================================================
  fetch_select_copy :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n) fetch.select == fetch.valid)
  else $error("fetch select differs from fetch valid");

  macro_enables_copy :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      ram_req == (fetch.valid || access_read_issue || access_write_issue)
      && ram_write == access_write_issue)
  else $error("macro enables differ from the access state");


  // ===========================================================================
  // APB access
  // ===========================================================================
  code_access_t access_q;
  logic         access_held_q;
  int unsigned  access_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q      <= '0;
      access_held_q <= 1'b0;
      access_wait_q <= 0;
    end else begin
      access_q      <= access;
      access_held_q <= access.valid && !store_control_ready_o;
      access_wait_q <= (access.valid && !store_control_ready_o) ? access_wait_q + 1 : 0;
    end
  end

  access_held_until_ready :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      access_held_q |-> access.valid && access == access_q)
  else $error("access dropped or changed before ready");

  ready_with_access :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      store_control_ready_o |-> access.valid)
  else $error("ready without an access");

  access_wait_bound :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      access.valid |-> access_wait_q < AccessWaitMax)
  else $error("access waited over %0d cycles", AccessWaitMax);

  read_data :
  assert property (@(posedge clk_i) disable iff (!checker_rst_n)
      store_control_ready_o && access.valid && !access.write
      && (image_known_q[access_index] == '1)
      |-> store_control_rdata_o == image_q[access_index])
  else $error("read data %08x, expected %08x", store_control_rdata_o, image_q[access_index]);

endmodule
