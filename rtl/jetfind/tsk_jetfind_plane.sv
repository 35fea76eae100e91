// Window sums of one plane beside the current plane
//
// A plane sums a map over the (2h+1) x (2h+1) towers around every tower of the center group,
// with a half width h from MinHalf to Half that each beat brings. It has the phi strip stages,
// group shift register and eta stages of the current plane, and takes its center group at the
// same shift position, so every sum leaves with the jet ET of the same tower. We build it
// twice: over the previous crossing's map for E_prev, and over the current map with pairs up
// to distance 2 for E_core.
module tsk_jetfind_plane
  import tsk_pkg::*;
  import tsk_jetfind_pkg::*;
#(
    parameter int unsigned MinHalf = 1,
    parameter int unsigned Half    = MaxHalf,
    parameter int unsigned SumW    = JetEtW
) (
    input logic clk_i,

    input logic     [$clog2(Half+1)-1:0] strip_half_i,
    input et_rows_t                      et_rows_i,
    input logic     [$clog2(Half+1)-1:0] center_half_i,

    output logic [RowsPerGroup-1:0][CoreSize-1:0][SumW-1:0] window_sum_o
);

  `include "tsk_assert.svh"

  localparam int unsigned MaxStripSum = (2 * Half + 1) * ((1 << TowerEtW) - 1);
  localparam int unsigned MaxWindowSum = (2 * Half + 1) ** 2 * ((1 << TowerEtW) - 1);
  localparam int unsigned StripW = $clog2(MaxStripSum + 1);

  `TSK_ASSERT_ELAB(a_sum_fits, MaxWindowSum < 2 ** SumW)
  `TSK_ASSERT_ELAB(a_inside_window, Half >= 1 && Half <= MaxHalf)
  `TSK_ASSERT_ELAB(a_min_half, MinHalf <= Half)

  // Pairs up to MinHalf are summed at every half width the plane is given, so their enables
  // are constant. The previous plane's windows are at least 3 x 3.

  // Phi strips
  logic [Half:1] strip_in_window;
  logic [RowsPerGroup-1:0][CoreSize-1:0][StripW-1:0] strip_sum;

  always_comb begin
    for (int d = 1; d <= Half; d++) begin
      strip_in_window[d] = d <= int'(MinHalf) || d <= int'(strip_half_i);
    end
  end

  for (genvar k = 0; k < RowsPerGroup; k++) begin : g_strip_row
    for (genvar i = 0; i < CoreSize; i++) begin : g_col
      localparam int unsigned Col = CoreLo + i;

      logic [Half:1][TowerEtW-1:0] left;
      logic [Half:1][TowerEtW-1:0] right;

      for (genvar d = 1; d <= Half; d++) begin : g_pair
        assign left[d]  = et_rows_i[k][Col-d];
        assign right[d] = et_rows_i[k][Col+d];
      end

      tsk_jetfind_pair_sum #(
          .TermW(TowerEtW),
          .SumW (StripW),
          .Pairs(Half)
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

  // Rows 3g-Half to 3g+2+Half around the center group g. A plane of a shorter reach could
  // take its window a group earlier, but it waits for the current plane's center position,
  // so its sums need no delay after the eta stage.
  logic [RowsPerGroup+2*Half-1:0][CoreSize-1:0][StripW-1:0] window_sum;

  tsk_jetfind_shift #(
      .TermW(StripW),
      .Half (Half),
      .Lead (CenterDelay)
  ) u_shift (
      .clk_i   (clk_i),
      .group_i (strip_sum),
      .window_o(window_sum)
  );

  // Eta sums around the center group
  logic [Half:1] eta_in_window;

  always_comb begin
    for (int d = 1; d <= Half; d++) begin
      eta_in_window[d] = d <= int'(MinHalf) || d <= int'(center_half_i);
    end
  end

  for (genvar k = 0; k < RowsPerGroup; k++) begin : g_eta_row
    localparam int unsigned Center = Half + k;

    for (genvar i = 0; i < CoreSize; i++) begin : g_col
      logic [Half:1][StripW-1:0] above;
      logic [Half:1][StripW-1:0] below;

      for (genvar d = 1; d <= Half; d++) begin : g_pair
        assign above[d] = window_sum[Center-d][i];
        assign below[d] = window_sum[Center+d][i];
      end

      tsk_jetfind_pair_sum #(
          .TermW  (StripW),
          .SumW   (SumW),
          .TermMax(MaxStripSum),
          .Pairs  (Half)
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
