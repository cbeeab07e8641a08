// =============================================================================
// bba_gl_reset_bench.sv : clock, monitor and APB reads of reset testbenches
// =============================================================================

`timescale 1ps / 1ps

interface bba_gl_reset_bench #(
    parameter int HalfPeriod      = 1273,
    parameter int ResetCycles     = 8,
    parameter int ReportLimit     = 20,
    parameter bit ResultStream    = 1'b1,
    parameter int SampleWidth     = 4,
    parameter int OutputWidth     = 4,
    parameter int ApbAddrWidth    = 12,
    parameter int ApbDataWidth    = 32,
    parameter int ApbStrbWidth    = 4,
    parameter int BeatWidth       = 64,
    parameter bit ReadDataChecked = 1'b0
) ();

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int QuarterPeriod = HalfPeriod / 2;
  localparam int SyncStages = 2;

  // Control outputs, by bit of control_outputs. A block without a result
  // stream has a sample output instead, whose valid takes the stream's bit and
  // which has no TLAST.
  localparam int Outputs = 5;
  localparam int PreadyBit = 0;
  localparam int PslverrBit = 1;
  localparam int ValidBit = 2;
  localparam int TlastBit = 3;
  localparam int IrqBit = 4;

  localparam logic [Outputs-1:0] Present = ResultStream ? 5'b11111 : 5'b10111;

  // Outputs that must be low in reset, and while idle with no work started and
  // no interrupt enabled. The valid of a sample output follows the samples
  // played, which the block's own testbench checks.
  localparam logic [Outputs-1:0] ResetLow = Present;
  localparam logic [Outputs-1:0] IdleLow = ResultStream ? 5'b11100 : 5'b10000;

  // ===========================================================================
  // Port signals of the design under test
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
  logic                    sample_valid_o;
  logic [ OutputWidth-1:0] sample_i_o;
  logic [ OutputWidth-1:0] sample_q_o;
  logic                    irq_o;

  logic [     Outputs-1:0] control_outputs;

  assign control_outputs[PreadyBit]  = pready_o;
  assign control_outputs[PslverrBit] = pslverr_o;
  assign control_outputs[ValidBit]   = ResultStream ? m_axis_tvalid_o : sample_valid_o;
  assign control_outputs[TlastBit]   = ResultStream ? m_axis_tlast_o : 1'b0;
  assign control_outputs[IrqBit]     = irq_o;

  function automatic string output_name(int index);
    case (index)
      PreadyBit:  return "pready_o";
      PslverrBit: return "pslverr_o";
      ValidBit:   return ResultStream ? "m_axis_tvalid_o" : "sample_valid_o";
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
  // inputs that change on the falling edge have settled. PRDATA is checked only
  // out of reset, and only where ReadDataChecked is set.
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
      if (!Present[index]) continue;
      if ($isunknown(control_outputs[index])) fail(index, $sformatf("%b", control_outputs[index]));
      else if (low[index] && control_outputs[index]) fail(index, "high");
    end
    if (ReadDataChecked && !in_reset && $isunknown(prdata_o)) begin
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

  // Failure of a check the block's own testbench makes
  task automatic fail_check(string what);
    errors++;
    if (errors <= ReportLimit) $error("cycle %0d: %s", cycle, what);
  endtask

  // Failed outputs by name, ahead of the FAIL line
  task automatic report_failures(string label);
    for (int index = 0; index < Outputs; index++) begin
      if (output_errors[index] != 0) begin
        $display("%s: %s wrong in %0d cycles, first in cycle %0d", label, output_name(index),
                 output_errors[index], first_error_cycle[index]);
      end
    end
    if (read_data_errors != 0)
      $display("%s: prdata_o unknown in %0d cycles", label, read_data_errors);
  endtask

  // ===========================================================================
  // Inputs and APB reads
  // ===========================================================================
  int unsigned                    reads = 0;
  logic        [ApbDataWidth-1:0] read_data;
  int unsigned                    read_cycle;
  int unsigned                    read_released_edges;
  logic        [ApbDataWidth-1:0] id_read;

  // Idle bus and stream, reset asserted
  task automatic drive_idle_inputs();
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
  endtask

  task automatic fail_read(logic [ApbAddrWidth-1:0] address, string what);
    errors++;
    $error("read of 0x%04h in cycle %0d: %s", address, cycle, what);
  endtask

  // Setup phase from this falling edge, access phase from the next. Every
  // register read here answers without a wait state.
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

  // Release between edges, then read the ID. The setup phase is presented while
  // the internal reset is still asserted, so the access phase falls in the
  // first cycle after it ends.
  task automatic release_and_read_id(logic [ApbAddrWidth-1:0] address,
                                     logic [ApbDataWidth-1:0] expected, output int unsigned delay);
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni        = 1'b1;
    release_cycle = cycle;

    repeat (SyncStages - 1) @(negedge clk_i);
    apb_read(address, expected, 1'b0);
    if (read_released_edges != SyncStages)
      fail_read(address, "access phase not right after the internal reset");
    id_read = read_data;
    delay   = read_cycle - release_cycle;
  endtask

endinterface
