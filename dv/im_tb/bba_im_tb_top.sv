// =============================================================================
// bba_im_tb_top.sv : testbench harness around bba_im_top
// =============================================================================

module bba_im_tb_top #(
    parameter int unsigned PlayerDepth = 65536,
    parameter int unsigned ApbDepth    = 4096
) ();

  localparam int unsigned InputWidth = 12;
  localparam int unsigned OutputWidth = 4;
  localparam int unsigned AddrWidth = 10;
  localparam int unsigned DataWidth = 32;
  localparam int unsigned CycleWidth = 64;

  // Player entry {cycle, i, q} and APB entry {setup, flags, strobe, address, data}
  localparam int unsigned PlayerWidth = CycleWidth + 2 * InputWidth;
  localparam int unsigned ApbWidth = CycleWidth + 8 + 8 + 16 + DataWidth;

  localparam string InputFileDefault = "bba_im_input.txt";
  localparam string ApbFileSuffix = ".apb";
  localparam string CaptureFileSuffix = ".out";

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

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                   sample_valid;
  logic [ InputWidth-1:0] sample_i;
  logic [ InputWidth-1:0] sample_q;
  logic                   out_valid;
  logic [OutputWidth-1:0] out_i;
  logic [OutputWidth-1:0] out_q;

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

  logic                   irq;

  bba_im_top i_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .sample_valid_i(sample_valid),
      .sample_i_i    (sample_i),
      .sample_q_i    (sample_q),
      .sample_valid_o(out_valid),
      .sample_i_o    (out_i),
      .sample_q_o    (out_q),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (pprot),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .irq_o         (irq)
  );

  // ===========================================================================
  // Capture file
  // ===========================================================================
  // Outputs, irq_o changes and APB completions go to one file, a line each,
  // flushed at once so that the test can read it at any time:
  //   O cycle i q
  //   I cycle level
  //   A cycle transfer setup_cycle read_data error
  string       input_file;
  string       capture_file;
  int          capture_handle;
  int unsigned capture_count;

  initial begin
    if (!$value$plusargs("bba_input_file=%s", input_file)) input_file = InputFileDefault;
    capture_file   = {input_file, CaptureFileSuffix};
    capture_handle = $fopen(capture_file, "w");
    capture_count  = 0;
    if (capture_handle == 0) $fatal(1, "cannot open the capture file %s", capture_file);
  end

  // ===========================================================================
  // Sample player
  // ===========================================================================
  // Entry p is on the port in exactly its cycle. The test writes entries to
  // a $readmemh file with an address line ahead of each run, raises
  // player_load_serial and then player_count. player_load_done tells it
  // which file has been read.
  logic        [PlayerWidth-1:0] player_data        [PlayerDepth];
  int unsigned                   player_count;
  int unsigned                   player_position;
  int unsigned                   player_late;
  int unsigned                   player_load_serial;
  int unsigned                   player_load_done;
  logic        [PlayerWidth-1:0] player_next;
  logic        [ CycleWidth-1:0] player_next_cycle;

  initial begin
    player_count       = 0;
    player_position    = 0;
    player_late        = 0;
    player_load_serial = 0;
    player_load_done   = 0;
    sample_valid       = 1'b0;
    sample_i           = '0;
    sample_q           = '0;
  end

  always @(player_load_serial) begin
    if (player_load_serial != player_load_done) begin
      $readmemh(input_file, player_data);
      player_load_done = player_load_serial;
    end
  end

  assign player_next       = player_data[player_position%PlayerDepth];
  assign player_next_cycle = player_next[2*InputWidth+:CycleWidth];

  always @(posedge clk) begin
    sample_valid <= 1'b0;
    sample_i     <= '0;
    sample_q     <= '0;
    if (player_position < player_count) begin
      if (player_next_cycle == cycle + 1) begin
        sample_valid    <= 1'b1;
        sample_i        <= player_next[InputWidth+:InputWidth];
        sample_q        <= player_next[0+:InputWidth];
        player_position <= player_position + 1;
      end else if (player_next_cycle <= cycle) begin
        // An entry loaded after its cycle is skipped and counted
        player_late     <= player_late + 1;
        player_position <= player_position + 1;
        $display("bba_im_tb_top: entry %0d loaded after its cycle %0d", player_position,
                 player_next_cycle);
      end
    end
  end

  // ===========================================================================
  // APB master
  // ===========================================================================
  // Transfers arrive like player entries. A transfer starts its setup phase
  // in its setup cycle or, when the bus is still busy, right after the
  // previous one. Setup cycle 0 means at once.
  typedef enum logic [1:0] {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } apb_state_e;

  logic        [  ApbWidth-1:0] apb_data            [ApbDepth];
  int unsigned                  apb_count;
  int unsigned                  apb_position;
  int unsigned                  apb_done;
  int unsigned                  apb_load_serial;
  int unsigned                  apb_load_done;
  apb_state_e                   apb_state;
  logic        [CycleWidth-1:0] apb_setup_cycle;
  logic        [  ApbWidth-1:0] apb_entry;
  logic        [  ApbWidth-1:0] apb_following;
  logic        [CycleWidth-1:0] apb_entry_setup;
  logic        [CycleWidth-1:0] apb_following_setup;
  logic                         apb_start_next;
  logic                         apb_start_following;

  initial begin
    psel            = 1'b0;
    penable         = 1'b0;
    pwrite          = 1'b0;
    paddr           = '0;
    pwdata          = '0;
    pstrb           = '0;
    pprot           = '0;
    apb_count       = 0;
    apb_position    = 0;
    apb_done        = 0;
    apb_load_serial = 0;
    apb_load_done   = 0;
    apb_state       = ApbIdle;
    apb_setup_cycle = '0;
  end

  always @(apb_load_serial) begin
    if (apb_load_serial != apb_load_done) begin
      $readmemh({input_file, ApbFileSuffix}, apb_data);
      apb_load_done = apb_load_serial;
    end
  end

  // Entry fields
  function automatic logic [CycleWidth-1:0] entry_setup(logic [ApbWidth-1:0] entry);
    return entry[ApbWidth-1-:CycleWidth];
  endfunction

  assign apb_entry = apb_data[apb_position%ApbDepth];
  assign apb_following = apb_data[(apb_position+1)%ApbDepth];
  assign apb_entry_setup = entry_setup(apb_entry);
  assign apb_following_setup = entry_setup(apb_following);
  assign apb_start_next = apb_position < apb_count && apb_entry_setup <= cycle + 1;
  assign apb_start_following = apb_position + 1 < apb_count && apb_following_setup <= cycle + 1;

  task automatic apb_drive_setup(logic [ApbWidth-1:0] entry);
    logic write;
    write = entry[DataWidth+24];
    psel            <= 1'b1;
    penable         <= 1'b0;
    pwrite          <= write;
    paddr           <= entry[DataWidth+:AddrWidth];
    pwdata          <= entry[0+:DataWidth];
    pstrb           <= write ? entry[DataWidth+16+:4] : 4'b0;
    pprot           <= 3'(apb_position);
    apb_setup_cycle <= cycle + 1;
    apb_state       <= ApbSetup;
  endtask

  always @(posedge clk) begin
    case (apb_state)
      ApbIdle: begin
        if (apb_start_next) apb_drive_setup(apb_entry);
      end
      ApbSetup: begin
        penable   <= 1'b1;
        apb_state <= ApbAccess;
      end
      ApbAccess: begin
        if (pready === 1'b1) begin
          apb_position <= apb_position + 1;
          apb_done     <= apb_done + 1;
          psel         <= 1'b0;
          penable      <= 1'b0;
          apb_state    <= ApbIdle;
          if (apb_start_following) apb_drive_setup(apb_following);
        end
      end
      default: apb_state <= ApbIdle;
    endcase
  end

  // ===========================================================================
  // Output and interrupt capture
  // ===========================================================================
  // The interrupt level of the previous edge reads as low in reset, so a
  // change is recorded in the first cycle out of reset in which it is high.
  logic        irq_seen;
  int unsigned capture_lines;

  initial irq_seen = 1'b0;

  always @(posedge clk) begin
    capture_lines = 0;
    if (apb_state == ApbAccess && pready === 1'b1) begin
      $fwrite(capture_handle, "A %0d %0d %0d %h %0d\n", cycle, apb_position, apb_setup_cycle,
              prdata, pslverr);
      capture_lines++;
    end
    if (in_reset) begin
      irq_seen <= 1'b0;
    end else begin
      if (out_valid === 1'b1) begin
        $fwrite(capture_handle, "O %0d %0d %0d\n", cycle, $signed(out_i), $signed(out_q));
        capture_lines++;
      end
      if (irq !== irq_seen) begin
        $fwrite(capture_handle, "I %0d %0d\n", cycle, irq);
        capture_lines++;
        irq_seen <= irq;
      end
    end
    if (capture_lines != 0) begin
      $fflush(capture_handle);
      capture_count <= capture_count + capture_lines;
    end
  end

  // ===========================================================================
  // Port rules
  // ===========================================================================
  // Each violation is counted, so the test that sees it fails, and reported.
  int unsigned port_errors;
  logic        apb_complete;

  initial port_errors = 0;

  assign apb_complete = psel && penable && pready;

  // Outputs known out of reset
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {out_valid, pready, pslverr, irq}
  ))
  else begin
    port_errors++;
    $error("control output unknown in cycle %0d", cycle);
  end

  assert property (@(posedge clk) disable iff (in_reset) !$isunknown({out_i, out_q}))
  else begin
    port_errors++;
    $error("output sample unknown in cycle %0d", cycle);
  end

  // Parts zero while sample_valid_o is low, and never -8
  assert property (@(posedge clk) disable iff (in_reset) !out_valid |-> out_i == '0 && out_q == '0)
  else begin
    port_errors++;
    $error("output parts not zero without sample_valid_o in cycle %0d", cycle);
  end

  assert property (@(posedge clk) disable iff (in_reset)
      out_valid |-> out_i != 4'b1000 && out_q != 4'b1000)
  else begin
    port_errors++;
    $error("output part -8 in cycle %0d", cycle);
  end

  // Quiet in reset, from the second edge of the run: a random start state
  // whose reset synchronizer already reads low sees no falling edge on its
  // reset net, so only the first clock edge clears it
  assert property (@(posedge clk) in_reset && cycle != '0 |-> !out_valid && !pready && !pslverr && !irq)
  else begin
    port_errors++;
    $error("an output is high in reset in cycle %0d", cycle);
  end

  // APB responses only in the access phase, read data zero on error
  assert property (@(posedge clk) disable iff (in_reset) pslverr && psel && penable |-> pready)
  else begin
    port_errors++;
    $error("pslverr_o without pready_o in cycle %0d", cycle);
  end

  assert property (@(posedge clk) disable iff (in_reset) apb_complete && !pwrite |-> !$isunknown(
      prdata
  ))
  else begin
    port_errors++;
    $error("APB read data unknown in cycle %0d", cycle);
  end

  assert property (@(posedge clk) disable iff (in_reset) apb_complete && !pwrite && pslverr |-> prdata == '0)
  else begin
    port_errors++;
    $error("read data of an error transfer is not zero in cycle %0d", cycle);
  end

endmodule
