// One-read-one-write RAM wrapper, one-cycle read latency
//
// A read of the address written in the same cycle returns the old contents, so callers
// that read back their own writes must forward. Arrays of more than 4,096 bits are tiled
// from the PDK's 64 x 64 register-file macro, smaller ones are flops. Words of 32 bits or
// less share a macro row, each written under its own slice of the write mask.
module tsk_ram_1r1w #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 24,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  `include "tsk_assert.svh"

  localparam int unsigned Bits = Words * Width;
  localparam bit UseMacro = Bits > 4096;
  localparam int unsigned MacroDepth = 64;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrW = 6;
  localparam int unsigned Pack = (Width <= 8) ? 8 : ((Width <= 16) ? 4 : ((Width <= 32) ? 2 : 1));
  localparam int unsigned PackW = (Pack > 1) ? $clog2(Pack) : 1;
  localparam int unsigned Rows = (Words + Pack - 1) / Pack;
  localparam int unsigned RowAddrW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned DepthTiles = (Rows + MacroDepth - 1) / MacroDepth;
  localparam int unsigned WidthTiles = (Pack * Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned TileSelW = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] mem_q[Words];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) rdata_q <= mem_q[raddr_i];
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
    logic [(1<<TileSelW)-1:0][WidthTiles*MacroWidth-1:0] tile_rdata;
    logic [WidthTiles*MacroWidth-1:0] wdata_wide;
    logic [WidthTiles*MacroWidth-1:0] wmask_wide;
    logic [RowAddrW-1:0] wrow;
    logic [RowAddrW-1:0] rrow;
    logic [MacroAddrW-1:0] wline;
    logic [MacroAddrW-1:0] rline;
    logic [TileSelW-1:0] wsel;
    logic [TileSelW-1:0] rsel;
    logic [TileSelW-1:0] rsel_q;

    // Word slots of a row
    if (Pack > 1) begin : g_pack
      logic [PackW-1:0] wslot;
      logic [PackW-1:0] rslot_q;

      assign wrow  = RowAddrW'(waddr_i >> PackW);
      assign rrow  = RowAddrW'(raddr_i >> PackW);
      assign wslot = waddr_i[PackW-1:0];

      always_comb begin
        wdata_wide = '0;
        wmask_wide = '0;
        for (int p = 0; p < Pack; p++) begin
          wdata_wide[p*Width+:Width] = wdata_i;
          if (wslot == PackW'(p)) wmask_wide[p*Width+:Width] = '1;
        end
      end

      always_ff @(posedge clk_i) begin
        if (re_i) rslot_q <= raddr_i[PackW-1:0];
      end

      always_comb begin
        rdata_o = tile_rdata[rsel_q][Width-1:0];
        for (int p = 1; p < Pack; p++) begin
          if (rslot_q == PackW'(p)) rdata_o = tile_rdata[rsel_q][p*Width+:Width];
        end
      end
    end else begin : g_nopack
      assign wrow = waddr_i;
      assign rrow = raddr_i;

      always_comb begin
        wdata_wide = '0;
        wdata_wide[Width-1:0] = wdata_i;
        wmask_wide = '1;
      end

      assign rdata_o = tile_rdata[rsel_q][Width-1:0];
    end

    // Macro lines and tiles
    if (DepthTiles > 1) begin : g_sel
      assign wline = wrow[MacroAddrW-1:0];
      assign rline = rrow[MacroAddrW-1:0];
      assign wsel  = wrow[RowAddrW-1:MacroAddrW];
      assign rsel  = rrow[RowAddrW-1:MacroAddrW];
    end else begin : g_nosel
      assign wline = MacroAddrW'(wrow);
      assign rline = MacroAddrW'(rrow);
      assign wsel  = '0;
      assign rsel  = '0;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) rsel_q <= rsel;
    end

    for (genvar d = 0; d < DepthTiles; d++) begin : g_depth
      for (genvar w = 0; w < WidthTiles; w++) begin : g_width
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (re_i && (rsel == TileSelW'(d))),
            .raddr_in (rline),
            .rdata_out(tile_rdata[d][w*MacroWidth+:MacroWidth]),
            .wen_in   (we_i && (wsel == TileSelW'(d))),
            .waddr_in (wline),
            .wdata_in (wdata_wide[w*MacroWidth+:MacroWidth]),
            .wmask_in (wmask_wide[w*MacroWidth+:MacroWidth])
        );
      end
    end

    for (genvar d = DepthTiles; d < (1 << TileSelW); d++) begin : g_pad
      assign tile_rdata[d] = '0;
    end
  end

  // The wrapper sees no reset, so the checks start one cycle late to skip the random start state
  `TSK_ASSERT(a_waddr_range, 1'b1 |=> we_i |-> (32'(waddr_i) < Words), clk_i, 1'b1)
  `TSK_ASSERT(a_raddr_range, 1'b1 |=> re_i |-> (32'(raddr_i) < Words), clk_i, 1'b1)

endmodule
