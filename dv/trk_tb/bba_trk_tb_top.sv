// =============================================================================
// bba_trk_tb_top.sv : testbench harness around bba_trk_top
// =============================================================================

module bba_trk_tb_top #(
    parameter int unsigned ChannelCount = 24,
    parameter int unsigned PlayerDepth  = 65536,
    parameter int unsigned ReadyDepth   = 256,
    parameter int unsigned ApbDepth     = 64
) ();

  localparam int unsigned SampleWidth = 4;
  localparam int unsigned AddrWidth = 14;
  localparam int unsigned DataWidth = 32;
  localparam int unsigned BeatWidth = 64;
  localparam int unsigned CycleWidth = 64;

  // Player and beat files, unless the run names the player file
  localparam string PlayerFileDefault = "bba_trk_player.hex";
  localparam string BeatFileSuffix = ".beats";

  // ===========================================================================
  // Clock, cycle count and reset
  // ===========================================================================
  logic                  clk;
  logic [CycleWidth-1:0] cycle;
  logic                  rst_n;
  logic                  in_reset;

  bba_tb_clock_reset #(
      .CycleWidth(CycleWidth)
  ) u_clock_reset (
      .clk_o     (clk),
      .cycle_o   (cycle),
      .rst_no    (rst_n),
      .in_reset_o(in_reset)
  );

  // Build the test reads
  logic [4:0] channel_count;
  assign channel_count = 5'(ChannelCount);

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                   sample_valid;
  logic [SampleWidth-1:0] sample_i;
  logic [SampleWidth-1:0] sample_q;

  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [  AddrWidth-1:0] paddr;
  logic [  DataWidth-1:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;
  logic [  DataWidth-1:0] prdata;
  logic                   pready;
  logic                   pslverr;

  logic                   tvalid;
  logic                   tready;
  logic [  BeatWidth-1:0] tdata;
  logic                   tlast;

  logic                   irq;

  // BBA_NETLIST runs the synthesized netlist, which has no parameters
  bba_trk_top #(
`ifndef BBA_NETLIST
      .ChannelCount(ChannelCount)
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

  // ===========================================================================
  // Sample player
  // ===========================================================================
  // Entry p holds {cycle, i, q}: sample p is on the port in exactly that
  // cycle. The test appends entries ahead of time and raises player_count.
  logic        [CycleWidth+2*SampleWidth-1:0] player_data        [PlayerDepth];
  int unsigned                                player_count;
  int unsigned                                player_position;
  int unsigned                                player_late;
  logic        [              CycleWidth-1:0] player_next_cycle;
  string                                      player_file;
  int unsigned                                player_load_serial;
  int unsigned                                player_load_done;

  initial begin
    player_count       = 0;
    player_position    = 0;
    player_late        = 0;
    player_load_serial = 0;
    player_load_done   = 0;
    sample_valid       = 1'b0;
    sample_i           = '0;
    sample_q           = '0;
    if (!$value$plusargs("bba_input_file=%s", player_file)) player_file = PlayerFileDefault;
  end

  // Entries arrive as a $readmemh file with an address line ahead of each
  // run, because writing them one by one through VPI costs more than the
  // simulation. The test rewrites the file and raises player_load_serial,
  // and player_load_done tells it which file has been read.
  always @(player_load_serial) begin
    if (player_load_serial != player_load_done) begin
      $readmemh(player_file, player_data);
      player_load_done = player_load_serial;
    end
  end

  assign player_next_cycle = player_data[player_position%PlayerDepth][2*SampleWidth+:CycleWidth];

  always @(posedge clk) begin
    sample_valid <= 1'b0;
    if (player_position < player_count) begin
      if (player_next_cycle == cycle + 1) begin
        sample_valid <= 1'b1;
        {sample_i, sample_q} <= player_data[player_position%PlayerDepth][2*SampleWidth-1:0];
        player_position <= player_position + 1;
      end else if (player_next_cycle <= cycle) begin
        // A sample loaded too late is skipped and counted, and the test fails on it
        player_late     <= player_late + 1;
        player_position <= player_position + 1;
        $error("sample %0d was loaded after its cycle %0d", player_position, player_next_cycle);
      end
    end
  end

  // ===========================================================================
  // APB master
  // ===========================================================================
  // The test loads accesses and raises apb_count. Each access starts its setup
  // phase in the cycle apb_setup_cycle or later (0 for at once), right after
  // the previous one. Read data, error, completion cycle and wait states are
  // stored per access.
  typedef enum logic [1:0] {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } apb_state_e;

  logic        [ AddrWidth-1:0] apb_addr       [ApbDepth];
  logic        [ DataWidth-1:0] apb_wdata      [ApbDepth];
  logic        [           3:0] apb_strb       [ApbDepth];
  logic                         apb_write      [ApbDepth];
  logic        [CycleWidth-1:0] apb_setup_cycle[ApbDepth];
  logic        [ DataWidth-1:0] apb_rdata      [ApbDepth];
  logic                         apb_error      [ApbDepth];
  logic        [CycleWidth-1:0] apb_done_cycle [ApbDepth];
  int unsigned                  apb_waits      [ApbDepth];
  int unsigned                  apb_count;
  int unsigned                  apb_position;
  int unsigned                  apb_done;
  int unsigned                  apb_wait_count;
  apb_state_e                   apb_state;
  logic        [CycleWidth-1:0] apb_setup_next;
  logic                         apb_start_next;

  initial begin
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;
    apb_count      = 0;
    apb_position   = 0;
    apb_done       = 0;
    apb_wait_count = 0;
    apb_state      = ApbIdle;
  end

  // Setup phase of the next access in the coming cycle
  assign apb_setup_next = apb_setup_cycle[apb_position%ApbDepth];
  assign apb_start_next = apb_position < apb_count && apb_setup_next <= cycle + 1;

  task automatic apb_drive_setup();
    psel      <= 1'b1;
    penable   <= 1'b0;
    pwrite    <= apb_write[apb_position%ApbDepth];
    paddr     <= apb_addr[apb_position%ApbDepth];
    pwdata    <= apb_wdata[apb_position%ApbDepth];
    pstrb     <= apb_write[apb_position%ApbDepth] ? apb_strb[apb_position%ApbDepth] : 4'b0;
    pprot     <= 3'(apb_position);
    apb_state <= ApbSetup;
  endtask

  always @(posedge clk) begin
    case (apb_state)
      ApbIdle: begin
        if (apb_start_next) apb_drive_setup();
      end
      ApbSetup: begin
        penable        <= 1'b1;
        apb_wait_count <= 0;
        apb_state      <= ApbAccess;
      end
      ApbAccess: begin
        if (pready === 1'b1) begin
          apb_rdata[apb_position%ApbDepth]      <= prdata;
          apb_error[apb_position%ApbDepth]      <= pslverr;
          apb_done_cycle[apb_position%ApbDepth] <= cycle;
          apb_waits[apb_position%ApbDepth]      <= apb_wait_count;
          apb_position                          <= apb_position + 1;
          apb_done                              <= apb_done + 1;
          psel                                  <= 1'b0;
          penable                               <= 1'b0;
          apb_state                             <= ApbIdle;
          if (apb_position + 1 < apb_count &&
              apb_setup_cycle[(apb_position+1)%ApbDepth] <= cycle + 1) begin
            psel <= 1'b1;
            pwrite <= apb_write[(apb_position+1)%ApbDepth];
            paddr <= apb_addr[(apb_position+1)%ApbDepth];
            pwdata <= apb_wdata[(apb_position+1)%ApbDepth];
            pstrb     <= apb_write[(apb_position+1)%ApbDepth] ?
                         apb_strb[(apb_position+1)%ApbDepth] : 4'b0;
            pprot <= 3'(apb_position + 1);
            apb_state <= ApbSetup;
          end
        end else begin
          apb_wait_count <= apb_wait_count + 1;
        end
      end
      default: apb_state <= ApbIdle;
    endcase
  end

  // ===========================================================================
  // Record stream sink
  // ===========================================================================
  // TREADY follows the cyclic pattern, always high when it is empty. Every
  // beat taken goes to the beat file with TLAST and its cycle, flushed at
  // once so that the test can read the file whenever it likes.
  logic        sink_ready_pattern  [ReadyDepth];
  int unsigned sink_ready_length;
  int unsigned sink_ready_position;
  int unsigned sink_count;
  string       sink_file;
  int          sink_handle;

  initial begin
    sink_ready_length   = 0;
    sink_ready_position = 0;
    sink_count          = 0;
    if (!$value$plusargs("bba_input_file=%s", sink_file)) sink_file = PlayerFileDefault;
    sink_file   = {sink_file, BeatFileSuffix};
    sink_handle = $fopen(sink_file, "w");
    if (sink_handle == 0) $fatal(1, "cannot open the beat file %s", sink_file);
  end

  assign tready = (sink_ready_length == 0) ? 1'b1 : sink_ready_pattern[sink_ready_position];

  always @(posedge clk) begin
    if (sink_ready_length != 0) begin
      sink_ready_position <= (sink_ready_position + 1 >= sink_ready_length) ?
                             0 : sink_ready_position + 1;
    end
    // A random start state can show a beat at the first edge, before the
    // asynchronous reset has reached the record FIFO, so beats in reset are
    // not taken
    if (!in_reset && tvalid === 1'b1 && tready) begin
      $fwrite(sink_handle, "%h %b %0d\n", tdata, tlast, cycle);
      $fflush(sink_handle);
      sink_count <= sink_count + 1;
    end
  end

  // ===========================================================================
  // Port rules
  // ===========================================================================
  logic [BeatWidth:0] beat;
  logic               beat_held;
  logic               apb_complete;

  assign beat         = {tlast, tdata};
  assign beat_held    = tvalid && !tready;
  assign apb_complete = psel && penable && pready;

  // Held beat: TVALID stays high and TDATA and TLAST hold until taken
  assert property (@(posedge clk) disable iff (in_reset) beat_held |=> tvalid && $stable(beat))
  else $error("record beat changed or dropped before it was taken");

  assert property (@(posedge clk) disable iff (in_reset) !tvalid |-> !tlast)
  else $error("m_axis_tlast_o high while m_axis_tvalid_o is low");

  // Outputs known out of reset
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {tvalid, tlast, pready, pslverr, irq}
  ))
  else $error("control output unknown");

  assert property (@(posedge clk) disable iff (in_reset) tvalid |-> !$isunknown(tdata))
  else $error("record beat unknown while valid");

  assert property (@(posedge clk) disable iff (in_reset) apb_complete && !pwrite |-> !$isunknown(
      prdata
  ))
  else $error("APB read data unknown");

  // Quiet in reset, from the second edge of the run: a random start state
  // whose reset synchronizer already reads low sees no falling edge on its
  // reset net, so only the first clock edge clears it
  assert property (@(posedge clk) in_reset && cycle != '0 |->
      !tvalid && !tlast && !pready && !pslverr && !irq)
  else $error("an output is high while the block is in reset");

  // APB responses only in the access phase
  assert property (@(posedge clk) disable iff (in_reset) pslverr && psel && penable |-> pready)
  else $error("pslverr_o without pready_o");

  // Read data of an error transfer is zero
  assert property (@(posedge clk) disable iff (in_reset) apb_complete && pslverr |-> prdata == '0)
  else $error("read data of an error transfer is not zero");

endmodule
