// Jet timing against a reference built from the specification's window sums and formulas
module tb_jettime;
  import tsk_pkg::*;
  import tsk_jettime_pkg::*;

  localparam int unsigned Seed = 7;
  localparam longint unsigned WatchdogCycles = 60_000;
  localparam int unsigned MaxCrossings = 512;
  localparam int unsigned CalcCases = 6000;
  localparam int unsigned RootCases = 3000;
  localparam int unsigned DivCases = 3000;
  localparam int unsigned PhaseGap = 400;

  // Rank beat after moment beat 0: as the sorter and accumulator give it, and the latest
  // that the capture depth allows
  localparam int unsigned UpstreamRankDelay = 5;
  localparam int unsigned MaxRankDelay = CyclesPerCrossing * CaptureDepth - 7;

  typedef logic signed [127:0] wide_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 40) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  initial begin
    void'($urandom(Seed));
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  end

  initial begin
    wait (cycle == WatchdogCycles);
    $fatal(1, "watchdog: %0d cycles, %0d passed, %0d failed", cycle, passed, failed);
  end

  // Random helpers
  function automatic longint rand_range(input longint lo, input longint hi);
    longint unsigned span;
    longint unsigned r;
    span = longint'(hi - lo) + 1;
    r = {32'($urandom()), 32'($urandom())};
    return lo + longint'(r % span);
  endfunction

  // E_prev of a seed, often at the ends of its 17 bits or past 16
  function automatic logic [JetEtW-1:0] rand_e_prev();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return '1;
      2: return JetEtW'($urandom_range(65536, 82863));
      3: return JetEtW'(65535);
      default: return JetEtW'($urandom());
    endcase
  endfunction

  // E_core of a seed, often at the ends of its 15 bits or at the largest core sum
  function automatic logic [CoreEW-1:0] rand_e_core();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return '1;
      2: return CoreEW'(25575);
      3: return CoreEW'($urandom_range(16384, 32767));
      default: return CoreEW'($urandom());
    endcase
  endfunction

  // Reference arithmetic from the specification
  function automatic longint ref_time(input longint s0, input longint s1);
    longint num;
    longint den;
    longint q;
    if (s0 == 0) return 0;
    num = 32 * s1 + s0;
    den = 2 * s0;
    q   = num / den;
    if (q * den > num) q = q - 1;
    return q;
  endfunction

  function automatic wide_t isqrt(input wide_t x);
    wide_t lo;
    wide_t hi;
    wide_t mid;
    lo = 0;
    hi = wide_t'(1) << 40;
    while (lo < hi) begin
      mid = (lo + hi + 1) >>> 1;
      if (mid * mid <= x) lo = mid;
      else hi = mid - 1;
    end
    return lo;
  endfunction

  function automatic wide_t ref_quotient(input longint s0, input longint s1, input longint s2);
    wide_t v;
    v = wide_t'(s0) * wide_t'(s2) - wide_t'(s1) * wide_t'(s1);
    return (v * 256) / (wide_t'(s0) * wide_t'(s0));
  endfunction

  function automatic longint ref_spread(input longint s0, input longint s1, input longint s2);
    if (s0 == 0) return 0;
    return longint'(isqrt(ref_quotient(s0, s1, s2)));
  endfunction

  // ------------------------------------------------------------------------------------
  // Time and spread of single jets
  // ------------------------------------------------------------------------------------
  logic calc_valid = 1'b0;
  logic [JetS0W-1:0] calc_s0 = '0;
  logic signed [JetS1W-1:0] calc_s1 = '0;
  logic [JetS2W-1:0] calc_s2 = '0;
  jet_info_t calc_info = '0;
  logic calc_out_valid;
  logic signed [JetTimeW-1:0] calc_time;
  logic [SpreadW-1:0] calc_spread;
  logic calc_s0_pos;
  jet_info_t calc_out_info;

  tsk_jettime_calc u_calc (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (calc_valid),
      .s0_i    (calc_s0),
      .s1_i    (calc_s1),
      .s2_i    (calc_s2),
      .info_i  (calc_info),
      .valid_o (calc_out_valid),
      .time_o  (calc_time),
      .spread_o(calc_spread),
      .s0_pos_o(calc_s0_pos),
      .info_o  (calc_out_info)
  );

  typedef struct {
    longint s0;
    longint s1;
    longint s2;
    longint t;
    longint spread;
    longint want_t;
    longint want_spread;
    longint e_prev;
    longint e_core;
    string  what;
  } calc_case_t;

  calc_case_t calc_cases[$];
  calc_case_t calc_expect[$];
  bit calc_done = 1'b0;

  function automatic void add_calc(input longint s0, input longint s1, input longint s2,
                                   input string what, input longint want_t = -1_000_000,
                                   input longint want_spread = -1);
    calc_case_t c;
    c.s0 = s0;
    c.s1 = s1;
    c.s2 = s2;
    c.t = ref_time(s0, s1);
    c.spread = ref_spread(s0, s1, s2);
    c.want_t = want_t;
    c.want_spread = want_spread;
    c.what = what;
    calc_cases.push_back(c);
  endfunction

  function automatic void add_cells(input longint w[], input longint t[], input string what,
                                    input longint want_t = -1_000_000,
                                    input longint want_spread = -1);
    longint s0;
    longint s1;
    longint s2;
    s0 = 0;
    s1 = 0;
    s2 = 0;
    foreach (w[i]) begin
      s0 += w[i];
      s1 += w[i] * t[i];
      s2 += w[i] * t[i] * t[i];
    end
    add_calc(s0, s1, s2, what, want_t, want_spread);
  endfunction

  // Random S0, S1 and S2 of the full ranges: the mean stays inside the time range and the
  // spread inside 16 bits, as cells of the time range give
  function automatic void add_random_full();
    longint s0;
    longint s1;
    longint s2;
    wide_t base;
    wide_t room;
    wide_t k;
    int unsigned bits;
    bits = $urandom_range(JetS0W, 1);
    s0   = rand_range(longint'(1) << (bits - 1), (longint'(1) << bits) - 1);
    s1   = rand_range(-4096 * s0, 4095 * s0);
    if (s1 >= (longint'(1) << (JetS1W - 1))) s1 = (longint'(1) << (JetS1W - 1)) - 1;
    base = (wide_t'(s1) * wide_t'(s1) + wide_t'(s0) - 1) / wide_t'(s0);
    room = wide_t'(s0) * (wide_t'(1) << 24) - 2;
    if (base + room >= (wide_t'(1) << JetS2W)) room = (wide_t'(1) << JetS2W) - 1 - base;
    bits = $urandom_range(64, 0);
    k = wide_t'({32'($urandom()), 32'($urandom())}) >> (64 - bits);
    if (k > room) k = room;
    s2 = longint'(base + k);
    add_calc(s0, s1, s2, "random full range");
  endfunction

  function automatic void add_random_cells(input int unsigned n);
    longint w[];
    longint t[];
    w = new[n];
    t = new[n];
    foreach (w[i]) begin
      w[i] = rand_range(1, 65535);
      t[i] = rand_range(-4096, 4095);
    end
    add_cells(w, t, "random cells");
  endfunction

  function automatic void build_calc_cases();
    longint s0;
    longint k;
    // Three equal-weight cells close together, far from zero
    for (int unsigned i = 0; i < 3; i++) begin
      longint w;
      w = (i == 0) ? 1 : (i == 1) ? 777 : 65535;
      add_cells('{w, w, w}, '{1000, 1000, 1001}, "cells 1000, 1000, 1001", 16005, 7);
      add_cells('{w, w, w}, '{1000, 1001, 1001}, "cells 1000, 1001, 1001", 16011, 7);
      add_cells('{w, w, w}, '{-4000, -4000, -3999}, "cells -4000, -4000, -3999", -63995, 7);
      add_cells('{w, w, w}, '{-4000, -3999, -3999}, "cells -4000, -3999, -3999", -63989, 7);
    end
    // Exact halves round up, for either sign
    for (int unsigned i = 0; i < 200; i++) begin
      longint u;
      u  = rand_range(1, 2000);
      s0 = 32 * u;
      k  = rand_range(0, 4095);
      add_calc(s0, (2 * k + 1) * u, ((2 * k + 1) * u) * ((2 * k + 1) * u) / s0 + 1, "tie, positive",
               k + 1);
      add_calc(s0, -(2 * k + 1) * u, ((2 * k + 1) * u) * ((2 * k + 1) * u) / s0 + 1,
               "tie, negative", -k);
    end
    // S0 = 1, one cell of weight one
    add_calc(1, -4096, 4096 * 4096, "S0 = 1 at -4096", -65536, 0);
    add_calc(1, 4095, 4095 * 4095, "S0 = 1 at 4095", 65520, 0);
    for (int unsigned i = 0; i < 100; i++) begin
      k = rand_range(-4096, 4095);
      add_calc(1, k, k * k, "S0 = 1", 16 * k, 0);
    end
    // One timed cell
    for (int unsigned i = 0; i < 100; i++) begin
      longint w;
      w = rand_range(1, 65535);
      k = rand_range(-4096, 4095);
      add_calc(w, w * k, w * k * k, "one timed cell", 16 * k, 0);
    end
    // Widest operands
    s0 = (longint'(1) << JetS0W) - 1;
    add_calc(s0, -4096 * s0, (longint'(1) << JetS2W) - 1, "widest, early");
    add_calc(s0, 4095 * s0, (longint'(1) << JetS2W) - 1, "widest, late");
    add_calc(s0, 0, s0 * 4095 * 4096, "widest, centred");
    add_calc(s0, -(longint'(1) << (JetS1W - 1)) / 2, (longint'(1) << JetS2W) - 1, "wide S1");
    for (int unsigned i = 0; i < 45; i++) begin
      longint w[];
      longint t[];
      w = new[45];
      t = new[45];
      foreach (w[c]) begin
        w[c] = 65535;
        t[c] = (c <= i) ? -4096 : 4095;
      end
      add_cells(w, t, "45 full cells at the time limits");
    end
    // No timed cell
    add_calc(0, 0, 0, "S0 = 0", 0, 0);
    // Random
    for (int unsigned i = 0; i < CalcCases / 2; i++) add_random_full();
    for (int unsigned i = 0; i < CalcCases / 2; i++) add_random_cells($urandom_range(45, 1));
  endfunction

  initial begin : calc_driver
    build_calc_cases();
    wait (rst_n);
    foreach (calc_cases[i]) begin
      @(negedge clk);
      calc_valid = 1'b1;
      calc_s0 = JetS0W'(calc_cases[i].s0);
      calc_s1 = JetS1W'(calc_cases[i].s1);
      calc_s2 = JetS2W'(calc_cases[i].s2);
      calc_info = '0;
      calc_info.valid = 1'b1;
      calc_info.et = JetEtW'(i);
      calc_info.e_prev = rand_e_prev();
      calc_cases[i].e_prev = longint'(calc_info.e_prev);
      calc_info.e_core = rand_e_core();
      calc_cases[i].e_core = longint'(calc_info.e_core);
      calc_expect.push_back(calc_cases[i]);
      if ($urandom_range(3) == 0) begin
        @(negedge clk);
        calc_valid = 1'b0;
      end
    end
    @(negedge clk);
    calc_valid = 1'b0;
  end

  initial begin : calc_monitor
    int unsigned seen;
    seen = 0;
    wait (rst_n);
    while (seen < calc_cases.size() || calc_cases.size() == 0) begin
      @(negedge clk);
      if (calc_out_valid) begin
        calc_case_t c;
        c = calc_expect.pop_front();
        check(calc_out_info.et == JetEtW'(seen), $sformatf("calc order: jet %0d", seen));
        check(calc_out_info.e_prev == JetEtW'(c.e_prev), $sformatf(
              "calc jet %0d: E_prev %0d, expected %0d", seen, calc_out_info.e_prev, c.e_prev));
        check(calc_out_info.e_core == CoreEW'(c.e_core), $sformatf(
              "calc jet %0d: E_core %0d, expected %0d", seen, calc_out_info.e_core, c.e_core));
        check(
            calc_time == JetTimeW'(c.t) && calc_spread == SpreadW'(c.spread)
              && calc_s0_pos == (c.s0 != 0),
            $sformatf(
            "%s: S0 %0d S1 %0d S2 %0d gave time %0d spread %0d, expected %0d %0d",
            c.what,
            c.s0,
            c.s1,
            c.s2,
            calc_time,
            calc_spread,
            c.t,
            c.spread
            ));
        if (c.want_t != -1_000_000) begin
          check(c.t == c.want_t, $sformatf(
                "%s: reference time %0d, expected %0d", c.what, c.t, c.want_t));
        end
        if (c.want_spread >= 0) begin
          check(c.spread == c.want_spread, $sformatf(
                "%s: reference spread %0d, expected %0d", c.what, c.spread, c.want_spread));
        end
        seen++;
      end
    end
    calc_done = 1'b1;
  end

  // ------------------------------------------------------------------------------------
  // Square root and spread divider on their own
  // ------------------------------------------------------------------------------------
  logic root_valid = 1'b0;
  logic [RootInW-1:0] root_in = '0;
  logic [31:0] root_tag = '0;
  logic root_out_valid;
  logic [SpreadW-1:0] root_out;
  logic [31:0] root_out_tag;
  bit root_done = 1'b0;
  longint unsigned root_cases[$];

  tsk_jettime_sqrt #(
      .InW     (RootInW),
      .PayloadW(32)
  ) u_sqrt (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .valid_i   (root_valid),
      .radicand_i(root_in),
      .payload_i (root_tag),
      .valid_o   (root_out_valid),
      .root_o    (root_out),
      .payload_o (root_out_tag)
  );

  initial begin : root_driver
    for (longint unsigned x = 0; x < 70; x++) root_cases.push_back(x);
    root_cases.push_back(64'hFFFF_FFFF);
    root_cases.push_back(64'hFFFE_0001);
    root_cases.push_back(64'hFFFE_0000);
    for (int unsigned i = 0; i < RootCases; i++) begin
      longint unsigned y;
      y = $urandom_range(65535);
      root_cases.push_back(y * y);
      if (y > 0) root_cases.push_back(y * y - 1);
      root_cases.push_back(64'($urandom()));
    end
    wait (rst_n);
    foreach (root_cases[i]) begin
      @(negedge clk);
      root_valid = 1'b1;
      root_in = RootInW'(root_cases[i]);
      root_tag = 32'(i);
    end
    @(negedge clk);
    root_valid = 1'b0;
  end

  initial begin : root_monitor
    int unsigned seen;
    seen = 0;
    wait (rst_n);
    while (seen < root_cases.size() || root_cases.size() == 0) begin
      @(negedge clk);
      if (root_out_valid) begin
        longint unsigned x;
        x = root_cases[seen];
        check(root_out_tag == 32'(seen) && root_out == SpreadW'(isqrt(wide_t'(x))), $sformatf(
              "sqrt of %0d gave %0d", x, root_out));
        seen++;
      end
    end
    root_done = 1'b1;
  end

  logic div_valid = 1'b0;
  logic [SpreadNumW-1:0] div_num = '0;
  logic [SpreadDenW-1:0] div_den = '0;
  logic [31:0] div_tag = '0;
  logic div_out_valid;
  logic [SpreadQuoW-1:0] div_quo;
  logic [31:0] div_out_tag;
  bit div_done = 1'b0;
  wide_t div_quo_want[$];

  tsk_jettime_div #(
      .NumW    (SpreadNumW),
      .DenW    (SpreadDenW),
      .QuoW    (SpreadQuoW),
      .PayloadW(32)
  ) u_div (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (div_valid),
      .num_i    (div_num),
      .den_i    (div_den),
      .payload_i(div_tag),
      .valid_o  (div_out_valid),
      .quo_o    (div_quo),
      .payload_o(div_out_tag)
  );

  // Dividends are built as q * d + r, so the expected quotient needs no division
  initial begin : div_driver
    wait (rst_n);
    for (int unsigned i = 0; i < DivCases; i++) begin
      wide_t d;
      wide_t q;
      wide_t r;
      int unsigned bits;
      bits = $urandom_range(SpreadDenW, 1);
      d = wide_t'(rand_range(longint'(1) << (bits - 1), (longint'(1) << bits) - 1));
      case ($urandom_range(
          3
      ))
        0: q = (wide_t'(1) << SpreadQuoW) - 1;
        1: q = 0;
        default: q = wide_t'(rand_range(0, (longint'(1) << SpreadQuoW) - 1));
      endcase
      case ($urandom_range(
          3
      ))
        0: r = d - 1;
        1: r = 0;
        default: r = wide_t'(rand_range(0, longint'(d) - 1));
      endcase
      if (q * d + r >= (wide_t'(1) << SpreadNumW)) q = ((wide_t'(1) << SpreadNumW) - 1 - r) / d;
      @(negedge clk);
      div_valid = 1'b1;
      div_num   = SpreadNumW'(q * d + r);
      div_den   = SpreadDenW'(d);
      div_tag   = 32'(i);
      div_quo_want.push_back(q);
    end
    @(negedge clk);
    div_valid = 1'b0;
  end

  initial begin : div_monitor
    int unsigned seen;
    seen = 0;
    wait (rst_n);
    while (seen < DivCases) begin
      @(negedge clk);
      if (div_out_valid) begin
        wide_t q;
        q = div_quo_want.pop_front();
        check(div_out_tag == 32'(seen) && div_quo == SpreadQuoW'(q), $sformatf(
              "divider case %0d gave %0d, expected %0d", seen, div_quo, q));
        seen++;
      end
    end
    div_done = 1'b1;
  end

  // ------------------------------------------------------------------------------------
  // Whole unit
  // ------------------------------------------------------------------------------------
  logic mom_valid = 1'b0;
  logic [2:0] mom_group = '0;
  mom_rows_t mom_rows = '0;
  ctx_t mom_ctx = '0;
  logic cand_valid = 1'b0;
  logic [2:0] cand_group = '0;
  cand_t [SlotsPerGroup-1:0] cand = '0;
  ctx_t cand_ctx = '0;
  logic rank_valid = 1'b0;
  rank_t [NumJets-1:0] rank = '0;
  logic [SeedCountW-1:0] seed_count = '0;
  ctx_t rank_ctx = '0;
  cfg_t [1:0] cfg = '0;
  logic tjet_valid;
  logic [2:0] tjet_pair;
  tjet_t [JetsPerCycle-1:0] tjet;
  logic [SeedCountW-1:0] tjet_seed_count;
  ctx_t tjet_ctx;

  tsk_jettime u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .mom_valid_i (mom_valid),
      .mom_group_i (mom_group),
      .mom_rows_i  (mom_rows),
      .mom_ctx_i   (mom_ctx),
      .cand_valid_i(cand_valid),
      .cand_group_i(cand_group),
      .cand_i      (cand),
      .cand_ctx_i  (cand_ctx),
      .rank_valid_i(rank_valid),
      .rank_i      (rank),
      .seed_count_i(seed_count),
      .rank_ctx_i  (rank_ctx),
      .cfg_i       (cfg),
      .tjet_valid_o(tjet_valid),
      .tjet_pair_o (tjet_pair),
      .tjet_o      (tjet),
      .seed_count_o(tjet_seed_count),
      .tjet_ctx_o  (tjet_ctx)
  );

  typedef enum int {
    GenRandom,
    GenDense,
    GenFew,
    GenNone,
    GenCoreTop,
    GenWide
  } gen_e;

  // Crossings, as generated
  int unsigned num_xings = 0;
  ctx_t xing_ctx[MaxCrossings];
  int unsigned xing_window[MaxCrossings];
  longint unsigned xing_mom0[MaxCrossings];
  tower_mom_t xing_tower[MaxCrossings][NumRows][NumCols];
  cand_t [SlotsPerGroup-1:0] xing_cand[MaxCrossings][CandGroups];
  rank_t [NumJets-1:0] xing_rank[MaxCrossings];
  logic [SeedCountW-1:0] xing_seeds[MaxCrossings];
  tjet_t xing_expect[MaxCrossings][NumJets];

  // Stimulus by cycle
  int mom_at[longint unsigned];
  int cand_at[longint unsigned];
  int rank_at[longint unsigned];
  int cfg_at[longint unsigned];
  win_e phase_window[$][2];
  int unsigned phase_latency[$];

  // Seed positions of the previous crossing, for crossings that reuse them
  int unsigned keep_rows[$];
  int unsigned keep_cols[$];

  function automatic void make_towers(input int unsigned x, input gen_e gen);
    longint s0[NumRows][NumCols];
    longint s1[NumRows][NumCols];
    longint s2[NumRows][NumCols];
    longint e [NumRows][NumCols];
    longint et[NumRows][NumCols];
    for (int unsigned r = 0; r < NumRows; r++) begin
      for (int unsigned c = 0; c < NumCols; c++) begin
        s0[r][c] = 0;
        s1[r][c] = 0;
        s2[r][c] = 0;
        e[r][c]  = 0;
        et[r][c] = 0;
      end
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      int unsigned cells;
      cells = (gen == GenWide) ? CellsPerFrame : $urandom_range(CellsPerFrame);
      for (int unsigned k = 0; k < cells; k++) begin
        int unsigned tower;
        int unsigned r;
        int unsigned c;
        longint w;
        longint t;
        longint en;
        tower = (gen == GenWide) ? 5 : $urandom_range(TowersPerLane - 1);
        r = lane_first_row(l) + tower / 4;
        c = lane_first_col(l) + tower % 4;
        if (gen == GenWide) begin
          w  = 65535;
          t  = ($urandom_range(1) == 0) ? -4096 : 4095;
          en = 4095;
        end else begin
          w  = ($urandom_range(5) == 0) ? 0 : rand_range(1, 65535);
          t  = rand_range(-4096, 4095);
          en = rand_range(0, 4095);
        end
        s0[r][c] += w;
        s1[r][c] += w * t;
        s2[r][c] += w * t * t;
        e[r][c] += en;
        if (w > 0) et[r][c] += en;
      end
    end
    for (int unsigned r = 0; r < NumRows; r++) begin
      for (int unsigned c = 0; c < NumCols; c++) begin
        xing_tower[x][r][c] = '{
            s0: TowS0W'(s0[r][c]),
            s1: TowS1W'(s1[r][c]),
            s2: TowS2W'(s2[r][c]),
            e: TowEW'(e[r][c]),
            e_timed: TowEW'(et[r][c])
        };
      end
    end
  endfunction

  // Seeds at least h + 1 apart in both directions, as the seed rule gives
  function automatic void make_seeds(input int unsigned x, input gen_e gen, input int unsigned half,
                                     ref int unsigned rows[$], ref int unsigned cols[$]);
    int unsigned order  [$];
    int unsigned target;
    rows = {};
    cols = {};
    if (gen == GenCoreTop && keep_rows.size() > 0 && $urandom_range(3) != 0) begin
      rows = keep_rows;
      cols = keep_cols;
    end else if (gen == GenDense && half == 1) begin
      for (int unsigned r = CoreLo; r <= CoreHi; r += 2) begin
        for (int unsigned c = CoreLo; c <= CoreHi; c += 2) begin
          rows.push_back(r);
          cols.push_back(c);
        end
      end
    end else begin
      case (gen)
        GenNone: target = 0;
        GenFew: target = $urandom_range(NumJets - 1);
        GenDense, GenCoreTop: target = 64;
        default: target = $urandom_range(64);
      endcase
      for (int unsigned p = 0; p < CoreSize * CoreSize; p++) order.push_back(p);
      order.shuffle();
      foreach (order[i]) begin
        int unsigned r;
        int unsigned c;
        bit ok;
        r = CoreLo + order[i] / CoreSize;
        c = CoreLo + order[i] % CoreSize;
        if (gen == GenCoreTop && r > CoreLo + 1) continue;
        ok = rows.size() < target;
        foreach (rows[k]) begin
          if ((rows[k] + half >= r) && (r + half >= rows[k]) && (cols[k] + half >= c)
              && (c + half >= cols[k])) begin
            ok = 1'b0;
          end
        end
        if (ok) begin
          rows.push_back(r);
          cols.push_back(c);
        end
      end
    end
  endfunction

  function automatic tjet_t expect_jet(input int unsigned x, input rank_t rk);
    longint s0;
    longint s1;
    longint s2;
    longint e;
    longint et;
    int half;
    tjet_t j;
    if (!rk.valid) return '0;
    half = xing_window[x] + 1;
    s0 = 0;
    s1 = 0;
    s2 = 0;
    e = 0;
    et = 0;
    for (int r = int'(rk.eta) - half; r <= int'(rk.eta) + half; r++) begin
      for (int c = int'(rk.phi) - half; c <= int'(rk.phi) + half; c++) begin
        s0 += longint'(xing_tower[x][r][c].s0);
        s1 += longint'(xing_tower[x][r][c].s1);
        s2 += longint'(xing_tower[x][r][c].s2);
        e += longint'(xing_tower[x][r][c].e);
        et += longint'(xing_tower[x][r][c].e_timed);
      end
    end
    j.valid = 1'b1;
    j.et = rk.et;
    j.eta = rk.eta;
    j.phi = rk.phi;
    j.s0_pos = s0 > 0;
    j.time_q = JetTimeW'(ref_time(s0, s1));
    j.spread = SpreadW'(ref_spread(s0, s1, s2));
    j.e = JetEW'(e);
    j.e_timed = JetEW'(et);
    j.e_prev = rk.e_prev;
    j.e_core = rk.e_core;
    return j;
  endfunction

  // One crossing: towers, seeds, candidate beats, ranks and the expected jets
  function automatic void make_crossing(input int unsigned x, input gen_e gen, input bit bank,
                                        input int unsigned window, input longint unsigned mom0,
                                        input int rank_delay);
    int unsigned rows[$];
    int unsigned cols[$];
    longint unsigned et[$];
    logic [JetEtW-1:0] e_prev[$];
    logic [CoreEW-1:0] e_core[$];
    int unsigned tag[$];
    int unsigned slot_count[CandGroups];
    int unsigned raster[$];

    xing_window[x] = window;
    xing_mom0[x] = mom0;
    xing_ctx[x] = ctx_t'({$urandom(), $urandom(), $urandom()});
    xing_ctx[x].seq = seq_t'(x + 100);
    xing_ctx[x].bank = bank;
    make_towers(x, gen);
    make_seeds(x, gen, window + 1, rows, cols);
    if (gen == GenCoreTop) begin
      keep_rows = rows;
      keep_cols = cols;
    end

    // Candidate slots in raster order
    foreach (slot_count[g]) slot_count[g] = 0;
    for (int unsigned g = 0; g < CandGroups; g++) xing_cand[x][g] = '0;
    for (int unsigned p = 0; p < NumTowers; p++) begin
      foreach (rows[k]) begin
        if (rows[k] * NumCols + cols[k] == p) begin
          int unsigned g;
          g = rows[k] / RowsPerGroup - FirstCandGroup;
          if (slot_count[g] >= SlotsPerGroup) $fatal(1, "generator: group %0d overfull", g);
          et.push_back(($urandom_range(4) == 0) ? 64'(1000) : 64'($urandom_range(131071)));
          e_prev.push_back(rand_e_prev());
          e_core.push_back(rand_e_core());
          xing_cand[x][g][slot_count[g]] = '{
              valid: 1'b1,
              et: JetEtW'(et[$]),
              eta: RowW'(rows[k]),
              phi: ColW'(cols[k]),
              e_prev: e_prev[$],
              e_core: e_core[$]
          };
          tag.push_back(SlotsPerGroup * g + slot_count[g]);
          raster.push_back(p);
          slot_count[g]++;
        end
      end
    end

    // Ranks: jet ET down, then raster index up
    xing_rank[x]  = '0;
    xing_seeds[x] = SeedCountW'(et.size());
    for (int unsigned n = 0; n < NumJets && n < et.size(); n++) begin
      int unsigned best;
      best = 0;
      foreach (et[k]) begin
        if (et[k] > et[best] || (et[k] == et[best] && raster[k] < raster[best])) best = k;
      end
      xing_rank[x][n] = '{
          valid: 1'b1,
          tag: TagW'(tag[best]),
          et: JetEtW'(et[best]),
          eta: RowW'(raster[best] / NumCols),
          phi: ColW'(raster[best] % NumCols),
          e_prev: e_prev[best],
          e_core: e_core[best]
      };
      et[best] = 0;
      raster[best] = NumTowers + best;
    end
    for (int unsigned n = 0; n < NumJets; n++) xing_expect[x][n] = expect_jet(x, xing_rank[x][n]);

    for (int unsigned g = 0; g < NumRowGroups; g++) mom_at[mom0+g] = x;
    for (int unsigned g = 0; g < CandGroups; g++) cand_at[mom0-7+g] = x;
    rank_at[longint'(mom0)+rank_delay] = x;
  endfunction

  // A phase runs crossings back to back with one rank delay and one window per bank
  function automatic void make_phase(input longint unsigned start, input int unsigned count,
                                     input int rank_delay, input win_e win0, input win_e win1,
                                     input gen_e gen, input bit mix, output longint unsigned next);
    longint unsigned mom0;
    cfg_at[start] = phase_window.size();
    phase_window.push_back('{win0, win1});
    phase_latency.push_back(0);
    for (int unsigned n = 0; n < count; n++) begin
      bit   bank;
      gen_e g;
      bank = $urandom_range(1);
      g = mix ? gen_e'($urandom_range(GenWide)) : gen;
      mom0 = start + 20 + CyclesPerCrossing * n;
      make_crossing(num_xings, g, bank, bank ? int'(win1) : int'(win0), mom0, rank_delay);
      num_xings++;
    end
    next = mom0 + PhaseGap;
  endfunction

  bit unit_done = 1'b0;
  longint unsigned end_cycle;

  initial begin : unit_driver
    longint unsigned at;
    at = 100;
    make_phase(at, 30, UpstreamRankDelay, Win3, Win9, GenRandom, 1'b1, at);
    make_phase(at, 30, UpstreamRankDelay, Win5, Win7, GenRandom, 1'b1, at);
    make_phase(at, 24, UpstreamRankDelay, Win3, Win3, GenDense, 1'b0, at);
    make_phase(at, 24, MaxRankDelay, Win3, Win5, GenCoreTop, 1'b0, at);
    make_phase(at, 24, 12, Win7, Win3, GenFew, 1'b1, at);
    make_phase(at, 20, 0, Win9, Win7, GenRandom, 1'b1, at);
    make_phase(at, 20, 10, Win3, Win5, GenCoreTop, 1'b0, at);
    make_phase(at, 16, UpstreamRankDelay, Win9, Win9, GenWide, 1'b0, at);
    make_phase(at, 16, 11, Win3, Win7, GenNone, 1'b0, at);
    make_phase(at, 30, MaxRankDelay, Win7, Win5, GenRandom, 1'b1, at);
    make_phase(at, 20, -4, Win5, Win9, GenRandom, 1'b1, at);
    end_cycle = at;

    wait (rst_n);
    while (cycle < end_cycle) begin
      @(negedge clk);
      begin
        longint unsigned now;
        now = cycle + 1;
        if (cfg_at.exists(now)) begin
          cfg[0].window = phase_window[cfg_at[now]][0];
          cfg[1].window = phase_window[cfg_at[now]][1];
        end
        mom_valid  = 1'b0;
        cand_valid = 1'b0;
        rank_valid = 1'b0;
        if (mom_at.exists(now)) begin
          int x;
          x = mom_at[now];
          mom_valid = 1'b1;
          mom_group = 3'(now - xing_mom0[x]);
          mom_ctx = xing_ctx[x];
          for (int unsigned i = 0; i < RowsPerGroup; i++) begin
            for (int unsigned c = 0; c < NumCols; c++) begin
              mom_rows[i][c] = xing_tower[x][RowsPerGroup*mom_group+i][c];
            end
          end
        end else begin
          mom_group = '0;
          mom_rows  = '0;
          mom_ctx   = '0;
        end
        if (cand_at.exists(now)) begin
          int x;
          int unsigned g;
          x = cand_at[now];
          g = int'(now - (xing_mom0[x] - 7));
          cand_valid = 1'b1;
          cand_group = 3'(g + FirstCandGroup);
          cand = xing_cand[x][g];
          cand_ctx = xing_ctx[x];
        end else begin
          cand_group = '0;
          cand = '0;
          cand_ctx = '0;
        end
        if (rank_at.exists(now)) begin
          int x;
          x = rank_at[now];
          rank_valid = 1'b1;
          rank = xing_rank[x];
          seed_count = xing_seeds[x];
          rank_ctx = xing_ctx[x];
        end else begin
          rank = '0;
          seed_count = '0;
          rank_ctx = '0;
        end
      end
    end
  end

  // Output beats against the expected crossings, in order
  int unsigned wide_e_prev_seen = 0;
  int unsigned high_e_core_seen = 0;

  initial begin : unit_monitor
    int unsigned x;
    int unsigned pair;
    x = 0;
    pair = 0;
    wait (rst_n);
    while (x < num_xings || num_xings == 0) begin
      @(negedge clk);
      if (tjet_valid) begin
        longint unsigned now;
        now = cycle + 1;
        check(tjet_pair == 3'(pair), $sformatf(
              "crossing %0d: pair %0d, expected %0d", x, tjet_pair, pair));
        check(tjet_ctx == xing_ctx[x] && tjet_seed_count == xing_seeds[x], $sformatf(
              "crossing %0d pair %0d: context or seed count differ", x, pair));
        for (int unsigned k = 0; k < JetsPerCycle; k++) begin
          int unsigned n;
          n = 2 * pair + k;
          check(tjet[k] == xing_expect[x][n], $sformatf(
                "crossing %0d (W%0d) rank %0d at %0d,%0d: got %p, expected %p",
                x,
                2 * xing_window[x] + 3,
                n,
                xing_rank[x][n].eta,
                xing_rank[x][n].phi,
                tjet[k],
                xing_expect[x][n]
                ));
          if (xing_expect[x][n].valid && xing_expect[x][n].e_prev > JetEtW'(65535)) begin
            wide_e_prev_seen++;
          end
          if (xing_expect[x][n].valid && xing_expect[x][n].e_core[CoreEW-1]) high_e_core_seen++;
        end
        if (pair == 0) begin
          int unsigned p;
          longint unsigned latency;
          latency = now - xing_mom0[x];
          p = 0;
          foreach (cfg_at[c]) if (c <= xing_mom0[x]) p = cfg_at[c];
          if (phase_latency[p] == 0) begin
            phase_latency[p] = int'(latency);
            $display("phase %0d: %0d cycles from moment beat 0 to timed-jet beat 0", p, latency);
          end
          check(latency == longint'(phase_latency[p]), $sformatf(
                "crossing %0d: latency %0d, phase had %0d", x, latency, phase_latency[p]));
        end
        if (pair == PairsPerCrossing - 1) begin
          pair = 0;
          x++;
        end else begin
          pair++;
        end
      end else begin
        check(pair == 0, $sformatf("crossing %0d: beats not consecutive", x));
      end
    end
    unit_done = 1'b1;
  end

  // Result
  initial begin
    wait (calc_done && root_done && div_done && unit_done);
    repeat (20) @(negedge clk);
    check(!tjet_valid, "beat after the last crossing");
    check(wide_e_prev_seen != 0, "no jet with E_prev above 65,535");
    check(high_e_core_seen != 0, "no jet with the top bit of E_core set");
    $display("%0d jets with E_prev above 65,535", wide_e_prev_seen);
    $display("%0d jets with the top bit of E_core set", high_e_core_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d checks failed", failed);
    $finish;
  end

endmodule
