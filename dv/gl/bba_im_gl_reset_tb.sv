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
  localparam int QuarterPeriod = HalfPeriod / 2;
  localparam int SyncStages = 2;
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
  localparam logic [7:0] IdVersion = 8'h01;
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

  // Control outputs, by bit of control_outputs
  localparam int Outputs = 4;
  localparam int PreadyBit = 0;
  localparam int PslverrBit = 1;
  localparam int ValidBit = 2;
  localparam int IrqBit = 3;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                    clk_i;
  logic                    rst_ni;
  logic                    sample_valid_i;
  logic [  InputWidth-1:0] sample_i_i;
  logic [  InputWidth-1:0] sample_q_i;
  logic                    sample_valid_o;
  logic [ OutputWidth-1:0] sample_i_o;
  logic [ OutputWidth-1:0] sample_q_o;
  logic                    psel_i;
  logic                    penable_i;
  logic                    pwrite_i;
  logic [ApbAddrWidth-1:0] paddr_i;
  logic [ApbDataWidth-1:0] pwdata_i;
  logic [             3:0] pstrb_i;
  logic [             2:0] pprot_i;
  logic [ApbDataWidth-1:0] prdata_o;
  logic                    pready_o;
  logic                    pslverr_o;
  logic                    irq_o;

  bba_im_top u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_valid_i(sample_valid_i),
      .sample_i_i    (sample_i_i),
      .sample_q_i    (sample_q_i),
      .sample_valid_o(sample_valid_o),
      .sample_i_o    (sample_i_o),
      .sample_q_o    (sample_q_o),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o)
  );

  logic [Outputs-1:0] control_outputs;

  assign control_outputs[PreadyBit]  = pready_o;
  assign control_outputs[PslverrBit] = pslverr_o;
  assign control_outputs[ValidBit]   = sample_valid_o;
  assign control_outputs[IrqBit]     = irq_o;

  function automatic string output_name(int index);
    case (index)
      PreadyBit:  return "pready_o";
      PslverrBit: return "pslverr_o";
      ValidBit:   return "sample_valid_o";
      default:    return "irq_o";
    endcase
  endfunction

  // ===========================================================================
  // Clock and cycle count
  // ===========================================================================
  // The cycle of an edge is the value of cycle sampled at that edge
  int unsigned cycle = 0;
  int unsigned release_cycle = 0;
  int unsigned released_edges = 0;

  initial begin
    clk_i = 1'b0;
    forever #HalfPeriod clk_i = ~clk_i;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  // Rising edges since rst_ni rose, up to the synchronizer depth
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) released_edges <= 0;
    else if (released_edges < SyncStages) released_edges <= released_edges + 1;
  end

  // ===========================================================================
  // Expected output cycles
  // ===========================================================================
  // An arrival in cycle t is taken by the first sweep after t, which starts in
  // a cycle R0 + 24k, and leaves the port 416 cycles after that sweep. The
  // arrivals here are far enough apart that none waits in the FIFO.
  int unsigned expected_outputs[$];
  int unsigned outputs_seen = 0;
  int unsigned outputs_expected = 0;

  function automatic int unsigned output_cycle(int unsigned arrival);
    int unsigned r0;
    r0 = release_cycle + SyncStages;
    return r0 + SweepCycles * ((arrival - r0) / SweepCycles + 1) + LatencyCycles;
  endfunction

  // ===========================================================================
  // Output monitor
  // ===========================================================================
  // Outputs are sampled a quarter period before each rising edge, after the
  // inputs that change on the falling edge have settled
  int unsigned errors = 0;
  int unsigned reset_checks = 0;
  int unsigned run_checks = 0;
  int unsigned output_errors[Outputs];
  int unsigned first_error_cycle[Outputs];
  int unsigned sample_errors = 0;
  int unsigned read_data_errors = 0;

  function automatic logic in_reset();
    return released_edges < SyncStages;
  endfunction

  task automatic fail(int index, string seen);
    if (output_errors[index] == 0) first_error_cycle[index] = cycle;
    output_errors[index]++;
    errors++;
    if (errors <= ReportLimit)
      $error(
          "cycle %0d %s: %s is %s",
          cycle,
          in_reset() ? "in reset" : "after reset",
          output_name(
              index
          ),
          seen
      );
  endtask

  task automatic fail_sample(string what);
    sample_errors++;
    errors++;
    if (errors <= ReportLimit) $error("cycle %0d: %s", cycle, what);
  endtask

  // Known outputs in every cycle, all low in reset. Out of reset no interrupt
  // is enabled, and the output valid follows the expected cycles.
  task automatic check_outputs();
    logic expected_valid;

    for (int index = 0; index < Outputs; index++) begin
      if ($isunknown(control_outputs[index])) fail(index, $sformatf("%b", control_outputs[index]));
      else if (in_reset() && control_outputs[index]) fail(index, "high");
    end

    if (in_reset()) begin
      reset_checks++;
      return;
    end
    run_checks++;

    if (irq_o === 1'b1) fail(IrqBit, "high with no interrupt enabled");

    expected_valid = expected_outputs.size() != 0 && expected_outputs[0] == cycle;
    if (expected_valid) void'(expected_outputs.pop_front());
    if (sample_valid_o === 1'b1) outputs_seen++;
    if (sample_valid_o === 1'b1 && !expected_valid) fail(ValidBit, "high in no output cycle");
    if (sample_valid_o === 1'b0 && expected_valid) fail(ValidBit, "low in an output cycle");

    if ($isunknown({sample_i_o, sample_q_o}))
      fail_sample($sformatf("output parts are %b %b", sample_i_o, sample_q_o));
    else if (sample_valid_o === 1'b0 && (sample_i_o != '0 || sample_q_o != '0))
      fail_sample("output parts not zero without sample_valid_o");
    else if (sample_i_o == 4'b1000 || sample_q_o == 4'b1000) fail_sample("output part is -8");

    if ($isunknown(prdata_o)) begin
      read_data_errors++;
      errors++;
      if (errors <= ReportLimit) $error("cycle %0d after reset: prdata_o is %h", cycle, prdata_o);
    end
  endtask

  initial begin
    @(posedge clk_i);
    forever begin
      @(negedge clk_i);
      #QuarterPeriod;
      check_outputs();
    end
  end

  task automatic report_failures();
    for (int index = 0; index < Outputs; index++) begin
      if (output_errors[index] != 0) begin
        $display("gl-im-reset: %s wrong in %0d cycles, first in cycle %0d", output_name(index),
                 output_errors[index], first_error_cycle[index]);
      end
    end
    if (sample_errors != 0)
      $display("gl-im-reset: output parts wrong in %0d cycles", sample_errors);
    if (read_data_errors != 0)
      $display("gl-im-reset: prdata_o unknown in %0d cycles", read_data_errors);
  endtask

  // ===========================================================================
  // Inputs and APB reads
  // ===========================================================================
  int unsigned                    reads = 0;
  logic        [ApbDataWidth-1:0] read_data;
  int unsigned                    read_cycle;
  int unsigned                    read_released_edges;
  logic        [ApbDataWidth-1:0] id_read             [2];
  int unsigned                    id_delay            [2];

  // Idle bus and stream, reset asserted
  task automatic drive_idle_inputs();
    rst_ni         = 1'b0;
    sample_valid_i = 1'b0;
    sample_i_i     = '0;
    sample_q_i     = '0;
    psel_i         = 1'b0;
    penable_i      = 1'b0;
    pwrite_i       = 1'b0;
    paddr_i        = '0;
    pwdata_i       = '0;
    pstrb_i        = '0;
    pprot_i        = '0;
  endtask

  task automatic fail_read(logic [ApbAddrWidth-1:0] address, string what);
    errors++;
    $error("read of 0x%03h in cycle %0d: %s", address, cycle, what);
  endtask

  // Setup phase from this falling edge, access phase from the next
  task automatic apb_read(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] expected,
                          logic expect_error);
    psel_i   = 1'b1;
    pwrite_i = 1'b0;
    paddr_i  = address;
    @(negedge clk_i);
    penable_i = 1'b1;
    #QuarterPeriod;
    read_data           = prdata_o;
    read_cycle          = cycle;
    read_released_edges = released_edges;
    if (pready_o !== 1'b1) fail_read(address, $sformatf("pready_o is %b, expected 1", pready_o));
    if (pslverr_o !== expect_error)
      fail_read(address, $sformatf("pslverr_o is %b, expected %b", pslverr_o, expect_error));
    if (read_data !== expected)
      fail_read(address, $sformatf("prdata_o is 0x%08h, expected 0x%08h", read_data, expected));
    reads++;
    @(negedge clk_i);
    psel_i    = 1'b0;
    penable_i = 1'b0;
  endtask

  // Release between edges, then read the ID. The setup phase is presented
  // while the internal reset is still asserted, so the access phase falls in
  // R0, the first cycle after it ends.
  task automatic release_and_read_id(int epoch);
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni        = 1'b1;
    release_cycle = cycle;

    repeat (SyncStages - 1) @(negedge clk_i);
    apb_read(IdAddress, IdValue, 1'b0);
    if (read_released_edges != SyncStages)
      fail_read(IdAddress, "access phase not in the first cycle after the internal reset");
    id_read[epoch]  = read_data;
    id_delay[epoch] = read_cycle - release_cycle;
  endtask

  task automatic read_reset_values();
    apb_read(StatusAddress, '0, 1'b0);
    apb_read(IrqStatusAddress, '0, 1'b0);
    apb_read(IrqEnableAddress, '0, 1'b0);
    apb_read(CommitAddress, '0, 1'b0);
    apb_read(SampleCountAddress, '0, 1'b0);
    apb_read(MissedCountAddress, '0, 1'b0);
    apb_read(BlankCtrlAddress, BlankCtrlReset, 1'b0);
    apb_read(BlankThresholdAddress, BlankThresholdReset, 1'b0);
    apb_read(AgcCtrlAddress, AgcCtrlReset, 1'b0);
    apb_read(GainAddress, GainReset, 1'b0);
    apb_read(MonCtrlAddress, MonCtrlReset, 1'b0);
    apb_read(LastNotchCtrlAddress, NotchCtrlReset, 1'b0);
    apb_read(LastNotchRatioAddress, NotchRatioReset, 1'b0);
    apb_read(MonIndexAddress, '0, 1'b0);
    apb_read(LastMonAvgYAddress, '0, 1'b0);
    apb_read(UnmappedAddress, '0, 1'b1);
  endtask

  // One sample every sweep, each arriving in the given slot of a sweep
  task automatic play_samples(int count, int slot, int seed);
    int unsigned r0;
    r0 = release_cycle + SyncStages;
    while ((cycle - r0) % SweepCycles != slot) @(negedge clk_i);
    for (int number = 0; number < count; number++) begin
      sample_valid_i = 1'b1;
      sample_i_i     = InputWidth'((number + seed) * 173);
      sample_q_i     = InputWidth'(-(number + seed) * 311);
      expected_outputs.push_back(output_cycle(cycle));
      outputs_expected++;
      @(negedge clk_i);
      sample_valid_i = 1'b0;
      sample_i_i     = '0;
      sample_q_i     = '0;
      repeat (SweepCycles - 1) @(negedge clk_i);
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int unsigned lost_in_reset;

  initial begin
    drive_idle_inputs();

    // First reset, from the unknown start state
    release_and_read_id(0);
    read_reset_values();

    // A stream through the default settings, counted and passed to the port
    play_samples(SampleCount, 5, 1);
    repeat (LatencyCycles + 2 * SweepCycles) @(negedge clk_i);
    apb_read(SampleCountAddress, SampleCount, 1'b0);
    if (expected_outputs.size() != 0) fail_sample("outputs of the first stream missing");

    // Second reset in mid-stream. The samples inside are lost, so their
    // expected outputs are dropped.
    play_samples(SamplesInFlight, 17, 2);
    lost_in_reset = expected_outputs.size();
    rst_ni = 1'b0;
    expected_outputs.delete();
    release_and_read_id(1);
    read_reset_values();

    // A second stream, then the idle block
    while (cycle < release_cycle + SyncStages + SecondStreamStart) @(negedge clk_i);
    play_samples(SecondSampleCount, 0, 3);
    repeat (IdleCycles) @(negedge clk_i);
    apb_read(SampleCountAddress, SecondSampleCount, 1'b0);
    #(QuarterPeriod + 1);

    // Verdict
    if (expected_outputs.size() != 0) fail_sample("outputs of the second stream missing");
    if (lost_in_reset == 0) fail_sample("no sample was inside at the second reset");
    if (outputs_seen != outputs_expected - lost_in_reset)
      fail_sample($sformatf(
                  "%0d outputs seen, %0d expected", outputs_seen, outputs_expected - lost_in_reset
                  ));
    if (id_read[0] !== IdValue || id_read[1] !== IdValue) fail_sample("ID read wrong");
    if (errors != 0) begin
      report_failures();
      $fatal(1, "gl-im-reset: FAIL, %0d errors", errors);
    end
    $display("gl-im-reset: PASS %s known in %0d cycles of reset and %0d after, %0d reads, %s, %s",
             "pready_o pslverr_o sample_valid_o irq_o prdata_o", reset_checks, run_checks, reads,
             $sformatf("%0d outputs at S + %0d", outputs_seen, LatencyCycles),
             $sformatf("%0d lost in reset, ID read %0d and %0d cycles after the two releases",
                       lost_in_reset, id_delay[0], id_delay[1]));
    $finish;
  end

endmodule
