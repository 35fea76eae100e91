// Compaction of one group's seeds into the 16 candidate slots
//
// Each seed gets its ordinal in raster order from the row ordinals and the row totals, and
// slot j then takes the seed whose ordinal is j + 1 with its jet ET, previous-crossing
// energy and core energy. Slots past the last seed are left empty and zero.
module tsk_jetfind_compact
  import tsk_pkg::*;
  import tsk_jetfind_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input beat_t       beat_i,
    input seed_flags_t seed_i,
    input seed_rank_t  seed_rank_i,
    input jet_et_t     jet_et_i,
    input jet_et_t     e_prev_i,
    input core_et_t    e_core_i,

    output beat_t                     beat_o,
    output cand_t [SlotsPerGroup-1:0] cand_o,
    output logic  [     OrdinalW-1:0] seed_count_o
);

  `include "tsk_assert.svh"

  // Beat pipeline
  beat_t [CompactStages:1] beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q <= {beat_q[CompactStages-1:1], beat_i};
    end
  end

  // Ordinals within the group
  logic [RowsPerGroup-1:0][OrdinalW-1:0] row_offset;
  logic [RowsPerGroup-1:0][CoreSize-1:0][OrdinalW-1:0] ordinal;
  logic [RowsPerGroup-1:0][CoreSize-1:0][OrdinalW-1:0] ordinal_q;
  logic [OrdinalW-1:0] count;
  logic [OrdinalW-1:0] count_q;
  seed_flags_t seed_q;
  jet_et_t jet_et_q;
  jet_et_t e_prev_q;
  core_et_t e_core_q;
  logic [RowsPerGroup-1:0][RowW-1:0] eta_q;

  always_comb begin
    count = '0;
    for (int k = 0; k < RowsPerGroup; k++) begin
      row_offset[k] = count;
      count = count + OrdinalW'(seed_rank_i[k][CoreSize-1]);
    end
    for (int k = 0; k < RowsPerGroup; k++) begin
      for (int i = 0; i < CoreSize; i++) begin
        ordinal[k][i] = row_offset[k] + OrdinalW'(seed_rank_i[k][i]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ordinal_q <= ordinal;
    count_q <= count;
    seed_q <= seed_i;
    jet_et_q <= jet_et_i;
    e_prev_q <= e_prev_i;
    e_core_q <= e_core_i;
    for (int k = 0; k < RowsPerGroup; k++) begin
      eta_q[k] <= RowW'(RowsPerGroup * beat_i.group + k);
    end
  end

  // Slot selection
  cand_t [SlotsPerGroup-1:0] cand;
  cand_t [SlotsPerGroup-1:0] cand_q;

  always_comb begin
    for (int j = 0; j < SlotsPerGroup; j++) begin
      cand[j] = '0;
      for (int k = 0; k < RowsPerGroup; k++) begin
        for (int i = 0; i < CoreSize; i++) begin
          logic hit;
          hit = seed_q[k][i] && ordinal_q[k][i] == OrdinalW'(j + 1);
          cand[j].valid = cand[j].valid | hit;
          cand[j].et = cand[j].et | ({JetEtW{hit}} & jet_et_q[k][i]);
          cand[j].e_prev = cand[j].e_prev | ({JetEtW{hit}} & e_prev_q[k][i]);
          cand[j].e_core = cand[j].e_core | ({CoreEW{hit}} & e_core_q[k][i]);
          cand[j].eta = cand[j].eta | ({RowW{hit}} & eta_q[k]);
          cand[j].phi = cand[j].phi | ({ColW{hit}} & ColW'(CoreLo + i));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cand_q <= cand;
  end

  assign beat_o = beat_q[CompactStages];
  assign cand_o = cand_q;

  always_ff @(posedge clk_i) begin
    seed_count_o <= count_q;
  end

  // Seeds are at least two rows or two columns apart, so a 2 x 2 block holds at most one.
  // Rows 3g and 3g+1 together hold at most 8 and row 3g+2 at most 8, and 16 slots suffice.
  `TSK_ASSERT(a_slots_suffice, beat_q[1].valid |-> count_q <= OrdinalW'(SlotsPerGroup))

  // Empty slots carry no energy
  logic [SlotsPerGroup-1:0] empty_filled;

  for (genvar j = 0; j < SlotsPerGroup; j++) begin : g_empty
    assign empty_filled[j] = !cand_q[j].valid
        && (cand_q[j].et != '0 || cand_q[j].e_prev != '0 || cand_q[j].e_core != '0);
  end

  `TSK_ASSERT_NEVER(a_empty_slot_zero, beat_q[CompactStages].valid && |empty_filled)

endmodule
