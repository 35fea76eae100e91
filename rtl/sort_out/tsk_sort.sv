// Jet sorter
//
// Each candidate beat is sorted on its own, and merges then reduce the six sorted beats to
// the 12 best candidates. One merge takes beat pairs (0, 1), (2, 3) and (4, 5) as they
// come, and a second merges pair 0 with pair 1 and the result with pair 2. The ranks leave
// on one beat, 12 cycles after the first candidate beat.
module tsk_sort
  import tsk_pkg::*;
  import tsk_sort_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                      cand_valid_i,
    input logic  [              2:0] cand_group_i,
    input cand_t [SlotsPerGroup-1:0] cand_i,
    input ctx_t                      cand_ctx_i,

    output logic                   rank_valid_o,
    output rank_t [   NumJets-1:0] rank_o,
    output logic  [SeedCountW-1:0] seed_count_o,
    output ctx_t                   rank_ctx_o
);

  `include "tsk_assert.svh"

  localparam logic [2:0] FirstGroup = 3'(FirstCandGroup);
  localparam logic [2:0] LastGroup = 3'(FirstCandGroup + CandGroups - 1);
  localparam int unsigned SinceW = $clog2(CyclesPerCrossing + 1);

  // The second merge takes pair 2 in the cycle its own first result appears, which holds
  // for a two-stage merge only.
  `TSK_ASSERT_ELAB(a_merge_stages, MergeStages == 2)
  `TSK_ASSERT_ELAB(a_ctx_entries, SortLatency <= 2 * CyclesPerCrossing)

  typedef struct packed {
    logic valid;
    logic [BeatIndexW-1:0] beat;
    logic entry;
  } beat_tag_t;

  typedef struct packed {
    logic valid;
    logic [PairIndexW-1:0] pair;
    logic entry;
  } pair_tag_t;

  typedef struct packed {
    logic valid;
    logic last;
    logic entry;
  } final_tag_t;

  // Crossing context
  logic entry_q;
  ctx_t [1:0] ctx_q;
  logic start;

  assign start = cand_valid_i && cand_group_i == FirstGroup;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= 1'b0;
    end else if (cand_valid_i && cand_group_i == LastGroup) begin
      entry_q <= !entry_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) ctx_q[entry_q] <= cand_ctx_i;
  end

  // Sort of each beat
  beat_tag_t beat_in;
  beat_tag_t [BeatSortStages:1] beat_q;
  rank_list_t sorted;
  logic [SeedCountW-1:0] sorted_count;

  always_comb begin
    beat_in.valid = cand_valid_i;
    beat_in.beat  = cand_group_i - FirstGroup;
    beat_in.entry = entry_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q <= {beat_q[BeatSortStages-1:1], beat_in};
    end
  end

  tsk_sort_beat u_beat (
      .clk_i  (clk_i),
      .cand_i (cand_i),
      .group_i(cand_group_i),
      .list_o (sorted),
      .count_o(sorted_count)
  );

  // Pairs of beats
  beat_tag_t sorted_beat;
  rank_list_t even_q;
  logic [SeedCountW-1:0] even_count_q;
  pair_tag_t pair_in;
  pair_tag_t [MergeStages:1] pair_q;
  rank_list_t pair_list;
  logic [SeedCountW-1:0] pair_count;

  assign sorted_beat = beat_q[BeatSortStages];

  always_ff @(posedge clk_i) begin
    if (sorted_beat.valid && !sorted_beat.beat[0]) begin
      even_q <= sorted;
      even_count_q <= sorted_count;
    end
  end

  always_comb begin
    pair_in.valid = sorted_beat.valid && sorted_beat.beat[0];
    pair_in.pair  = PairIndexW'(sorted_beat.beat >> 1);
    pair_in.entry = sorted_beat.entry;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
    end else begin
      pair_q <= {pair_q[MergeStages-1:1], pair_in};
    end
  end

  tsk_sort_merge u_pair_merge (
      .clk_i    (clk_i),
      .a_i      (even_q),
      .a_count_i(even_count_q),
      .b_i      (sorted),
      .b_count_i(sorted_count),
      .list_o   (pair_list),
      .count_o  (pair_count)
  );

  // Pair 0 with pair 1, then with pair 2
  pair_tag_t pair_out;
  rank_list_t first_pair_q;
  logic [SeedCountW-1:0] first_pair_count_q;
  final_tag_t final_in;
  final_tag_t [MergeStages:1] final_q;
  rank_list_t final_list;
  logic [SeedCountW-1:0] final_count;
  rank_list_t final_a;
  logic [SeedCountW-1:0] final_a_count;
  logic final_last_q;

  assign pair_out = pair_q[MergeStages];

  // The merge input select is decoded a cycle early from the stage before, so that a register
  // drives the wide mux in front of the comparators.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) final_last_q <= 1'b0;
    else final_last_q <= pair_q[MergeStages-1].pair == PairIndexW'(CandGroups / 2 - 1);
  end

  always_ff @(posedge clk_i) begin
    if (pair_out.valid && pair_out.pair == '0) begin
      first_pair_q <= pair_list;
      first_pair_count_q <= pair_count;
    end
  end

  always_comb begin
    final_in.valid = pair_out.valid && pair_out.pair != '0;
    final_in.last = final_last_q;
    final_in.entry = pair_out.entry;
    final_a = final_last_q ? final_list : first_pair_q;
    final_a_count = final_last_q ? final_count : first_pair_count_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q <= '0;
    end else begin
      final_q <= {final_q[MergeStages-1:1], final_in};
    end
  end

  // 96 slots fit in the count, so it never needs to saturate
  tsk_sort_merge u_final_merge (
      .clk_i    (clk_i),
      .a_i      (final_a),
      .a_count_i(final_a_count),
      .b_i      (pair_list),
      .b_count_i(pair_count),
      .list_o   (final_list),
      .count_o  (final_count)
  );

  assign rank_valid_o = final_q[MergeStages].valid && final_q[MergeStages].last;
  assign rank_o = final_list;
  assign seed_count_o = final_count;
  assign rank_ctx_o = ctx_q[final_q[MergeStages].entry];

  // Input stream checks
  logic [SinceW-1:0] since_start_q;
  logic cand_more;
  logic cand_after_first;
  logic [2:0] cand_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_start_q <= SinceW'(CyclesPerCrossing);
    end else if (start) begin
      since_start_q <= SinceW'(1);
    end else if (since_start_q < SinceW'(CyclesPerCrossing)) begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

  assign cand_more = cand_valid_i && cand_group_i != LastGroup;
  assign cand_after_first = cand_valid_i && cand_group_i != FirstGroup;
  assign cand_next = cand_group_i + 1'b1;

  `TSK_ASSERT_KNOWN(a_cand_valid_known, cand_valid_i)
  `TSK_ASSERT(a_cand_group_range,
              cand_valid_i |-> cand_group_i >= FirstGroup && cand_group_i <= LastGroup)
  `TSK_ASSERT(a_cand_next_beat, cand_more |=> cand_valid_i && cand_group_i == $past(cand_next))
  `TSK_ASSERT(a_cand_prev_beat, cand_after_first |-> $past(cand_more))
  `TSK_ASSERT(a_cand_ctx_stable, cand_after_first |-> cand_ctx_i == $past(cand_ctx_i))
  `TSK_ASSERT(a_cand_spacing, start |-> since_start_q >= SinceW'(CyclesPerCrossing))

  `TSK_ASSERT_KNOWN(a_rank_valid_known, rank_valid_o)
  `TSK_ASSERT(a_final_last_early,
              final_last_q == (pair_out.pair == PairIndexW'(CandGroups / 2 - 1)))

`ifndef SYNTHESIS
  // Slots are packed and in raster order, and lie in the rows of their group, which is
  // what lets the tag stand in for the raster index.
  logic cand_order_error;

  always_comb begin
    int unsigned first_row;
    first_row = RowsPerGroup * int'(cand_group_i);
    cand_order_error = 1'b0;
    for (int j = 0; j < SlotsPerGroup; j++) begin
      if (cand_i[j].valid) begin
        if (int'(cand_i[j].eta) < first_row || int'(cand_i[j].eta) >= first_row + RowsPerGroup
            || int'(cand_i[j].phi) >= NumCols) begin
          cand_order_error = 1'b1;
        end
        if (j > 0 && (!cand_i[j-1].valid || raster_index(
                cand_i[j-1].eta, cand_i[j-1].phi
            ) >= raster_index(
                cand_i[j].eta, cand_i[j].phi
            ))) begin
          cand_order_error = 1'b1;
        end
      end
    end
  end

  `TSK_ASSERT_NEVER(a_cand_order, cand_valid_i && cand_order_error)

  // Ranks sorted, empty ranks last, and as many ranks as seeds up to 12
  logic rank_order_error;
  int unsigned rank_count;

  always_comb begin
    rank_order_error = 1'b0;
    rank_count = 0;
    for (int i = 0; i < NumJets; i++) begin
      rank_count += int'(rank_o[i].valid);
      if (i > 0 && rank_o[i].valid) begin
        if (!rank_o[i-1].valid || rank_o[i-1].et < rank_o[i].et
            || (rank_o[i-1].et == rank_o[i].et
            && raster_index(
                rank_o[i-1].eta, rank_o[i-1].phi
            ) >= raster_index(
                rank_o[i].eta, rank_o[i].phi
            ))) begin
          rank_order_error = 1'b1;
        end
      end
    end
  end

  `TSK_ASSERT_NEVER(a_rank_order, rank_valid_o && rank_order_error)
  `TSK_ASSERT(
      a_rank_count,
      rank_valid_o |-> rank_count == ((int'(seed_count_o) < NumJets) ? int'(seed_count_o) : NumJets))

  // Fixed latency
  logic [SortLatency-1:0] start_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pipe_q <= '0;
    end else begin
      start_pipe_q <= {start_pipe_q[SortLatency-2:0], start};
    end
  end

  `TSK_ASSERT(a_rank_latency, start_pipe_q[SortLatency-1] == rank_valid_o)

  // Context entries in use
  logic [1:0] busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      if (rank_valid_o) busy_q[final_q[MergeStages].entry] <= 1'b0;
      if (start) busy_q[entry_q] <= 1'b1;
    end
  end

  `TSK_ASSERT(a_ctx_entry_free,
              start |-> !busy_q[entry_q] || (rank_valid_o && final_q[MergeStages].entry == entry_q))

  // Every rank carries the fields of the candidate its tag names
  cand_t [1:0][NumCandSlots-1:0] cand_seen_q;
  logic rank_field_error;

  always_ff @(posedge clk_i) begin
    if (cand_valid_i) begin
      for (int j = 0; j < SlotsPerGroup; j++) begin
        cand_seen_q[entry_q][{cand_group_i-FirstGroup, BeatRankW'(j)}] <= cand_i[j];
      end
    end
  end

  always_comb begin
    cand_t seen;
    rank_field_error = 1'b0;
    for (int i = 0; i < NumJets; i++) begin
      seen = cand_seen_q[final_q[MergeStages].entry][rank_o[i].tag];
      if (rank_o[i].valid && (!seen.valid || seen.et != rank_o[i].et || seen.eta != rank_o[i].eta
          || seen.phi != rank_o[i].phi || seen.e_prev != rank_o[i].e_prev
          || seen.e_core != rank_o[i].e_core)) begin
        rank_field_error = 1'b1;
      end
    end
  end

  `TSK_ASSERT_NEVER(a_rank_fields, rank_valid_o && rank_field_error)
`endif

endmodule
