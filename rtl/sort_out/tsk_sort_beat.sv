// Sort of one candidate beat by counting
//
// Every pair of the 16 slots is compared once, a slot's rank is the number of slots that
// beat it, and the 12 best slots are then picked by rank. Equal keys, which only empty
// slots can have, go to the lower slot first, so the ranks are always distinct.
module tsk_sort_beat
  import tsk_pkg::*;
  import tsk_sort_pkg::*;
(
    input logic clk_i,

    input cand_t [SlotsPerGroup-1:0] cand_i,
    input logic  [              2:0] group_i,

    output rank_list_t                  list_o,
    output logic       [SeedCountW-1:0] count_o
);

  localparam int unsigned NumPairs = SlotsPerGroup * (SlotsPerGroup - 1) / 2;
  localparam int unsigned SlotW = $clog2(SlotsPerGroup);

  // Place of slot pair (i, j), i < j, in the comparison vector
  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    return i * SlotsPerGroup - i * (i + 1) / 2 + j - i - 1;
  endfunction

  // Entries and pairwise comparisons
  rank_t [SlotsPerGroup-1:0] entry;
  logic [SlotsPerGroup-1:0][SortKeyW-1:0] key;
  logic [NumPairs-1:0] first_wins;
  rank_t [SlotsPerGroup-1:0] entry_q;
  logic [NumPairs-1:0] first_wins_q;
  logic [BeatCountW-1:0] count;
  logic [BeatCountW-1:0] count_q;

  always_comb begin
    count = '0;
    for (int i = 0; i < SlotsPerGroup; i++) begin
      entry[i] = '0;
      if (cand_i[i].valid) begin
        entry[i].valid = 1'b1;
        entry[i].tag = {group_i - 3'(FirstCandGroup), SlotW'(i)};
        entry[i].et = cand_i[i].et;
        entry[i].eta = cand_i[i].eta;
        entry[i].phi = cand_i[i].phi;
        entry[i].e_prev = cand_i[i].e_prev;
        entry[i].e_core = cand_i[i].e_core;
      end
      key[i] = sort_key(entry[i].valid, entry[i].et, entry[i].tag);
      count  = count + BeatCountW'(cand_i[i].valid);
    end
    for (int i = 0; i < SlotsPerGroup; i++) begin
      for (int j = i + 1; j < SlotsPerGroup; j++) begin
        first_wins[pair_index(i, j)] = key[i] >= key[j];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry;
    first_wins_q <= first_wins;
    count_q <= count;
  end

  // Ranks
  logic [SlotsPerGroup-1:0][BeatRankW-1:0] rank;
  logic [SlotsPerGroup-1:0][BeatRankW-1:0] rank_q;
  rank_t [SlotsPerGroup-1:0] entry_d_q;
  logic [BeatCountW-1:0] count_d_q;

  always_comb begin
    for (int i = 0; i < SlotsPerGroup; i++) begin
      rank[i] = '0;
      for (int j = 0; j < SlotsPerGroup; j++) begin
        if (j < i) rank[i] = rank[i] + BeatRankW'(first_wins_q[pair_index(j, i)]);
        if (j > i) rank[i] = rank[i] + BeatRankW'(!first_wins_q[pair_index(i, j)]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rank_q <= rank;
    entry_d_q <= entry_q;
    count_d_q <= count_q;
  end

  // Pick by rank
  rank_list_t list;
  rank_list_t list_q;
  logic [SeedCountW-1:0] count_out_q;

  always_comb begin
    for (int p = 0; p < NumJets; p++) begin
      list[p] = '0;
      for (int i = 0; i < SlotsPerGroup; i++) begin
        list[p] = list[p] | ({$bits(rank_t) {rank_q[i] == BeatRankW'(p)}} & entry_d_q[i]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    list_q <= list;
    count_out_q <= SeedCountW'(count_d_q);
  end

  assign list_o  = list_q;
  assign count_o = count_out_q;

endmodule
