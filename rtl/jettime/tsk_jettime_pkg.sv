// Jet timing widths, stage counts, buffer geometry and window sums
package tsk_jettime_pkg;

  import tsk_pkg::*;

  // Lanes and buffers, all indexed by low sequence bits. Ranks may arrive up to
  // 11 * CaptureDepth - 8 cycles after the first moment beat, so a depth of 4 (a power of
  // two) takes ranks up to 36 cycles late at the cost of a second set of capture banks.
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

  // Stages from the capture read data to the result
  localparam int unsigned FrontStages = 6;
  localparam int unsigned CalcLatency = FrontStages + SpreadQuoW + SpreadW;
  localparam int unsigned TimeDelay = CalcLatency - 1 - TimeQuoW;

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
    logic [JetIndexW-1:0] index;
    logic [RingIndexW-1:0] ring;
  } jet_info_t;

  // Sums of three or four operands are carry-save rows and one carry-propagate add, which
  // keeps a four-operand stage well below the delay of a 16 x 16 multiply. These functions
  // are the same sum as tsk_add4, kept here because the window sums are functions too.
  typedef logic [JetS2W-1:0] sum_t;

  typedef struct packed {
    sum_t part;
    sum_t carry;
  } carry_save_t;

  function automatic carry_save_t carry_save(input sum_t a, input sum_t b, input sum_t c,
                                             input sum_t d);
    carry_save_t row;
    sum_t s;
    sum_t k;
    s = a ^ b ^ c;
    k = ((a & b) | (a & c) | (b & c)) << 1;
    row.part = s ^ k ^ d;
    row.carry = ((s & k) | (s & d) | (k & d)) << 1;
    return row;
  endfunction

  // The window sums take the carry-propagate add in halves, the upper half formed for both
  // carries in
  localparam int unsigned SumLowW = JetS2W / 2;
  localparam int unsigned SumHighW = JetS2W - SumLowW;

  function automatic sum_t add2(input sum_t a, input sum_t b);
    logic [SumLowW:0] low;
    logic [SumHighW-1:0] high;
    logic [SumHighW-1:0] high_carry;
    low = (SumLowW + 1)'(a[SumLowW-1:0]) + (SumLowW + 1)'(b[SumLowW-1:0]);
    high = a[JetS2W-1:SumLowW] + b[JetS2W-1:SumLowW];
    high_carry = a[JetS2W-1:SumLowW] + b[JetS2W-1:SumLowW] + 1'b1;
    return {low[SumLowW] ? high_carry : high, low[SumLowW-1:0]};
  endfunction

  function automatic sum_t add3(input sum_t a, input sum_t b, input sum_t c);
    sum_t s;
    sum_t k;
    s = a ^ b ^ c;
    k = ((a & b) | (a & c) | (b & c)) << 1;
    return add2(s, k);
  endfunction

  function automatic sum_t add4(input sum_t a, input sum_t b, input sum_t c, input sum_t d);
    carry_save_t row;
    row = carry_save(a, b, c, d);
    return add2(row.part, row.carry);
  endfunction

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

  // One of four moment sums by a one-hot select, as an AND-OR
  function automatic jet_mom_t mom_pick(input logic [3:0] sel, input jet_mom_t a, input jet_mom_t b,
                                        input jet_mom_t c, input jet_mom_t d);
    return ({$bits(jet_mom_t) {sel[0]}} & a) | ({$bits(jet_mom_t) {sel[1]}} & b) |
        ({$bits(jet_mom_t) {sel[2]}} & c) | ({$bits(jet_mom_t) {sel[3]}} & d);
  endfunction

  function automatic jet_mom_t mom_add3(input jet_mom_t a, input jet_mom_t b, input jet_mom_t c);
    jet_mom_t r;
    r.s0 = JetS0W'(add3(sum_t'(a.s0), sum_t'(b.s0), sum_t'(c.s0)));
    r.s1 = JetS1W'(add3(sum_t'(a.s1), sum_t'(b.s1), sum_t'(c.s1)));
    r.s2 = add3(a.s2, b.s2, c.s2);
    r.e = JetEW'(add3(sum_t'(a.e), sum_t'(b.e), sum_t'(c.e)));
    r.e_timed = JetEW'(add3(sum_t'(a.e_timed), sum_t'(b.e_timed), sum_t'(c.e_timed)));
    return r;
  endfunction

  function automatic jet_mom_t mom_add4(input jet_mom_t a, input jet_mom_t b, input jet_mom_t c,
                                        input jet_mom_t d);
    jet_mom_t r;
    r.s0 = JetS0W'(add4(sum_t'(a.s0), sum_t'(b.s0), sum_t'(c.s0), sum_t'(d.s0)));
    r.s1 = JetS1W'(add4(sum_t'(a.s1), sum_t'(b.s1), sum_t'(c.s1), sum_t'(d.s1)));
    r.s2 = add4(a.s2, b.s2, c.s2, d.s2);
    r.e = JetEW'(add4(sum_t'(a.e), sum_t'(b.e), sum_t'(c.e), sum_t'(d.e)));
    r.e_timed =
        JetEW'(add4(sum_t'(a.e_timed), sum_t'(b.e_timed), sum_t'(c.e_timed), sum_t'(d.e_timed)));
    return r;
  endfunction

endpackage
