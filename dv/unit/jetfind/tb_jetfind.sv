// Jet finder against a reference of pile-up, seeds and window sums on the whole map
module tb_jetfind;

  import tsk_pkg::*;

  localparam int unsigned Seed = 11;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned RandomCrossings = 600;
  localparam int unsigned MaxTowerEt = (1 << TowerEtW) - 1;
  localparam int unsigned MaxRingSum = NumCols * MaxTowerEt;

  typedef int unsigned et_map_t[NumRows][NumCols];
  typedef cand_t [CandGroups-1:0][SlotsPerGroup-1:0] cand_beats_t;

  typedef struct {
    et_map_t et;
    ctx_t ctx;
    int unsigned window;
    int unsigned seed_thr;
    bit pu_en;
    int unsigned gap;
    string name;
  } crossing_t;

  typedef struct {
    cand_beats_t beats;
    ctx_t ctx;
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

  // Reference from the pile-up, window and seed rules
  function automatic cand_beats_t reference(input crossing_t crossing);
    cand_beats_t beats;
    int unsigned corrected[NumRows][NumCols];
    int unsigned slots[CandGroups];
    int half;
    beats = '0;
    half  = int'(crossing.window) + 1;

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

    for (int r = CoreLo; r <= CoreHi; r++) begin
      for (int c = CoreLo; c <= CoreHi; c++) begin
        bit seed;
        int unsigned jet;
        seed = corrected[r][c] >= crossing.seed_thr;
        jet  = 0;
        for (int dr = -half; dr <= half; dr++) begin
          for (int dc = -half; dc <= half; dc++) begin
            int unsigned other;
            other = corrected[r+dr][c+dc];
            jet += other;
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
    ctx.first = 1'($urandom());
    ctx.snap = 1'($urandom());
    ctx.lane_mask = '0;
    ctx.err = NumErrKinds'($urandom());
    ctx.vtx_valid = 1'($urandom());
    ctx.zbin = ZBinW'($urandom());
    ctx.time_from_vtx = 1'($urandom());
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
    crossing.seed_thr = seed_thr;
    crossing.pu_en = pu_en;
    crossing.gap = 0;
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
    for (int w = 0; w < 4; w++) begin
      crossing_t copy;
      copy = crossing;
      copy.window = w;
      stimulus.push_back(copy);
    end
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

  // Random maps with every tower busy
  task automatic random_crossings();
    for (int n = 0; n < int'(RandomCrossings); n++) begin
      crossing_t   crossing;
      int unsigned hi;
      int unsigned thr;
      case ($urandom_range(
          3
      ))
        0: hi = 4;
        1: hi = 40;
        2: hi = 300;
        default: hi = MaxTowerEt;
      endcase
      thr = $urandom_range(hi + 1, 1);
      crossing = new_crossing($sformatf("random %0d", n), $urandom_range(3), thr, 1'($urandom()));
      fill(crossing, 1, hi);
      for (int k = $urandom_range(4); k > 0; k--) begin
        crossing.et[$urandom_range(NumRows-1)][$urandom_range(NumCols-1)] =
            $urandom_range(MaxTowerEt);
      end
      if ($urandom_range(3) == 0) begin
        for (int k = $urandom_range(3, 1); k > 0; k--) mask_lane(crossing, $urandom_range(35));
      end
      crossing.gap = ($urandom_range(4) == 0) ? $urandom_range(30) : 0;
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

  // Driver, a crossing every 11 cycles plus its gap. Settings of a bank change only while no
  // crossing of that bank is in flight.
  initial begin
    void'($urandom(Seed));
    reciprocal_check();
    directed();
    random_crossings();

    // Fields the jet finder does not use are left random
    for (int bank = 0; bank < 2; bank++) begin
      logic [16*32-1:0] bits;
      bits = {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
      cfg[bank] = bits[$bits(cfg_t)-1:0];
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    foreach (stimulus[n]) begin
      expected_t want;
      cfg_t settings;
      logic bank;

      bank = stimulus[n].ctx.bank;
      settings = cfg[bank];
      settings.window = win_e'(stimulus[n].window);
      settings.seed_thr = TowerEtW'(stimulus[n].seed_thr);
      settings.pu_en = stimulus[n].pu_en;
      #1;
      while (settings != cfg[bank] && in_flight[bank] != 0) begin
        @(negedge clk);
        #1;
      end
      cfg[bank] = settings;

      want.beats = reference(stimulus[n]);
      want.ctx = stimulus[n].ctx;
      want.start_cycle = cycle;
      want.name = $sformatf("%s, W %0d", stimulus[n].name, 2 * stimulus[n].window + 3);
      expected.push_back(want);
      in_flight[bank]++;

      for (int g = 0; g < NumRowGroups; g++) begin
        et_valid = 1'b1;
        et_group = 3'(g);
        for (int k = 0; k < RowsPerGroup; k++) begin
          for (int c = 0; c < NumCols; c++) begin
            et_rows[k][c] = TowerEtW'(stimulus[n].et[RowsPerGroup*g+k][c]);
          end
        end
        et_ctx = stimulus[n].ctx;
        @(negedge clk);
      end
      et_valid = 1'b0;
      et_rows  = 'x;
      et_ctx   = 'x;
      repeat (CyclesPerCrossing - NumRowGroups + stimulus[n].gap) @(negedge clk);
    end

    repeat (60) @(negedge clk);
    driving_done = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
  end

  // Monitor, six beats per crossing
  expected_t   current;
  int unsigned next_group = FirstCandGroup;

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
        group_seeds += int'(want.valid);
        check(same, $sformatf(
              "%s: group %0d slot %0d is %0d et %0d at (%0d, %0d), expected %0d et %0d at (%0d, %0d)",
              current.name,
              g,
              s,
              cand[s].valid,
              cand[s].et,
              cand[s].eta,
              cand[s].phi,
              want.valid,
              want.et,
              want.eta,
              want.phi
              ));
      end
      seeds_seen += group_seeds;
      if (group_seeds > max_group_seeds) max_group_seeds = group_seeds;
      if (g == FirstCandGroup + CandGroups - 1) begin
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
    $display("jetfind latency %0d cycles, %0d crossings, %0d seeds", latency, stimulus.size(),
             seeds_seen);
    $display("tb_jetfind: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_jetfind: %0d checks failed", failed);
    $finish;
  end

  initial begin
    wait (cycle == MaxCycles);
    $fatal(1, "tb_jetfind: watchdog expired after %0d cycles", MaxCycles);
  end

endmodule
