// Reduced-size jet finder for layout
//
// Only the first LiveCols columns of the ET map reach the unit and the others are tied to
// zero, so synthesis drops the strip, seed and slot logic of the core columns they alone
// feed. The previous-crossing store keeps the same columns, because a stored column that
// only ever takes zeros still holds its flops. The crossing context, the beat control, the
// group shift register and the candidate outputs of the unit stay live.
module tsk_jetfind_layout
  import tsk_pkg::*;
#(
    parameter int unsigned LiveCols = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                                et_valid_i,
    input logic [             2:0]                             et_group_i,
    input logic [RowsPerGroup-1:0][LiveCols-1:0][TowerEtW-1:0] et_cols_i,
    input ctx_t                                                et_ctx_i,

    input cfg_t       [1:0] cfg_i,
    input shape_cfg_t [1:0] shape_cfg_i,

    output logic                      cand_valid_o,
    output logic  [              2:0] cand_group_o,
    output cand_t [SlotsPerGroup-1:0] cand_o,
    output ctx_t                      cand_ctx_o
);

  `include "tsk_assert.svh"

  `TSK_ASSERT_ELAB(a_live_cols, LiveCols >= 1 && LiveCols <= NumCols)

  et_rows_t et_rows;

  always_comb begin
    et_rows = '0;
    for (int k = 0; k < RowsPerGroup; k++) begin
      for (int c = 0; c < LiveCols; c++) begin
        et_rows[k][c] = et_cols_i[k][c];
      end
    end
  end

  tsk_jetfind #(
      .StoredCols(LiveCols)
  ) u_jetfind (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .et_valid_i  (et_valid_i),
      .et_group_i  (et_group_i),
      .et_rows_i   (et_rows),
      .et_ctx_i    (et_ctx_i),
      .cfg_i       (cfg_i),
      .shape_cfg_i (shape_cfg_i),
      .cand_valid_o(cand_valid_o),
      .cand_group_o(cand_group_o),
      .cand_o      (cand_o),
      .cand_ctx_o  (cand_ctx_o)
  );

endmodule
