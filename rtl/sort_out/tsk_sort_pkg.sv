// Sorter keys and stage counts
package tsk_sort_pkg;

  import tsk_pkg::*;

  localparam int unsigned SortKeyW = 1 + JetEtW + TagW;
  localparam int unsigned BeatCountW = $clog2(SlotsPerGroup + 1);
  localparam int unsigned BeatRankW = $clog2(SlotsPerGroup);
  localparam int unsigned BeatIndexW = $clog2(CandGroups);
  localparam int unsigned PairIndexW = $clog2(CandGroups / 2);
  localparam int unsigned BeatSortStages = 3;
  localparam int unsigned MergeStages = 2;
  localparam int unsigned SortLatency = BeatSortStages + CandGroups - 1 + 2 * MergeStages;

  typedef rank_t [NumJets-1:0] rank_list_t;

  // Tags follow raster order in the candidate stream, so the inverted tag breaks ties
  // towards the lower raster index. An empty entry is all zero and sorts last.
  function automatic logic [SortKeyW-1:0] sort_key(input logic valid, input logic [JetEtW-1:0] et,
                                                   input logic [TagW-1:0] tag);
    return valid ? {1'b1, et, ~tag} : '0;
  endfunction

  function automatic int unsigned raster_index(input logic [RowW-1:0] eta,
                                               input logic [ColW-1:0] phi);
    return NumCols * int'(eta) + int'(phi);
  endfunction

endpackage
