// Jet timing widths, stage counts, buffer geometry and moment helpers
package tsk_jettime_pkg;

  import tsk_pkg::*;

  // Lanes and buffers, all indexed by low sequence bits. Ranks may arrive up to
  // 11 * CaptureDepth - 7 cycles after the first moment beat, so a depth of 4 (a power of
  // two) takes ranks up to 37 cycles late at the cost of a second set of capture banks.
  localparam int unsigned TimeLanes = 2;
  localparam int unsigned CaptureDepth = 2;
  localparam int unsigned MapDepth = 4;
  localparam int unsigned MapIndexW = $clog2(MapDepth);
  localparam int unsigned RingDepth = 8;
  localparam int unsigned RingIndexW = $clog2(RingDepth);

  // Strip and eta sums
  localparam int unsigned MaxHalf = 4;
  localparam int unsigned NumBlockSums = NumCols - MaxHalf + 1;
  localparam int unsigned NumPositions = RowsPerGroup + 2 * MaxHalf;
  localparam int unsigned FirstHeld = RowsPerGroup;
  localparam int unsigned RowIndexW = RowW + 1;

  // Capture banks hold one entry per 2 x 2 block of core towers. They are split by block
  // column and block-row parity, so the three rows finished in a cycle never share a bank.
  localparam int unsigned BlockCols = CoreSize / 2;
  localparam int unsigned BlockRows = CoreSize / 2;
  localparam int unsigned NumBanks = 2 * BlockCols;
  localparam int unsigned BankIndexW = $clog2(NumBanks);
  localparam int unsigned BankWords = (CaptureDepth / TimeLanes) * (BlockRows / 2);
  localparam int unsigned BankAddrW = $clog2(BankWords);

  // Jet arithmetic
  localparam int unsigned TimeNumW = JetS1W + 5;
  localparam int unsigned TimeDenW = JetS0W + 1;
  localparam int unsigned TimeQuoW = JetTimeW - 1;
  localparam int unsigned VarW = JetS0W + JetS2W;
  localparam int unsigned SpreadNumW = VarW + 8;
  localparam int unsigned SpreadDenW = 2 * JetS0W;
  localparam int unsigned SpreadQuoW = 2 * SpreadW + 1;
  localparam int unsigned RootInW = 2 * SpreadW;

  // Stages from the capture read data to the result. The time divider starts three stages
  // after the read data.
  localparam int unsigned FrontStages = 7;
  localparam int unsigned CalcLatency = FrontStages + SpreadQuoW + SpreadW;
  localparam int unsigned TimeDelay = CalcLatency - 3 - TimeQuoW;

  // Rank slot whose result starts the output beats, so that every pair is ready in time
  localparam int unsigned OutStartJet = NumJets / 2;
  localparam int unsigned JetIndexW = $clog2(NumJets);
  localparam int unsigned PairW = 3;

  typedef jet_mom_t [CoreSize-1:0] mom_row_t;
  typedef logic signed [RowIndexW-1:0] row_index_t;

  // Moment beat as it moves down the sums
  typedef struct packed {
    logic [2:0] group;
    win_e window;
    seq_t seq;
  } beat_t;

  // Every window select gates whole moment words and is registered once per slice of the
  // word, which holds a copy to about 28 gate loads. The done selects sit at the end of the
  // eta sums, on the longest path of their stage, and take twice as many slices.
  localparam int unsigned MomW = $bits(jet_mom_t);
  localparam int unsigned MomSlices = 5;
  localparam int unsigned DoneSlices = 2 * MomSlices;
  localparam int unsigned MomSliceW = (MomW + MomSlices - 1) / MomSlices;
  localparam int unsigned DoneSliceW = (MomW + DoneSlices - 1) / DoneSlices;

  typedef logic [MomSlices-1:0] mom_en_t;
  typedef logic [DoneSlices-1:0] done_en_t;

  // Window decode of a strip beat for one core column. An eta term of beat row j at a distance
  // of d rows is taken when reach[j][d] is set, with j = RowsPerGroup for the sum carried
  // down, and done[s] picks the row finished in place s by a one-hot select.
  typedef struct packed {
    mom_en_t [RowsPerGroup:0][MaxHalf:2] reach;
    done_en_t [RowsPerGroup-1:0][3:0] done;
  } window_ctl_t;

  // Captured window sums of one seed, with its place in the block and a crossing tag
  typedef struct packed {
    logic tag;
    logic [1:0] pos;
    jet_mom_t mom;
  } capture_entry_t;

  // Rank fields and sums that ride along with a jet through the dividers
  typedef struct packed {
    logic valid;
    logic [JetEtW-1:0] et;
    row_t eta;
    col_t phi;
    logic [JetEW-1:0] e;
    logic [JetEW-1:0] e_timed;
    logic [JetEtW-1:0] e_prev;
    logic [CoreEW-1:0] e_core;
    logic [JetIndexW-1:0] index;
    logic [RingIndexW-1:0] ring;
  } jet_info_t;

  // Window sums wrap at the jet widths. The true sums fit them, so the wrapped partial
  // sums give exact results and need no wider carry.
  function automatic jet_mom_t widen(input tower_mom_t m);
    jet_mom_t w;
    w.s0 = JetS0W'(m.s0);
    w.s1 = JetS1W'(m.s1);
    w.s2 = JetS2W'(m.s2);
    w.e = JetEW'(m.e);
    w.e_timed = JetEW'(m.e_timed);
    return w;
  endfunction

  // Mask of a moment word that repeats enable s over bits s * width to (s + 1) * width - 1
  function automatic logic [MomW-1:0] slice_mask(input done_en_t en, input int unsigned width);
    logic [MomW-1:0] mask;
    mask = '0;
    for (int unsigned s = 0; s < DoneSlices; s++) begin
      for (int unsigned b = s * width; b < (s + 1) * width && b < MomW; b++) begin
        mask[b] = en[s];
      end
    end
    return mask;
  endfunction

  // A moment word, each slice zero where its copy of the enable is clear
  function automatic jet_mom_t mom_gate(input mom_en_t en, input jet_mom_t m);
    return m & slice_mask(DoneSlices'(en), MomSliceW);
  endfunction

  function automatic jet_mom_t done_gate(input done_en_t en, input jet_mom_t m);
    return m & slice_mask(en, DoneSliceW);
  endfunction

  // One of four moment sums by a one-hot select, as an AND-OR
  function automatic jet_mom_t mom_pick(input mom_en_t [3:0] sel, input jet_mom_t a,
                                        input jet_mom_t b, input jet_mom_t c, input jet_mom_t d);
    return mom_gate(sel[0], a) | mom_gate(sel[1], b) | mom_gate(sel[2], c) | mom_gate(sel[3], d);
  endfunction

  function automatic jet_mom_t done_pick(input done_en_t [3:0] sel, input jet_mom_t a,
                                         input jet_mom_t b, input jet_mom_t c, input jet_mom_t d);
    return done_gate(sel[0], a) | done_gate(sel[1], b) | done_gate(sel[2], c) |
        done_gate(sel[3], d);
  endfunction

  // The odd or the even column's moment word of a 2 x 2 block, by a select copied per slice
  function automatic jet_mom_t seed_pick(input mom_en_t odd, input jet_mom_t odd_mom,
                                         input jet_mom_t even_mom);
    logic [MomW-1:0] mask;
    mask = slice_mask(DoneSlices'(odd), MomSliceW);
    return (odd_mom & mask) | (even_mom & ~mask);
  endfunction

endpackage
