// Single-port RAM wrapper, one-cycle read latency
//
// Arrays of more than 4,096 bits are tiled from the PDK's single-port macros. We pick the
// 256 x 34 macro for narrow arrays of up to 1,024 words and the 2,048 x 39 macro otherwise.
// Smaller arrays are flops. rdata_o holds its value until the next read.
module tsk_ram_sp #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 16,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  `include "tsk_assert.svh"

  localparam int unsigned Bits = Words * Width;
  localparam bit UseMacro = Bits > 4096;
  localparam bit UseSmall = (Width <= 34) && (Words <= 1024);
  localparam int unsigned MacroDepth = UseSmall ? 256 : 2048;
  localparam int unsigned MacroWidth = UseSmall ? 34 : 39;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned DepthTiles = (Words + MacroDepth - 1) / MacroDepth;
  localparam int unsigned WidthTiles = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned TileSelW = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] mem_q[Words];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) mem_q[addr_i] <= wdata_i;
    end

    // Read data register has no reset, as in a macro. A read past the end returns zero rather
    // than x, so the netlist can be proved equal to the RTL at every address.
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) rdata_q <= (32'(addr_i) < Words) ? mem_q[addr_i] : '0;
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
    logic [(1<<TileSelW)-1:0][WidthTiles*MacroWidth-1:0] tile_rdata;
    logic [WidthTiles*MacroWidth-1:0] wdata_wide;
    logic [TileSelW-1:0] tile_sel;
    logic [TileSelW-1:0] tile_sel_q;
    logic [MacroAddrW-1:0] tile_addr;

    always_comb begin
      wdata_wide = '0;
      wdata_wide[Width-1:0] = wdata_i;
    end
    assign tile_addr = addr_i[MacroAddrW-1:0];

    if (DepthTiles > 1) begin : g_sel
      assign tile_sel = addr_i[AddrW-1:MacroAddrW];
    end else begin : g_nosel
      assign tile_sel = '0;
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) tile_sel_q <= tile_sel;
    end

    for (genvar d = 0; d < DepthTiles; d++) begin : g_depth
      logic tile_ce;
      assign tile_ce = req_i && (tile_sel == TileSelW'(d));

      for (genvar w = 0; w < WidthTiles; w++) begin : g_width
        if (UseSmall) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[w*MacroWidth+:MacroWidth]),
              .rd_out (tile_rdata[d][w*MacroWidth+:MacroWidth])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[w*MacroWidth+:MacroWidth]),
              .rd_out (tile_rdata[d][w*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Unused tile positions read as zero, so an out-of-range select is never a dangling index
    for (genvar d = DepthTiles; d < (1 << TileSelW); d++) begin : g_pad
      assign tile_rdata[d] = '0;
    end

    assign rdata_o = tile_rdata[tile_sel_q][Width-1:0];
  end

  // The wrapper sees no reset, so the check starts one cycle late to skip the random start state
  `TSK_ASSERT(a_addr_range, 1'b1 |=> req_i |-> (32'(addr_i) < Words), clk_i, 1'b1)

endmodule
