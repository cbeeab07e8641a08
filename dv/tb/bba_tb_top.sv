// =============================================================================
// bba_tb_top.sv : testbench harness around bba_top
// =============================================================================

module bba_tb_top
  import bba_pkg::*;
#(
    parameter bit          SecondaryEnable    = 1'b1,
    parameter bit          DopplerRateEnable  = 1'b1,
    parameter bit          NeighborhoodEnable = 1'b1,
    parameter int unsigned SampleDepth        = 65536,
    parameter int unsigned GapDepth           = 256,
    parameter int unsigned ReadyDepth         = 256,
    parameter int unsigned BeatDepth          = 4096
) ();

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Reset falls before the first clock edge, so the random start state never
  // runs unreset. The test releases it and may pulse it again.
  initial begin
    rst_n = 1'b1;
    #0.25 rst_n = 1'b0;
  end

  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 64'd1;

  // Build options as the test reads them, bit 0 secondary, 1 rate, 2 neighborhood.
  // A netlist is the default build, so the defaults hold for it too.
  logic [2:0] build_options;
  assign build_options = {NeighborhoodEnable, DopplerRateEnable, SecondaryEnable};

  // ===========================================================================
  // DUT ports
  // ===========================================================================
  logic                    sample_valid;
  logic [ SampleWidth-1:0] sample_i;
  logic [ SampleWidth-1:0] sample_q;

  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [ApbStrbWidth-1:0] pstrb;
  logic [             2:0] pprot;
  logic [ApbDataWidth-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

  logic                    tvalid;
  logic                    tready;
  logic [   BeatWidth-1:0] tdata;
  logic                    tlast;

  logic                    irq;

  // BBA_NETLIST runs the synthesized netlist, which has no parameters and no
  // internal check points
  bba_top #(
`ifndef BBA_NETLIST
      .SecondaryEnable   (SecondaryEnable),
      .DopplerRateEnable (DopplerRateEnable),
      .NeighborhoodEnable(NeighborhoodEnable)
`endif
  ) i_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sample_valid_i (sample_valid),
      .sample_i_i     (sample_i),
      .sample_q_i     (sample_q),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast),
      .irq_o          (irq)
  );

  // APB bus idles low until the test drives it
  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // ===========================================================================
  // Sample player
  // ===========================================================================
  // Sample p of the loaded sequence is {i, q} in player_samples[p]. While
  // player_enable is high, samples p = player_position up to player_count - 1
  // are presented one per gap, where the gap after each sample is the next
  // entry of the cyclic gap pattern (24 cycles when the pattern is empty).
  logic        [2*SampleWidth-1:0] player_samples      [SampleDepth];
  logic        [             63:0] player_cycles       [SampleDepth];
  logic        [              7:0] player_gaps         [   GapDepth];
  int unsigned                     player_gap_length;
  int unsigned                     player_count;
  int unsigned                     player_position;
  int unsigned                     player_gap_position;
  int unsigned                     player_wait;
  logic                            player_enable;
  int unsigned                     player_restart;
  int unsigned                     player_restart_seen;
  logic        [             63:0] samples_sent;

  initial begin
    player_gap_length   = 0;
    player_count        = 0;
    player_enable       = 1'b0;
    player_restart      = 0;
    player_restart_seen = 0;
    player_position     = 0;
    player_gap_position = 0;
    player_wait         = 0;
    samples_sent        = '0;
    sample_valid        = 1'b0;
    sample_i            = '0;
    sample_q            = '0;
  end

  always @(posedge clk) begin
    sample_valid <= 1'b0;
    if (player_restart != player_restart_seen) begin
      player_restart_seen <= player_restart;
      player_position     <= 0;
      player_gap_position <= 0;
      player_wait         <= 0;
    end else if (player_wait != 0) begin
      player_wait <= player_wait - 1;
    end else if (player_enable && rst_n && player_position < player_count) begin
      sample_valid                   <= 1'b1;
      {sample_i, sample_q}           <= player_samples[player_position];
      player_cycles[player_position] <= cycle;
      player_position                <= player_position + 1;
      samples_sent                   <= samples_sent + 64'd1;
      if (player_gap_length == 0) begin
        player_wait <= CyclesPerSample - 1;
      end else begin
        player_wait <= 32'(player_gaps[player_gap_position]) - 1;
        player_gap_position <= (player_gap_position + 1 == player_gap_length) ?
                               0 : player_gap_position + 1;
      end
    end
    if (!rst_n) samples_sent <= '0;
  end

  // ===========================================================================
  // Result stream sink
  // ===========================================================================
  // TREADY follows the cyclic ready pattern (always high when it is empty).
  // Every beat taken is stored with the cycle it was taken in.
  logic                        sink_ready_pattern  [ReadyDepth];
  int unsigned                 sink_ready_length;
  int unsigned                 sink_ready_position;
  logic        [BeatWidth-1:0] sink_data           [ BeatDepth];
  logic                        sink_last           [ BeatDepth];
  logic        [         63:0] sink_cycle          [ BeatDepth];
  int unsigned                 sink_count;

  initial begin
    sink_ready_length   = 0;
    sink_ready_position = 0;
    sink_count          = 0;
  end

  assign tready = (sink_ready_length == 0) ? 1'b1 : sink_ready_pattern[sink_ready_position];

  always @(posedge clk) begin
    if (sink_ready_length != 0) begin
      sink_ready_position <= (sink_ready_position + 1 >= sink_ready_length) ?
                             0 : sink_ready_position + 1;
    end
    if (tvalid && tready && rst_n) begin
      sink_data[sink_count%BeatDepth]  <= tdata;
      sink_last[sink_count%BeatDepth]  <= tlast;
      sink_cycle[sink_count%BeatDepth] <= cycle;
      sink_count                       <= sink_count + 1;
    end
  end

  // ===========================================================================
  // Check point capture
  // ===========================================================================
  // Each contribution, final value and input sample is written as one line of
  // decimal fields. The test names the files by plusargs, and a file without
  // one is not written. The test bumps capture_flush before it reads them, and
  // clears capture_enable to skip the check point files on long runs.
  int          input_file;
  int unsigned capture_flush;
  logic        capture_enable;

  initial begin
    string input_path;
    capture_flush = 0;
    capture_enable = 1'b1;
    input_file = 0;
    if ($value$plusargs("bba_input_file=%s", input_path)) input_file = $fopen(input_path, "w");
  end

  // Samples as the DUT takes them
  always @(posedge clk) begin
    if (rst_n && sample_valid && input_file != 0) begin
      $fwrite(input_file, "%0d %0d %0d\n", $signed(sample_i), $signed(sample_q), cycle);
    end
  end

  always @(capture_flush) begin
    if (input_file != 0) $fflush(input_file);
  end

`ifndef BBA_NETLIST
  power_cell_t power_check;
  final_cell_t final_check;
  int          power_file;
  int          final_file;
  int unsigned power_count;
  int unsigned final_count;

  assign power_check = i_dut.power_check;
  assign final_check = i_dut.final_check;

  initial begin
    string power_path;
    string final_path;
    power_count = 0;
    final_count = 0;
    power_file  = 0;
    final_file  = 0;
    if ($value$plusargs("bba_power_file=%s", power_path)) power_file = $fopen(power_path, "w");
    if ($value$plusargs("bba_final_file=%s", final_path)) final_file = $fopen(final_path, "w");
  end

  always @(posedge clk) begin
    if (rst_n && power_check.valid === 1'b1) power_count <= power_count + 1;
    if (rst_n && final_check.valid === 1'b1) final_count <= final_count + 1;
    if (rst_n && capture_enable && power_check.valid === 1'b1 && power_file != 0) begin
      $fwrite(power_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
              power_check.tag.record, power_check.tag.hyp, power_check.tag.point,
              power_check.tag.exponent, power_check.contrib, power_check.tag.dwell_scale,
              power_check.tag.l32, power_check.tag.frame_first, power_check.tag.frame_last,
              power_check.tag.segment_first, power_check.tag.segment_last, cycle);
    end
    if (rst_n && capture_enable && final_check.valid === 1'b1 && final_file != 0) begin
      $fwrite(final_file, "%0d %0d %0d %0d %0d\n", final_check.record, final_check.hyp,
              final_check.position, final_check.value, cycle);
    end
  end

  always @(capture_flush) begin
    if (power_file != 0) $fflush(power_file);
    if (final_file != 0) $fflush(final_file);
  end
`endif

  // ===========================================================================
  // Port rules
  // ===========================================================================
  logic [BeatWidth:0] beat;
  logic               beat_held;
  logic               apb_done;
  logic               apb_read_done;
  logic               in_reset;

  assign beat          = {tlast, tdata};
  assign beat_held     = tvalid && !tready;
  assign apb_done      = psel && penable && pready;
  assign apb_read_done = apb_done && !pwrite;

  // The first edge is skipped because the simulator samples the start state
  // there, before the reset that fell at 0.25 ns.
  assign in_reset      = !rst_n && cycle > 1;

  // Held beat: TVALID stays high and TDATA and TLAST hold until taken
  assert property (@(posedge clk) disable iff (!rst_n) beat_held |=> tvalid && $stable(beat))
  else $error("result beat changed or dropped before it was taken");

  // Outputs known out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({tvalid, pready, irq}))
  else $error("control output unknown");

  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(beat))
  else $error("result beat unknown while valid");

  assert property (@(posedge clk) disable iff (!rst_n) apb_done |-> !$isunknown(pslverr))
  else $error("APB error response unknown");

  assert property (@(posedge clk) disable iff (!rst_n) apb_read_done |-> !$isunknown(prdata))
  else $error("APB read data unknown");

  // Quiet in reset
  assert property (@(posedge clk) in_reset |-> !tvalid)
  else $error("m_axis_tvalid_o high in reset");

  assert property (@(posedge clk) in_reset |-> !pready && !pslverr)
  else $error("pready_o or pslverr_o high in reset");

  assert property (@(posedge clk) in_reset |-> !irq)
  else $error("irq_o high in reset");

`ifndef BBA_NETLIST
  // Check point values known when valid
  logic power_valid;
  logic final_valid;

  assign power_valid = power_check.valid;
  assign final_valid = final_check.valid;

  assert property (@(posedge clk) disable iff (!rst_n) power_valid |-> !$isunknown(power_check))
  else $error("power check point unknown while valid");

  assert property (@(posedge clk) disable iff (!rst_n) final_valid |-> !$isunknown(final_check))
  else $error("final check point unknown while valid");
`endif

endmodule
