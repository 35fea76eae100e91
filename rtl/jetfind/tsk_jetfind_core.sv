// Core sums of the current crossing's map
//
// The core plane sums the corrected map over the C x C towers around every tower of the
// center group, with a half width of 0, 1 or 2 that the crossing's core size and window
// give. It has the phi strip, group shift and eta stages of the current plane with pairs up
// to distance 2, and runs in step with it, so every core sum leaves with the jet ET of the
// same tower.
module tsk_jetfind_core
  import tsk_pkg::*;
  import tsk_jetfind_pkg::*;
(
    input logic clk_i,

    input logic     [CoreHalfW-1:0] strip_half_i,
    input et_rows_t                 et_rows_i,
    input logic     [CoreHalfW-1:0] center_half_i,

    output core_et_t core_sum_o
);

  `include "tsk_assert.svh"

  localparam int unsigned MaxStripSum = (2 * CoreMaxHalf + 1) * ((1 << TowerEtW) - 1);
  localparam int unsigned MaxCoreSum = (2 * CoreMaxHalf + 1) ** 2 * ((1 << TowerEtW) - 1);

  `TSK_ASSERT_INIT(a_sum_fits, MaxCoreSum < 2 ** CoreEW)
  `TSK_ASSERT_INIT(a_inside_window, CoreMaxHalf <= MaxHalf)

  // Phi strips
  logic [CoreMaxHalf:1] strip_in_core;
  logic [RowsPerGroup-1:0][CoreSize-1:0][CoreStripW-1:0] strip_sum;

  always_comb begin
    for (int d = 1; d <= CoreMaxHalf; d++) begin
      strip_in_core[d] = d <= int'(strip_half_i);
    end
  end

  for (genvar k = 0; k < RowsPerGroup; k++) begin : g_strip_row
    for (genvar i = 0; i < CoreSize; i++) begin : g_col
      localparam int unsigned Col = CoreLo + i;

      logic [CoreMaxHalf:1][TowerEtW-1:0] left;
      logic [CoreMaxHalf:1][TowerEtW-1:0] right;

      for (genvar d = 1; d <= CoreMaxHalf; d++) begin : g_pair
        assign left[d]  = et_rows_i[k][Col-d];
        assign right[d] = et_rows_i[k][Col+d];
      end

      tsk_jetfind_pair_sum #(
          .TermW(TowerEtW),
          .SumW (CoreStripW),
          .Pairs(CoreMaxHalf)
      ) u_sum (
          .clk_i      (clk_i),
          .in_window_i(strip_in_core),
          .center_i   (et_rows_i[k][Col]),
          .before_i   (left),
          .after_i    (right),
          .sum_o      (strip_sum[k][i])
      );
    end
  end

  // Rows 3g-2 to 3g+4, lined up with the current plane's window rows
  logic [CoreWindowRows-1:0][CoreSize-1:0][CoreStripW-1:0] window_sum;

  tsk_jetfind_shift #(
      .TermW(CoreStripW),
      .Half (CoreMaxHalf),
      .Lead (CenterDelay)
  ) u_shift (
      .clk_i   (clk_i),
      .group_i (strip_sum),
      .window_o(window_sum)
  );

  // Eta sums around the center group
  logic [CoreMaxHalf:1] eta_in_core;

  always_comb begin
    for (int d = 1; d <= CoreMaxHalf; d++) begin
      eta_in_core[d] = d <= int'(center_half_i);
    end
  end

  for (genvar k = 0; k < RowsPerGroup; k++) begin : g_eta_row
    localparam int unsigned Center = CoreMaxHalf + k;

    for (genvar i = 0; i < CoreSize; i++) begin : g_col
      logic [CoreMaxHalf:1][CoreStripW-1:0] above;
      logic [CoreMaxHalf:1][CoreStripW-1:0] below;

      for (genvar d = 1; d <= CoreMaxHalf; d++) begin : g_pair
        assign above[d] = window_sum[Center-d][i];
        assign below[d] = window_sum[Center+d][i];
      end

      tsk_jetfind_pair_sum #(
          .TermW  (CoreStripW),
          .SumW   (CoreEW),
          .TermMax(MaxStripSum),
          .Pairs  (CoreMaxHalf)
      ) u_sum (
          .clk_i      (clk_i),
          .in_window_i(eta_in_core),
          .center_i   (window_sum[Center][i]),
          .before_i   (above),
          .after_i    (below),
          .sum_o      (core_sum_o[k][i])
      );
    end
  end

endmodule
