// Seed test and window sums for the three rows of the center group
//
// A core tower is a seed when it reaches the threshold and beats its window, strictly
// against earlier towers and with ties allowed against later ones. The rows above and
// below are compared through their strip maxima and the center row tower by tower. The
// jet ET adds the strip sums of the 2h+1 rows around the seed, and each seed also leaves
// with its ordinal within its row for the compaction.
module tsk_jetfind_seed
  import tsk_pkg::*;
  import tsk_jetfind_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input beat_t beat_i,
    input et_rows_t et_rows_i,
    input logic [WindowRows-1:0][CoreSize-1:0][StripSumW-1:0] strip_sum_i,
    input logic [WindowRows-1:0][CoreSize-1:0][TowerEtW-1:0] strip_max_i,

    output beat_t       beat_o,
    output seed_flags_t seed_o,
    output seed_rank_t  seed_rank_o,
    output jet_et_t     jet_et_o
);

  `include "tsk_assert.svh"

  localparam int unsigned MaxStripSum = (2 * MaxHalf + 1) * ((1 << TowerEtW) - 1);

  beat_t [SeedStages:1] beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q <= {beat_q[SeedStages-1:1], beat_i};
    end
  end

  logic [MaxHalf:1] in_window;

  always_comb begin
    for (int d = 1; d <= MaxHalf; d++) begin
      in_window[d] = d <= int'(win_half(beat_i.window));
    end
  end

  seed_flags_t seed;
  seed_flags_t seed_q;
  seed_flags_t seed_d_q;

  for (genvar k = 0; k < RowsPerGroup; k++) begin : g_row
    localparam int unsigned Center = MaxHalf + k;

    logic [RowW-1:0] row;
    logic core_row;

    assign row = RowW'(RowsPerGroup * beat_i.group + k);
    assign core_row = beat_i.valid && row >= RowW'(CoreLo) && row <= RowW'(CoreHi);

    for (genvar i = 0; i < CoreSize; i++) begin : g_col
      localparam int unsigned Col = CoreLo + i;

      logic [TowerEtW-1:0] center;
      logic [MaxHalf:1] beats;

      assign center = et_rows_i[k][Col];

      // Earlier towers must be strictly lower
      for (genvar d = 1; d <= MaxHalf; d++) begin : g_cmp
        assign beats[d] = !in_window[d]
            || (center > et_rows_i[k][Col-d] && center >= et_rows_i[k][Col+d]
            && center > strip_max_i[Center-d][i] && center >= strip_max_i[Center+d][i]);
      end

      assign seed[k][i] = core_row && center >= beat_i.seed_thr && &beats;

      // Vertical sum of the strips
      logic [MaxHalf:1][StripSumW-1:0] above;
      logic [MaxHalf:1][StripSumW-1:0] below;

      for (genvar d = 1; d <= MaxHalf; d++) begin : g_pair
        assign above[d] = strip_sum_i[Center-d][i];
        assign below[d] = strip_sum_i[Center+d][i];
      end

      tsk_jetfind_pair_sum #(
          .TermW  (StripSumW),
          .SumW   (JetEtW),
          .TermMax(MaxStripSum)
      ) u_sum (
          .clk_i      (clk_i),
          .in_window_i(in_window),
          .center_i   (strip_sum_i[Center][i]),
          .before_i   (above),
          .after_i    (below),
          .sum_o      (jet_et_o[k][i])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    seed_q <= seed;
  end

  // Seeds up to and including each column of its row
  seed_rank_t seed_rank;
  seed_rank_t seed_rank_q;

  always_comb begin
    for (int k = 0; k < RowsPerGroup; k++) begin
      for (int i = 0; i < CoreSize; i++) begin
        seed_rank[k][i] = SeedRankW'(seed_q[k][i]);
      end
      for (int step = 1; step < CoreSize; step *= 2) begin
        for (int i = CoreSize - 1; i >= step; i--) begin
          seed_rank[k][i] = seed_rank[k][i] + seed_rank[k][i-step];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    seed_d_q <= seed_q;
    seed_rank_q <= seed_rank;
  end

  assign beat_o = beat_q[SeedStages];
  assign seed_o = seed_d_q;
  assign seed_rank_o = seed_rank_q;

`ifndef SYNTHESIS
  // Spacing check against the two groups above, which hold every row a window can reach
  localparam int unsigned HistoryRows = 3 * RowsPerGroup;

  beat_t [2:1] history_beat_q;
  seed_flags_t [2:1] history_seed_q;
  logic [HistoryRows-1:0][CoreSize-1:0] near_seeds;
  logic spacing_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_beat_q <= '0;
    end else begin
      history_beat_q <= {history_beat_q[1], beat_q[1]};
    end
  end

  always_ff @(posedge clk_i) begin
    history_seed_q <= {history_seed_q[1], seed_q};
  end

  always_comb begin
    int unsigned half;
    half = win_half(beat_q[1].window);
    near_seeds = '0;
    for (int back = 1; back <= 2; back++) begin
      if (history_beat_q[back].valid && history_beat_q[back].entry == beat_q[1].entry
          && int'(history_beat_q[back].group) + back == int'(beat_q[1].group)) begin
        near_seeds[(2-back)*RowsPerGroup+:RowsPerGroup] = history_seed_q[back];
      end
    end
    near_seeds[2*RowsPerGroup+:RowsPerGroup] = seed_q;

    spacing_error = 1'b0;
    for (int k = 0; k < RowsPerGroup; k++) begin
      for (int i = 0; i < CoreSize; i++) begin
        if (seed_q[k][i]) begin
          for (int dr = 0; dr <= int'(half); dr++) begin
            for (int dc = -int'(half); dc <= int'(half); dc++) begin
              if ((dr != 0 || dc != 0) && i + dc >= 0 && i + dc < CoreSize
                  && near_seeds[2*RowsPerGroup+k-dr][i+dc]) begin
                spacing_error = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  `TSK_ASSERT_NEVER(a_seed_spacing, beat_q[1].valid && spacing_error)
`endif

endmodule
