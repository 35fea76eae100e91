// Jet timing, from window sums of the tower moments at the seeds to time and spread
//
// The moment beats go through phi strip sums and eta accumulators, and the three rows each
// beat finishes are captured at the crossing's seeds, one entry per 2 x 2 block. Two lanes
// take alternate crossings, hold the captured sums until the ranks are in and send the
// winners one per cycle through their dividers.
module tsk_jettime
  import tsk_pkg::*;
  import tsk_jettime_pkg::*;
(
    input logic clk_i,
    // Assertions disable on the asynchronous reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic            mom_valid_i,
    input logic      [2:0] mom_group_i,
    input mom_rows_t       mom_rows_i,
    // Only the sequence number and the bank are read from the moment and candidate context
    // verilator lint_off UNUSEDSIGNAL
    input ctx_t            mom_ctx_i,

    input logic                      cand_valid_i,
    input logic  [              2:0] cand_group_i,
    input cand_t [SlotsPerGroup-1:0] cand_i,
    input ctx_t                      cand_ctx_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic                   rank_valid_i,
    input rank_t [   NumJets-1:0] rank_i,
    input logic  [SeedCountW-1:0] seed_count_i,
    input ctx_t                   rank_ctx_i,

    input cfg_t [1:0] cfg_i,

    output logic                     tjet_valid_o,
    output logic  [             2:0] tjet_pair_o,
    output tjet_t [JetsPerCycle-1:0] tjet_o,
    output logic  [  SeedCountW-1:0] seed_count_o,
    output ctx_t                     tjet_ctx_o
);

  `include "tsk_assert.svh"

  // Moment beats at the unit edge. The crossing's bank picks its window here, a cycle ahead of
  // the strips, and the window is decoded into term enables, so no window sum sees the bank
  // select or the decode. Each block sum reads its own copy of the enables.
  win_e mom_window;
  logic edge_valid_q;
  beat_t edge_beat_q;
  mom_rows_t edge_rows_q;
  (* keep *) logic [RowsPerGroup-1:0][NumBlockSums-1:0][MaxHalf-1:1] edge_term_en_q;

  assign mom_window = cfg_i[mom_ctx_i.bank].window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) edge_valid_q <= 1'b0;
    else edge_valid_q <= mom_valid_i;
  end

  always_ff @(posedge clk_i) begin
    edge_beat_q <= '{group: mom_group_i, window: mom_window, seq: mom_ctx_i.seq};
    edge_rows_q <= mom_rows_i;
    for (int unsigned i = 0; i < RowsPerGroup; i++) begin
      for (int unsigned x = 0; x < NumBlockSums; x++) begin
        for (int unsigned k = 1; k < MaxHalf; k++) begin
          edge_term_en_q[i][x][k] <= k < win_half(mom_window);
        end
      end
    end
  end

  // Strips
  logic strip_valid;
  beat_t strip_beat;
  mom_row_t [RowsPerGroup-1:0] strip;
  window_ctl_t [CoreSize-1:0] strip_window_ctl;

  tsk_jettime_strip u_strip (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (edge_valid_q),
      .beat_i      (edge_beat_q),
      .rows_i      (edge_rows_q),
      .term_en_i   (edge_term_en_q),
      .valid_o     (strip_valid),
      .beat_o      (strip_beat),
      .strip_o     (strip),
      .window_ctl_o(strip_window_ctl)
  );

  // Eta sums and seed pick
  row_index_t [RowsPerGroup-1:0] done_row;
  logic [RowsPerGroup-1:0][CoreSize-1:0] done_seeds;
  logic capture_valid;
  logic capture_last;
  seq_t capture_seq;
  row_index_t [RowsPerGroup-1:0] capture_row;
  logic [RowsPerGroup-1:0][BlockCols-1:0] capture_we;
  capture_entry_t [RowsPerGroup-1:0][BlockCols-1:0] capture_entry;

  tsk_jettime_eta u_eta (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (strip_valid),
      .beat_i         (strip_beat),
      .strip_i        (strip),
      .window_ctl_i   (strip_window_ctl),
      .done_row_o     (done_row),
      .done_seeds_i   (done_seeds),
      .capture_valid_o(capture_valid),
      .capture_last_o (capture_last),
      .capture_seq_o  (capture_seq),
      .capture_row_o  (capture_row),
      .capture_we_o   (capture_we),
      .capture_entry_o(capture_entry)
  );

  tsk_jettime_seeds u_seeds (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cand_valid_i  (cand_valid_i),
      .cand_group_i  (cand_group_i),
      .cand_i        (cand_i),
      .cand_seq_i    (cand_ctx_i.seq),
      .lookup_valid_i(strip_valid),
      .lookup_seq_i  (strip_beat.seq),
      .lookup_row_i  (done_row),
      .lookup_seeds_o(done_seeds)
  );

  // Crossing context of the ranks, kept until the crossing's last beat leaves
  logic ring_re;
  logic [RingIndexW-1:0] ring_raddr;
  logic [$bits(ctx_t)+SeedCountW-1:0] ring_rdata;
  ctx_t out_ctx;
  logic [SeedCountW-1:0] out_seed_count;

  tsk_ram_1r1w #(
      .Words(RingDepth),
      .Width($bits(ctx_t) + SeedCountW)
  ) u_ring (
      .clk_i  (clk_i),
      .we_i   (rank_valid_i),
      .waddr_i(rank_ctx_i.seq[RingIndexW-1:0]),
      .wdata_i({rank_ctx_i, seed_count_i}),
      .re_i   (ring_re),
      .raddr_i(ring_raddr),
      .rdata_o(ring_rdata)
  );

  assign {out_ctx, out_seed_count} = ring_rdata;

  // Lanes
  logic [TimeLanes-1:0] lane_start;
  logic [TimeLanes-1:0] lane_valid;
  logic [TimeLanes-1:0][PairW-1:0] lane_pair;
  tjet_t [TimeLanes-1:0][JetsPerCycle-1:0] lane_jet;
  logic [TimeLanes-1:0][RingIndexW-1:0] lane_ring;

  for (genvar l = 0; l < TimeLanes; l++) begin : g_lane
    tsk_jettime_lane u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .capture_valid_i(capture_valid && (capture_seq[0] == l[0])),
        .capture_last_i (capture_last),
        .capture_seq_i  (capture_seq),
        .capture_row_i  (capture_row),
        .capture_we_i   (capture_we),
        .capture_entry_i(capture_entry),
        .rank_valid_i   (rank_valid_i && (rank_ctx_i.seq[0] == l[0])),
        .rank_i         (rank_i),
        .rank_seq_i     (rank_ctx_i.seq),
        .out_start_o    (lane_start[l]),
        .out_valid_o    (lane_valid[l]),
        .out_pair_o     (lane_pair[l]),
        .out_jet_o      (lane_jet[l]),
        .out_ring_o     (lane_ring[l])
    );
  end

  assign ring_re = |lane_start;
  assign ring_raddr = lane_start[1] ? lane_ring[1] : lane_ring[0];

  // Crossings between their ranks and their first timed-jet beat
  logic [RingIndexW:0] ring_fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ring_fill_q <= '0;
    else ring_fill_q <= ring_fill_q + (RingIndexW + 1)'(rank_valid_i) - (RingIndexW + 1)'(ring_re);
  end

  `TSK_ASSERT_NEVER(a_ring_overflow,
                    rank_valid_i && !ring_re && (ring_fill_q == (RingIndexW + 1)'(RingDepth)))
  `TSK_ASSERT_NEVER(a_ring_underflow, ring_re && !rank_valid_i && (ring_fill_q == '0))

  // Output
  logic out_lane;
  logic tjet_valid_q;
  logic [2:0] tjet_pair_q;
  tjet_t [JetsPerCycle-1:0] tjet_q;
  logic [SeedCountW-1:0] seed_count_q;
  ctx_t tjet_ctx_q;

  assign out_lane = lane_valid[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tjet_valid_q <= 1'b0;
    else tjet_valid_q <= |lane_valid;
  end

  always_ff @(posedge clk_i) begin
    tjet_pair_q  <= lane_pair[out_lane];
    tjet_q       <= lane_jet[out_lane];
    seed_count_q <= out_seed_count;
    tjet_ctx_q   <= out_ctx;
  end

  assign tjet_valid_o = tjet_valid_q;
  assign tjet_pair_o  = tjet_pair_q;
  assign tjet_o       = tjet_q;
  assign seed_count_o = seed_count_q;
  assign tjet_ctx_o   = tjet_ctx_q;

  // Stream order
  logic mom_seen_q;
  logic rank_seen_q;
  seq_t mom_seq_q;
  seq_t rank_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mom_seen_q  <= 1'b0;
      rank_seen_q <= 1'b0;
    end else begin
      if (mom_valid_i) mom_seen_q <= 1'b1;
      if (rank_valid_i) rank_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mom_valid_i) mom_seq_q <= mom_ctx_i.seq;
    if (rank_valid_i) rank_seq_q <= rank_ctx_i.seq;
  end

  `TSK_ASSERT(a_mom_first, mom_valid_i && !$past(mom_valid_i) |-> mom_group_i == '0)
  `TSK_ASSERT(a_mom_same_seq, mom_valid_i && (mom_group_i != '0) |-> mom_ctx_i.seq == mom_seq_q)
  `TSK_ASSERT(
      a_mom_seq_order,
      mom_valid_i && (mom_group_i == '0) && mom_seen_q |-> mom_ctx_i.seq == mom_seq_q + 1'b1)
  `TSK_ASSERT(a_rank_seq_order, rank_valid_i && rank_seen_q |-> rank_ctx_i.seq == rank_seq_q + 1'b1)
  `TSK_ASSERT_NEVER(a_lanes_overlap, &lane_valid)
  `TSK_ASSERT_NEVER(a_ring_overlap, &lane_start)

endmodule
