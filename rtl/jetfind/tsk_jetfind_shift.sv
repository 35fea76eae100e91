// Group shift register that lines the strip terms up for an eta stage
//
// Groups of three rows enter newest first. When the center group g sits at position Lead,
// the rows 3g-Half to 3g+2+Half are taken from the entering group, the full positions and
// the oldest position, of which only the rows inside the reach are kept.
module tsk_jetfind_shift
  import tsk_pkg::*;
  import tsk_jetfind_pkg::*;
#(
    parameter int unsigned TermW = StripSumW,
    parameter int unsigned Half  = MaxHalf,
    parameter int unsigned Lead  = CenterDelay
) (
    input logic clk_i,

    input logic [RowsPerGroup-1:0][CoreSize-1:0][TermW-1:0] group_i,

    output logic [RowsPerGroup+2*Half-1:0][CoreSize-1:0][TermW-1:0] window_o
);

  `include "tsk_assert.svh"

  localparam int unsigned Reach = (Half + RowsPerGroup - 1) / RowsPerGroup;
  localparam int unsigned Oldest = Lead + Reach;
  localparam int unsigned Skip = RowsPerGroup * Reach - Half;

  // Every row below the center must have arrived by the time the center reaches Lead
  `TSK_ASSERT_ELAB(a_half, Half >= 1)
  `TSK_ASSERT_ELAB(a_lead, Lead >= Reach)

  typedef logic [RowsPerGroup-1:0][CoreSize-1:0][TermW-1:0] group_t;

  group_t [Oldest-1:1] shift_q;
  logic [RowsPerGroup-1:Skip][CoreSize-1:0][TermW-1:0] oldest_q;

  always_ff @(posedge clk_i) begin
    shift_q[1] <= group_i;
    for (int p = 2; p < int'(Oldest); p++) begin
      shift_q[p] <= shift_q[p-1];
    end
    oldest_q <= shift_q[Oldest-1][RowsPerGroup-1:Skip];
  end

  // Window row w lies Skip + w rows below the first row of the oldest group
  for (genvar w = 0; w < RowsPerGroup + 2 * Half; w++) begin : g_row
    localparam int unsigned Position = Oldest - (Skip + w) / RowsPerGroup;
    localparam int unsigned Row = (Skip + w) % RowsPerGroup;

    if (Position == 0) begin : g_entering
      assign window_o[w] = group_i[Row];
    end else if (Position == Oldest) begin : g_oldest
      assign window_o[w] = oldest_q[Row];
    end else begin : g_held
      assign window_o[w] = shift_q[Position][Row];
    end
  end

endmodule
