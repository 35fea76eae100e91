// Registered sum of a center term and its symmetric pairs inside the window, in two stages
module tsk_jetfind_pair_sum
  import tsk_pkg::*;
  import tsk_jetfind_pkg::*;
#(
    parameter int unsigned TermW   = TowerEtW,
    parameter int unsigned SumW    = StripSumW,
    parameter int unsigned TermMax = (1 << TermW) - 1,
    parameter int unsigned Pairs   = MaxHalf
) (
    input logic clk_i,

    input logic [  Pairs:1]            in_window_i,
    input logic [TermW-1:0]            center_i,
    input logic [  Pairs:1][TermW-1:0] before_i,
    input logic [  Pairs:1][TermW-1:0] after_i,

    output logic [SumW-1:0] sum_o
);

  `include "tsk_assert.svh"

  localparam int unsigned PairSumW = TermW + 1;
  localparam int unsigned PartSumW = TermW + 2;
  localparam int unsigned WindowTerms = 2 * Pairs + 1;

  // The first stage groups the pairs as 1 with the center, 2 with 3, and 4 alone. Pairs
  // beyond the parameter are zero, so a plane of a smaller reach keeps the same stages.
  `TSK_ASSERT_ELAB(a_four_pairs, MaxHalf == 4)
  `TSK_ASSERT_ELAB(a_pairs, Pairs >= 1 && Pairs <= MaxHalf)
  `TSK_ASSERT_ELAB(a_term_max, longint'(TermMax) < (longint'(1) << TermW))
  `TSK_ASSERT_ELAB(a_part_fits, SumW >= PartSumW)
  `TSK_ASSERT_ELAB(a_sum_fits, longint'(WindowTerms) * longint'(TermMax) < (longint'(1) << SumW))

  // Symmetric pairs, then three partial sums
  logic [MaxHalf:1][PairSumW-1:0] pair_sum;
  logic [2:0][PartSumW-1:0] part_sum_q;
  logic [SumW-1:0] sum_q;

  for (genvar d = 1; d <= MaxHalf; d++) begin : g_pair
    if (d <= Pairs) begin : g_used
      assign pair_sum[d] = in_window_i[d] ? PairSumW'(before_i[d]) + PairSumW'(after_i[d]) : '0;
    end else begin : g_absent
      assign pair_sum[d] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    part_sum_q[0] <= PartSumW'(center_i) + PartSumW'(pair_sum[1]);
    part_sum_q[1] <= PartSumW'(pair_sum[2]) + PartSumW'(pair_sum[3]);
    part_sum_q[2] <= PartSumW'(pair_sum[4]);
  end

  // Widened by assignment, not by a cast, which would be a useless one where both are equal
  logic [2:0][SumW-1:0] part_sum;

  always_comb begin
    for (int p = 0; p < 3; p++) begin
      part_sum[p] = '0;
      part_sum[p][PartSumW-1:0] = part_sum_q[p];
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q <= part_sum[0] + part_sum[1] + part_sum[2];
  end

  assign sum_o = sum_q;

endmodule
