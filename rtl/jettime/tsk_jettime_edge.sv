// Unit-level logic of jet timing: the edge registers, lane alternation and result output
//
// Moment beats are registered at the unit edge with their window, decoded into term enables
// for the strips. Even and odd crossings go to their own lane by the low sequence bit, and the
// lane that starts its pair beats reads the crossing's context back from the ring. The lanes
// never overlap, so the result registers take the beats of whichever lane is valid.
module tsk_jettime_edge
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
    // Only the sequence numbers, the bank and the window are read from the contexts and the
    // configuration
    // verilator lint_off UNUSEDSIGNAL
    input ctx_t            mom_ctx_i,
    input cfg_t      [1:0] cfg_i,

    input logic capture_valid_i,
    input seq_t capture_seq_i,
    input logic rank_valid_i,
    input ctx_t rank_ctx_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic edge_valid_o,
    output beat_t edge_beat_o,
    output mom_rows_t edge_rows_o,
    output logic [RowsPerGroup-1:0][NumBlockSums-1:0][MaxHalf-1:1] edge_term_en_o,

    output logic [TimeLanes-1:0] lane_capture_valid_o,
    output logic [TimeLanes-1:0] lane_rank_valid_o,

    input logic  [TimeLanes-1:0]                   lane_start_i,
    input logic  [TimeLanes-1:0]                   lane_valid_i,
    input logic  [TimeLanes-1:0][       PairW-1:0] lane_pair_i,
    input tjet_t [TimeLanes-1:0][JetsPerCycle-1:0] lane_jet_i,
    input logic  [TimeLanes-1:0][  RingIndexW-1:0] lane_ring_i,

    output logic ring_re_o,
    output logic [RingIndexW-1:0] ring_raddr_o,
    input logic [$bits(ctx_t)+SeedCountW-1:0] ring_rdata_i,

    output logic                     tjet_valid_o,
    output logic  [             2:0] tjet_pair_o,
    output tjet_t [JetsPerCycle-1:0] tjet_o,
    output logic  [  SeedCountW-1:0] seed_count_o,
    output ctx_t                     tjet_ctx_o
);

  `include "tsk_assert.svh"

  // Moment beats at the unit edge. The crossing's bank picks its window here, a cycle ahead of
  // the strips, and the window is decoded into term enables, so no window sum sees the bank
  // select or the decode. Each block sum reads its own copy of the enables. Unlike the strip
  // selects, these copies are not split by word slice, because the extra registers deepened
  // the clock tree of this top past what hold repair can buy at its inputs.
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

  assign edge_valid_o   = edge_valid_q;
  assign edge_beat_o    = edge_beat_q;
  assign edge_rows_o    = edge_rows_q;
  assign edge_term_en_o = edge_term_en_q;

  // Lane alternation
  for (genvar l = 0; l < TimeLanes; l++) begin : g_lane
    assign lane_capture_valid_o[l] = capture_valid_i && (capture_seq_i[0] == l[0]);
    assign lane_rank_valid_o[l] = rank_valid_i && (rank_ctx_i.seq[0] == l[0]);
  end

  // Ring read at the start of a crossing's pair beats
  logic ring_re;
  ctx_t out_ctx;
  logic [SeedCountW-1:0] out_seed_count;

  assign ring_re = |lane_start_i;
  assign ring_re_o = ring_re;
  assign ring_raddr_o = lane_start_i[1] ? lane_ring_i[1] : lane_ring_i[0];
  assign {out_ctx, out_seed_count} = ring_rdata_i;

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

  assign out_lane = lane_valid_i[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tjet_valid_q <= 1'b0;
    else tjet_valid_q <= |lane_valid_i;
  end

  always_ff @(posedge clk_i) begin
    tjet_pair_q  <= lane_pair_i[out_lane];
    tjet_q       <= lane_jet_i[out_lane];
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
  `TSK_ASSERT_NEVER(a_lanes_overlap, &lane_valid_i)
  `TSK_ASSERT_NEVER(a_ring_overlap, &lane_start_i)

endmodule
