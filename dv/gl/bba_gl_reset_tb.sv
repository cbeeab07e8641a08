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
  localparam int ApbAddrWidth = 12;
  localparam int ApbDataWidth = 32;

  // ID register of the default build
  localparam logic [ApbAddrWidth-1:0] IdAddress = 12'h000;
  localparam logic [15:0] IdBlock = 16'hBBA0;
  localparam logic [7:0] IdVersion = 8'h10;
  localparam logic [2:0] IdOptions = 3'b111;
  localparam logic [ApbDataWidth-1:0] IdValue = {IdBlock, IdVersion, 5'b0, IdOptions};

  // ===========================================================================
  // Bench and design under test
  // ===========================================================================
  // PRDATA is left unchecked while the bus is idle
  bba_gl_reset_bench #(
      .HalfPeriod     (HalfPeriod),
      .ResetCycles    (ResetCycles),
      .ReportLimit    (ReportLimit),
      .ApbAddrWidth   (ApbAddrWidth),
      .ApbDataWidth   (ApbDataWidth),
      .ReadDataChecked(1'b0)
  ) u_bench ();

  bba_top u_dut (
      .clk_i          (u_bench.clk_i),
      .rst_ni         (u_bench.rst_ni),
      .sample_valid_i (u_bench.sample_valid_i),
      .sample_i_i     (u_bench.sample_i_i),
      .sample_q_i     (u_bench.sample_q_i),
      .psel_i         (u_bench.psel_i),
      .penable_i      (u_bench.penable_i),
      .pwrite_i       (u_bench.pwrite_i),
      .paddr_i        (u_bench.paddr_i),
      .pwdata_i       (u_bench.pwdata_i),
      .pstrb_i        (u_bench.pstrb_i),
      .pprot_i        (u_bench.pprot_i),
      .prdata_o       (u_bench.prdata_o),
      .pready_o       (u_bench.pready_o),
      .pslverr_o      (u_bench.pslverr_o),
      .m_axis_tvalid_o(u_bench.m_axis_tvalid_o),
      .m_axis_tready_i(u_bench.m_axis_tready_i),
      .m_axis_tdata_o (u_bench.m_axis_tdata_o),
      .m_axis_tlast_o (u_bench.m_axis_tlast_o),
      .irq_o          (u_bench.irq_o)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int unsigned id_delay;

  initial begin
    u_bench.drive_idle_inputs();

    // ID read in the first cycle after reset
    u_bench.release_and_read_id(IdAddress, IdValue, id_delay);

    // Idle bus and stream, no job
    repeat (IdleCycles) @(negedge u_bench.clk_i);
    #(u_bench.QuarterPeriod + 1);

    // Verdict
    if (u_bench.errors != 0) begin
      u_bench.report_failures("gl-reset");
      $fatal(1, "gl-reset: FAIL, %0d errors, rst_ni released in cycle %0d", u_bench.errors,
             u_bench.release_cycle);
    end
    $display("gl-reset: PASS %s known in %0d cycles of reset and %0d after, ID 0x%08h read %0d %s",
             "pready_o pslverr_o m_axis_tvalid_o m_axis_tlast_o irq_o", u_bench.reset_checks,
             u_bench.idle_checks, u_bench.id_read, id_delay, "cycles after release");
    $finish;
  end

endmodule
