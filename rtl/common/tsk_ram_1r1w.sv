// One-read-one-write RAM wrapper, one-cycle read latency
//
// A read of the address written in the same cycle returns the old contents, so callers
// that read back their own writes must forward. Arrays of more than 4,096 bits are tiled
// from the PDK's 64 x 64 register-file macro, one word per macro row, and smaller ones are
// flops. We keep the write mask tied high, because a mask decoded from the address drives
// every mask pin of its word slot, more load than a synthesized gate can carry in a cycle.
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
  localparam int unsigned DepthTiles = (Words + MacroDepth - 1) / MacroDepth;
  localparam int unsigned WidthTiles = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned TileSelW = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] mem_q[Words];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
    end

    // A read past the end returns zero rather than x, so the netlist can be proved equal to
    // the RTL at every address of a depth that is not a power of two
    always_ff @(posedge clk_i) begin
      if (re_i) rdata_q <= (32'(raddr_i) < Words) ? mem_q[raddr_i] : '0;
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
    logic [(1<<TileSelW)-1:0][WidthTiles*MacroWidth-1:0] tile_rdata;
    logic [WidthTiles*MacroWidth-1:0] wdata_wide;
    logic [MacroAddrW-1:0] wline;
    logic [MacroAddrW-1:0] rline;
    logic [TileSelW-1:0] wsel;
    logic [TileSelW-1:0] rsel;
    logic [TileSelW-1:0] rsel_q;

    always_comb begin
      wdata_wide = '0;
      wdata_wide[Width-1:0] = wdata_i;
    end

    assign rdata_o = tile_rdata[rsel_q][Width-1:0];

    // Macro lines and tiles
    if (DepthTiles > 1) begin : g_sel
      assign wline = waddr_i[MacroAddrW-1:0];
      assign rline = raddr_i[MacroAddrW-1:0];
      assign wsel  = waddr_i[AddrW-1:MacroAddrW];
      assign rsel  = raddr_i[AddrW-1:MacroAddrW];
    end else begin : g_nosel
      assign wline = MacroAddrW'(waddr_i);
      assign rline = MacroAddrW'(raddr_i);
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
            .wmask_in ('1)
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
