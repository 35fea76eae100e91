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

  // The beat and the rows wait beside the sums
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

      // Symmetric pairs, their sum, and the maximum in the same two stages
      logic [MaxHalf:1][TowerEtW-1:0] left;
      logic [MaxHalf:1][TowerEtW-1:0] right;
      logic [MaxHalf:1][TowerEtW-1:0] pair_max;
      logic [2:0][TowerEtW-1:0] part_max_q;

      for (genvar d = 1; d <= MaxHalf; d++) begin : g_pair
        assign left[d] = et_rows_i[k][Col-d];
        assign right[d] = et_rows_i[k][Col+d];
        assign pair_max[d] = in_window[d] ? max_et(left[d], right[d]) : '0;
      end

      tsk_jetfind_pair_sum #(
          .TermW(TowerEtW),
          .SumW (StripSumW)
      ) u_sum (
          .clk_i      (clk_i),
          .in_window_i(in_window),
          .center_i   (et_rows_i[k][Col]),
          .before_i   (left),
          .after_i    (right),
          .sum_o      (strip_sum_o[k][i])
      );

      always_ff @(posedge clk_i) begin
        part_max_q[0] <= max_et(et_rows_i[k][Col], pair_max[1]);
        part_max_q[1] <= max_et(pair_max[2], pair_max[3]);
        part_max_q[2] <= pair_max[4];
      end

      // Strip results
      logic [TowerEtW-1:0] max_q;

      always_ff @(posedge clk_i) begin
        max_q <= max_et(max_et(part_max_q[0], part_max_q[1]), part_max_q[2]);
      end

      assign strip_max_o[k][i] = max_q;
    end
  end

  assign beat_o = beat_q[StripStages];
  assign et_rows_o = et_q[StripStages];

endmodule
