// Jet finder against a reference of pile-up, seeds, window sums, previous-crossing energy and
// core energy
module tb_jetfind;

  import tsk_pkg::*;

  localparam int unsigned Seed = 11;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned RandomCrossings = 600;
  localparam int unsigned MaxTowerEt = (1 << TowerEtW) - 1;
  localparam int unsigned MaxRingSum = NumCols * MaxTowerEt;

  localparam int unsigned MaxPoints = 5;
  localparam int unsigned NumWindows = 4;
  localparam int unsigned NumTauCores = 4;

  // The largest core energy a seed can have: its earlier neighbours must be lower
  localparam int unsigned MaxCoreEt = 13 * MaxTowerEt + 12 * (MaxTowerEt - 1);

  typedef int unsigned et_map_t[NumRows][NumCols];
  typedef cand_t [CandGroups-1:0][SlotsPerGroup-1:0] cand_beats_t;

  // Seeds whose E_prev the specification gives directly
  typedef struct {
    int unsigned count;
    int unsigned eta[MaxPoints];
    int unsigned phi[MaxPoints];
    int unsigned e_prev[MaxPoints];
  } points_t;

  // Seeds whose jet ET and E_core are worked out by hand
  typedef struct {
    int unsigned count;
    int unsigned eta[MaxPoints];
    int unsigned phi[MaxPoints];
    int unsigned et[MaxPoints];
    int unsigned e_core[MaxPoints];
  } core_points_t;

  // A crossing takes the next sequence count plus seq_step unless seq_given is set. A reset
  // before it waits until every crossing has left, and abort_after resets the block that
  // many cycles after the crossing's first beat, so it gives no candidates.
  typedef struct {
    et_map_t et;
    ctx_t ctx;
    int unsigned window;
    int unsigned tau_core;
    int unsigned seed_thr;
    bit pu_en;
    int unsigned gap;
    int unsigned seq_step;
    bit seq_given;
    bit reset_before;
    int unsigned abort_after;
    points_t points;
    core_points_t core_points;
    string name;
  } crossing_t;

  typedef struct {
    cand_beats_t beats;
    ctx_t ctx;
    points_t points;
    core_points_t core_points;
    int unsigned window;
    int unsigned tau_core;
    int unsigned start_cycle;
    string name;
  } expected_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic et_valid = 1'b0;
  logic [2:0] et_group = '0;
  et_rows_t et_rows = '0;
  ctx_t et_ctx = '0;
  cfg_t [1:0] cfg = '0;
  shape_cfg_t [1:0] shape_cfg = '0;
  logic cand_valid;
  logic [2:0] cand_group;
  cand_t [SlotsPerGroup-1:0] cand;
  ctx_t cand_ctx;

  tsk_jetfind u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .et_valid_i  (et_valid),
      .et_group_i  (et_group),
      .et_rows_i   (et_rows),
      .et_ctx_i    (et_ctx),
      .cfg_i       (cfg),
      .shape_cfg_i (shape_cfg),
      .cand_valid_o(cand_valid),
      .cand_group_o(cand_group),
      .cand_o      (cand),
      .cand_ctx_o  (cand_ctx)
  );

  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  int latency = -1;
  bit driving_done;
  crossing_t stimulus[$];
  expected_t expected[$];
  int unsigned in_flight[2];
  int unsigned seeds_seen;
  int unsigned max_group_seeds;
  int unsigned crossings_used;
  int unsigned crossings_unused;
  int unsigned seeds_with_prev;
  int unsigned max_e_prev;
  int unsigned max_e_core;
  int unsigned core_seeds[NumWindows][NumTauCores];
  int unsigned core_partial[NumWindows][NumTauCores];
  seq_t last_seq;

  expected_t current;
  int unsigned next_group = FirstCandGroup;
  bit [MaxPoints-1:0] points_found;
  bit [MaxPoints-1:0] core_points_found;

  // The map kept for the next crossing, as the specification defines it
  bit have_prev;
  seq_t prev_seq;
  et_map_t prev_map;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR %s", what);
    end
  endfunction

  function automatic int unsigned lane_of(input int unsigned row, input int unsigned col);
    return (row / 4) * 6 + col / 4;
  endfunction

  // Reference of the pile-up rule
  function automatic et_map_t corrected_map(input crossing_t crossing);
    et_map_t corrected;
    for (int r = 0; r < NumRows; r++) begin
      int unsigned count;
      int unsigned sum;
      int unsigned rho;
      count = 0;
      sum   = 0;
      for (int c = 0; c < NumCols; c++) begin
        if (!crossing.ctx.lane_mask[lane_of(r, c)] && crossing.et[r][c] < crossing.seed_thr) begin
          count++;
          sum += crossing.et[r][c];
        end
      end
      rho = (crossing.pu_en && count > 0) ? sum / count : 0;
      for (int c = 0; c < NumCols; c++) begin
        if (crossing.et[r][c] >= crossing.seed_thr) corrected[r][c] = crossing.et[r][c];
        else if (crossing.et[r][c] > rho) corrected[r][c] = crossing.et[r][c] - rho;
        else corrected[r][c] = 0;
      end
    end
    return corrected;
  endfunction

  // Previous-crossing map of a crossing, zero when the kept map does not count for it
  function automatic et_map_t previous_map(input crossing_t crossing, input bit used);
    et_map_t map;
    for (int r = 0; r < NumRows; r++) begin
      for (int c = 0; c < NumCols; c++) begin
        map[r][c] = (used && !crossing.ctx.lane_mask[lane_of(r, c)]) ? prev_map[r][c] : 0;
      end
    end
    return map;
  endfunction

  // Core half width: C = 1, 3, 5 for TAU_CORE 0, 1, 2, TAU_CORE 3 as 2, never past the window
  function automatic int core_half_of(input int unsigned tau_core, input int half);
    int core;
    core = (tau_core == 3) ? 2 : int'(tau_core);
    return (core < half) ? core : half;
  endfunction

  // Reference of the window, seed, E_prev and E_core rules
  function automatic cand_beats_t reference(input crossing_t crossing, input et_map_t corrected,
                                            input et_map_t previous);
    cand_beats_t beats;
    int unsigned slots[CandGroups];
    int half;
    int core;
    beats = '0;
    half  = int'(crossing.window) + 1;
    core  = core_half_of(crossing.tau_core, half);

    for (int r = CoreLo; r <= CoreHi; r++) begin
      for (int c = CoreLo; c <= CoreHi; c++) begin
        bit seed;
        int unsigned jet;
        int unsigned e_prev;
        int unsigned e_core;
        seed = corrected[r][c] >= crossing.seed_thr;
        jet = 0;
        e_prev = 0;
        e_core = 0;
        for (int dr = -half; dr <= half; dr++) begin
          for (int dc = -half; dc <= half; dc++) begin
            int unsigned other;
            other = corrected[r+dr][c+dc];
            jet += other;
            e_prev += previous[r+dr][c+dc];
            if (dr >= -core && dr <= core && dc >= -core && dc <= core) e_core += other;
            if (dr < 0 || (dr == 0 && dc < 0)) seed = seed && corrected[r][c] > other;
            else if (dr != 0 || dc != 0) seed = seed && corrected[r][c] >= other;
          end
        end
        if (seed) begin
          int g;
          g = r / RowsPerGroup - int'(FirstCandGroup);
          if (slots[g] >= SlotsPerGroup) begin
            check(1'b0, $sformatf(
                  "%s: reference has more than 16 seeds in group %0d", crossing.name, g + 1));
          end else begin
            beats[g][slots[g]].valid = 1'b1;
            beats[g][slots[g]].et = JetEtW'(jet);
            beats[g][slots[g]].eta = RowW'(r);
            beats[g][slots[g]].phi = ColW'(c);
            beats[g][slots[g]].e_prev = JetEtW'(e_prev);
            beats[g][slots[g]].e_core = CoreEW'(e_core);
            slots[g]++;
          end
        end
      end
    end
    return beats;
  endfunction

  // Stimulus helpers
  function automatic ctx_t random_ctx();
    ctx_t ctx;
    ctx.xing = XingW'($urandom());
    ctx.seq = SeqW'($urandom());
    ctx.seq_mod3 = 2'($urandom_range(2));
    ctx.bank = 1'($urandom());
    ctx.snap = 1'($urandom());
    ctx.lane_mask = '0;
    ctx.err = NumErrKinds'($urandom());
    ctx.vtx_valid = 1'($urandom());
    ctx.zbin = ZBinW'($urandom());
    ctx.time_from_vtx = 1'($urandom());
    ctx.first = $urandom_range(3) == 0;
    ctx.prev_used = 1'b0;
    return ctx;
  endfunction

  function automatic crossing_t new_crossing(input string name, input int unsigned window,
                                             input int unsigned seed_thr, input bit pu_en);
    crossing_t crossing;
    for (int r = 0; r < NumRows; r++) begin
      for (int c = 0; c < NumCols; c++) crossing.et[r][c] = 0;
    end
    crossing.ctx = random_ctx();
    crossing.window = window;
    crossing.tau_core = TauCoreReset;
    crossing.seed_thr = seed_thr;
    crossing.pu_en = pu_en;
    crossing.gap = 0;
    crossing.seq_step = 1;
    crossing.seq_given = 1'b0;
    crossing.reset_before = 1'b0;
    crossing.abort_after = 0;
    crossing.points.count = 0;
    crossing.core_points.count = 0;
    crossing.name = name;
    return crossing;
  endfunction

  function automatic void fill(inout crossing_t crossing, input int unsigned lo,
                               input int unsigned hi);
    for (int r = 0; r < NumRows; r++) begin
      for (int c = 0; c < NumCols; c++) crossing.et[r][c] = $urandom_range(hi, lo);
    end
  endfunction

  function automatic void block(inout crossing_t crossing, input int unsigned row,
                                input int unsigned col, input int unsigned rows,
                                input int unsigned cols, input int unsigned value);
    for (int r = int'(row); r < int'(row + rows); r++) begin
      for (int c = int'(col); c < int'(col + cols); c++) crossing.et[r][c] = value;
    end
  endfunction

  // Masked lanes carry zero towers
  function automatic void mask_lane(inout crossing_t crossing, input int unsigned lane);
    crossing.ctx.lane_mask[lane] = 1'b1;
    block(crossing, 4 * (lane / 6), 4 * (lane % 6), 4, 4, 0);
  endfunction

  task automatic add_every_window(input crossing_t crossing);
    for (int w = 0; w < int'(NumWindows); w++) begin
      for (int tau_core = 0; tau_core < int'(NumTauCores); tau_core++) begin
        crossing_t copy;
        copy = crossing;
        copy.window = w;
        copy.tau_core = tau_core;
        stimulus.push_back(copy);
      end
    end
  endtask

  function automatic void add_point(inout crossing_t crossing, input int unsigned eta,
                                    input int unsigned phi, input int unsigned e_prev);
    crossing.points.eta[crossing.points.count] = eta;
    crossing.points.phi[crossing.points.count] = phi;
    crossing.points.e_prev[crossing.points.count] = e_prev;
    crossing.points.count++;
  endfunction

  function automatic void add_core_point(inout crossing_t crossing, input int unsigned eta,
                                         input int unsigned phi, input int unsigned et,
                                         input int unsigned e_core);
    crossing.core_points.eta[crossing.core_points.count] = eta;
    crossing.core_points.phi[crossing.core_points.count] = phi;
    crossing.core_points.et[crossing.core_points.count] = et;
    crossing.core_points.e_core[crossing.core_points.count] = e_core;
    crossing.core_points.count++;
  endfunction

  function automatic crossing_t follower(input string name, input int unsigned window,
                                         input int unsigned seed_thr, input bit pu_en);
    crossing_t crossing;
    crossing = new_crossing(name, window, seed_thr, pu_en);
    crossing.ctx.first = 1'b0;
    return crossing;
  endfunction

  task automatic add_pair(input crossing_t previous, input crossing_t crossing);
    stimulus.push_back(previous);
    stimulus.push_back(crossing);
  endtask

  // Previous-crossing energy. A crossing made by follower() is not crossing 0 and takes the
  // next sequence count, so the map of the crossing pushed before it counts.
  task automatic previous_directed();
    crossing_t previous;
    crossing_t crossing;

    // Worked example of the specification
    previous = new_crossing("example, previous crossing", 0, 100, 1'b0);
    previous.et[10][11] = 200;
    previous.et[10][12] = 100;

    crossing = follower("example at (11, 11)", 0, 100, 1'b0);
    crossing.et[11][11] = 500;
    add_point(crossing, 11, 11, 300);
    add_pair(previous, crossing);

    crossing.name = "example, lane 15 masked";
    crossing.points.count = 0;
    mask_lane(crossing, 15);
    add_point(crossing, 11, 11, 200);
    add_pair(previous, crossing);

    crossing = new_crossing("example, crossing 0", 0, 100, 1'b0);
    crossing.ctx.first = 1'b1;
    crossing.et[11][11] = 500;
    add_point(crossing, 11, 11, 0);
    add_pair(previous, crossing);

    crossing = follower("example at (11, 9)", 0, 100, 1'b0);
    crossing.et[11][9] = 500;
    add_point(crossing, 11, 9, 0);
    add_pair(previous, crossing);

    crossing.window = 1;
    crossing.points.count = 0;
    add_point(crossing, 11, 9, 200);
    add_pair(previous, crossing);

    // Full towers, so every window reaches its largest sum
    previous = new_crossing("full 9 x 9 block, previous crossing", 3, MaxTowerEt, 1'b0);
    block(previous, 8, 8, 9, 9, MaxTowerEt);
    crossing = follower("full 9 x 9 block", 3, 100, 1'b0);
    crossing.et[12][12] = 600;
    add_point(crossing, 12, 12, 81 * MaxTowerEt);
    add_pair(previous, crossing);

    previous = new_crossing("full map, previous crossing", 3, 1, 1'b1);
    fill(previous, MaxTowerEt, MaxTowerEt);
    for (int w = 0; w < 4; w++) begin
      int unsigned side;
      side = 2 * w + 3;
      crossing = follower("full map, core corners", w, 100, 1'b1);
      crossing.et[CoreLo][CoreLo] = 600;
      crossing.et[CoreLo][CoreHi] = 601;
      crossing.et[CoreHi][CoreLo] = 602;
      crossing.et[CoreHi][CoreHi] = 603;
      crossing.et[12][12] = 604;
      add_point(crossing, CoreLo, CoreLo, side * side * MaxTowerEt);
      add_point(crossing, CoreLo, CoreHi, side * side * MaxTowerEt);
      add_point(crossing, CoreHi, CoreLo, side * side * MaxTowerEt);
      add_point(crossing, CoreHi, CoreHi, side * side * MaxTowerEt);
      add_point(crossing, 12, 12, side * side * MaxTowerEt);
      add_pair(previous, crossing);
    end

    // Lane 14 masked in N-1 only, in N only, and lane 15 in N with lane 14 in N-1
    for (int w = 0; w < 4; w++) begin
      for (int where = 0; where < 3; where++) begin
        previous = new_crossing("masked lanes, previous crossing", 3 - w, 60, 1'b1);
        fill(previous, 1, 300);
        previous.et[9][10] = 900;
        previous.et[12][13] = 800;
        crossing = follower("", w, 60, 1'b1);
        fill(crossing, 0, 50);
        crossing.et[10][10] = 700;
        crossing.et[9][14]  = 650;
        crossing.et[14][7]  = 640;
        crossing.et[6][16]  = 630;
        case (where)
          0: begin
            crossing.name = "lane 14 masked in N-1 only";
            mask_lane(previous, 14);
          end
          1: begin
            crossing.name = "lane 14 masked in N only";
            mask_lane(crossing, 14);
          end
          default: begin
            crossing.name = "lane 14 masked in N-1, lane 15 in N";
            mask_lane(previous, 14);
            mask_lane(crossing, 15);
          end
        endcase
        add_pair(previous, crossing);
      end
    end

    // Back to back on both banks, with crossing 0 in the middle
    for (int n = 0; n < 10; n++) begin
      crossing =
          follower($sformatf("back to back with crossing 0, %0d", n), n % 4, 40 + n, 1'(n % 2));
      crossing.ctx.bank = 1'(n / 2);
      crossing.ctx.first = n == 4;
      fill(crossing, 0, 60);
      for (int k = 0; k < 6; k++) begin
        crossing.et[$urandom_range(CoreHi, CoreLo)][$urandom_range(CoreHi, CoreLo)] =
            $urandom_range(MaxTowerEt, 100);
      end
      if (n == 6) mask_lane(crossing, 20);
      if (n == 7) mask_lane(crossing, 21);
      stimulus.push_back(crossing);
    end

    // Sequence counts that do not follow, and one that wraps
    crossing = follower("sequence count two ahead", 2, 40, 1'b1);
    fill(crossing, 0, 400);
    crossing.seq_step = 2;
    stimulus.push_back(crossing);
    crossing.name = "sequence count repeated";
    crossing.seq_step = 0;
    stimulus.push_back(crossing);
    crossing.name = "sequence count 0xffff";
    crossing.seq_given = 1'b1;
    crossing.ctx.seq = '1;
    stimulus.push_back(crossing);
    crossing.name = "sequence count wraps to 0";
    crossing.seq_given = 1'b0;
    crossing.seq_step = 1;
    stimulus.push_back(crossing);

    // A reset between crossings, and one that aborts a crossing while the store takes it.
    // The crossing after the abort repeats its sequence count, so a tag that survived the
    // reset would still match.
    crossing = follower("after a reset", 1, 40, 1'b1);
    fill(crossing, 0, 400);
    crossing.reset_before = 1'b1;
    stimulus.push_back(crossing);
    crossing.name = "after the first crossing after a reset";
    crossing.reset_before = 1'b0;
    stimulus.push_back(crossing);
    crossing.name = "aborted by a reset";
    crossing.abort_after = tsk_jetfind_pkg::PileupStages + NumRowGroups - 2;
    stimulus.push_back(crossing);
    crossing.name = "after an aborted crossing";
    crossing.abort_after = 0;
    crossing.seq_step = 0;
    stimulus.push_back(crossing);
    crossing.name = "after the crossing after an abort";
    crossing.seq_step = 1;
    stimulus.push_back(crossing);
  endtask

  // Directed crossings
  task automatic directed();
    crossing_t crossing;

    crossing = new_crossing("empty map", 0, 0, 1'b0);
    add_every_window(crossing);

    crossing = new_crossing("single peak", 0, 100, 1'b0);
    crossing.et[11][13] = 500;
    crossing.et[11][14] = 120;
    crossing.et[12][13] = 80;
    add_every_window(crossing);

    crossing = new_crossing("2x2 plateau", 0, 100, 1'b0);
    block(crossing, 8, 8, 2, 2, 300);
    crossing.et[9][7] = 20;
    add_every_window(crossing);

    crossing = new_crossing("row plateau", 0, 100, 1'b0);
    block(crossing, 12, 6, 1, 5, 200);
    add_every_window(crossing);

    crossing = new_crossing("L plateau", 0, 100, 1'b0);
    block(crossing, 10, 10, 3, 1, 250);
    block(crossing, 12, 10, 1, 3, 250);
    add_every_window(crossing);

    for (int w = 0; w < 4; w++) begin
      crossing = new_crossing("full window plateau", w, 100, 1'b0);
      block(crossing, 7, 8, 2 * w + 3, 2 * w + 3, 150);
      stimulus.push_back(crossing);
    end

    crossing = new_crossing("plateaus across group boundaries", 0, 100, 1'b0);
    block(crossing, 5, 5, 2, 2, 400);
    block(crossing, 8, 14, 2, 3, 350);
    block(crossing, 17, 9, 2, 2, 300);
    add_every_window(crossing);

    crossing = new_crossing("core edges", 0, 50, 1'b0);
    crossing.et[4][4] = 400;
    crossing.et[4][19] = 401;
    crossing.et[19][4] = 402;
    crossing.et[19][19] = 403;
    crossing.et[4][12] = 404;
    crossing.et[19][11] = 405;
    crossing.et[12][4] = 406;
    crossing.et[11][19] = 407;
    crossing.et[0][0] = 100;
    crossing.et[23][23] = 100;
    add_every_window(crossing);

    crossing = new_crossing("halo beats core edge", 0, 50, 1'b0);
    crossing.et[4][8] = 300;
    crossing.et[3][8] = 300;
    crossing.et[19][15] = 300;
    crossing.et[20][15] = 301;
    crossing.et[10][4] = 300;
    crossing.et[10][1] = 900;
    crossing.et[14][19] = 300;
    crossing.et[14][23] = 300;
    crossing.et[1][1] = 1000;
    crossing.et[22][12] = 1000;
    add_every_window(crossing);

    crossing = new_crossing("threshold edge", 0, 200, 1'b0);
    crossing.et[6][6] = 200;
    crossing.et[12][12] = 199;
    crossing.et[16][8] = MaxTowerEt;
    add_every_window(crossing);

    // Peaks on every second core row and column give 16 seeds in groups 2 and 4
    crossing = new_crossing("64 seeds, even rows", 0, 1, 1'b0);
    for (int r = CoreLo; r <= CoreHi; r += 2) begin
      for (int c = CoreLo; c <= CoreHi; c += 2) crossing.et[r][c] = 100 + r + c;
    end
    stimulus.push_back(crossing);

    crossing = new_crossing("64 seeds, odd rows", 0, 1, 1'b1);
    fill(crossing, 0, 3);
    for (int r = CoreLo + 1; r <= CoreHi; r += 2) begin
      for (int c = CoreLo + 1; c <= CoreHi; c += 2) crossing.et[r][c] = 100;
    end
    stimulus.push_back(crossing);

    for (int w = 0; w < 4; w++) begin
      crossing = new_crossing("masked lane, pile-up on", w, 50, 1'b1);
      fill(crossing, 1, 60);
      crossing.et[9][9]   = 700;
      crossing.et[15][16] = 500;
      crossing.et[6][13]  = 55;
      mask_lane(crossing, 14);
      stimulus.push_back(crossing);
      crossing.pu_en = 1'b0;
      crossing.name  = "masked lane, pile-up off";
      stimulus.push_back(crossing);
    end

    crossing = new_crossing("several masked lanes", 1, 40, 1'b1);
    fill(crossing, 5, 45);
    for (int lane = 6; lane < 12; lane++) mask_lane(crossing, lane);
    mask_lane(crossing, 0);
    mask_lane(crossing, 35);
    mask_lane(crossing, 20);
    crossing.et[16][10] = 600;
    stimulus.push_back(crossing);

    // Rows with 24 towers just below the threshold, a single tower, or none
    crossing = new_crossing("pile-up extremes", 0, MaxTowerEt, 1'b1);
    fill(crossing, MaxTowerEt, MaxTowerEt);
    block(crossing, 0, 0, 3, 24, MaxTowerEt - 1);
    for (int r = 3; r < NumRows; r++) crossing.et[r][r] = $urandom_range(MaxTowerEt - 1);
    block(crossing, 10, 0, 1, 24, 0);
    crossing.et[12][12] = MaxTowerEt - 2;
    add_every_window(crossing);

    crossing = new_crossing("threshold zero", 2, 0, 1'b1);
    fill(crossing, 0, 30);
    stimulus.push_back(crossing);

    crossing = new_crossing("threshold one", 3, 1, 1'b1);
    fill(crossing, 0, 2);
    stimulus.push_back(crossing);

    // Every ring count from 1 to 24, with the sum at its largest and at random
    for (int pass = 0; pass < 4; pass++) begin
      crossing = new_crossing($sformatf("ring counts %0d", pass), pass, 700 + 100 * pass, 1'b1);
      for (int r = 0; r < NumRows; r++) begin
        for (int c = 0; c < NumCols; c++) begin
          if (c <= r) begin
            crossing.et[r][c] = (pass == 0) ? crossing.seed_thr - 1 :
                $urandom_range(crossing.seed_thr - 1);
          end else begin
            crossing.et[r][c] = $urandom_range(MaxTowerEt, crossing.seed_thr);
          end
        end
      end
      stimulus.push_back(crossing);
    end

    // Back to back on alternating banks, with settings that differ per bank
    for (int n = 0; n < 8; n++) begin
      crossing = new_crossing($sformatf("back to back %0d", n), (3 * n) % 4, 20 + n, n % 3 == 0);
      crossing.ctx.bank = 1'(n);
      fill(crossing, 0, 40);
      for (int k = 0; k < 6; k++) begin
        crossing.et[$urandom_range(CoreHi, CoreLo)][$urandom_range(CoreHi, CoreLo)] =
            $urandom_range(MaxTowerEt, 100);
      end
      stimulus.push_back(crossing);
    end
  endtask

  // Core energy. A seed of 500 has rings of towers of 10, 1 and 100 at distances 1, 2 and 3,
  // so its E_core is 500, 580 or 596 for core half widths 0, 1 and 2, and its jet ET is 580,
  // 596, 2996 or 2996 for W = 3 to 9. Masking lane 14 takes (11, 11) out of the first ring,
  // three towers out of the second and five out of the third.
  task automatic core_directed();
    int unsigned core_by_half[2][3] = '{'{500, 580, 596}, '{500, 570, 583}};
    int unsigned jet_by_window[2][NumWindows] = '{'{580, 596, 2996, 2996}, '{570, 583, 2483, 2483}};
    int unsigned half_of[NumWindows][NumTauCores] = '{
        '{0, 1, 1, 1},
        '{0, 1, 2, 2},
        '{0, 1, 2, 2},
        '{0, 1, 2, 2}
    };
    crossing_t crossing;

    for (int masked = 0; masked < 2; masked++) begin
      for (int w = 0; w < int'(NumWindows); w++) begin
        for (int tau_core = 0; tau_core < int'(NumTauCores); tau_core++) begin
          crossing = new_crossing((masked != 0) ? "core rings, lane 14 masked" : "core rings", w,
                                  200, 1'b0);
          crossing.tau_core = tau_core;
          for (int dr = -3; dr <= 3; dr++) begin
            for (int dc = -3; dc <= 3; dc++) begin
              int distance;
              distance = (dr < 0) ? -dr : dr;
              if (dc > distance) distance = dc;
              if (-dc > distance) distance = -dc;
              case (distance)
                0: crossing.et[12+dr][12+dc] = 500;
                1: crossing.et[12+dr][12+dc] = 10;
                2: crossing.et[12+dr][12+dc] = 1;
                default: crossing.et[12+dr][12+dc] = 100;
              endcase
            end
          end
          if (masked != 0) mask_lane(crossing, 14);
          add_core_point(crossing, 12, 12, jet_by_window[masked][w],
                         core_by_half[masked][half_of[w][tau_core]]);
          stimulus.push_back(crossing);
        end
      end
    end

    // Earlier towers of the core one below the seed and later ones equal to it
    for (int w = 1; w < int'(NumWindows); w += 2) begin
      for (int tau_core = 2; tau_core < int'(NumTauCores); tau_core++) begin
        crossing = new_crossing("largest core", w, 1, 1'b0);
        crossing.tau_core = tau_core;
        for (int dr = -2; dr <= 2; dr++) begin
          for (int dc = -2; dc <= 2; dc++) begin
            crossing.et[12+dr][12+dc] = (dr < 0 || (dr == 0 && dc < 0)) ? MaxTowerEt - 1 :
                MaxTowerEt;
          end
        end
        add_core_point(crossing, 12, 12, MaxCoreEt, MaxCoreEt);
        stimulus.push_back(crossing);
      end
    end

    // Cores that reach into the halo on every side
    crossing = new_crossing("cores at the region edges", 0, 500, 1'b1);
    fill(crossing, 1, 40);
    crossing.et[4][4]   = 600;
    crossing.et[4][19]  = 601;
    crossing.et[19][4]  = 602;
    crossing.et[19][19] = 603;
    crossing.et[4][11]  = 604;
    crossing.et[11][4]  = 605;
    crossing.et[19][12] = 606;
    crossing.et[12][19] = 607;
    add_every_window(crossing);
  endtask

  // Random maps with every tower busy
  task automatic random_crossings();
    for (int n = 0; n < int'(RandomCrossings); n++) begin
      crossing_t   crossing;
      int unsigned hi;
      int unsigned thr;
      int unsigned step_kind;
      case ($urandom_range(
          3
      ))
        0: hi = 4;
        1: hi = 40;
        2: hi = 300;
        default: hi = MaxTowerEt;
      endcase
      // A threshold above every tower of the fill, but never past the field
      thr = $urandom_range((hi < MaxTowerEt) ? hi + 1 : MaxTowerEt, 1);
      crossing = new_crossing($sformatf("random %0d", n), $urandom_range(3), thr, 1'($urandom()));
      crossing.tau_core = $urandom_range(NumTauCores - 1);
      fill(crossing, 1, hi);
      for (int k = $urandom_range(4); k > 0; k--) begin
        crossing.et[$urandom_range(NumRows-1)][$urandom_range(NumCols-1)] =
            $urandom_range(MaxTowerEt);
      end
      if ($urandom_range(3) == 0) begin
        for (int k = $urandom_range(3, 1); k > 0; k--) mask_lane(crossing, $urandom_range(35));
      end
      crossing.gap = ($urandom_range(4) == 0) ? $urandom_range(30) : 0;
      step_kind = $urandom_range(15);
      case (step_kind)
        0: crossing.seq_step = 0;
        1: crossing.seq_step = 2;
        2: crossing.seq_step = $urandom_range((1 << SeqW) - 1);
        default: crossing.seq_step = 1;
      endcase
      stimulus.push_back(crossing);
    end
  endtask

  // The pile-up table against division for every sum and count
  task automatic reciprocal_check();
    for (int unsigned count = 1; count <= NumCols; count++) begin
      int unsigned wrong;
      tsk_jetfind_pkg::reciprocal_t entry;
      entry = tsk_jetfind_pkg::ReciprocalTable[count];
      wrong = 0;
      for (longint unsigned sum = 0; sum <= longint'(MaxRingSum); sum++) begin
        longint unsigned quotient;
        quotient = (sum * longint'(entry.multiplier)) >> (tsk_jetfind_pkg::RingSumW + int'(entry.shift));
        if (quotient != sum / longint'(count)) wrong++;
      end
      check(wrong == 0, $sformatf("reciprocal of %0d wrong for %0d sums", count, wrong));
    end
  endtask

  // Reset with no crossing in flight, or while one is, which then gives no candidates
  task automatic reset_block(input bit drain);
    if (drain) begin
      while (expected.size() != 0 || next_group != FirstCandGroup) @(negedge clk);
      repeat (CyclesPerCrossing) @(negedge clk);
    end
    rst_n = 1'b0;
    have_prev = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
  endtask

  // Driver, a crossing every 11 cycles plus its gap. Settings of a bank change only while no
  // crossing of that bank is in flight.
  initial begin
    void'($urandom(Seed));
    reciprocal_check();
    directed();
    previous_directed();
    core_directed();
    random_crossings();

    // Fields the jet finder does not use are left random
    for (int bank = 0; bank < 2; bank++) begin
      logic [$bits(cfg_t)-1:0] bits;
      for (int b = 0; b < $bits(cfg_t); b++) bits[b] = 1'($urandom());
      cfg[bank] = bits;
      for (int b = 0; b < $bits(shape_cfg_t); b++) bits[b] = 1'($urandom());
      shape_cfg[bank] = shape_cfg_t'(bits[$bits(shape_cfg_t)-1:0]);
    end
    last_seq = SeqW'($urandom());

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    foreach (stimulus[n]) begin
      crossing_t crossing;
      expected_t want;
      cfg_t settings;
      shape_cfg_t shape;
      logic bank;
      bit used;
      et_map_t corrected;

      crossing = stimulus[n];
      if (!crossing.seq_given) crossing.ctx.seq = last_seq + SeqW'(crossing.seq_step);
      last_seq = crossing.ctx.seq;
      if (crossing.reset_before) reset_block(1'b1);
      if (crossing.abort_after != 0) begin
        while (expected.size() != 0 || next_group != FirstCandGroup) @(negedge clk);
      end

      bank = crossing.ctx.bank;
      settings = cfg[bank];
      settings.window = win_e'(crossing.window);
      settings.seed_thr = TowerEtW'(crossing.seed_thr);
      settings.pu_en = crossing.pu_en;
      shape = shape_cfg[bank];
      shape.tau_core = TauCoreW'(crossing.tau_core);
      #1;
      while ((settings != cfg[bank] || shape != shape_cfg[bank]) && in_flight[bank] != 0) begin
        @(negedge clk);
        #1;
      end
      cfg[bank] = settings;
      shape_cfg[bank] = shape;

      used = have_prev && !crossing.ctx.first && SeqW'(prev_seq + 1'b1) == crossing.ctx.seq;
      corrected = corrected_map(crossing);
      want.beats = reference(crossing, corrected, previous_map(crossing, used));
      want.ctx = crossing.ctx;
      want.ctx.prev_used = used;
      want.points = crossing.points;
      want.core_points = crossing.core_points;
      want.window = crossing.window;
      want.tau_core = crossing.tau_core;
      want.start_cycle = cycle;
      want.name = $sformatf("%s, W %0d, TAU_CORE %0d", crossing.name, 2 * crossing.window + 3,
                            crossing.tau_core);
      if (crossing.abort_after == 0) begin
        expected.push_back(want);
        in_flight[bank]++;
        have_prev = 1'b1;
        prev_seq  = crossing.ctx.seq;
        prev_map  = corrected;
      end

      for (int g = 0; g < NumRowGroups; g++) begin
        et_valid = 1'b1;
        et_group = 3'(g);
        for (int k = 0; k < RowsPerGroup; k++) begin
          for (int c = 0; c < NumCols; c++) begin
            et_rows[k][c] = TowerEtW'(crossing.et[RowsPerGroup*g+k][c]);
          end
        end
        et_ctx = crossing.ctx;
        @(negedge clk);
      end
      et_valid = 1'b0;
      et_rows  = 'x;
      et_ctx   = 'x;
      if (crossing.abort_after != 0) begin
        repeat (crossing.abort_after - NumRowGroups) @(negedge clk);
        reset_block(1'b0);
      end else begin
        repeat (CyclesPerCrossing - NumRowGroups + crossing.gap) @(negedge clk);
      end
    end

    repeat (60) @(negedge clk);
    driving_done = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
  end

  // Monitor, six beats per crossing
  always @(negedge clk) begin
    if (rst_n && next_group != FirstCandGroup) begin
      check(cand_valid && int'(cand_group) == next_group, $sformatf(
            "%s: beat for group %0d missing", current.name, next_group));
    end
    if (rst_n && cand_valid) begin
      int unsigned g;
      int unsigned group_seeds;
      g = int'(cand_group);
      if (g == FirstCandGroup) begin
        int unsigned this_latency;
        check(next_group == FirstCandGroup, "new crossing before the last one ended");
        if (expected.size() == 0) begin
          check(1'b0, "candidates without a crossing");
        end else begin
          current = expected.pop_front();
          points_found = '0;
          core_points_found = '0;
          if (current.ctx.prev_used) crossings_used++;
          else crossings_unused++;
          this_latency = cycle - current.start_cycle;
          if (latency < 0) latency = this_latency;
          check(this_latency == latency, $sformatf(
                "%s: latency %0d, earlier %0d", current.name, this_latency, latency));
        end
      end
      check(g >= FirstCandGroup && g < FirstCandGroup + CandGroups, $sformatf(
            "candidate group %0d", g));
      check(cand_ctx == current.ctx, $sformatf("%s: context differs", current.name));
      group_seeds = 0;
      for (int s = 0; s < SlotsPerGroup; s++) begin
        cand_t want;
        bit same;
        want = current.beats[g-FirstCandGroup][s];
        same = cand[s].valid == want.valid;
        if (want.valid) same = same && cand[s] == want;
        else same = same && cand[s].e_prev == '0 && cand[s].e_core == '0;
        group_seeds += int'(want.valid);
        if (want.valid) begin
          core_seeds[current.window][current.tau_core]++;
          if (want.e_core < want.et) core_partial[current.window][current.tau_core]++;
        end
        check(same, $sformatf(
              "%s: group %0d slot %0d is %0d et %0d e_prev %0d e_core %0d at (%0d, %0d), expected %0d et %0d e_prev %0d e_core %0d at (%0d, %0d)",
              current.name,
              g,
              s,
              cand[s].valid,
              cand[s].et,
              cand[s].e_prev,
              cand[s].e_core,
              cand[s].eta,
              cand[s].phi,
              want.valid,
              want.et,
              want.e_prev,
              want.e_core,
              want.eta,
              want.phi
              ));
        if (cand[s].valid) begin
          if (cand[s].e_prev != '0) seeds_with_prev++;
          if (int'(cand[s].e_prev) > int'(max_e_prev)) max_e_prev = int'(cand[s].e_prev);
          if (int'(cand[s].e_core) > int'(max_e_core)) max_e_core = int'(cand[s].e_core);
          for (int p = 0; p < int'(current.core_points.count); p++) begin
            if (int'(cand[s].eta) == current.core_points.eta[p]
                && int'(cand[s].phi) == current.core_points.phi[p]) begin
              core_points_found[p] = 1'b1;
              check(
                  int'(cand[s].et) == current.core_points.et[p]
                    && int'(cand[s].e_core) == current.core_points.e_core[p],
                  $sformatf(
                  "%s: ET %0d and E_core %0d at (%0d, %0d), worked out as %0d and %0d",
                  current.name,
                  cand[s].et,
                  cand[s].e_core,
                  cand[s].eta,
                  cand[s].phi,
                  current.core_points.et[p],
                  current.core_points.e_core[p]
                  ));
            end
          end
          for (int p = 0; p < int'(current.points.count); p++) begin
            if (int'(cand[s].eta) == current.points.eta[p]
                && int'(cand[s].phi) == current.points.phi[p]) begin
              points_found[p] = 1'b1;
              check(int'(cand[s].e_prev) == current.points.e_prev[p], $sformatf(
                    "%s: E_prev %0d at (%0d, %0d), the specification gives %0d",
                    current.name,
                    cand[s].e_prev,
                    cand[s].eta,
                    cand[s].phi,
                    current.points.e_prev[p]
                    ));
            end
          end
        end
      end
      seeds_seen += group_seeds;
      if (group_seeds > max_group_seeds) max_group_seeds = group_seeds;
      if (g == FirstCandGroup + CandGroups - 1) begin
        for (int p = 0; p < int'(current.points.count); p++) begin
          check(points_found[p], $sformatf(
                "%s: no seed at (%0d, %0d)",
                current.name,
                current.points.eta[p],
                current.points.phi[p]
                ));
        end
        for (int p = 0; p < int'(current.core_points.count); p++) begin
          check(core_points_found[p], $sformatf(
                "%s: no seed at (%0d, %0d)",
                current.name,
                current.core_points.eta[p],
                current.core_points.phi[p]
                ));
        end
        next_group = FirstCandGroup;
        in_flight[current.ctx.bank]--;
      end else begin
        next_group = g + 1;
      end
    end
  end

  // End and watchdog
  initial begin
    wait (driving_done);
    check(expected.size() == 0, $sformatf("%0d crossings gave no candidates", expected.size()));
    check(max_group_seeds == SlotsPerGroup, $sformatf(
          "fullest group had only %0d seeds", max_group_seeds));
    check(crossings_used > 0 && crossings_unused > 0, $sformatf(
          "previous map used in %0d crossings and unused in %0d", crossings_used, crossings_unused
          ));
    check(max_e_prev == 81 * MaxTowerEt, $sformatf("largest E_prev was %0d", max_e_prev));
    check(max_e_core == MaxCoreEt, $sformatf("largest E_core was %0d", max_e_core));

    // Every core size against every window, with a core smaller than the window wherever
    // the core size allows one
    for (int w = 0; w < int'(NumWindows); w++) begin
      for (int tau_core = 0; tau_core < int'(NumTauCores); tau_core++) begin
        check(core_seeds[w][tau_core] > 0, $sformatf(
              "no seed at W %0d, TAU_CORE %0d", 2 * w + 3, tau_core));
        if (core_half_of(tau_core, w + 1) < w + 1) begin
          check(core_partial[w][tau_core] > 0, $sformatf(
                "no E_core below ET at W %0d, TAU_CORE %0d", 2 * w + 3, tau_core));
        end
      end
    end
    $display("jetfind latency %0d cycles, %0d crossings, %0d seeds", latency, stimulus.size(),
             seeds_seen);
    $display("previous map used in %0d crossings and unused in %0d, %0d seeds with E_prev",
             crossings_used, crossings_unused, seeds_with_prev);
    $display("largest E_core %0d, seeds with E_core below ET per W and TAU_CORE:", max_e_core);
    for (int w = 0; w < int'(NumWindows); w++) begin
      $display("  W %0d: %0d/%0d %0d/%0d %0d/%0d %0d/%0d", 2 * w + 3, core_partial[w][0],
               core_seeds[w][0], core_partial[w][1], core_seeds[w][1], core_partial[w][2],
               core_seeds[w][2], core_partial[w][3], core_seeds[w][3]);
    end
    $display("tb_jetfind: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_jetfind: %0d checks failed", failed);
    $finish;
  end

  initial begin
    wait (cycle == MaxCycles);
    $fatal(1, "tb_jetfind: watchdog expired after %0d cycles", MaxCycles);
  end

endmodule
