// Jet timing, from window sums of the tower moments at the seeds to time and spread
//
// The moment beats go through phi strip sums and eta accumulators, and the three rows each
// beat finishes are captured at the crossing's seeds, one entry per 2 x 2 block. Two lanes
// take alternate crossings, hold the captured sums until the ranks are in and send the
// winners one per cycle through their dividers. The unit's own logic sits in tsk_jettime_edge,
// so this module only connects the stages.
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
    input ctx_t            mom_ctx_i,

    input logic                      cand_valid_i,
    input logic  [              2:0] cand_group_i,
    input cand_t [SlotsPerGroup-1:0] cand_i,
    // Only the sequence number is read from the candidate context
    // verilator lint_off UNUSEDSIGNAL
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

  // Unit edge, lane alternation and output
  logic edge_valid;
  beat_t edge_beat;
  mom_rows_t edge_rows;
  logic [RowsPerGroup-1:0][NumBlockSums-1:0][MaxHalf-1:1] edge_term_en;
  logic capture_valid;
  seq_t capture_seq;
  logic [TimeLanes-1:0] lane_capture_valid;
  logic [TimeLanes-1:0] lane_rank_valid;
  logic [TimeLanes-1:0] lane_start;
  logic [TimeLanes-1:0] lane_valid;
  logic [TimeLanes-1:0][PairW-1:0] lane_pair;
  tjet_t [TimeLanes-1:0][JetsPerCycle-1:0] lane_jet;
  logic [TimeLanes-1:0][RingIndexW-1:0] lane_ring;
  logic ring_re;
  logic [RingIndexW-1:0] ring_raddr;
  logic [$bits(ctx_t)+SeedCountW-1:0] ring_rdata;

  tsk_jettime_edge u_edge (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .mom_valid_i         (mom_valid_i),
      .mom_group_i         (mom_group_i),
      .mom_rows_i          (mom_rows_i),
      .mom_ctx_i           (mom_ctx_i),
      .cfg_i               (cfg_i),
      .capture_valid_i     (capture_valid),
      .capture_seq_i       (capture_seq),
      .rank_valid_i        (rank_valid_i),
      .rank_ctx_i          (rank_ctx_i),
      .edge_valid_o        (edge_valid),
      .edge_beat_o         (edge_beat),
      .edge_rows_o         (edge_rows),
      .edge_term_en_o      (edge_term_en),
      .lane_capture_valid_o(lane_capture_valid),
      .lane_rank_valid_o   (lane_rank_valid),
      .lane_start_i        (lane_start),
      .lane_valid_i        (lane_valid),
      .lane_pair_i         (lane_pair),
      .lane_jet_i          (lane_jet),
      .lane_ring_i         (lane_ring),
      .ring_re_o           (ring_re),
      .ring_raddr_o        (ring_raddr),
      .ring_rdata_i        (ring_rdata),
      .tjet_valid_o        (tjet_valid_o),
      .tjet_pair_o         (tjet_pair_o),
      .tjet_o              (tjet_o),
      .seed_count_o        (seed_count_o),
      .tjet_ctx_o          (tjet_ctx_o)
  );

  // Strips
  logic strip_valid;
  beat_t strip_beat;
  mom_row_t [RowsPerGroup-1:0] strip;
  window_ctl_t [CoreSize-1:0] strip_window_ctl;

  tsk_jettime_strip u_strip (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (edge_valid),
      .beat_i      (edge_beat),
      .rows_i      (edge_rows),
      .term_en_i   (edge_term_en),
      .valid_o     (strip_valid),
      .beat_o      (strip_beat),
      .strip_o     (strip),
      .window_ctl_o(strip_window_ctl)
  );

  // Eta sums and seed pick
  row_index_t [RowsPerGroup-1:0] done_row;
  logic [RowsPerGroup-1:0][CoreSize-1:0] done_seeds;
  logic capture_last;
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

  // Lanes
  for (genvar l = 0; l < TimeLanes; l++) begin : g_lane
    tsk_jettime_lane u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .capture_valid_i(lane_capture_valid[l]),
        .capture_last_i (capture_last),
        .capture_seq_i  (capture_seq),
        .capture_row_i  (capture_row),
        .capture_we_i   (capture_we),
        .capture_entry_i(capture_entry),
        .rank_valid_i   (lane_rank_valid[l]),
        .rank_i         (rank_i),
        .rank_seq_i     (rank_ctx_i.seq),
        .out_start_o    (lane_start[l]),
        .out_valid_o    (lane_valid[l]),
        .out_pair_o     (lane_pair[l]),
        .out_jet_o      (lane_jet[l]),
        .out_ring_o     (lane_ring[l])
    );
  end

endmodule
