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

  localparam int unsigned StripPairW = TowerEtW + 1;
  localparam int unsigned StripPartW = TowerEtW + 2;
  localparam int unsigned EtaPairW = StripSumW + 1;
  localparam int unsigned EtaPartW = StripSumW + 2;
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

      logic [MaxHalf:1][StripPairW-1:0] pair_sum;
      logic [2:0][StripPartW-1:0] part_sum_q;
      logic [StripSumW-1:0] sum_q;

      for (genvar d = 1; d <= MaxHalf; d++) begin : g_pair
        assign pair_sum[d] = strip_in_window[d] ?
            StripPairW'(et_rows_i[k][Col-d]) + StripPairW'(et_rows_i[k][Col+d]) : '0;
      end

      always_ff @(posedge clk_i) begin
        part_sum_q[0] <= StripPartW'(et_rows_i[k][Col]) + StripPartW'(pair_sum[1]);
        part_sum_q[1] <= StripPartW'(pair_sum[2]) + StripPartW'(pair_sum[3]);
        part_sum_q[2] <= StripPartW'(pair_sum[4]);
      end

      always_ff @(posedge clk_i) begin
        sum_q <= StripSumW'(part_sum_q[0]) + StripSumW'(part_sum_q[1]) + StripSumW'(part_sum_q[2]);
      end

      assign strip_sum[k][i] = sum_q;
    end
  end

  // Group shift register, newest group first
  strip_sum_t [GroupPositions-2:1] shift_sum_q;
  logic [CoreSize-1:0][StripSumW-1:0] oldest_sum_q;

  always_ff @(posedge clk_i) begin
    shift_sum_q  <= {shift_sum_q[GroupPositions-3:1], strip_sum};
    oldest_sum_q <= shift_sum_q[GroupPositions-2][RowsPerGroup-1];
  end

  logic [WindowRows-1:0][CoreSize-1:0][StripSumW-1:0] window_sum;

  always_comb begin
    window_sum[0] = oldest_sum_q;
    for (int k = 0; k < RowsPerGroup; k++) begin
      window_sum[1+k] = shift_sum_q[3][k];
      window_sum[1+RowsPerGroup+k] = shift_sum_q[2][k];
      window_sum[1+2*RowsPerGroup+k] = shift_sum_q[1][k];
    end
    window_sum[WindowRows-1] = strip_sum[0];
  end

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
      logic [MaxHalf:1][EtaPairW-1:0] pair_sum;
      logic [2:0][EtaPartW-1:0] part_sum_q;
      logic [JetEtW-1:0] sum_q;

      for (genvar d = 1; d <= MaxHalf; d++) begin : g_pair
        assign pair_sum[d] = eta_in_window[d] ?
            EtaPairW'(window_sum[Center-d][i]) + EtaPairW'(window_sum[Center+d][i]) : '0;
      end

      always_ff @(posedge clk_i) begin
        part_sum_q[0] <= EtaPartW'(window_sum[Center][i]) + EtaPartW'(pair_sum[1]);
        part_sum_q[1] <= EtaPartW'(pair_sum[2]) + EtaPartW'(pair_sum[3]);
        part_sum_q[2] <= EtaPartW'(pair_sum[4]);
      end

      always_ff @(posedge clk_i) begin
        sum_q <= JetEtW'(part_sum_q[0]) + JetEtW'(part_sum_q[1]) + JetEtW'(part_sum_q[2]);
      end

      assign window_sum_o[k][i] = sum_q;
    end
  end

endmodule
