// Phi strips of the corrected rows
//
// For every core column of the three rows we form the sum and the maximum of the W towers
// centerd on it, which is the first half of the separable window sum and of the seed test.
// Halo columns take part, and towers beyond the crossing's half width count as zero.
module tsk_jetfind_strip
  import tsk_pkg::*;
  import tsk_jetfind_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input beat_t    beat_i,
    input et_rows_t et_rows_i,

    output beat_t      beat_o,
    output et_rows_t   et_rows_o,
    output strip_sum_t strip_sum_o,
    output strip_max_t strip_max_o
);

  `include "tsk_assert.svh"

  localparam int unsigned PairSumW = TowerEtW + 1;
  localparam int unsigned PartSumW = TowerEtW + 2;

  beat_t [StripStages:1] beat_q;
  et_rows_t [StripStages:1] et_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q <= {beat_q[StripStages-1:1], beat_i};
    end
  end

  always_ff @(posedge clk_i) begin
    et_q <= {et_q[StripStages-1:1], et_rows_i};
  end

  logic [MaxHalf:1] in_window;

  always_comb begin
    for (int d = 1; d <= MaxHalf; d++) begin
      in_window[d] = d <= int'(win_half(beat_i.window));
    end
  end

  for (genvar k = 0; k < RowsPerGroup; k++) begin : g_row
    for (genvar i = 0; i < CoreSize; i++) begin : g_col
      localparam int unsigned Col = CoreLo + i;

      // Symmetric pairs, then two partial results
      logic [MaxHalf:1][PairSumW-1:0] pair_sum;
      logic [MaxHalf:1][TowerEtW-1:0] pair_max;
      logic [2:0][PartSumW-1:0] part_sum_q;
      logic [2:0][TowerEtW-1:0] part_max_q;

      for (genvar d = 1; d <= MaxHalf; d++) begin : g_pair
        logic [TowerEtW-1:0] left;
        logic [TowerEtW-1:0] right;
        assign left = et_rows_i[k][Col-d];
        assign right = et_rows_i[k][Col+d];
        assign pair_sum[d] = in_window[d] ? PairSumW'(left) + PairSumW'(right) : '0;
        assign pair_max[d] = in_window[d] ? max_et(left, right) : '0;
      end

      always_ff @(posedge clk_i) begin
        part_sum_q[0] <= PartSumW'(et_rows_i[k][Col]) + PartSumW'(pair_sum[1]);
        part_sum_q[1] <= PartSumW'(pair_sum[2]) + PartSumW'(pair_sum[3]);
        part_sum_q[2] <= PartSumW'(pair_sum[4]);
        part_max_q[0] <= max_et(et_rows_i[k][Col], pair_max[1]);
        part_max_q[1] <= max_et(pair_max[2], pair_max[3]);
        part_max_q[2] <= pair_max[4];
      end

      // Strip results
      logic [StripSumW-1:0] sum_q;
      logic [ TowerEtW-1:0] max_q;

      always_ff @(posedge clk_i) begin
        sum_q <= StripSumW'(part_sum_q[0]) + StripSumW'(part_sum_q[1]) + StripSumW'(part_sum_q[2]);
        max_q <= max_et(max_et(part_max_q[0], part_max_q[1]), part_max_q[2]);
      end

      assign strip_sum_o[k][i] = sum_q;
      assign strip_max_o[k][i] = max_q;
    end
  end

  assign beat_o = beat_q[StripStages];
  assign et_rows_o = et_q[StripStages];

endmodule
