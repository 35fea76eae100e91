// Sorter against a reference sort of the candidate slots
module tb_sort;

  import tsk_pkg::*;

  localparam int unsigned Seed = 7;
  localparam int unsigned MaxCycles = 200000;
  localparam int unsigned RandomCrossings = 400;
  localparam int unsigned MaxEt = (1 << JetEtW) - 1;

  typedef cand_t [CandGroups-1:0][SlotsPerGroup-1:0] crossing_cands_t;

  typedef struct {
    crossing_cands_t cands;
    ctx_t ctx;
    int unsigned gap;
    string name;
  } crossing_t;

  typedef struct {
    rank_t [NumJets-1:0] ranks;
    int unsigned seed_count;
    ctx_t ctx;
    int unsigned start_cycle;
    string name;
  } expected_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic cand_valid = 1'b0;
  logic [2:0] cand_group = '0;
  cand_t [SlotsPerGroup-1:0] cand = '0;
  ctx_t cand_ctx = '0;
  logic rank_valid;
  rank_t [NumJets-1:0] rank;
  logic [SeedCountW-1:0] seed_count;
  ctx_t rank_ctx;

  tsk_sort u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cand_valid_i(cand_valid),
      .cand_group_i(cand_group),
      .cand_i      (cand),
      .cand_ctx_i  (cand_ctx),
      .rank_valid_o(rank_valid),
      .rank_o      (rank),
      .seed_count_o(seed_count),
      .rank_ctx_o  (rank_ctx)
  );

  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  int latency = -1;
  int unsigned wide_e_prev_seen;
  int unsigned high_e_core_seen;
  bit driving_done;
  crossing_t stimulus[$];
  expected_t expected[$];

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR %s", what);
    end
  endfunction

  // Reference from the selection rule: higher jet ET first, then the lower raster index
  function automatic expected_t reference(input crossing_t crossing);
    expected_t result;
    rank_t found[$];
    result.seed_count = 0;
    result.ctx = crossing.ctx;
    result.name = crossing.name;
    result.ranks = '0;
    for (int g = 0; g < CandGroups; g++) begin
      for (int s = 0; s < SlotsPerGroup; s++) begin
        if (crossing.cands[g][s].valid) begin
          rank_t entry;
          entry.valid = 1'b1;
          entry.tag = TagW'(SlotsPerGroup * g + s);
          entry.et = crossing.cands[g][s].et;
          entry.eta = crossing.cands[g][s].eta;
          entry.phi = crossing.cands[g][s].phi;
          entry.e_prev = crossing.cands[g][s].e_prev;
          entry.e_core = crossing.cands[g][s].e_core;
          found.push_back(entry);
          result.seed_count++;
        end
      end
    end
    for (int i = 1; i < found.size(); i++) begin
      for (int j = i; j > 0; j--) begin
        int unsigned raster_a;
        int unsigned raster_b;
        raster_a = 24 * int'(found[j-1].eta) + int'(found[j-1].phi);
        raster_b = 24 * int'(found[j].eta) + int'(found[j].phi);
        if (found[j].et > found[j-1].et || (found[j].et == found[j-1].et && raster_b < raster_a))
        begin
          rank_t swap;
          swap = found[j];
          found[j] = found[j-1];
          found[j-1] = swap;
        end
      end
    end
    for (int i = 0; i < NumJets && i < found.size(); i++) begin
      result.ranks[i] = found[i];
    end
    return result;
  endfunction

  function automatic ctx_t random_ctx();
    ctx_t ctx;
    ctx.xing = XingW'($urandom());
    ctx.seq = SeqW'($urandom());
    ctx.seq_mod3 = 2'($urandom_range(2));
    ctx.bank = 1'($urandom());
    ctx.first = 1'($urandom());
    ctx.snap = 1'($urandom());
    ctx.lane_mask = {4'($urandom()), 32'($urandom())};
    ctx.err = NumErrKinds'($urandom());
    ctx.vtx_valid = 1'($urandom());
    ctx.zbin = ZBinW'($urandom());
    ctx.time_from_vtx = 1'($urandom());
    ctx.prev_used = 1'($urandom());
    return ctx;
  endfunction

  // E_prev of a candidate, often at the ends of its 17 bits or just past 16
  function automatic logic [JetEtW-1:0] random_e_prev();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return '1;
      2: return JetEtW'(65535);
      3: return JetEtW'(65536);
      default: return JetEtW'($urandom());
    endcase
  endfunction

  // E_core of a candidate, often at the ends of its 15 bits or at the largest core sum
  function automatic logic [CoreEW-1:0] random_e_core();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return '1;
      2: return CoreEW'(25575);
      3: return CoreEW'(16384);
      default: return CoreEW'($urandom());
    endcase
  endfunction

  // Candidates of beat g at distinct core positions of its rows, in raster order
  function automatic void place(inout crossing_t crossing, input int unsigned g,
                                input int unsigned count, input int unsigned et_lo,
                                input int unsigned et_hi);
    bit taken[RowsPerGroup][CoreSize];
    int unsigned row_lo;
    int unsigned row_hi;
    int unsigned free_count;
    int unsigned slot;
    row_lo = (3 * (g + 1) < CoreLo) ? CoreLo : 3 * (g + 1);
    row_hi = (3 * (g + 1) + 2 > CoreHi) ? CoreHi : 3 * (g + 1) + 2;
    free_count = (row_hi - row_lo + 1) * CoreSize;
    if (count > free_count) count = free_count;
    for (int n = 0; n < int'(count); n++) begin
      int unsigned row;
      int unsigned col;
      do begin
        row = $urandom_range(row_hi, row_lo);
        col = $urandom_range(CoreHi, CoreLo);
      end while (taken[row-3*(g+1)][col-CoreLo]);
      taken[row-3*(g+1)][col-CoreLo] = 1'b1;
    end
    slot = 0;
    for (int k = 0; k < RowsPerGroup; k++) begin
      for (int i = 0; i < CoreSize; i++) begin
        if (taken[k][i]) begin
          crossing.cands[g][slot].valid = 1'b1;
          crossing.cands[g][slot].et = JetEtW'($urandom_range(et_hi, et_lo));
          crossing.cands[g][slot].eta = RowW'(3 * (g + 1) + k);
          crossing.cands[g][slot].phi = ColW'(CoreLo + i);
          crossing.cands[g][slot].e_prev = random_e_prev();
          crossing.cands[g][slot].e_core = random_e_core();
          slot++;
        end
      end
    end
  endfunction

  function automatic crossing_t new_crossing(input string name, input int unsigned gap);
    crossing_t crossing;
    crossing.cands = '0;
    crossing.ctx   = random_ctx();
    crossing.gap   = gap;
    crossing.name  = name;
    return crossing;
  endfunction

  // Directed crossings
  task automatic directed();
    crossing_t crossing;

    stimulus.push_back(new_crossing("no candidates", 0));

    crossing = new_crossing("one candidate", 0);
    place(crossing, 3, 1, 1, MaxEt);
    stimulus.push_back(crossing);

    crossing = new_crossing("fewer than 12", 0);
    place(crossing, 0, 2, 1, 500);
    place(crossing, 2, 3, 1, 500);
    place(crossing, 5, 2, 1, 500);
    stimulus.push_back(crossing);

    crossing = new_crossing("exactly 12", 5);
    for (int g = 0; g < CandGroups; g++) place(crossing, g, 2, 1, 3000);
    stimulus.push_back(crossing);

    crossing = new_crossing("13 candidates", 0);
    for (int g = 0; g < CandGroups; g++) place(crossing, g, 2, 1, 3000);
    place(crossing, 4, 3, 1, 3000);
    stimulus.push_back(crossing);

    crossing = new_crossing("ties in one beat", 0);
    place(crossing, 2, 16, 77, 77);
    stimulus.push_back(crossing);

    crossing = new_crossing("equal ET in every group", 0);
    for (int g = 0; g < CandGroups; g++) place(crossing, g, 4, 900, 900);
    stimulus.push_back(crossing);

    crossing = new_crossing("ties across groups above the cut", 0);
    for (int g = 0; g < CandGroups; g++) place(crossing, g, 5, 40, 42);
    crossing.cands[5][0].et = JetEtW'(MaxEt);
    stimulus.push_back(crossing);

    crossing = new_crossing("later group higher", 0);
    for (int g = 0; g < CandGroups; g++) place(crossing, g, 3, 100 * g + 1, 100 * g + 1);
    stimulus.push_back(crossing);

    crossing = new_crossing("largest and smallest ET", 0);
    place(crossing, 0, 6, MaxEt, MaxEt);
    place(crossing, 1, 6, 0, 0);
    place(crossing, 4, 6, MaxEt - 1, MaxEt);
    stimulus.push_back(crossing);

    // Seeds on every second core row and column
    crossing = new_crossing("64 seeds", 0);
    for (int g = 0; g < CandGroups; g++) begin
      int unsigned slot;
      slot = 0;
      for (int k = 0; k < RowsPerGroup; k++) begin
        int unsigned row;
        row = 3 * (g + 1) + k;
        if (row >= CoreLo && row <= CoreHi && row % 2 == 0) begin
          for (int col = CoreLo; col <= CoreHi; col += 2) begin
            crossing.cands[g][slot].valid = 1'b1;
            crossing.cands[g][slot].et = JetEtW'($urandom_range(20, 10));
            crossing.cands[g][slot].eta = RowW'(row);
            crossing.cands[g][slot].phi = ColW'(col);
            crossing.cands[g][slot].e_prev = random_e_prev();
            crossing.cands[g][slot].e_core = random_e_core();
            slot++;
          end
        end
      end
    end
    stimulus.push_back(crossing);

    crossing = new_crossing("64 seeds of equal ET", 0);
    for (int g = 0; g < CandGroups; g++) begin
      for (int s = 0; s < SlotsPerGroup; s++) begin
        if (stimulus[$].cands[g][s].valid) begin
          crossing.cands[g][s] = stimulus[$].cands[g][s];
          crossing.cands[g][s].et = JetEtW'(333);
        end
      end
    end
    stimulus.push_back(crossing);

    // Ranking ignores E_prev
    crossing = new_crossing("equal ET, E_prev falling in raster order", 0);
    for (int g = 0; g < CandGroups; g++) begin
      place(crossing, g, 3, 500, 500);
      for (int s = 0; s < 3; s++) crossing.cands[g][s].e_prev = JetEtW'(131071 - 3 * g - s);
    end
    stimulus.push_back(crossing);

    crossing = new_crossing("E_prev against ET", 0);
    for (int g = 0; g < CandGroups; g++) begin
      place(crossing, g, 4, 1, 1);
      for (int s = 0; s < 4; s++) begin
        crossing.cands[g][s].et = JetEtW'(100 + 4 * g + s);
        crossing.cands[g][s].e_prev = JetEtW'(131071 - 1000 * (4 * g + s));
      end
    end
    stimulus.push_back(crossing);

    // Ranking ignores E_core
    crossing = new_crossing("equal ET, E_core rising in raster order", 0);
    for (int g = 0; g < CandGroups; g++) begin
      place(crossing, g, 4, 700, 700);
      for (int s = 0; s < 4; s++) crossing.cands[g][s].e_core = CoreEW'(4 * g + s);
    end
    stimulus.push_back(crossing);

    crossing = new_crossing("E_core against ET", 0);
    for (int g = 0; g < CandGroups; g++) begin
      place(crossing, g, 4, 1, 1);
      for (int s = 0; s < 4; s++) begin
        crossing.cands[g][s].et = JetEtW'(200 + 4 * g + s);
        crossing.cands[g][s].e_core = CoreEW'(32767 - 1000 * (4 * g + s));
      end
    end
    stimulus.push_back(crossing);

    crossing = new_crossing("every slot full", 0);
    for (int g = 0; g < CandGroups; g++) place(crossing, g, 16, 0, 63);
    stimulus.push_back(crossing);

    crossing = new_crossing("full beats descending", 30);
    for (int g = 0; g < CandGroups; g++) begin
      place(crossing, g, 16, 1, 1);
      for (int s = 0; s < SlotsPerGroup; s++) begin
        crossing.cands[g][s].et = JetEtW'(2000 - 16 * g - s);
      end
    end
    stimulus.push_back(crossing);
  endtask

  // Random crossings, back to back or with a gap
  task automatic random_crossings();
    for (int n = 0; n < int'(RandomCrossings); n++) begin
      crossing_t   crossing;
      int unsigned et_hi;
      crossing = new_crossing($sformatf("random %0d", n),
                              ($urandom_range(3) == 0) ? $urandom_range(20) : 0);
      et_hi = ($urandom_range(1) == 0) ? 15 : MaxEt;
      for (int g = 0; g < CandGroups; g++) begin
        int unsigned count;
        case ($urandom_range(
            3
        ))
          0: count = 0;
          1: count = $urandom_range(3);
          default: count = $urandom_range(16);
        endcase
        place(crossing, g, count, 0, et_hi);
      end
      stimulus.push_back(crossing);
    end
  endtask

  // Driver, a crossing every 11 cycles plus its gap
  initial begin
    void'($urandom(Seed));
    directed();
    random_crossings();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    foreach (stimulus[n]) begin
      expected_t want;
      want = reference(stimulus[n]);
      want.start_cycle = cycle;
      expected.push_back(want);
      for (int g = 0; g < CandGroups; g++) begin
        cand_valid = 1'b1;
        cand_group = 3'(g + FirstCandGroup);
        cand = stimulus[n].cands[g];
        cand_ctx = stimulus[n].ctx;
        @(negedge clk);
      end
      cand_valid = 1'b0;
      cand = 'x;
      cand_ctx = 'x;
      repeat (CyclesPerCrossing - CandGroups + stimulus[n].gap) @(negedge clk);
    end

    repeat (40) @(negedge clk);
    driving_done = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
  end

  // Monitor
  always @(negedge clk) begin
    if (rst_n && rank_valid) begin
      if (expected.size() == 0) begin
        check(1'b0, "ranks without a crossing");
      end else begin
        expected_t   want;
        int unsigned this_latency;
        want = expected.pop_front();
        this_latency = cycle - want.start_cycle;
        if (latency < 0) latency = this_latency;
        check(this_latency == latency, $sformatf(
              "%s: latency %0d, earlier %0d", want.name, this_latency, latency));
        check(rank_ctx == want.ctx, $sformatf("%s: context differs", want.name));
        check(int'(seed_count) == want.seed_count, $sformatf(
              "%s: seed count %0d, expected %0d", want.name, seed_count, want.seed_count));
        for (int i = 0; i < NumJets; i++) begin
          bit same;
          same = rank[i].valid == want.ranks[i].valid;
          if (want.ranks[i].valid) same = same && rank[i] == want.ranks[i];
          check(same, $sformatf(
                "%s: rank %0d is %p, expected %p", want.name, i, rank[i], want.ranks[i]));
          if (want.ranks[i].valid && want.ranks[i].e_prev > JetEtW'(65535)) wide_e_prev_seen++;
          if (want.ranks[i].valid && want.ranks[i].e_core[CoreEW-1]) high_e_core_seen++;
        end
      end
    end
  end

  // End and watchdog
  initial begin
    wait (driving_done);
    check(expected.size() == 0, $sformatf("%0d crossings gave no ranks", expected.size()));
    check(wide_e_prev_seen != 0, "no rank with E_prev above 65,535");
    check(high_e_core_seen != 0, "no rank with the top bit of E_core set");
    $display("sort latency %0d cycles, %0d ranks with E_prev above 65,535", latency,
             wide_e_prev_seen);
    $display("%0d ranks with the top bit of E_core set", high_e_core_seen);
    $display("tb_sort: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sort: %0d checks failed", failed);
    $finish;
  end

  initial begin
    wait (cycle == MaxCycles);
    $fatal(1, "tb_sort: watchdog expired after %0d cycles", MaxCycles);
  end

endmodule
