// One timing lane with its capture banks, winner reads, dividers and result pairing
//
// A lane serves every other crossing and holds its window sums until the winners are read.
// Once the crossing's ranks and its last capture beat are in, the lane reads one winner
// per cycle into the dividers. Results land in two small RAMs by rank parity and leave as six pair
// beats, starting when rank 6 is done so that every pair is complete.
module tsk_jettime_lane
  import tsk_pkg::*;
  import tsk_jettime_pkg::*;
(
    input logic clk_i,
    // Assertions disable on the asynchronous reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                                             capture_valid_i,
    input logic                                             capture_last_i,
    input seq_t                                             capture_seq_i,
    input row_index_t     [RowsPerGroup-1:0]                capture_row_i,
    input logic           [RowsPerGroup-1:0][BlockCols-1:0] capture_we_i,
    input capture_entry_t [RowsPerGroup-1:0][BlockCols-1:0] capture_entry_i,

    input logic                rank_valid_i,
    input rank_t [NumJets-1:0] rank_i,
    input seq_t                rank_seq_i,

    output logic                     out_start_o,
    output logic                     out_valid_o,
    output logic  [       PairW-1:0] out_pair_o,
    output tjet_t [JetsPerCycle-1:0] out_jet_o,
    output logic  [  RingIndexW-1:0] out_ring_o
);

  `include "tsk_assert.svh"

  localparam int unsigned Held = CaptureDepth / TimeLanes;
  localparam int unsigned SlotW = (Held > 1) ? $clog2(Held) : 1;
  localparam int unsigned LastJet = NumJets - 1;
  localparam int unsigned LastPair = PairsPerCrossing - 1;
  localparam int unsigned PairAddrW = $clog2(PairsPerCrossing);

  // Capture writes, one bank per block column and block-row parity
  logic [SlotW-1:0] capture_slot;
  logic [NumBanks-1:0] bank_we;
  logic [NumBanks-1:0][BankAddrW-1:0] bank_waddr;
  capture_entry_t [NumBanks-1:0] bank_wdata;
  logic [NumBanks-1:0] bank_re;
  logic [NumBanks-1:0][BankAddrW-1:0] bank_raddr;
  capture_entry_t [NumBanks-1:0] bank_rdata;

  // Capture slot of a crossing within the lane
  function automatic logic [SlotW-1:0] slot_of(input seq_t seq);
    return (Held > 1) ? SlotW'(seq >> $clog2(TimeLanes)) : '0;
  endfunction

  assign capture_slot = slot_of(capture_seq_i);

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    localparam int unsigned Column = b % BlockCols;
    localparam int unsigned Parity = b / BlockCols;

    logic [RowsPerGroup-1:0] hit;

    always_comb begin
      bank_we[b] = 1'b0;
      bank_waddr[b] = '0;
      bank_wdata[b] = capture_entry_i[0][Column];
      for (int unsigned s = 0; s < RowsPerGroup; s++) begin
        hit[s] = capture_valid_i && capture_we_i[s][Column] && (capture_row_i[s][1] == Parity[0]);
        if (hit[s]) begin
          bank_we[b] = 1'b1;
          bank_waddr[b] = BankAddrW'({
            capture_slot, 2'((capture_row_i[s] - row_index_t'(CoreLo)) >>> 2)
          });
          bank_wdata[b] = capture_entry_i[s][Column];
        end
      end
    end

    tsk_ram_1r1w #(
        .Words(BankWords),
        .Width($bits(capture_entry_t))
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (bank_we[b]),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b]),
        .re_i   (bank_re[b]),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b])
    );

    `TSK_ASSERT(a_one_write, $onehot0(hit))
  end

  // Crossings captured and waiting for their ranks
  logic [Held-1:0] filled_q;
  seq_t [Held-1:0] filled_seq_q;
  logic capture_last;

  assign capture_last = capture_valid_i && capture_last_i;

  // Ranks wait in one register and are copied to another for the reads, so the next
  // crossing's ranks may arrive before the reads end
  rank_t [NumJets-1:0] rank_q;
  seq_t rank_seq_q;
  rank_t [NumJets-1:0] active_q;
  seq_t active_seq_q;
  logic pending_q;
  logic reading_q;
  logic [SlotW-1:0] read_slot_q;
  logic [JetIndexW-1:0] count_q;
  logic [SlotW-1:0] rank_slot;
  logic start;

  // A rank beat that finds its crossing captured starts the reads at once
  assign rank_slot = slot_of(rank_valid_i ? rank_seq_i : rank_seq_q);
  assign start = (rank_valid_i || pending_q) && !reading_q && filled_q[rank_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q  <= '0;
      pending_q <= 1'b0;
      reading_q <= 1'b0;
      count_q   <= '0;
    end else begin
      if (start) filled_q[rank_slot] <= 1'b0;
      if (capture_last) filled_q[capture_slot] <= 1'b1;

      if (start) pending_q <= 1'b0;
      else if (rank_valid_i) pending_q <= 1'b1;

      if (start) begin
        reading_q <= 1'b1;
        count_q   <= '0;
      end else if (reading_q) begin
        reading_q <= count_q != JetIndexW'(LastJet);
        count_q   <= count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_last) filled_seq_q[capture_slot] <= capture_seq_i;
    if (rank_valid_i) begin
      rank_q     <= rank_i;
      rank_seq_q <= rank_seq_i;
    end
    if (start) begin
      active_q     <= rank_valid_i ? rank_i : rank_q;
      active_seq_q <= rank_valid_i ? rank_seq_i : rank_seq_q;
      read_slot_q  <= rank_slot;
    end
  end

  // Block of the winner being read
  rank_t read_rank;
  logic [RowW-2:0] core_row;
  logic [ColW-2:0] core_col;
  logic [BankIndexW-1:0] read_bank;

  // count_q rests at NumJets once the reads end, past the last rank. That read gives zero
  // rather than x, so the netlist can be proved equal to the RTL in every state.
  assign read_rank = (count_q <= JetIndexW'(LastJet)) ? active_q[count_q] : '0;
  assign core_row  = (RowW - 1)'(read_rank.eta - RowW'(CoreLo));
  assign core_col  = (ColW - 1)'(read_rank.phi - ColW'(CoreLo));
  assign read_bank = {core_row[1], core_col[3:1]};

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_re[b] = reading_q && read_rank.valid && (read_bank == BankIndexW'(b));
      bank_raddr[b] = BankAddrW'({read_slot_q, core_row[3:2]});
    end
  end

  // The bank pick gates a whole moment word, so each bank's select is registered once per
  // slice of the word, which holds a copy to about 28 loads. An empty rank picks no bank and
  // enters the dividers as zeros.
  logic read_live_q;
  mom_en_t [NumBanks-1:0] read_pick_q;
  logic [1:0] read_pos_q;
  logic read_tag_q;
  jet_info_t read_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_live_q <= 1'b0;
    else read_live_q <= reading_q;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      read_pick_q[b] <= {MomSlices{read_rank.valid && (read_bank == BankIndexW'(b))}};
    end
    read_pos_q <= {core_row[0], core_col[0]};
    read_tag_q <= active_seq_q[$clog2(CaptureDepth)];
    read_info_q <= '{
        valid: read_rank.valid,
        et: read_rank.et,
        eta: read_rank.eta,
        phi: read_rank.phi,
        e: '0,
        e_timed: '0,
        e_prev: read_rank.e_prev,
        e_core: read_rank.e_core,
        index: count_q,
        ring: active_seq_q[RingIndexW-1:0]
    };
  end

  // Dividers
  capture_entry_t entry;
  jet_info_t calc_info_in;
  logic calc_valid;
  logic signed [JetTimeW-1:0] calc_time;
  logic [SpreadW-1:0] calc_spread;
  logic calc_s0_pos;
  jet_info_t calc_info;

  always_comb begin
    entry = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      entry.mom |= mom_gate(read_pick_q[b], bank_rdata[b].mom);
      entry.pos |= bank_rdata[b].pos & {2{read_pick_q[b][0]}};
      entry.tag |= bank_rdata[b].tag & read_pick_q[b][0];
    end
  end

  always_comb begin
    calc_info_in = read_info_q;
    calc_info_in.e = entry.mom.e;
    calc_info_in.e_timed = entry.mom.e_timed;
  end

  tsk_jettime_calc u_calc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (read_live_q),
      .s0_i    (entry.mom.s0),
      .s1_i    (entry.mom.s1),
      .s2_i    (entry.mom.s2),
      .info_i  (calc_info_in),
      .valid_o (calc_valid),
      .time_o  (calc_time),
      .spread_o(calc_spread),
      .s0_pos_o(calc_s0_pos),
      .info_o  (calc_info)
  );

  // Results by rank parity
  tjet_t result;
  logic [JetsPerCycle-1:0] result_we;
  logic [PairAddrW-1:0] result_waddr;
  logic out_active_q;
  logic [PairAddrW-1:0] out_pair_q;
  logic [RingIndexW-1:0] out_ring_q;

  always_comb begin
    result = '0;
    if (calc_info.valid) begin
      result = '{
          valid: 1'b1,
          et: calc_info.et,
          eta: calc_info.eta,
          phi: calc_info.phi,
          s0_pos: calc_s0_pos,
          time_q: calc_time,
          spread: calc_spread,
          e: calc_info.e,
          e_timed: calc_info.e_timed,
          e_prev: calc_info.e_prev,
          e_core: calc_info.e_core
      };
    end
  end

  assign result_waddr = PairAddrW'(calc_info.index >> 1);

  for (genvar k = 0; k < JetsPerCycle; k++) begin : g_result
    assign result_we[k] = calc_valid && (calc_info.index[0] == k[0]);

    tsk_ram_1r1w #(
        .Words(PairsPerCrossing),
        .Width($bits(tjet_t))
    ) u_result (
        .clk_i  (clk_i),
        .we_i   (result_we[k]),
        .waddr_i(result_waddr),
        .wdata_i(result),
        .re_i   (out_active_q),
        .raddr_i(out_pair_q),
        .rdata_o(out_jet_o[k])
    );
  end

  // Pair beats
  logic out_begin;
  logic beat_valid_q;
  logic [PairW-1:0] beat_pair_q;

  assign out_begin = calc_valid && (calc_info.index == JetIndexW'(OutStartJet));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_active_q <= 1'b0;
      out_pair_q   <= '0;
      beat_valid_q <= 1'b0;
    end else begin
      if (out_begin) begin
        out_active_q <= 1'b1;
        out_pair_q   <= '0;
      end else if (out_active_q) begin
        out_active_q <= out_pair_q != PairAddrW'(LastPair);
        out_pair_q   <= out_pair_q + 1'b1;
      end
      beat_valid_q <= out_active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_begin) out_ring_q <= calc_info.ring;
    beat_pair_q <= out_pair_q;
  end

  assign out_start_o = out_active_q && (out_pair_q == '0);
  assign out_valid_o = beat_valid_q;
  assign out_pair_o  = beat_pair_q;
  assign out_ring_o  = out_ring_q;

  // Buffer use. The last read may meet the first write of the next crossing in the same
  // slot, since a RAM read returns the old word on a same-cycle write.
  logic [Held-1:0] capture_busy;

  for (genvar h = 0; h < Held; h++) begin : g_busy
    assign capture_busy[h] = filled_q[h] || (reading_q && (read_slot_q == SlotW'(h))
        && (count_q != JetIndexW'(LastJet)));
  end

  `TSK_ASSERT_NEVER(a_capture_overrun,
                    capture_valid_i && (|capture_we_i) && capture_busy[capture_slot])
  `TSK_ASSERT_NEVER(a_capture_refill, capture_last && filled_q[capture_slot])
  `TSK_ASSERT_NEVER(a_rank_overrun, rank_valid_i && pending_q)
  `TSK_ASSERT(a_rank_seq,
              start |-> filled_seq_q[rank_slot] == (rank_valid_i ? rank_seq_i : rank_seq_q))

  // Winner pick, one bank for a valid rank and none for an empty one
  logic [NumBanks-1:0] read_pick_first;

  for (genvar b = 0; b < NumBanks; b++) begin : g_pick_first
    assign read_pick_first[b] = read_pick_q[b][0];
  end

  `TSK_ASSERT(a_read_pick, read_live_q |-> $onehot0(read_pick_first)
                           && ((|read_pick_first) == read_info_q.valid))
  `TSK_ASSERT(
      a_rank_seed,
      read_live_q && read_info_q.valid |-> (entry.pos == read_pos_q) && (entry.tag == read_tag_q))
  `TSK_ASSERT_NEVER(a_out_overlap, out_begin && out_active_q)
  `TSK_ASSERT(a_count_range, reading_q |-> count_q <= JetIndexW'(LastJet))

  // Tag, row and column of every winner read
  logic [RowW-1:0] group_row;

  assign group_row = RowW'(read_rank.tag[TagW-1:4] + 3'd1) * RowW'(RowsPerGroup);

  `TSK_ASSERT(
      a_rank_place,
      reading_q && read_rank.valid |-> (read_rank.eta >= group_row) && (read_rank.eta <= group_row + RowW'(2)) && (read_rank.eta >= RowW'(CoreLo)) && (read_rank.eta <= RowW'(CoreHi)) && (read_rank.phi >= ColW'(CoreLo)) && (read_rank.phi <= ColW'(CoreHi)))

`ifndef SYNTHESIS
  // The lane finishes its crossings in the order their ranks came, so a copy of the ranks in
  // that order gives the rank behind every result
  rank_t [RingDepth-1:0][NumJets-1:0] rank_seen_q;
  logic [RingIndexW-1:0] seen_write_q;
  logic [RingIndexW-1:0] seen_read_q;
  // The tag does not reach the result
  // verilator lint_off UNUSEDSIGNAL
  rank_t seen;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_write_q <= '0;
      seen_read_q  <= '0;
    end else begin
      if (rank_valid_i) seen_write_q <= seen_write_q + 1'b1;
      if (calc_valid && (calc_info.index == JetIndexW'(LastJet))) seen_read_q <= seen_read_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rank_valid_i) rank_seen_q[seen_write_q] <= rank_i;
  end

  assign seen = rank_seen_q[seen_read_q][calc_info.index];

  `TSK_ASSERT(
      a_result_rank,
      calc_valid && seen.valid |-> result.valid && (result.et == seen.et) && (result.eta == seen.eta) && (result.phi == seen.phi) && (result.e_prev == seen.e_prev) && (result.e_core == seen.e_core))
  `TSK_ASSERT(a_result_empty, calc_valid && !seen.valid |-> result == '0)
  `TSK_ASSERT(a_result_order, calc_valid |-> seen_read_q != seen_write_q)
`endif

endmodule
