// =============================================================================
// bba_ram_sp.sv : single-port RAM wrapper, flops or PDK macro
// =============================================================================

module bba_ram_sp #(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Width     = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // ===========================================================================
  // Shapes
  // ===========================================================================
  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned MacroDepth = 256;
  localparam int unsigned NarrowWidth = 64;
  localparam int unsigned WideWidth = 256;
  localparam int unsigned MacroAddrWidth = 8;

  if (Depth * Width <= FlopBitsMax) begin : g_flops

    // =========================================================================
    // Flop array
    // =========================================================================
    logic [Width-1:0] mem_q         [Depth];
    logic [Width-1:0] rdata_q;
    logic             addr_in_range;

    // Addresses past the end of a non-power-of-two array read zero
    assign addr_in_range = 32'(addr_i) < Depth;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i && addr_in_range) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= addr_in_range ? mem_q[addr_i] : '0;
      end
    end

    assign rdata_o = rdata_q;

  end else if (Depth == MacroDepth && Width == NarrowWidth) begin : g_narrow_macro

    // =========================================================================
    // 256 x 64 macro
    // =========================================================================
    fakeram_256x64 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i[MacroAddrWidth-1:0]),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );

  end else if (Depth == MacroDepth && Width > NarrowWidth && Width <= WideWidth)
  begin : g_wide_macro

    // =========================================================================
    // 256 x 256 macro
    // =========================================================================
    logic [WideWidth-1:0] macro_wdata;
    logic [WideWidth-1:0] macro_rdata;

    assign rdata_o = macro_rdata[Width-1:0];

    // Unused write bits are tied to zero
    if (Width < WideWidth) begin : g_padded_wdata
      assign macro_wdata = {{(WideWidth - Width) {1'b0}}, wdata_i};
    end else begin : g_full_wdata
      assign macro_wdata = wdata_i;
    end

    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i[MacroAddrWidth-1:0]),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );

    if (Width < WideWidth) begin : g_unused_bits
      logic unused_rdata;
      assign unused_rdata = ^macro_rdata[WideWidth-1:Width];
    end

  end else begin : g_unsupported

    $fatal(1, "bba_ram_sp: no flop array or macro for %0d x %0d", Depth, Width);

  end

endmodule
