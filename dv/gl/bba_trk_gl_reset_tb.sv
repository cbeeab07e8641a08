// =============================================================================
// bba_trk_gl_reset_tb.sv : tracking netlist leaves reset from X
// =============================================================================

`timescale 1ps / 1ps

module bba_trk_gl_reset_tb #(
    parameter int HalfPeriod  = 1273,
    parameter int ResetCycles = 8,
    parameter int IdleCycles  = 4096,
    parameter int SampleCount = 10,
    parameter int ReportLimit = 20
) ();

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int QuarterPeriod = HalfPeriod / 2;
  localparam int SyncStages = 2;
  localparam int SampleSpacing = 24;

  // Port widths
  localparam int SampleWidth = 4;
  localparam int ApbAddrWidth = 14;
  localparam int ApbDataWidth = 32;
  localparam int ApbStrbWidth = 4;
  localparam int BeatWidth = 64;

  // ID register of the default build
  localparam logic [ApbAddrWidth-1:0] IdAddress = 14'h0000;
  localparam logic [15:0] IdBlock = 16'hBBA1;
  localparam logic [7:0] IdVersion = 8'h01;
  localparam logic [4:0] IdChannels = 5'd24;
  localparam logic [ApbDataWidth-1:0] IdValue = {IdBlock, IdVersion, 3'b0, IdChannels};

  // Registers read after the ID, with their reset values
  localparam logic [ApbAddrWidth-1:0] StatusAddress = 14'h0004;
  localparam logic [ApbAddrWidth-1:0] SampleCountAddress = 14'h000C;
  localparam logic [ApbAddrWidth-1:0] RecordStatusAddress = 14'h0014;
  localparam logic [ApbAddrWidth-1:0] ActiveAddress = 14'h0020;
  localparam logic [ApbAddrWidth-1:0] UnmappedAddress = 14'h0024;
  localparam logic [ApbAddrWidth-1:0] LastProfileAddress = 14'h00F8;
  localparam logic [ApbAddrWidth-1:0] LastChannelStatusAddress = 14'h0DC4;
  localparam logic [ApbAddrWidth-1:0] FirstChannelLoopAddress = 14'h0830;
  localparam logic [ApbDataWidth-1:0] ProfileReset = 32'h003F_0000;
  localparam logic [ApbDataWidth-1:0] LoopReset = 32'h0001_0001;

  // Control outputs, by bit of control_outputs
  localparam int Outputs = 5;
  localparam int PreadyBit = 0;
  localparam int PslverrBit = 1;
  localparam int TvalidBit = 2;
  localparam int TlastBit = 3;
  localparam int IrqBit = 4;

  // Outputs that must be low in reset, and while idle with no channel running
  // and no interrupt enabled
  localparam logic [Outputs-1:0] ResetLow = 5'b11111;
  localparam logic [Outputs-1:0] IdleLow = 5'b11100;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                    clk_i;
  logic                    rst_ni;
  logic                    sample_valid_i;
  logic [ SampleWidth-1:0] sample_i_i;
  logic [ SampleWidth-1:0] sample_q_i;
  logic                    psel_i;
  logic                    penable_i;
  logic                    pwrite_i;
  logic [ApbAddrWidth-1:0] paddr_i;
  logic [ApbDataWidth-1:0] pwdata_i;
  logic [ApbStrbWidth-1:0] pstrb_i;
  logic [             2:0] pprot_i;
  logic [ApbDataWidth-1:0] prdata_o;
  logic                    pready_o;
  logic                    pslverr_o;
  logic                    m_axis_tvalid_o;
  logic                    m_axis_tready_i;
  logic [   BeatWidth-1:0] m_axis_tdata_o;
  logic                    m_axis_tlast_o;
  logic                    irq_o;

  bba_trk_top u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sample_valid_i (sample_valid_i),
      .sample_i_i     (sample_i_i),
      .sample_q_i     (sample_q_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .irq_o          (irq_o)
  );

  logic [Outputs-1:0] control_outputs;

  assign control_outputs[PreadyBit]  = pready_o;
  assign control_outputs[PslverrBit] = pslverr_o;
  assign control_outputs[TvalidBit]  = m_axis_tvalid_o;
  assign control_outputs[TlastBit]   = m_axis_tlast_o;
  assign control_outputs[IrqBit]     = irq_o;

  function automatic string output_name(int index);
    case (index)
      PreadyBit:  return "pready_o";
      PslverrBit: return "pslverr_o";
      TvalidBit:  return "m_axis_tvalid_o";
      TlastBit:   return "m_axis_tlast_o";
      default:    return "irq_o";
    endcase
  endfunction

  // ===========================================================================
  // Clock and cycle count
  // ===========================================================================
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
  // Output monitor
  // ===========================================================================
  // Outputs are sampled a quarter period before each rising edge, after the
  // inputs that change on the falling edge have settled. PRDATA is checked
  // only out of reset.
  int unsigned errors = 0;
  int unsigned reset_checks = 0;
  int unsigned idle_checks = 0;
  int unsigned output_errors[Outputs];
  int unsigned first_error_cycle[Outputs];
  int unsigned read_data_errors = 0;

  task automatic fail(int index, string seen);
    string phase;

    if (output_errors[index] == 0) first_error_cycle[index] = cycle;
    output_errors[index]++;
    errors++;
    phase = released_edges < SyncStages ? "in reset" : "after reset";
    if (errors <= ReportLimit)
      $error("cycle %0d %s: %s is %s", cycle, phase, output_name(index), seen);
  endtask

  task automatic check_outputs();
    logic               in_reset;
    logic [Outputs-1:0] low;

    in_reset = released_edges < SyncStages;
    low      = in_reset ? ResetLow : IdleLow;
    for (int index = 0; index < Outputs; index++) begin
      if ($isunknown(control_outputs[index])) fail(index, $sformatf("%b", control_outputs[index]));
      else if (low[index] && control_outputs[index]) fail(index, "high");
    end
    if (!in_reset && $isunknown(prdata_o)) begin
      read_data_errors++;
      errors++;
      if (errors <= ReportLimit) $error("cycle %0d after reset: prdata_o is %h", cycle, prdata_o);
    end
    if (in_reset) reset_checks++;
    else idle_checks++;
  endtask

  initial begin
    @(posedge clk_i);
    forever begin
      @(negedge clk_i);
      #QuarterPeriod;
      check_outputs();
    end
  end

  // ===========================================================================
  // APB reads
  // ===========================================================================
  int unsigned reads = 0;

  task automatic fail_read(logic [ApbAddrWidth-1:0] address, string what);
    errors++;
    $error("read of 0x%04h in cycle %0d: %s", address, cycle, what);
  endtask

  // Setup phase from this falling edge, access phase from the next. Every
  // register outside the code store answers without a wait state.
  task automatic apb_read(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] expected,
                          logic expect_error);
    psel_i   = 1'b1;
    pwrite_i = 1'b0;
    paddr_i  = address;
    @(negedge clk_i);
    penable_i = 1'b1;
    #QuarterPeriod;
    if (pready_o !== 1'b1) fail_read(address, $sformatf("pready_o is %b, expected 1", pready_o));
    if (pslverr_o !== expect_error)
      fail_read(address, $sformatf("pslverr_o is %b, expected %b", pslverr_o, expect_error));
    if (prdata_o !== expected)
      fail_read(address, $sformatf("prdata_o is 0x%08h, expected 0x%08h", prdata_o, expected));
    reads++;
    @(negedge clk_i);
    psel_i    = 1'b0;
    penable_i = 1'b0;
  endtask

  task automatic read_reset_values(logic [ApbDataWidth-1:0] samples_expected);
    apb_read(StatusAddress, '0, 1'b0);
    apb_read(SampleCountAddress, samples_expected, 1'b0);
    apb_read(RecordStatusAddress, '0, 1'b0);
    apb_read(ActiveAddress, '0, 1'b0);
    apb_read(LastProfileAddress, ProfileReset, 1'b0);
    apb_read(LastChannelStatusAddress, '0, 1'b0);
    apb_read(FirstChannelLoopAddress, LoopReset, 1'b0);
    apb_read(UnmappedAddress, '0, 1'b1);
  endtask

  // ===========================================================================
  // Reset release and ID read
  // ===========================================================================
  // The setup phase is presented while the internal reset is still asserted,
  // so the access phase falls in the first cycle after it ends.
  logic        [ApbDataWidth-1:0] id_read;
  int unsigned                    id_delay[2];

  task automatic release_and_read_id(int index);
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni        = 1'b1;
    release_cycle = cycle;

    repeat (SyncStages - 1) @(negedge clk_i);
    psel_i   = 1'b1;
    pwrite_i = 1'b0;
    paddr_i  = IdAddress;
    @(negedge clk_i);
    penable_i = 1'b1;
    #QuarterPeriod;
    id_read         = prdata_o;
    id_delay[index] = cycle - release_cycle;
    if (released_edges != SyncStages)
      fail_read(IdAddress, "access phase not right after the internal reset");
    if (pready_o !== 1'b1) fail_read(IdAddress, $sformatf("pready_o is %b, expected 1", pready_o));
    if (pslverr_o !== 1'b0)
      fail_read(IdAddress, $sformatf("pslverr_o is %b, expected 0", pslverr_o));
    if (id_read !== IdValue)
      fail_read(IdAddress, $sformatf("prdata_o is 0x%08h, expected 0x%08h", id_read, IdValue));
    reads++;
    @(negedge clk_i);
    psel_i    = 1'b0;
    penable_i = 1'b0;
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  initial begin
    // Idle inputs, reset from time 0
    rst_ni          = 1'b0;
    sample_valid_i  = 1'b0;
    sample_i_i      = '0;
    sample_q_i      = '0;
    psel_i          = 1'b0;
    penable_i       = 1'b0;
    pwrite_i        = 1'b0;
    paddr_i         = '0;
    pwdata_i        = '0;
    pstrb_i         = '0;
    pprot_i         = '0;
    m_axis_tready_i = 1'b1;

    // First reset, from the unknown start state
    release_and_read_id(0);
    read_reset_values('0);

    // Samples at the nominal spacing, counted but given to no channel
    for (int number = 0; number < SampleCount; number++) begin
      sample_valid_i = 1'b1;
      sample_i_i     = SampleWidth'(number);
      sample_q_i     = SampleWidth'(-number);
      @(negedge clk_i);
      sample_valid_i = 1'b0;
      repeat (SampleSpacing - 1) @(negedge clk_i);
    end
    apb_read(SampleCountAddress, SampleCount, 1'b0);

    // Idle bus and stream
    repeat (IdleCycles) @(negedge clk_i);

    // Second reset, which clears the sample count
    rst_ni = 1'b0;
    release_and_read_id(1);
    read_reset_values('0);
    repeat (IdleCycles) @(negedge clk_i);
    #(QuarterPeriod + 1);

    // Verdict
    if (errors != 0) begin
      for (int index = 0; index < Outputs; index++) begin
        if (output_errors[index] != 0) begin
          $display("gl-trk-reset: %s wrong in %0d cycles, first in cycle %0d", output_name(index),
                   output_errors[index], first_error_cycle[index]);
        end
      end
      if (read_data_errors != 0)
        $display("gl-trk-reset: prdata_o unknown in %0d cycles", read_data_errors);
      $fatal(1, "gl-trk-reset: FAIL, %0d errors", errors);
    end
    $display("gl-trk-reset: PASS %s known in %0d cycles of reset and %0d after, %0d reads, %s",
             "pready_o pslverr_o m_axis_tvalid_o m_axis_tlast_o irq_o prdata_o", reset_checks,
             idle_checks, reads, $sformatf("ID read %0d and %0d cycles after the two releases",
                                           id_delay[0], id_delay[1]));
    $finish;
  end

endmodule
