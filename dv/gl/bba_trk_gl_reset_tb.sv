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
  localparam int SampleSpacing = 24;

  // Port widths
  localparam int SampleWidth = 4;
  localparam int ApbAddrWidth = 14;
  localparam int ApbDataWidth = 32;

  // ID register of the default build
  localparam logic [ApbAddrWidth-1:0] IdAddress = 14'h0000;
  localparam logic [15:0] IdBlock = 16'hBBA1;
  localparam logic [7:0] IdVersion = 8'h10;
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

  // ===========================================================================
  // Bench and design under test
  // ===========================================================================
  // PRDATA must be known whenever the bank is out of reset
  bba_gl_reset_bench #(
      .HalfPeriod     (HalfPeriod),
      .ResetCycles    (ResetCycles),
      .ReportLimit    (ReportLimit),
      .SampleWidth    (SampleWidth),
      .ApbAddrWidth   (ApbAddrWidth),
      .ApbDataWidth   (ApbDataWidth),
      .ReadDataChecked(1'b1)
  ) u_bench ();

  bba_trk_top u_dut (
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
  // Register reads
  // ===========================================================================
  task automatic read_reset_values(logic [ApbDataWidth-1:0] samples_expected);
    u_bench.apb_read(StatusAddress, '0, 1'b0);
    u_bench.apb_read(SampleCountAddress, samples_expected, 1'b0);
    u_bench.apb_read(RecordStatusAddress, '0, 1'b0);
    u_bench.apb_read(ActiveAddress, '0, 1'b0);
    u_bench.apb_read(LastProfileAddress, ProfileReset, 1'b0);
    u_bench.apb_read(LastChannelStatusAddress, '0, 1'b0);
    u_bench.apb_read(FirstChannelLoopAddress, LoopReset, 1'b0);
    u_bench.apb_read(UnmappedAddress, '0, 1'b1);
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int unsigned id_delay[2];

  initial begin
    u_bench.drive_idle_inputs();

    // First reset, from the unknown start state
    u_bench.release_and_read_id(IdAddress, IdValue, id_delay[0]);
    read_reset_values('0);

    // Samples at the nominal spacing, counted but given to no channel
    for (int number = 0; number < SampleCount; number++) begin
      u_bench.sample_valid_i = 1'b1;
      u_bench.sample_i_i     = SampleWidth'(number);
      u_bench.sample_q_i     = SampleWidth'(-number);
      @(negedge u_bench.clk_i);
      u_bench.sample_valid_i = 1'b0;
      repeat (SampleSpacing - 1) @(negedge u_bench.clk_i);
    end
    u_bench.apb_read(SampleCountAddress, SampleCount, 1'b0);

    // Idle bus and stream
    repeat (IdleCycles) @(negedge u_bench.clk_i);

    // Second reset, which clears the sample count
    u_bench.rst_ni = 1'b0;
    u_bench.release_and_read_id(IdAddress, IdValue, id_delay[1]);
    read_reset_values('0);
    repeat (IdleCycles) @(negedge u_bench.clk_i);
    #(u_bench.QuarterPeriod + 1);

    // Verdict
    if (u_bench.errors != 0) begin
      u_bench.report_failures("gl-trk-reset");
      $fatal(1, "gl-trk-reset: FAIL, %0d errors", u_bench.errors);
    end
    $display("gl-trk-reset: PASS %s known in %0d cycles of reset and %0d after, %0d reads, %s",
             "pready_o pslverr_o m_axis_tvalid_o m_axis_tlast_o irq_o prdata_o",
             u_bench.reset_checks, u_bench.idle_checks, u_bench.reads,
             $sformatf("ID read %0d and %0d cycles after the two releases", id_delay[0],
                       id_delay[1]));
    $finish;
  end

endmodule
