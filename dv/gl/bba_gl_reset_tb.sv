// =============================================================================
// bba_gl_reset_tb.sv : netlist leaves reset from X
// =============================================================================

`timescale 1ps / 1ps

module bba_gl_reset_tb #(
    parameter int HalfPeriod  = 1273,
    parameter int ResetCycles = 8,
    parameter int IdleCycles  = 16384,
    parameter int ReportLimit = 20
) ();

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int QuarterPeriod = HalfPeriod / 2;
  localparam int SyncStages = 2;

  // Port widths
  localparam int SampleWidth = 4;
  localparam int ApbAddrWidth = 12;
  localparam int ApbDataWidth = 32;
  localparam int ApbStrbWidth = 4;
  localparam int BeatWidth = 64;

  // ID register of the default build
  localparam logic [ApbAddrWidth-1:0] IdAddress = 12'h000;
  localparam logic [15:0] IdBlock = 16'hBBA0;
  localparam logic [7:0] IdVersion = 8'h10;
  localparam logic [2:0] IdOptions = 3'b111;
  localparam logic [ApbDataWidth-1:0] IdValue = {IdBlock, IdVersion, 5'b0, IdOptions};

  // Control outputs, by bit of control_outputs
  localparam int Outputs = 5;
  localparam int PreadyBit = 0;
  localparam int PslverrBit = 1;
  localparam int TvalidBit = 2;
  localparam int TlastBit = 3;
  localparam int IrqBit = 4;

  // Outputs that must be low in reset, and while idle with no job and no
  // interrupt enabled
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

  bba_top u_dut (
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
  // inputs that change on the falling edge have settled.
  int unsigned errors = 0;
  int unsigned reset_checks = 0;
  int unsigned idle_checks = 0;
  int unsigned output_errors[Outputs];
  int unsigned first_error_cycle[Outputs];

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
  // Stimulus
  // ===========================================================================
  logic        [ApbDataWidth-1:0] id_read;
  int unsigned                    id_cycle;

  task automatic fail_read(string what);
    errors++;
    $error("ID read in cycle %0d: %s", cycle, what);
  endtask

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

    // Release between edges
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni        = 1'b1;
    release_cycle = cycle;

    // The access phase falls in the first cycle after the internal reset
    // ends, so the setup phase is presented while it is still asserted.
    repeat (SyncStages - 1) @(negedge clk_i);
    psel_i   = 1'b1;
    pwrite_i = 1'b0;
    paddr_i  = IdAddress;
    @(negedge clk_i);
    penable_i = 1'b1;
    #QuarterPeriod;
    id_read  = prdata_o;
    id_cycle = cycle;
    if (released_edges != SyncStages) fail_read("access phase not right after the internal reset");
    if (pready_o !== 1'b1) fail_read($sformatf("pready_o is %b, expected 1", pready_o));
    if (pslverr_o !== 1'b0) fail_read($sformatf("pslverr_o is %b, expected 0", pslverr_o));
    if (id_read !== IdValue)
      fail_read($sformatf("prdata_o is 0x%08h, expected 0x%08h", id_read, IdValue));
    @(negedge clk_i);
    psel_i    = 1'b0;
    penable_i = 1'b0;

    // Idle bus and stream, no job
    repeat (IdleCycles) @(negedge clk_i);
    #(QuarterPeriod + 1);

    // Verdict
    if (errors != 0) begin
      for (int index = 0; index < Outputs; index++) begin
        if (output_errors[index] != 0) begin
          $display("gl-reset: %s wrong in %0d cycles, first in cycle %0d", output_name(index),
                   output_errors[index], first_error_cycle[index]);
        end
      end
      $fatal(1, "gl-reset: FAIL, %0d errors, rst_ni released in cycle %0d", errors, release_cycle);
    end
    $display("gl-reset: PASS %s known in %0d cycles of reset and %0d after, ID 0x%08h read %0d %s",
             "pready_o pslverr_o m_axis_tvalid_o m_axis_tlast_o irq_o", reset_checks, idle_checks,
             id_read, id_cycle - release_cycle, "cycles after release");
    $finish;
  end

endmodule
