// Window sums of the previous crossing's map
//
// This is the sum half of the window engine, built once more for the rows from the store.
// It has the same phi strip stages, group shift register and eta stages as the current
// plane and takes its windows from there, so every sum leaves with the jet ET of the same
// tower and the window size of the current crossing.
module tsk_jetfind_plane
  import tsk_pkg::*;
  import tsk_jetfind_pkg::*;
(
    input logic clk_i,

    input win_e     strip_window_i,
    input et_rows_t et_rows_i,
    input win_e     center_window_i,

    output jet_et_t window_sum_o
);

  `include "tsk_assert.svh"

  localparam int unsigned MaxStripSum = (2 * MaxHalf + 1) * ((1 << TowerEtW) - 1);
  localparam int unsigned MaxWindowSum = (2 * MaxHalf + 1) ** 2 * ((1 << TowerEtW) - 1);

  `TSK_ASSERT_INIT(a_sum_fits, MaxWindowSum < 2 ** JetEtW)

  // Phi strips
  logic [MaxHalf:1] strip_in_window;
  strip_sum_t strip_sum;

  always_comb begin
    for (int d = 1; d <= MaxHalf; d++) begin
      strip_in_window[d] = d <= int'(win_half(strip_window_i));
    end
  end

  for (genvar k = 0; k < RowsPerGroup; k++) begin : g_strip_row
    for (genvar i = 0; i < CoreSize; i++) begin : g_col
      localparam int unsigned Col = CoreLo + i;

      logic [MaxHalf:1][TowerEtW-1:0] left;
      logic [MaxHalf:1][TowerEtW-1:0] right;

      for (genvar d = 1; d <= MaxHalf; d++) begin : g_pair
        assign left[d]  = et_rows_i[k][Col-d];
        assign right[d] = et_rows_i[k][Col+d];
      end

      tsk_jetfind_pair_sum #(
          .TermW(TowerEtW),
          .SumW (StripSumW)
      ) u_sum (
          .clk_i      (clk_i),
          .in_window_i(strip_in_window),
          .center_i   (et_rows_i[k][Col]),
          .before_i   (left),
          .after_i    (right),
          .sum_o      (strip_sum[k][i])
      );
    end
  end

  // Rows 3g-4 to 3g+6 around the center group g
  logic [WindowRows-1:0][CoreSize-1:0][StripSumW-1:0] window_sum;

  tsk_jetfind_shift #(
      .TermW(StripSumW)
  ) u_shift (
      .clk_i   (clk_i),
      .group_i (strip_sum),
      .window_o(window_sum)
  );

  // Eta sums around the center group
  logic [MaxHalf:1] eta_in_window;

  always_comb begin
    for (int d = 1; d <= MaxHalf; d++) begin
      eta_in_window[d] = d <= int'(win_half(center_window_i));
    end
  end

  for (genvar k = 0; k < RowsPerGroup; k++) begin : g_eta_row
    localparam int unsigned Center = MaxHalf + k;

    for (genvar i = 0; i < CoreSize; i++) begin : g_col
      logic [MaxHalf:1][StripSumW-1:0] above;
      logic [MaxHalf:1][StripSumW-1:0] below;

      for (genvar d = 1; d <= MaxHalf; d++) begin : g_pair
        assign above[d] = window_sum[Center-d][i];
        assign below[d] = window_sum[Center+d][i];
      end

      tsk_jetfind_pair_sum #(
          .TermW  (StripSumW),
          .SumW   (JetEtW),
          .TermMax(MaxStripSum)
      ) u_sum (
          .clk_i      (clk_i),
          .in_window_i(eta_in_window),
          .center_i   (window_sum[Center][i]),
          .before_i   (above),
          .after_i    (below),
          .sum_o      (window_sum_o[k][i])
      );
    end
  end

endmodule
