// =============================================================================
// bba_gl_tb_top.sv : testbench harness around the synthesized bba_top
// =============================================================================

module bba_gl_tb_top #(
    parameter int unsigned SampleDepth = 65536,
    parameter int unsigned GapDepth    = 256,
    parameter int unsigned ReadyDepth  = 256,
    parameter int unsigned BeatDepth   = 4096
) ();

  // Port widths and sample spacing of the interface specification
  localparam int unsigned SampleWidth = 4;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned ApbStrbWidth = 4;
  localparam int unsigned BeatWidth = 64;
  localparam int unsigned CyclesPerSample = 24;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Reset falls before the first clock edge, so the netlist never runs
  // unreset from its unknown start state.
  initial begin
    rst_n = 1'b1;
    #0.25 rst_n = 1'b0;
  end

  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 64'd1;

  // The netlist is the default build, with every feature. Bit 0 secondary,
  // 1 rate, 2 neighborhood, as the test reads them.
  logic [2:0] build_options;
  assign build_options = 3'b111;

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

  bba_top i_dut (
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
  // Input sample capture
  // ===========================================================================
  // The netlist keeps no internal check points, so only the samples taken are
  // written out, one line each. The shared job flow writes capture_enable to
  // gate check points, and it has no effect here.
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

  always @(posedge clk) begin
    if (rst_n && sample_valid && input_file != 0) begin
      $fwrite(input_file, "%0d %0d %0d\n", $signed(sample_i), $signed(sample_q), cycle);
    end
  end

  always @(capture_flush) begin
    if (input_file != 0) $fflush(input_file);
  end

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

  // The first edges are skipped because the simulator samples the unknown
  // start state there, before the reset that fell at 0.25 ns.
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

endmodule
