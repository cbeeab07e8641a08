// =============================================================================
// bba_ram_2p.sv : one-read one-write RAM wrapper, flops or macros
// =============================================================================

module bba_ram_2p #(
    parameter  int unsigned Depth     = 64,
    parameter  int unsigned Width     = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 write_en_i,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] write_data_i,
    input  logic                 read_en_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] read_data_o
);

  // ===========================================================================
  // Shapes
  // ===========================================================================
  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned TileWidth = 64;
  localparam int unsigned TileCount = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned PaddedWidth = TileCount * TileWidth;

  if (Depth * Width <= FlopBitsMax) begin : g_flops

    // =========================================================================
    // Flop array
    // =========================================================================
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (write_en_i) begin
        mem_q[write_addr_i] <= write_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_en_i) begin
        rdata_q <= mem_q[read_addr_i];
      end
    end

    assign read_data_o = rdata_q;

  end else if (Depth <= 128) begin : g_tiles

    // =========================================================================
    // Register-file macros side by side, 64 bits each
    // =========================================================================
    localparam int unsigned TileDepth = (Depth <= 64) ? 64 : 128;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);

    logic [  PaddedWidth-1:0] padded_wdata;
    logic [  PaddedWidth-1:0] padded_rdata;
    logic [TileAddrWidth-1:0] tile_waddr;
    logic [TileAddrWidth-1:0] tile_raddr;

    assign read_data_o = padded_rdata[Width-1:0];

    // Unused write bits are tied to zero
    always_comb begin
      padded_wdata              = '0;
      tile_waddr                = '0;
      tile_raddr                = '0;
      padded_wdata[Width-1:0]   = write_data_i;
      tile_waddr[AddrWidth-1:0] = write_addr_i;
      tile_raddr[AddrWidth-1:0] = read_addr_i;
    end

    for (genvar tile = 0; tile < TileCount; tile++) begin : g_tile
      if (TileDepth == 64) begin : g_narrow
        fakeregfile_64x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (write_en_i),
            .waddr_in (tile_waddr),
            .wdata_in (padded_wdata[tile*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (read_en_i),
            .raddr_in (tile_raddr),
            .rdata_out(padded_rdata[tile*TileWidth+:TileWidth])
        );
      end else begin : g_deep
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (write_en_i),
            .waddr_in (tile_waddr),
            .wdata_in (padded_wdata[tile*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (read_en_i),
            .raddr_in (tile_raddr),
            .rdata_out(padded_rdata[tile*TileWidth+:TileWidth])
        );
      end
    end

    if (PaddedWidth > Width) begin : g_unused_bits
      logic unused_rdata;
      assign unused_rdata = ^padded_rdata[PaddedWidth-1:Width];
    end

  end else begin : g_banks

    // =========================================================================
    // Banks of 128-deep macros, selected by the upper address bits
    // =========================================================================
    localparam int unsigned BankDepth = 128;
    localparam int unsigned BankAddrWidth = $clog2(BankDepth);
    localparam int unsigned BankCount = (Depth + BankDepth - 1) / BankDepth;
    localparam int unsigned BankSelectWidth = AddrWidth - BankAddrWidth;

    logic [    PaddedWidth-1:0] padded_wdata;
    logic [    PaddedWidth-1:0] bank_rdata   [BankCount];
    logic [BankSelectWidth-1:0] write_bank;
    logic [BankSelectWidth-1:0] read_bank;
    logic [BankSelectWidth-1:0] read_bank_q;
    logic [  BankAddrWidth-1:0] bank_waddr;
    logic [  BankAddrWidth-1:0] bank_raddr;
    logic [      BankCount-1:0] bank_wen;
    logic [      BankCount-1:0] bank_ren;

    always_comb begin
      padded_wdata            = '0;
      padded_wdata[Width-1:0] = write_data_i;
    end

    assign write_bank = write_addr_i[AddrWidth-1:BankAddrWidth];
    assign read_bank  = read_addr_i[AddrWidth-1:BankAddrWidth];
    assign bank_waddr = write_addr_i[BankAddrWidth-1:0];
    assign bank_raddr = read_addr_i[BankAddrWidth-1:0];

    for (genvar bank = 0; bank < BankCount; bank++) begin : g_bank
      assign bank_wen[bank] = write_en_i && (write_bank == BankSelectWidth'(bank));
      assign bank_ren[bank] = read_en_i && (read_bank == BankSelectWidth'(bank));

      for (genvar tile = 0; tile < TileCount; tile++) begin : g_tile
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (bank_wen[bank]),
            .waddr_in (bank_waddr),
            .wdata_in (padded_wdata[tile*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (bank_ren[bank]),
            .raddr_in (bank_raddr),
            .rdata_out(bank_rdata[bank][tile*TileWidth+:TileWidth])
        );
      end
    end

    // Bank of the last read, so the output holds like a single macro's
    always_ff @(posedge clk_i) begin
      if (read_en_i) begin
        read_bank_q <= read_bank;
      end
    end

    assign read_data_o = bank_rdata[read_bank_q][Width-1:0];

    if (PaddedWidth > Width) begin : g_unused_bits
      logic [BankCount-1:0] unused_rdata;
      for (genvar bank = 0; bank < BankCount; bank++) begin : g_bank_unused
        assign unused_rdata[bank] = ^bank_rdata[bank][PaddedWidth-1:Width];
      end
    end

  end

endmodule
