// Jet finder
//
// The ET map streams in as eight beats of three rows. Each beat is pile-up corrected and
// reduced to phi strip sums and maxima, and a shift register of five groups then gives the
// seed test and the eta sums of the center group every row it can reach. The corrected map
// is also kept for one crossing. A second plane of window sums over the previous crossing's
// map and a third plane of core sums over the current map run in step with the first. The
// seeds of row groups 1 to 6 leave as six beats of 16 candidate slots, 15 cycles after the
// first beat.
module tsk_jetfind
  import tsk_pkg::*;
  import tsk_jetfind_pkg::*;
#(
    parameter int unsigned StoredCols = NumCols
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic           et_valid_i,
    input logic     [2:0] et_group_i,
    input et_rows_t       et_rows_i,
    input ctx_t           et_ctx_i,

    input cfg_t       [1:0] cfg_i,
    input shape_cfg_t [1:0] shape_cfg_i,

    output logic                      cand_valid_o,
    output logic  [              2:0] cand_group_o,
    output cand_t [SlotsPerGroup-1:0] cand_o,
    output ctx_t                      cand_ctx_o
);

  `include "tsk_assert.svh"

  localparam logic [GroupW-1:0] LastGroup = GroupW'(NumRowGroups - 1);
  localparam logic [GroupW-1:0] FirstGroup = GroupW'(FirstCandGroup);
  localparam logic [GroupW-1:0] LastCandGroup = GroupW'(FirstCandGroup + CandGroups - 1);
  localparam int unsigned MaxSeeds = (CoreSize / 2) * (CoreSize / 2);
  localparam int unsigned SinceW = $clog2(CyclesPerCrossing + 1);
  localparam int unsigned CrossingSeedsW = $clog2(MaxSeeds + 1);

  // The context of a crossing is read until its last candidate beat, which comes before
  // the second crossing after it starts, so two entries suffice.
  `TSK_ASSERT_ELAB(a_ctx_entries, JetfindLatency + CandGroups <= 2 * CyclesPerCrossing)

  // Crossing context
  logic entry_q;
  ctx_t [1:0] ctx_q;
  logic start;

  assign start = et_valid_i && et_group_i == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= 1'b0;
    end else if (et_valid_i && et_group_i == LastGroup) begin
      entry_q <= !entry_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) ctx_q[entry_q] <= et_ctx_i;
  end

  // Input beat
  beat_t beat_in;

  always_comb begin
    beat_in.valid = et_valid_i;
    beat_in.group = et_group_i;
    beat_in.entry = entry_q;
    beat_in.window = cfg_i[et_ctx_i.bank].window;
    beat_in.seed_thr = cfg_i[et_ctx_i.bank].seed_thr;
    beat_in.pu_en = cfg_i[et_ctx_i.bank].pu_en;
    beat_in.core_half = core_half(shape_cfg_i[et_ctx_i.bank].tau_core, beat_in.window);
  end

  // Pile-up
  beat_t pileup_beat;
  et_rows_t corrected_rows;

  tsk_jetfind_pileup u_pileup (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .beat_i     (beat_in),
      .et_rows_i  (et_rows_i),
      .lane_mask_i(et_ctx_i.lane_mask),
      .beat_o     (pileup_beat),
      .et_rows_o  (corrected_rows)
  );

  // Previous-crossing map
  et_rows_t prev_rows;
  logic [1:0] prev_used;

  tsk_jetfind_store #(
      .StoredCols(StoredCols)
  ) u_store (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .beat_i     (beat_in),
      .ctx_i      (ctx_q),
      .et_rows_i  (corrected_rows),
      .prev_rows_o(prev_rows),
      .prev_used_o(prev_used)
  );

  // Phi strips
  beat_t strip_beat;
  et_rows_t strip_rows;
  strip_sum_t strip_sum;
  strip_max_t strip_max;

  tsk_jetfind_strip u_strip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .beat_i     (pileup_beat),
      .et_rows_i  (corrected_rows),
      .beat_o     (strip_beat),
      .et_rows_o  (strip_rows),
      .strip_sum_o(strip_sum),
      .strip_max_o(strip_max)
  );

  // Center group's beat and rows
  beat_t [CenterDelay:1] shift_beat_q;
  et_rows_t [CenterDelay:1] shift_rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_beat_q <= '0;
    end else begin
      shift_beat_q <= {shift_beat_q[CenterDelay-1:1], strip_beat};
    end
  end

  always_ff @(posedge clk_i) begin
    shift_rows_q <= {shift_rows_q[CenterDelay-1:1], strip_rows};
  end

  // Rows 3g-4 to 3g+6 around the center group g
  logic [WindowRows-1:0][CoreSize-1:0][StripSumW-1:0] window_sum;
  logic [WindowRows-1:0][CoreSize-1:0][ TowerEtW-1:0] window_max;

  tsk_jetfind_shift #(
      .TermW(StripSumW)
  ) u_shift_sum (
      .clk_i   (clk_i),
      .group_i (strip_sum),
      .window_o(window_sum)
  );

  tsk_jetfind_shift #(
      .TermW(TowerEtW)
  ) u_shift_max (
      .clk_i   (clk_i),
      .group_i (strip_max),
      .window_o(window_max)
  );

  // Seeds and jet ET
  beat_t seed_beat;
  seed_flags_t seed;
  seed_rank_t seed_rank;
  jet_et_t jet_et;

  tsk_jetfind_seed u_seed (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .beat_i     (shift_beat_q[CenterDelay]),
      .et_rows_i  (shift_rows_q[CenterDelay]),
      .strip_sum_i(window_sum),
      .strip_max_i(window_max),
      .beat_o     (seed_beat),
      .seed_o     (seed),
      .seed_rank_o(seed_rank),
      .jet_et_o   (jet_et)
  );

  // Window sums of the previous map
  logic [WindowHalfW-1:0] strip_window_half;
  logic [WindowHalfW-1:0] center_window_half;
  jet_et_t e_prev;

  assign strip_window_half  = WindowHalfW'(win_half(pileup_beat.window));
  assign center_window_half = WindowHalfW'(win_half(shift_beat_q[CenterDelay].window));

  tsk_jetfind_plane u_plane (
      .clk_i        (clk_i),
      .strip_half_i (strip_window_half),
      .et_rows_i    (prev_rows),
      .center_half_i(center_window_half),
      .window_sum_o (e_prev)
  );

  // Core sums of the current map
  core_et_t e_core;

  tsk_jetfind_plane #(
      .MinHalf(0),
      .Half   (CoreMaxHalf),
      .SumW   (CoreEW)
  ) u_core (
      .clk_i        (clk_i),
      .strip_half_i (pileup_beat.core_half),
      .et_rows_i    (corrected_rows),
      .center_half_i(shift_beat_q[CenterDelay].core_half),
      .window_sum_o (e_core)
  );

  // Candidate slots
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t out_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OrdinalW-1:0] group_seeds;

  tsk_jetfind_compact u_compact (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_i      (seed_beat),
      .seed_i      (seed),
      .seed_rank_i (seed_rank),
      .jet_et_i    (jet_et),
      .e_prev_i    (e_prev),
      .e_core_i    (e_core),
      .beat_o      (out_beat),
      .cand_o      (cand_o),
      .seed_count_o(group_seeds)
  );

  assign cand_valid_o = out_beat.valid && out_beat.group >= FirstGroup
      && out_beat.group <= LastCandGroup;
  assign cand_group_o = out_beat.group;

  always_comb begin
    cand_ctx_o = ctx_q[out_beat.entry];
    cand_ctx_o.prev_used = prev_used[out_beat.entry];
  end

  // Input stream checks
  logic [SinceW-1:0] since_start_q;
  logic et_more;
  logic et_after_first;
  logic cand_more;
  logic [GroupW-1:0] et_next;
  logic [GroupW-1:0] cand_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_start_q <= SinceW'(CyclesPerCrossing);
    end else if (start) begin
      since_start_q <= SinceW'(1);
    end else if (since_start_q < SinceW'(CyclesPerCrossing)) begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

  assign et_more = et_valid_i && et_group_i != LastGroup;
  assign et_after_first = et_valid_i && et_group_i != '0;
  assign cand_more = cand_valid_o && cand_group_o != LastCandGroup;
  assign et_next = et_group_i + 1'b1;
  assign cand_next = cand_group_o + 1'b1;

  `TSK_ASSERT_KNOWN(a_et_valid_known, et_valid_i)
  `TSK_ASSERT(a_et_next_beat, et_more |=> et_valid_i && et_group_i == $past(et_next))
  `TSK_ASSERT(a_et_prev_beat, et_after_first |-> $past(et_more))
  `TSK_ASSERT(a_et_ctx_stable, et_after_first |-> et_ctx_i == $past(et_ctx_i))
  `TSK_ASSERT(a_et_spacing, start |-> since_start_q >= SinceW'(CyclesPerCrossing))
  `TSK_ASSERT(a_core_half_known, et_valid_i |-> !$isunknown(beat_in.core_half))

  // The strip and eta stages of the core plane read the core size at different beats
  `TSK_ASSERT(a_core_half_stable, et_after_first |-> beat_in.core_half == $past(beat_in.core_half))

  // Output stream checks
  `TSK_ASSERT_KNOWN(a_cand_valid_known, cand_valid_o)
  `TSK_ASSERT(a_cand_next_beat, cand_more |=> cand_valid_o && cand_group_o == $past(cand_next))

  // A crossing without a previous map has no previous-crossing energy
  logic [SlotsPerGroup-1:0] slot_prev;

  for (genvar j = 0; j < SlotsPerGroup; j++) begin : g_slot_prev
    assign slot_prev[j] = cand_o[j].e_prev != '0;
  end

  `TSK_ASSERT_NEVER(a_prev_unused_zero, cand_valid_o && !cand_ctx_o.prev_used && |slot_prev)

  // The core lies inside the window, and is the whole window when C is at least W
  logic whole_core;
  logic [SlotsPerGroup-1:0] core_above_et;
  logic [SlotsPerGroup-1:0] core_not_et;

  assign whole_core = int'(out_beat.core_half) == int'(win_half(out_beat.window));

  for (genvar j = 0; j < SlotsPerGroup; j++) begin : g_slot_core
    assign core_above_et[j] = cand_o[j].valid && JetEtW'(cand_o[j].e_core) > cand_o[j].et;
    assign core_not_et[j]   = cand_o[j].valid && JetEtW'(cand_o[j].e_core) != cand_o[j].et;
  end

  `TSK_ASSERT_NEVER(a_core_within_et, cand_valid_o && |core_above_et)
  `TSK_ASSERT_NEVER(a_whole_core_et, cand_valid_o && whole_core && |core_not_et)

`ifndef SYNTHESIS
  // Fixed latency
  logic [JetfindLatency-1:0] start_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pipe_q <= '0;
    end else begin
      start_pipe_q <= {start_pipe_q[JetfindLatency-2:0], start};
    end
  end

  `TSK_ASSERT(a_cand_latency,
              start_pipe_q[JetfindLatency-1] == (cand_valid_o && cand_group_o == FirstGroup))

  // Context entries in use, and the seeds of the crossing on its way out
  logic [1:0] busy_q;
  logic last_out;
  logic [CrossingSeedsW-1:0] crossing_seeds;
  logic [CrossingSeedsW-1:0] crossing_seeds_q;

  assign last_out = cand_valid_o && cand_group_o == LastCandGroup;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      if (last_out) busy_q[out_beat.entry] <= 1'b0;
      if (start) busy_q[entry_q] <= 1'b1;
    end
  end

  assign crossing_seeds = ((cand_group_o == FirstGroup) ? '0 : crossing_seeds_q)
      + CrossingSeedsW'(group_seeds);

  always_ff @(posedge clk_i) begin
    if (cand_valid_o) crossing_seeds_q <= crossing_seeds;
  end

  `TSK_ASSERT(a_ctx_entry_free,
              start |-> !busy_q[entry_q] || (last_out && out_beat.entry == entry_q))
  `TSK_ASSERT(a_crossing_seeds, last_out |-> crossing_seeds <= CrossingSeedsW'(MaxSeeds))
`endif

endmodule
