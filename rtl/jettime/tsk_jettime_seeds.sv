// Seed maps of the last crossings, built from the candidate beats
//
// Every core row is written by the one candidate beat that covers it, so a map needs no
// clearing. Maps are kept by the low sequence bits, because the candidates of a crossing
// arrive ahead of its moment beats and can overlap the capture of the crossing before.
module tsk_jettime_seeds
  import tsk_pkg::*;
  import tsk_jettime_pkg::*;
(
    input logic clk_i,
    // Assertions disable on the asynchronous reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                      cand_valid_i,
    input logic  [              2:0] cand_group_i,
    input cand_t [SlotsPerGroup-1:0] cand_i,
    input seq_t                      cand_seq_i,

    input  logic                                        lookup_valid_i,
    input  seq_t                                        lookup_seq_i,
    input  row_index_t [RowsPerGroup-1:0]               lookup_row_i,
    output logic       [RowsPerGroup-1:0][CoreSize-1:0] lookup_seeds_o
);

  `include "tsk_assert.svh"

  localparam logic [2:0] FirstGroup = 3'(FirstCandGroup);
  localparam logic [2:0] LastGroup = 3'(FirstCandGroup + CandGroups - 1);

  logic [MapDepth-1:0][CoreSize-1:0][CoreSize-1:0] map_q;
  seq_t [MapDepth-1:0] map_seq_q;
  logic [MapDepth-1:0][CandGroups-1:0] map_groups_q;

  // Rows of the beat
  logic [MapIndexW-1:0] write_map;
  logic [RowW-1:0] base_row;
  logic [RowsPerGroup-1:0][CoreSize-1:0] beat_seeds;

  assign write_map = cand_seq_i[MapIndexW-1:0];
  assign base_row  = RowW'(3 * cand_group_i);

  always_comb begin
    beat_seeds = '0;
    for (int unsigned i = 0; i < RowsPerGroup; i++) begin
      for (int unsigned c = 0; c < CoreSize; c++) begin
        for (int unsigned s = 0; s < SlotsPerGroup; s++) begin
          if (cand_i[s].valid && (cand_i[s].eta == base_row + RowW'(i))
              && (cand_i[s].phi == ColW'(CoreLo + c))) begin
            beat_seeds[i][c] = 1'b1;
          end
        end
      end
    end
  end

  // Map rows
  for (genvar m = 0; m < MapDepth; m++) begin : g_map
    for (genvar r = 0; r < CoreSize; r++) begin : g_row
      localparam int unsigned Row = CoreLo + r;

      always_ff @(posedge clk_i) begin
        if (cand_valid_i && (write_map == m) && (cand_group_i == 3'(Row / RowsPerGroup))) begin
          map_q[m][r] <= beat_seeds[Row%RowsPerGroup];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_groups_q <= '0;
    end else if (cand_valid_i) begin
      if (cand_group_i == FirstGroup) map_groups_q[write_map] <= CandGroups'(1);
      else map_groups_q[write_map][cand_group_i-FirstGroup] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_i && (cand_group_i == FirstGroup)) map_seq_q[write_map] <= cand_seq_i;
  end

  // Lookup of the rows a beat finishes, zero outside the core
  logic [MapIndexW-1:0] read_map;

  assign read_map = lookup_seq_i[MapIndexW-1:0];

  for (genvar s = 0; s < RowsPerGroup; s++) begin : g_lookup
    row_index_t core_row;

    assign core_row = lookup_row_i[s] - row_index_t'(CoreLo);

    always_comb begin
      lookup_seeds_o[s] = '0;
      if ((core_row >= 0) && (core_row < row_index_t'(CoreSize))) begin
        lookup_seeds_o[s] = map_q[read_map][core_row[RowW-2:0]];
      end
    end
  end

  // Candidate stream order
  logic cand_seen_q;
  logic [2:0] last_group_q;
  seq_t last_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cand_seen_q <= 1'b0;
    else if (cand_valid_i) cand_seen_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_i) begin
      last_group_q <= cand_group_i;
      last_seq_q   <= cand_seq_i;
    end
  end

  `TSK_ASSERT(a_cand_range,
              cand_valid_i |-> cand_group_i >= FirstGroup && cand_group_i <= LastGroup)
  `TSK_ASSERT(a_cand_next,
              cand_valid_i && (cand_group_i != LastGroup) |=> cand_valid_i && (cand_group_i == $past
              (cand_group_i) + 3'd1))
  `TSK_ASSERT(a_cand_same_seq,
              cand_valid_i && (cand_group_i != FirstGroup) |-> cand_seq_i == last_seq_q)
  `TSK_ASSERT(
      a_cand_seq_order,
      cand_valid_i && (cand_group_i == FirstGroup) && cand_seen_q |-> (last_group_q == LastGroup) && (cand_seq_i == last_seq_q + 1'b1))

  for (genvar s = 0; s < SlotsPerGroup; s++) begin : g_slot_check
    `TSK_ASSERT(a_slot_place,
                cand_valid_i && cand_i[s].valid |->
                (cand_i[s].eta >= base_row) && (cand_i[s].eta <= base_row + RowW'(2))
                && (cand_i[s].eta >= RowW'(CoreLo)) && (cand_i[s].eta <= RowW'(CoreHi))
                && (cand_i[s].phi >= ColW'(CoreLo)) && (cand_i[s].phi <= ColW'(CoreHi)))
  end

  // The candidates of a crossing are in before its moments, and it has one seed at most
  // in every 2 x 2 block
  logic blocks_ok;

  always_comb begin
    blocks_ok = 1'b1;
    for (int unsigned r = 0; r < CoreSize; r += 2) begin
      for (int unsigned c = 0; c < CoreSize; c += 2) begin
        if ($countones({map_q[read_map][r][c+:2], map_q[read_map][r+1][c+:2]}) > 1) begin
          blocks_ok = 1'b0;
        end
      end
    end
  end

  `TSK_ASSERT(a_map_ready,
              lookup_valid_i |-> (map_seq_q[read_map] == lookup_seq_i) && (&map_groups_q[read_map]))
  `TSK_ASSERT(a_map_blocks, lookup_valid_i |-> blocks_ok)

endmodule
