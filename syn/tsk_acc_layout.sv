// Reduced-size accumulator for layout, with the first lanes built and only their ports
//
// The accumulator's own ports are far too many for the die of a reduced build, so we keep the
// slices that feed the built lanes and the read-out columns they cover. The slices and columns
// left out are constant in the reduced build.
module tsk_acc_layout
  import tsk_pkg::*;
#(
    parameter  int unsigned BuiltLanes = 1,
    localparam int unsigned LiveSlices = (BuiltLanes + 1) / 2,
    localparam int unsigned LiveCols   = 4 * BuiltLanes
) (
    input logic clk_i,
    input logic rst_ni,

    input wcell_t [LiveSlices-1:0] wcell_i,
    input logic                    wcell_start_i,
    input ctx_t                    wcell_ctx_i,

    output logic                                        mom_valid_o,
    output logic       [             2:0]               mom_group_o,
    output tower_mom_t [RowsPerGroup-1:0][LiveCols-1:0] mom_rows_o,
    output ctx_t                                        mom_ctx_o
);

  `include "tsk_assert.svh"

  `TSK_ASSERT_ELAB(a_one_lane_row, BuiltLanes >= 1 && BuiltLanes <= LaneBlockCols)

  wcell_t [NumSlices-1:0] wcell;
  mom_rows_t rows;

  always_comb begin
    wcell = '0;
    wcell[LiveSlices-1:0] = wcell_i;
  end

  tsk_acc #(
      .BuiltLanes(BuiltLanes)
  ) u_acc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wcell_i      (wcell),
      .wcell_start_i(wcell_start_i),
      .wcell_ctx_i  (wcell_ctx_i),
      .mom_valid_o  (mom_valid_o),
      .mom_group_o  (mom_group_o),
      .mom_rows_o   (rows),
      .mom_ctx_o    (mom_ctx_o)
  );

  for (genvar i = 0; i < RowsPerGroup; i++) begin : g_row
    assign mom_rows_o[i] = rows[i][LiveCols-1:0];
  end

  // Columns of lanes that are not built
  logic unused_rows;

  always_comb begin
    unused_rows = 1'b0;
    for (int unsigned i = 0; i < RowsPerGroup; i++) begin
      unused_rows |= ^rows[i][NumCols-1:LiveCols];
    end
  end

endmodule
