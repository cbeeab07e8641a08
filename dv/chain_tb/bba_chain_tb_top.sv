// =============================================================================
// bba_chain_tb_top.sv : front end chained to the acquisition engine
// =============================================================================

module bba_chain_tb_top
  import bba_pkg::*;
#(
    parameter int unsigned BeatDepth = 256
) ();

  // ===========================================================================
  // Front end and its harness
  // ===========================================================================
  // The front end harness owns the clock, the reset, the sample player, the
  // front end APB master and the output capture. Its output nets are the
  // ports of bba_im_top, so the engine below hangs on them directly.
  bba_im_tb_top i_front ();

  logic                   clk;
  logic                   rst_n;
  logic [           63:0] cycle;
  logic                   in_reset;

  logic                   front_engine_valid;
  logic [SampleWidth-1:0] front_engine_i;
  logic [SampleWidth-1:0] front_engine_q;

  assign clk                = i_front.clk;
  assign rst_n              = i_front.rst_n;
  assign cycle              = i_front.cycle;
  assign in_reset           = i_front.in_reset;

  assign front_engine_valid = i_front.out_valid;
  assign front_engine_i     = i_front.out_i;
  assign front_engine_q     = i_front.out_q;

  // ===========================================================================
  // Acquisition engine
  // ===========================================================================
  logic                    engine_psel;
  logic                    engine_penable;
  logic                    engine_pwrite;
  logic [ApbAddrWidth-1:0] engine_paddr;
  logic [ApbDataWidth-1:0] engine_pwdata;
  logic [ApbStrbWidth-1:0] engine_pstrb;
  logic [             2:0] engine_pprot;
  logic [ApbDataWidth-1:0] engine_prdata;
  logic                    engine_pready;
  logic                    engine_pslverr;

  logic                    engine_tvalid;
  logic                    engine_tready;
  logic [   BeatWidth-1:0] engine_tdata;
  logic                    engine_tlast;

  logic                    engine_irq;

  bba_top i_engine (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sample_valid_i (front_engine_valid),
      .sample_i_i     (front_engine_i),
      .sample_q_i     (front_engine_q),
      .psel_i         (engine_psel),
      .penable_i      (engine_penable),
      .pwrite_i       (engine_pwrite),
      .paddr_i        (engine_paddr),
      .pwdata_i       (engine_pwdata),
      .pstrb_i        (engine_pstrb),
      .pprot_i        (engine_pprot),
      .prdata_o       (engine_prdata),
      .pready_o       (engine_pready),
      .pslverr_o      (engine_pslverr),
      .m_axis_tvalid_o(engine_tvalid),
      .m_axis_tready_i(engine_tready),
      .m_axis_tdata_o (engine_tdata),
      .m_axis_tlast_o (engine_tlast),
      .irq_o          (engine_irq)
  );

  // Engine APB bus idles low until the test drives it
  initial begin
    engine_psel    = 1'b0;
    engine_penable = 1'b0;
    engine_pwrite  = 1'b0;
    engine_paddr   = '0;
    engine_pwdata  = '0;
    engine_pstrb   = '0;
    engine_pprot   = '0;
  end

  // ===========================================================================
  // Result stream sink
  // ===========================================================================
  logic        [BeatWidth-1:0] engine_sink_data  [BeatDepth];
  logic                        engine_sink_last  [BeatDepth];
  logic        [         63:0] engine_sink_cycle [BeatDepth];
  int unsigned                 engine_sink_count;

  initial engine_sink_count = 0;

  assign engine_tready = 1'b1;

  always @(posedge clk) begin
    if (engine_tvalid && engine_tready && rst_n) begin
      engine_sink_data[engine_sink_count%BeatDepth]  <= engine_tdata;
      engine_sink_last[engine_sink_count%BeatDepth]  <= engine_tlast;
      engine_sink_cycle[engine_sink_count%BeatDepth] <= cycle;
      engine_sink_count                              <= engine_sink_count + 1;
    end
  end

  // ===========================================================================
  // Engine port rules
  // ===========================================================================
  int unsigned engine_port_errors;
  logic        engine_apb_done;

  initial engine_port_errors = 0;

  assign engine_apb_done = engine_psel && engine_penable && engine_pready;

  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {engine_tvalid, engine_pready, engine_irq}
  ))
  else begin
    engine_port_errors++;
    $error("engine control output unknown in cycle %0d", cycle);
  end

  assert property (@(posedge clk) disable iff (in_reset) engine_tvalid |-> !$isunknown(
      {engine_tlast, engine_tdata}
  ))
  else begin
    engine_port_errors++;
    $error("engine result beat unknown while valid in cycle %0d", cycle);
  end

  assert property (@(posedge clk) disable iff (in_reset) engine_apb_done |-> !$isunknown(
      {engine_pslverr, engine_prdata}
  ))
  else begin
    engine_port_errors++;
    $error("engine APB response unknown in cycle %0d", cycle);
  end

  assert property (@(posedge clk) in_reset && cycle > 1 |-> !engine_tvalid && !engine_pready)
  else begin
    engine_port_errors++;
    $error("engine output high in reset in cycle %0d", cycle);
  end

endmodule
