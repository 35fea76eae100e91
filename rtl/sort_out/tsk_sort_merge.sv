// Merge of two sorted lists of 12 into the best 12
//
// Entry a[i] lands at i plus the number of b entries that beat it, and b[j] at j plus the
// number of a entries that beat or equal it. Both lists are sorted, so each count is the
// length of a run of ones, and we find an entry's place from two adjacent comparison bits.
// Only pairs with i + j below 12 can decide a place among the best 12, so only those are
// compared.
module tsk_sort_merge
  import tsk_pkg::*;
  import tsk_sort_pkg::*;
(
    input logic clk_i,

    input rank_list_t                  a_i,
    input logic       [SeedCountW-1:0] a_count_i,
    input rank_list_t                  b_i,
    input logic       [SeedCountW-1:0] b_count_i,

    output rank_list_t                  list_o,
    output logic       [SeedCountW-1:0] count_o
);

  localparam int unsigned NumPairs = NumJets * (NumJets + 1) / 2;

  // Place of pair (i, j), i + j < 12, in the comparison vector
  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    return i * NumJets - i * (i - 1) / 2 + j;
  endfunction

  // Whether b[j] beats a[i]
  logic [NumPairs-1:0] b_wins;
  logic [NumPairs-1:0] b_wins_q;
  rank_list_t a_q;
  rank_list_t b_q;
  logic [SeedCountW-1:0] count_q;

  logic [NumJets-1:0][SortKeyW-1:0] a_key;
  logic [NumJets-1:0][SortKeyW-1:0] b_key;

  always_comb begin
    for (int i = 0; i < NumJets; i++) begin
      a_key[i] = sort_key(a_i[i].valid, a_i[i].et, a_i[i].tag);
      b_key[i] = sort_key(b_i[i].valid, b_i[i].et, b_i[i].tag);
    end
    for (int i = 0; i < NumJets; i++) begin
      for (int j = 0; i + j < NumJets; j++) begin
        b_wins[pair_index(i, j)] = b_key[j] > a_key[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    b_wins_q <= b_wins;
    a_q <= a_i;
    b_q <= b_i;
    count_q <= a_count_i + b_count_i;
  end

  // Places of the merged list
  rank_list_t list;
  rank_list_t list_q;
  logic [SeedCountW-1:0] count_out_q;

  always_comb begin
    for (int p = 0; p < NumJets; p++) begin
      list[p] = '0;
      for (int i = 0; i <= p; i++) begin
        logic hit;
        hit = !b_wins_q[pair_index(i, p-i)];
        if (p > i) hit = hit && b_wins_q[pair_index(i, p-i-1)];
        list[p] = list[p] | ({$bits(rank_t) {hit}} & a_q[i]);
      end
      for (int j = 0; j <= p; j++) begin
        logic hit;
        hit = b_wins_q[pair_index(p-j, j)];
        if (p > j) hit = hit && !b_wins_q[pair_index(p-j-1, j)];
        list[p] = list[p] | ({$bits(rank_t) {hit}} & b_q[j]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    list_q <= list;
    count_out_q <= count_q;
  end

  assign list_o  = list_q;
  assign count_o = count_out_q;

endmodule
