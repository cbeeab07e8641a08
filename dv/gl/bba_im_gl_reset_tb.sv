// =============================================================================
// bba_im_gl_reset_tb.sv : front end netlist leaves reset from X
// =============================================================================

`timescale 1ps / 1ps

module bba_im_gl_reset_tb #(
    parameter int HalfPeriod  = 1273,
    parameter int ResetCycles = 8,
    parameter int IdleCycles  = 2048,
    parameter int SampleCount = 40,
    parameter int ReportLimit = 20
) ();

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int SweepCycles = 24;
  localparam int LatencyCycles = 416;

  // Samples of the second epoch, and the cycle after its R0 at which the
  // first of them arrives
  localparam int SecondSampleCount = 12;
  localparam int SecondStreamStart = 40;

  // The second reset falls while this many samples of the first stream are
  // inside the block, none of which may leave it
  localparam int SamplesInFlight = 10;

  // Port widths
  localparam int InputWidth = 12;
  localparam int OutputWidth = 4;
  localparam int ApbAddrWidth = 10;
  localparam int ApbDataWidth = 32;

  // ID register
  localparam logic [ApbAddrWidth-1:0] IdAddress = 10'h000;
  localparam logic [15:0] IdBlock = 16'hBBA2;
  localparam logic [7:0] IdVersion = 8'h10;
  localparam logic [ApbDataWidth-1:0] IdValue = {IdBlock, 8'h00, IdVersion};

  // Registers read after the ID, with their reset values
  localparam logic [ApbAddrWidth-1:0] StatusAddress = 10'h004;
  localparam logic [ApbAddrWidth-1:0] IrqStatusAddress = 10'h008;
  localparam logic [ApbAddrWidth-1:0] IrqEnableAddress = 10'h00C;
  localparam logic [ApbAddrWidth-1:0] CommitAddress = 10'h010;
  localparam logic [ApbAddrWidth-1:0] SampleCountAddress = 10'h014;
  localparam logic [ApbAddrWidth-1:0] MissedCountAddress = 10'h018;
  localparam logic [ApbAddrWidth-1:0] UnmappedAddress = 10'h020;
  localparam logic [ApbAddrWidth-1:0] BlankCtrlAddress = 10'h040;
  localparam logic [ApbAddrWidth-1:0] BlankThresholdAddress = 10'h044;
  localparam logic [ApbAddrWidth-1:0] AgcCtrlAddress = 10'h050;
  localparam logic [ApbAddrWidth-1:0] GainAddress = 10'h058;
  localparam logic [ApbAddrWidth-1:0] MonCtrlAddress = 10'h064;
  localparam logic [ApbAddrWidth-1:0] LastNotchCtrlAddress = 10'h0B0;
  localparam logic [ApbAddrWidth-1:0] LastNotchRatioAddress = 10'h0B4;
  localparam logic [ApbAddrWidth-1:0] MonIndexAddress = 10'h100;
  localparam logic [ApbAddrWidth-1:0] LastMonAvgYAddress = 10'h1B0;

  localparam logic [ApbDataWidth-1:0] BlankCtrlReset = 32'h020C_0A00;
  localparam logic [ApbDataWidth-1:0] BlankThresholdReset = 32'h0000_0800;
  localparam logic [ApbDataWidth-1:0] AgcCtrlReset = 32'h0405_0A01;
  localparam logic [ApbDataWidth-1:0] GainReset = 32'h000F_8000;
  localparam logic [ApbDataWidth-1:0] MonCtrlReset = 32'h0000_0010;
  localparam logic [ApbDataWidth-1:0] NotchCtrlReset = 32'h0008_0660;
  localparam logic [ApbDataWidth-1:0] NotchRatioReset = 32'h0140_0180;

  // ===========================================================================
  // Bench and design under test
  // ===========================================================================
  // PRDATA must be known whenever the block is out of reset
  bba_gl_reset_bench #(
      .HalfPeriod     (HalfPeriod),
      .ResetCycles    (ResetCycles),
      .ReportLimit    (ReportLimit),
      .ResultStream   (1'b0),
      .SampleWidth    (InputWidth),
      .OutputWidth    (OutputWidth),
      .ApbAddrWidth   (ApbAddrWidth),
      .ApbDataWidth   (ApbDataWidth),
      .ReadDataChecked(1'b1)
  ) u_bench ();

  bba_im_top u_dut (
      .clk_i         (u_bench.clk_i),
      .rst_ni        (u_bench.rst_ni),
      .sample_valid_i(u_bench.sample_valid_i),
      .sample_i_i    (u_bench.sample_i_i),
      .sample_q_i    (u_bench.sample_q_i),
      .sample_valid_o(u_bench.sample_valid_o),
      .sample_i_o    (u_bench.sample_i_o),
      .sample_q_o    (u_bench.sample_q_o),
      .psel_i        (u_bench.psel_i),
      .penable_i     (u_bench.penable_i),
      .pwrite_i      (u_bench.pwrite_i),
      .paddr_i       (u_bench.paddr_i),
      .pwdata_i      (u_bench.pwdata_i),
      .pstrb_i       (u_bench.pstrb_i),
      .pprot_i       (u_bench.pprot_i),
      .prdata_o      (u_bench.prdata_o),
      .pready_o      (u_bench.pready_o),
      .pslverr_o     (u_bench.pslverr_o),
      .irq_o         (u_bench.irq_o)
  );

  // ===========================================================================
  // Expected output cycles
  // ===========================================================================
  // An arrival in cycle t is taken by the first sweep after t, which starts in
  // a cycle R0 + 24k, and leaves the port 416 cycles after that sweep. The
  // arrivals here are far enough apart that none waits in the FIFO.
  int unsigned expected_outputs[$];
  int unsigned outputs_seen = 0;
  int unsigned outputs_expected = 0;

  function automatic int unsigned first_cycle();
    return u_bench.release_cycle + u_bench.SyncStages;
  endfunction

  function automatic int unsigned output_cycle(int unsigned arrival);
    int unsigned r0;
    r0 = first_cycle();
    return r0 + SweepCycles * ((arrival - r0) / SweepCycles + 1) + LatencyCycles;
  endfunction

  // ===========================================================================
  // Sample output monitor
  // ===========================================================================
  // Out of reset sample_valid_o follows the expected cycles. The bench checks
  // the control outputs at the same point of each cycle.
  int unsigned sample_errors = 0;

  task automatic fail_sample(string what);
    sample_errors++;
    u_bench.fail_check(what);
  endtask

  task automatic check_samples();
    logic expected_valid;

    expected_valid = expected_outputs.size() != 0 && expected_outputs[0] == u_bench.cycle;
    if (expected_valid) void'(expected_outputs.pop_front());
    if (u_bench.sample_valid_o === 1'b1) outputs_seen++;
    if (u_bench.sample_valid_o === 1'b1 && !expected_valid)
      u_bench.fail(u_bench.ValidBit, "high in no output cycle");
    if (u_bench.sample_valid_o === 1'b0 && expected_valid)
      u_bench.fail(u_bench.ValidBit, "low in an output cycle");

    if ($isunknown({u_bench.sample_i_o, u_bench.sample_q_o}))
      fail_sample($sformatf("output parts are %b %b", u_bench.sample_i_o, u_bench.sample_q_o));
    else if (u_bench.sample_valid_o === 1'b0 && (u_bench.sample_i_o != '0 || u_bench.sample_q_o != '0))
      fail_sample("output parts not zero without sample_valid_o");
    else if (u_bench.sample_i_o == 4'b1000 || u_bench.sample_q_o == 4'b1000)
      fail_sample("output part is -8");
  endtask

  initial begin
    @(posedge u_bench.clk_i);
    forever begin
      @(negedge u_bench.clk_i);
      #u_bench.QuarterPeriod;
      if (u_bench.released_edges >= u_bench.SyncStages) check_samples();
    end
  end

  // ===========================================================================
  // Register reads and samples
  // ===========================================================================
  task automatic read_reset_values();
    u_bench.apb_read(StatusAddress, '0, 1'b0);
    u_bench.apb_read(IrqStatusAddress, '0, 1'b0);
    u_bench.apb_read(IrqEnableAddress, '0, 1'b0);
    u_bench.apb_read(CommitAddress, '0, 1'b0);
    u_bench.apb_read(SampleCountAddress, '0, 1'b0);
    u_bench.apb_read(MissedCountAddress, '0, 1'b0);
    u_bench.apb_read(BlankCtrlAddress, BlankCtrlReset, 1'b0);
    u_bench.apb_read(BlankThresholdAddress, BlankThresholdReset, 1'b0);
    u_bench.apb_read(AgcCtrlAddress, AgcCtrlReset, 1'b0);
    u_bench.apb_read(GainAddress, GainReset, 1'b0);
    u_bench.apb_read(MonCtrlAddress, MonCtrlReset, 1'b0);
    u_bench.apb_read(LastNotchCtrlAddress, NotchCtrlReset, 1'b0);
    u_bench.apb_read(LastNotchRatioAddress, NotchRatioReset, 1'b0);
    u_bench.apb_read(MonIndexAddress, '0, 1'b0);
    u_bench.apb_read(LastMonAvgYAddress, '0, 1'b0);
    u_bench.apb_read(UnmappedAddress, '0, 1'b1);
  endtask

  // One sample every sweep, each arriving in the given slot of a sweep
  task automatic play_samples(int count, int slot, int seed);
    while ((u_bench.cycle - first_cycle()) % SweepCycles != slot) @(negedge u_bench.clk_i);
    for (int number = 0; number < count; number++) begin
      u_bench.sample_valid_i = 1'b1;
      u_bench.sample_i_i     = InputWidth'((number + seed) * 173);
      u_bench.sample_q_i     = InputWidth'(-(number + seed) * 311);
      expected_outputs.push_back(output_cycle(u_bench.cycle));
      outputs_expected++;
      @(negedge u_bench.clk_i);
      u_bench.sample_valid_i = 1'b0;
      u_bench.sample_i_i     = '0;
      u_bench.sample_q_i     = '0;
      repeat (SweepCycles - 1) @(negedge u_bench.clk_i);
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int unsigned id_delay[2];
  logic [ApbDataWidth-1:0] id_read[2];
  int unsigned lost_in_reset;

  initial begin
    u_bench.drive_idle_inputs();

    // First reset, from the unknown start state
    u_bench.release_and_read_id(IdAddress, IdValue, id_delay[0]);
    id_read[0] = u_bench.id_read;
    read_reset_values();

    // A stream through the default settings, counted and passed to the port
    play_samples(SampleCount, 5, 1);
    repeat (LatencyCycles + 2 * SweepCycles) @(negedge u_bench.clk_i);
    u_bench.apb_read(SampleCountAddress, SampleCount, 1'b0);
    if (expected_outputs.size() != 0) fail_sample("outputs of the first stream missing");

    // Second reset in mid-stream. The samples inside are lost, so their
    // expected outputs are dropped.
    play_samples(SamplesInFlight, 17, 2);
    lost_in_reset  = expected_outputs.size();
    u_bench.rst_ni = 1'b0;
    expected_outputs.delete();
    u_bench.release_and_read_id(IdAddress, IdValue, id_delay[1]);
    id_read[1] = u_bench.id_read;
    read_reset_values();

    // A second stream, then the idle block
    while (u_bench.cycle < first_cycle() + SecondStreamStart) @(negedge u_bench.clk_i);
    play_samples(SecondSampleCount, 0, 3);
    repeat (IdleCycles) @(negedge u_bench.clk_i);
    u_bench.apb_read(SampleCountAddress, SecondSampleCount, 1'b0);
    #(u_bench.QuarterPeriod + 1);

    // Verdict
    if (expected_outputs.size() != 0) fail_sample("outputs of the second stream missing");
    if (lost_in_reset == 0) fail_sample("no sample was inside at the second reset");
    if (outputs_seen != outputs_expected - lost_in_reset)
      fail_sample($sformatf(
                  "%0d outputs seen, %0d expected", outputs_seen, outputs_expected - lost_in_reset
                  ));
    if (id_read[0] !== IdValue || id_read[1] !== IdValue) fail_sample("ID read wrong");
    if (u_bench.errors != 0) begin
      u_bench.report_failures("gl-im-reset");
      if (sample_errors != 0)
        $display("gl-im-reset: output parts or stream wrong in %0d checks", sample_errors);
      $fatal(1, "gl-im-reset: FAIL, %0d errors", u_bench.errors);
    end
    $display("gl-im-reset: PASS %s known in %0d cycles of reset and %0d after, %0d reads, %s, %s",
             "pready_o pslverr_o sample_valid_o irq_o prdata_o", u_bench.reset_checks,
             u_bench.idle_checks, u_bench.reads, $sformatf("%0d outputs at S + %0d", outputs_seen,
                                                           LatencyCycles),
             $sformatf("%0d lost in reset, ID read %0d and %0d cycles after the two releases",
                       lost_in_reset, id_delay[0], id_delay[1]));
    $finish;
  end

endmodule
