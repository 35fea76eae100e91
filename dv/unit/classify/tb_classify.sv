// Classifier against a reference built from the specification's classification rules
module tb_classify;
  import tsk_pkg::*;

  localparam int unsigned Seed = 11;
  localparam int unsigned Crossings = 400;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned FjetLatency = 5;
  localparam int unsigned SummaryLatency = 11;
  localparam int unsigned LutTimeout = 32;
  localparam int unsigned MaxCore = 25 * 1023;
  localparam int unsigned MaxIsoField = 63;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic tjet_valid = 1'b0;
  logic [2:0] tjet_pair = '0;
  tjet_t [JetsPerCycle-1:0] tjet = '0;
  logic [SeedCountW-1:0] seed_count = '0;
  ctx_t tjet_ctx = '0;
  cfg_t [1:0] cfg = '0;
  shape_cfg_t [1:0] shape_cfg = '0;
  lut_req_t lut_req = '0;
  lut_rsp_t lut_rsp;
  logic upset_en = 1'b0;
  mem_init_t mem_init = '0;
  upset_report_t upset;
  logic tmr_err;
  xing_upset_t xing_upset = '0;
  logic fjet_valid;
  logic [2:0] fjet_pair;
  fjet_t [JetsPerCycle-1:0] fjet;
  logic summary_valid;
  summary_t summary;
  logic [SeedCountW-1:0] fjet_seed_count;
  ctx_t fjet_ctx;

  tsk_classify u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tjet_valid_i   (tjet_valid),
      .tjet_pair_i    (tjet_pair),
      .tjet_i         (tjet),
      .seed_count_i   (seed_count),
      .tjet_ctx_i     (tjet_ctx),
      .cfg_i          (cfg),
      .shape_cfg_i    (shape_cfg),
      .lut_req_i      (lut_req),
      .lut_rsp_o      (lut_rsp),
      .upset_en_i     (upset_en),
      .mem_init_i     (mem_init),
      .upset_o        (upset),
      .tmr_err_o      (tmr_err),
      .xing_upset_i   (xing_upset),
      .fjet_valid_o   (fjet_valid),
      .fjet_pair_o    (fjet_pair),
      .fjet_o         (fjet),
      .summary_valid_o(summary_valid),
      .summary_o      (summary),
      .seed_count_o   (fjet_seed_count),
      .fjet_ctx_o     (fjet_ctx)
  );

  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  initial begin
    #(10 * WatchdogCycles);
    $display("tb_classify: watchdog expired at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_classify: watchdog");
  end

  // Threshold tables as software loaded them: [table][bank][index], table 0 delayed
  logic signed [ThrW-1:0] thr_model[2][2][ThrEntries];

  // Isolation table as software loaded it, [bank][index], x where never written
  logic [TauIsoW-1:0] iso_model[2][TauIsoEntries];
  bit iso_loaded;

  function automatic int et_bin(input logic bank, input logic [JetEtW-1:0] et);
    int bin;
    bin = 0;
    for (int i = 0; i < NumEtEdges; i++) if (cfg[bank].et_edge[i] <= et) bin++;
    return bin;
  endfunction

  // Both out-of-time cuts, each with >=
  function automatic bit oot_cuts(input logic bank, input tjet_t jet);
    return longint'(jet.e_prev) >= longint'(cfg[bank].oot_thr) &&
        256 * longint'(jet.e_prev) >= longint'(cfg[bank].oot_frac) * longint'(jet.et);
  endfunction

  // Shape rules: narrow with >=, E_iso against the table with <=
  function automatic bit ref_narrow(input logic bank, input tjet_t jet);
    return 256 * longint'(jet.e_core) >= longint'(shape_cfg[bank].narrow_frac) * longint'(jet.et);
  endfunction

  function automatic bit ref_core_ok(input logic bank, input tjet_t jet);
    return longint'(jet.e_core) >= longint'(shape_cfg[bank].tau_et_min);
  endfunction

  function automatic longint ref_e_iso(input tjet_t jet);
    return longint'(jet.et) - longint'(jet.e_core);
  endfunction

  // Words given two bad bits by the test, [copy][table][word] with table 2 the isolation
  // table and word 384 bank + index, until written again
  bit bad_word[2][3][2*ThrEntries];

  // Reference classification. The table is only looked at once narrow and the core test
  // pass, so an entry never loaded stays out of the flag. A timed jet uses both threshold
  // words and a narrow jet whose core passes uses its isolation word. bad_used counts the used
  // words that are uncorrectable.
  function automatic fjet_t ref_jet(input tjet_t jet, input logic bank, input logic prev_used,
                                    input int copy, output int bad_used);
    fjet_t f;
    int bin;
    longint lhs;
    longint rhs;
    int index;
    int word;
    bit late;
    bit vetoed;
    bit thr_bad;
    longint e_iso;

    f = '0;
    bad_used = 0;
    if (!jet.valid) return f;
    bin = et_bin(bank, jet.et);
    lhs = 256 * longint'(jet.e_timed);
    rhs = longint'(cfg[bank].frac_min) * longint'(jet.e);
    index = 16 * int'(jet.eta) + bin;
    word = int'(ThrEntries) * int'(bank) + index;
    f.valid = 1'b1;
    f.timed = jet.s0_pos && jet.e > 0 && lhs >= rhs;
    thr_bad = bad_word[copy][0][word] || bad_word[copy][1][word];
    if (f.timed) bad_used = int'(bad_word[copy][0][word]) + int'(bad_word[copy][1][word]);
    f.timed = f.timed && !thr_bad;
    late = f.timed && jet.time_q > thr_model[0][bank][index];
    vetoed = late && cfg[bank].oot_en && prev_used && oot_cuts(bank, jet);
    f.vetoed = vetoed;
    f.delayed = late && !vetoed;
    f.early = f.timed && !late && jet.time_q < thr_model[1][bank][index];
    f.prompt = f.timed && !late && !f.early;
    f.et_bin = EtBinW'(bin);
    f.et = jet.et;
    f.eta = jet.eta;
    f.phi = jet.phi;
    f.time_q = jet.time_q;
    f.spread = jet.spread;
    f.e_prev = jet.e_prev;
    e_iso = ref_e_iso(jet);
    f.narrow = ref_narrow(bank, jet);
    f.e_iso = IsoFieldW'(e_iso > MaxIsoField ? MaxIsoField : e_iso);
    f.tau = 1'b0;
    if (f.narrow && ref_core_ok(bank, jet)) begin
      if (bad_word[copy][2][word]) bad_used++;
      else f.tau = e_iso <= longint'(iso_model[bank][index]);
    end
    return f;
  endfunction

  // LUT bus
  semaphore lut_lock = new(1);
  int unsigned lut_accesses;

  task automatic lut_access(input logic write, input lut_id_e id, input bank_sel_e bank,
                            input int unsigned index, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    int unsigned waited;
    lut_lock.get(1);
    @(negedge clk);
    lut_req.valid = 1'b1;
    lut_req.write = write;
    lut_req.id = id;
    lut_req.bank = bank;
    lut_req.index = LutIndexW'(index);
    lut_req.wdata = wdata;
    waited = 0;
    do begin
      @(posedge clk);
      #1;
      waited++;
    end while (!lut_rsp.ack && waited < 200);
    check(lut_rsp.ack, $sformatf("LUT access %s %0d not acked", id.name(), index));
    check(waited <= LutTimeout, $sformatf("LUT access took %0d cycles", waited));
    rdata = lut_rsp.rdata;
    err   = lut_rsp.err;

    // The request drops in the cycle after the ack
    @(posedge clk);
    #1;
    lut_req = '0;
    @(posedge clk);
    #1;
    check(!lut_rsp.ack, "second ack for one LUT access");
    lut_accesses++;
    lut_lock.put(1);
  endtask

  task automatic thr_write(input int table_sel, input bank_sel_e bank, input int unsigned index,
                           input logic [ThrW-1:0] value);
    logic [31:0] rdata;
    logic err;
    lut_access(1'b1, table_sel == 0 ? LutThrDelayed : LutThrEarly, bank, index, {
               14'($urandom()), value}, rdata, err);
    check(!err, "threshold write answered with an error");
    for (int b = 0; b < 2; b++) begin
      if (bank == BankSelBoth || int'(bank) == b) begin
        thr_model[table_sel][b][index] = value;
        for (int c = 0; c < 2; c++) bad_word[c][table_sel][int'(ThrEntries)*b+int'(index)] = 1'b0;
      end
    end
  endtask

  task automatic iso_write(input bank_sel_e bank, input int unsigned index,
                           input logic [TauIsoW-1:0] value);
    logic [31:0] rdata;
    logic err;
    lut_access(1'b1, LutTauIso, bank, index, {15'($urandom()), value}, rdata, err);
    check(!err, "isolation write answered with an error");
    for (int b = 0; b < 2; b++) begin
      if (bank == BankSelBoth || int'(bank) == b) begin
        iso_model[b][index] = value;
        for (int c = 0; c < 2; c++) bad_word[c][2][int'(ThrEntries)*b+int'(index)] = 1'b0;
      end
    end
  endtask

  task automatic iso_read_check(input int bank, input int unsigned index);
    logic [31:0] rdata;
    logic err;
    lut_access(1'b0, LutTauIso, bank_sel_e'(bank), index, '0, rdata, err);
    check(!err && rdata == {15'b0, iso_model[bank][index]}, $sformatf(
          "read of the isolation table bank %0d index %0d gave %h, expected %h",
          bank,
          index,
          rdata,
          iso_model[bank][index]
          ));
  endtask

  // An isolation limit, often small enough for a core of a few towers to pass
  function automatic logic [TauIsoW-1:0] random_iso();
    case ($urandom_range(
        3
    ))
      0: return TauIsoW'($urandom_range(100));
      1: return TauIsoW'($urandom_range(2000));
      2: return '1;
      default: return TauIsoW'($urandom());
    endcase
  endfunction

  task automatic thr_read_check(input int table_sel, input int bank, input int unsigned index);
    logic [31:0] rdata;
    logic err;
    lut_access(1'b0, table_sel == 0 ? LutThrDelayed : LutThrEarly, bank_sel_e'(bank), index, '0,
               rdata, err);
    check(!err && rdata == {14'b0, thr_model[table_sel][bank][index]}, $sformatf(
          "read of table %0d bank %0d index %0d gave %h, expected %h",
          table_sel,
          bank,
          index,
          rdata,
          thr_model[table_sel][bank][index]
          ));
  endtask

  // Expected output beats
  typedef struct {
    longint unsigned due;
    logic [2:0] pair;
    fjet_t [JetsPerCycle-1:0] jet;
    logic [SeedCountW-1:0] seed;
    ctx_t ctx;
  } beat_t;

  typedef struct {
    longint unsigned due;
    summary_t sum;
  } sum_t;

  beat_t expect_beat[$];
  sum_t  expect_sum [$];

  // E_prev at or next to OOT_THR or the smallest E_prev that passes OOT_FRAC, or past 16 bits
  function automatic logic [JetEtW-1:0] make_e_prev(input logic bank, input logic [JetEtW-1:0] et);
    longint v;
    longint frac_edge;
    frac_edge = (longint'(cfg[bank].oot_frac) * longint'(et) + 255) / 256;
    case ($urandom_range(
        8
    ))
      0: v = longint'(cfg[bank].oot_thr);
      1: v = longint'(cfg[bank].oot_thr) - 1;
      2: v = longint'(cfg[bank].oot_thr) + 1;
      3: v = frac_edge;
      4: v = frac_edge - 1;
      5: v = longint'($urandom_range(131071, 65536));
      6: v = 0;
      7: v = 131071;
      default: v = longint'($urandom_range(131071));
    endcase
    if (v < 0) v = 0;
    if (v > 131071) v = 131071;
    return JetEtW'(v);
  endfunction

  // E_core at or next to the narrow boundary, TAU_ET_MIN, the isolation limit or the top of
  // the E_iso field. It stays within the jet ET, and below the largest core sum until the
  // isolation table is loaded, since TAU_ET_MIN at its reset value is what keeps the unloaded
  // table out of the flags.
  function automatic logic [CoreEW-1:0] make_e_core(input logic bank, input logic [JetEtW-1:0] et,
                                                    input int index);
    longint v;
    longint hi;
    longint narrow_edge;
    longint e;
    e  = longint'(et);
    hi = iso_loaded ? 32767 : longint'(MaxCore);
    if (hi > e) hi = e;
    narrow_edge = (longint'(shape_cfg[bank].narrow_frac) * e + 255) / 256;
    case ($urandom_range(
        11
    ))
      0: v = narrow_edge;
      1: v = narrow_edge - 1;
      2: v = longint'(shape_cfg[bank].tau_et_min);
      3: v = longint'(shape_cfg[bank].tau_et_min) - 1;
      4: v = iso_loaded ? e - longint'(iso_model[bank][index]) : e;
      5: v = iso_loaded ? e - longint'(iso_model[bank][index]) - 1 : e - 1;
      6: v = e - MaxIsoField;
      7: v = e - MaxIsoField - 1;
      8: v = e;
      9: v = 0;
      default: v = longint'($urandom_range(int'(hi)));
    endcase
    if (v < 0) v = 0;
    if (v > hi) v = hi;
    return CoreEW'(v);
  endfunction

  // Jet generator, biased to land on edges, thresholds and the fraction boundaries. Mode 2
  // makes most jets late and puts some ET on a multiple of 256, where the OOT_FRAC boundary
  // is met exactly.
  function automatic tjet_t make_jet(input logic bank, input bit valid, input int mode);
    tjet_t j;
    int bin;
    int index;
    int boundary;
    logic signed [ThrW-1:0] thr;

    j = '0;
    j.valid = valid;
    j.eta = RowW'($urandom_range(CoreHi, CoreLo));
    j.phi = ColW'($urandom_range(CoreHi, CoreLo));
    case ($urandom_range(
        3
    ))
      0: j.et = cfg[bank].et_edge[$urandom_range(NumEtEdges-1)];
      1: j.et = cfg[bank].et_edge[$urandom_range(NumEtEdges-1)] - JetEtW'(1);
      2: j.et = JetEtW'($urandom_range(3) == 0 ? 0 : $urandom_range(400));
      default: j.et = JetEtW'($urandom());
    endcase
    j.s0_pos = $urandom_range(9) != 0;
    j.e = JetEW'($urandom_range(9) == 0 ? 0 : $urandom_range(1, 200000));
    j.e_timed = JetEW'($urandom_range(int'(j.e)));
    j.spread = SpreadW'($urandom());
    if (mode == 2 && $urandom_range(2) == 0) j.et = JetEtW'(256 * $urandom_range(128, 1));
    if (mode == 3) j.et = JetEtW'($urandom_range(3000, 1));
    if (j.et == '0) j.et = JetEtW'(1);
    j.e_prev = make_e_prev(bank, j.et);

    // Fraction exactly at, just above or just below FRAC_MIN
    if (mode == 1 && j.e != 0) begin
      if ($urandom_range(1) == 0) j.e = JetEW'(256 * $urandom_range(1, 700));
      boundary  = int'((longint'(cfg[bank].frac_min) * longint'(j.e) + 255) / 256);
      j.e_timed = JetEW'(boundary + $urandom_range(2) - 1);
      if (j.e_timed > j.e) j.e_timed = j.e;
    end

    // Time at or next to a threshold
    bin   = et_bin(bank, j.et);
    index = 16 * int'(j.eta) + bin;
    thr   = thr_model[$urandom_range(1)][bank][index];
    case ($urandom_range(
        3
    ))
      0: j.time_q = thr;
      1: j.time_q = thr + 18'sd1;
      2: j.time_q = thr - 18'sd1;
      default: j.time_q = JetTimeW'($urandom());
    endcase
    if (mode == 2 && $urandom_range(3) != 0) begin
      thr = thr_model[0][bank][index];
      if (thr != 18'sh1FFFF) j.time_q = thr + JetTimeW'($urandom_range(1, 2));
    end
    j.e_core = make_e_core(bank, j.et, index);
    return j;
  endfunction

  // Random shape parameters, NARROW_FRAC often at its ends
  task automatic make_shape(input int b);
    shape_cfg[b].tau_core = TauCoreW'($urandom());
    case ($urandom_range(
        4
    ))
      0: shape_cfg[b].narrow_frac = '0;
      1: shape_cfg[b].narrow_frac = NarrowFracW'(MaxNarrowFrac);
      default: shape_cfg[b].narrow_frac = NarrowFracW'($urandom_range(MaxNarrowFrac));
    endcase
    case ($urandom_range(
        4
    ))
      0: shape_cfg[b].tau_et_min = '0;
      1: shape_cfg[b].tau_et_min = TauEtMinW'($urandom_range(MaxCore, 2000));
      default: shape_cfg[b].tau_et_min = TauEtMinW'($urandom_range(2000));
    endcase
  endtask

  // Random configuration; edges may repeat and need not be sorted
  task automatic make_cfg(input int b);
    cfg[b].frac_min = FracW'($urandom_range(256));
    if ($urandom_range(4) == 0) cfg[b].frac_min = '0;
    if ($urandom_range(4) == 0) cfg[b].frac_min = FracW'(256);
    cfg[b].oot_en   = $urandom_range(3) != 0;
    cfg[b].oot_thr  = JetEtW'($urandom_range(2000));
    cfg[b].oot_frac = OotFracW'($urandom_range(300));
    for (int i = 0; i < NumEtEdges; i++) begin
      cfg[b].et_edge[i] = JetEtW'($urandom_range(1, 2000));
      if (i == 3 && b == 1) cfg[b].et_edge[i] = '0;
      if (i == 7) cfg[b].et_edge[i] = cfg[b].et_edge[6];
      if (i == 14) cfg[b].et_edge[i] = '1;
    end
  endtask

  // Crossing driver
  int unsigned seq;
  int unsigned bin_seen[2][16];
  int unsigned flags_seen[5];
  int unsigned frac_edge_seen;

  // Veto cases the test must reach
  typedef enum int {
    VetoAtThr,
    KeptBelowThr,
    VetoAtFrac,
    KeptBelowFrac,
    VetoThrZero,
    VetoThrMax,
    VetoFracZero,
    VetoFracMax,
    KeptFracMax,
    KeptDisabled,
    KeptNoPrevious,
    VetoWideEPrev,
    KeptWideEPrev,
    NumVetoCases
  } veto_case_e;

  int unsigned veto_seen[NumVetoCases];

  // Shape cases the test must reach
  typedef enum int {
    NarrowAtEdge,
    NotNarrowBelowEdge,
    NarrowFracZero,
    NarrowFracMax,
    NotNarrowFracMax,
    TauAtIsoLimit,
    NotTauAboveIsoLimit,
    TauAtCoreMin,
    NotTauBelowCoreMin,
    FailNarrowOnly,
    FailCoreOnly,
    FailIsoOnly,
    IsoAtFieldTop,
    IsoAboveFieldTop,
    NarrowDelayed,
    NarrowVetoed,
    NarrowNoTable,
    SingleTower,
    NumShapeCases
  } shape_case_e;

  int unsigned shape_seen[NumShapeCases];

  function automatic void count_shape_cases(input logic bank, input tjet_t jet, input fjet_t f);
    longint product;
    longint scaled;
    longint e_iso;
    longint limit;
    longint core_min;
    bit core_ok;
    bit iso_ok;
    product = longint'(shape_cfg[bank].narrow_frac) * longint'(jet.et);
    scaled = 256 * longint'(jet.e_core);
    e_iso = ref_e_iso(jet);
    limit = iso_loaded ? longint'(iso_model[bank][16*int'(jet.eta)+int'(f.et_bin)]) : -1;
    core_min = longint'(shape_cfg[bank].tau_et_min);
    core_ok = ref_core_ok(bank, jet);
    iso_ok = iso_loaded && e_iso <= limit;
    if (f.narrow && scaled == product) shape_seen[NarrowAtEdge]++;
    if (!f.narrow && scaled + 256 >= product) shape_seen[NotNarrowBelowEdge]++;
    if (f.narrow && shape_cfg[bank].narrow_frac == 0) shape_seen[NarrowFracZero]++;
    if (f.narrow && shape_cfg[bank].narrow_frac == MaxNarrowFrac) shape_seen[NarrowFracMax]++;
    if (!f.narrow && shape_cfg[bank].narrow_frac == MaxNarrowFrac) shape_seen[NotNarrowFracMax]++;
    if (f.tau && e_iso == limit) shape_seen[TauAtIsoLimit]++;
    if (f.narrow && core_ok && e_iso == limit + 1) shape_seen[NotTauAboveIsoLimit]++;
    if (f.tau && longint'(jet.e_core) == core_min) shape_seen[TauAtCoreMin]++;
    if (f.narrow && iso_ok && longint'(jet.e_core) == core_min - 1)
      shape_seen[NotTauBelowCoreMin]++;
    if (!f.narrow && core_ok && iso_ok) shape_seen[FailNarrowOnly]++;
    if (f.narrow && !core_ok && iso_ok) shape_seen[FailCoreOnly]++;
    if (f.narrow && core_ok && iso_loaded && !iso_ok) shape_seen[FailIsoOnly]++;
    if (e_iso == MaxIsoField) shape_seen[IsoAtFieldTop]++;
    if (e_iso > MaxIsoField) shape_seen[IsoAboveFieldTop]++;
    if (f.narrow && f.delayed) shape_seen[NarrowDelayed]++;
    if (f.narrow && f.vetoed) shape_seen[NarrowVetoed]++;
    if (f.narrow && !iso_loaded && core_min == TauEtMinReset) shape_seen[NarrowNoTable]++;
    if (jet.et == 1 && jet.e_core == 1 && shape_cfg[bank].narrow_frac == MaxNarrowFrac &&
        f.narrow && f.e_iso == 0)
      shape_seen[SingleTower]++;
  endfunction

  function automatic void count_veto_cases(input logic bank, input logic prev_used,
                                           input tjet_t jet, input fjet_t f);
    longint e_prev;
    longint thr;
    longint product;
    bit late;
    bit thr_ok;
    bit frac_ok;
    e_prev = longint'(jet.e_prev);
    thr = longint'(cfg[bank].oot_thr);
    product = longint'(cfg[bank].oot_frac) * longint'(jet.et);
    late = f.delayed || f.vetoed;
    thr_ok = e_prev >= thr;
    frac_ok = 256 * e_prev >= product;
    if (f.vetoed && e_prev == thr) veto_seen[VetoAtThr]++;
    if (f.vetoed && 256 * e_prev == product) veto_seen[VetoAtFrac]++;
    if (f.vetoed && thr == 0) veto_seen[VetoThrZero]++;
    if (f.vetoed && thr == 131071) veto_seen[VetoThrMax]++;
    if (f.vetoed && cfg[bank].oot_frac == 0) veto_seen[VetoFracZero]++;
    if (f.vetoed && cfg[bank].oot_frac == 1023) veto_seen[VetoFracMax]++;
    if (f.vetoed && e_prev > 65535) veto_seen[VetoWideEPrev]++;
    if (late && cfg[bank].oot_en && prev_used) begin
      if (e_prev == thr - 1 && frac_ok) veto_seen[KeptBelowThr]++;
      if (thr_ok && 256 * e_prev < product && 256 * (e_prev + 1) >= product) begin
        veto_seen[KeptBelowFrac]++;
      end
      if (thr_ok && !frac_ok && cfg[bank].oot_frac == 1023) veto_seen[KeptFracMax]++;
    end
    if (late && !cfg[bank].oot_en && prev_used && thr_ok && frac_ok) veto_seen[KeptDisabled]++;
    if (late && cfg[bank].oot_en && !prev_used && thr == 0 && cfg[bank].oot_frac == 0) begin
      veto_seen[KeptNoPrevious]++;
    end
    if (f.delayed && e_prev > 65535) veto_seen[KeptWideEPrev]++;
  endfunction

  // The cell-side upset bit of the next crossing, random when negative. Weighting has gated
  // it with UPSET_EN already, so it reaches the summary whatever the classifier's UPSET_EN.
  int cell_bit_next = -1;
  int unsigned cell_bits_seen;
  int unsigned jet_upsets_seen;

  // Uncorrectable words that the jets used while UPSET_EN was set
  longint unsigned expect_uncorr;

  // One crossing of given jets, with its expected beats and summary
  task automatic send_jets(input logic bank, input tjet_t jets[NumJets], input logic prev_used,
                           input logic [SeedCountW-1:0] seeds, output fjet_t refs[NumJets]);
    summary_t sum;
    ctx_t ctx;
    int bad_used;
    int bad_total;
    bit cell_bit;

    ctx = '0;
    ctx.xing = XingW'(seq % 3564);
    ctx.seq = SeqW'(seq);
    ctx.seq_mod3 = 2'(seq % 3);
    ctx.bank = bank;
    ctx.first = (seq % 3564) == 0;
    ctx.lane_mask = NumLanes'({$urandom(), $urandom()});
    ctx.zbin = ZBinW'($urandom());
    ctx.prev_used = prev_used;
    sum = '0;
    bad_total = 0;
    cell_bit = cell_bit_next < 0 ? $urandom_range(3) == 0 : cell_bit_next != 0;
    for (int r = 0; r < NumJets; r++) begin
      refs[r] = ref_jet(jets[r], bank, prev_used, r % 2, bad_used);
      bad_total += bad_used;
      if (refs[r].valid) begin
        bin_seen[r%2][refs[r].et_bin]++;
        if (refs[r].vetoed) flags_seen[4]++;
        else if (refs[r].delayed) flags_seen[2]++;
        else if (refs[r].early) flags_seen[3]++;
        else if (refs[r].prompt) flags_seen[1]++;
        else flags_seen[0]++;
        if (jets[r].e != 0 && 256 * longint'(jets[r].e_timed) ==
            longint'(cfg[bank].frac_min) * longint'(jets[r].e))
          frac_edge_seen++;
        count_veto_cases(bank, prev_used, jets[r], refs[r]);
        count_shape_cases(bank, jets[r], refs[r]);
      end
      sum.n_delayed += JetCountW'(refs[r].delayed);
      sum.n_early += JetCountW'(refs[r].early);
      sum.n_prompt += JetCountW'(refs[r].prompt);
      sum.n_vetoed += JetCountW'(refs[r].vetoed);
      sum.n_narrow += JetCountW'(refs[r].narrow);
      sum.n_tau += JetCountW'(refs[r].tau);
      sum.n_narrow_delayed += JetCountW'(refs[r].narrow && refs[r].delayed);
      if (refs[r].delayed) sum.ht_delayed += HtW'(jets[r].et);
    end
    sum.upset = cell_bit || (upset_en && bad_total != 0);
    if (upset_en) expect_uncorr += longint'(bad_total);
    if (cell_bit) cell_bits_seen++;
    if (upset_en && bad_total != 0) jet_upsets_seen++;

    for (int p = 0; p < PairsPerCrossing; p++) begin
      beat_t b;
      @(negedge clk);
      xing_upset = '0;
      if (p == 0) xing_upset = '{valid: 1'b1, seq: SeqW'(seq), upset: cell_bit};
      tjet_valid = 1'b1;
      tjet_pair = 3'(p);
      tjet[0] = jets[2*p];
      tjet[1] = jets[2*p+1];
      seed_count = seeds;
      tjet_ctx = ctx;
      b.due = cycle + longint'(FjetLatency);
      b.pair = 3'(p);
      b.jet[0] = refs[2*p];
      b.jet[1] = refs[2*p+1];
      b.seed = seeds;
      b.ctx = ctx;
      expect_beat.push_back(b);
      if (p == 0) expect_sum.push_back('{due: cycle + longint'(SummaryLatency), sum: sum});
    end
    @(negedge clk);
    tjet_valid = 1'b0;
    tjet = 'x;
    tjet_ctx = 'x;
    seq++;
  endtask

  task automatic send_crossing(input logic bank, input int unsigned n_jets, input int mode,
                               input logic prev_used);
    tjet_t jets[NumJets];
    fjet_t refs[NumJets];
    logic [SeedCountW-1:0] seeds;

    seeds = SeedCountW'(n_jets + (n_jets == NumJets ? $urandom_range(50) : 0));
    for (int r = 0; r < NumJets; r++) jets[r] = make_jet(bank, r < int'(n_jets), mode);
    send_jets(bank, jets, prev_used, seeds, refs);
  endtask

  // Output checker
  always @(negedge clk) begin
    if (rst_n) begin
      if (fjet_valid) begin
        if (expect_beat.size() == 0) check(1'b0, "unexpected flagged-jet beat");
        else begin
          beat_t b;
          b = expect_beat.pop_front();
          check(cycle == b.due, $sformatf("beat at cycle %0d, expected %0d", cycle, b.due));
          check(fjet_pair == b.pair, $sformatf("pair %0d, expected %0d", fjet_pair, b.pair));
          check(fjet_ctx == b.ctx && fjet_seed_count == b.seed, "context or seed count");
          for (int j = 0; j < JetsPerCycle; j++) begin
            check(!$isunknown(fjet[j]), $sformatf(
                  "pair %0d jet %0d: unknown bits in %p", b.pair, j, fjet[j]));
            if (b.jet[j].valid) begin
              check(fjet[j] == b.jet[j], $sformatf(
                    "pair %0d jet %0d: got %p, expected %p", b.pair, j, fjet[j], b.jet[j]));
            end else begin
              check(
                  !fjet[j].valid && !fjet[j].prompt && !fjet[j].delayed && !fjet[j].early &&
                    !fjet[j].vetoed && !fjet[j].narrow && !fjet[j].tau && fjet[j].e_iso == '0,
                  $sformatf("pair %0d jet %0d: empty rank carries a flag", b.pair, j));
            end
          end
        end
      end else begin
        check(expect_beat.size() == 0 || expect_beat[0].due != cycle, "missing beat");
      end

      if (summary_valid) begin
        if (expect_sum.size() == 0) check(1'b0, "unexpected summary");
        else begin
          sum_t s;
          s = expect_sum.pop_front();
          check(cycle == s.due, $sformatf("summary at cycle %0d, expected %0d", cycle, s.due));
          check(!$isunknown(summary) && summary == s.sum, $sformatf(
                "summary %p, expected %p", summary, s.sum));
        end
      end
    end
  end

  // LUT traffic on the bank that the crossings in flight do not use
  bit   stream_done;
  logic stream_bank;
  bit   flips_on;

  task automatic shadow_traffic();
    while (!stream_done) begin
      int t;
      int unsigned index;
      t = $urandom_range(2);
      index = $urandom_range(ThrEntries - 1);
      if (t == 2) begin
        if ($urandom_range(2) == 0) iso_read_check(int'(!stream_bank), index);
        else iso_write(bank_sel_e'(!stream_bank), index, random_iso());
      end else if ($urandom_range(2) == 0) begin
        thr_read_check(t, int'(!stream_bank), index);
      end else begin
        thr_write(t, bank_sel_e'(!stream_bank), index, ThrW'($urandom()));
      end
    end
  endtask

  // Crossings with one set of out-of-time parameters on the stream's bank
  task automatic oot_phase(input logic enable, input int unsigned thr, input int unsigned frac,
                           input logic prev_used);
    while (expect_beat.size() != 0) @(negedge clk);
    cfg[stream_bank].oot_en   = enable;
    cfg[stream_bank].oot_thr  = JetEtW'(thr);
    cfg[stream_bank].oot_frac = OotFracW'(frac);
    make_shape(stream_bank);
    for (int n = 0; n < 24; n++) begin
      send_crossing(stream_bank, 12, n % 4 == 0 ? 0 : (n % 4 == 1 ? 3 : 2), prev_used);
      repeat (n % 2 == 0 ? 4 : 0) @(negedge clk);
    end
  endtask

  // The example of the specification: a late jet of ET 300 with E_prev 90 and OOT_THR 50 is
  // vetoed at OOT_FRAC 76 and stays delayed at 77
  task automatic spec_example();
    tjet_t jets[NumJets];
    fjet_t refs[NumJets];
    int index;

    while (expect_beat.size() != 0) @(negedge clk);
    foreach (jets[r]) jets[r] = '0;
    jets[0].valid = 1'b1;
    jets[0].et = JetEtW'(300);
    jets[0].eta = RowW'(9);
    jets[0].phi = ColW'(12);
    jets[0].s0_pos = 1'b1;
    jets[0].e = JetEW'(1000);
    jets[0].e_timed = JetEW'(1000);
    jets[0].time_q = JetTimeW'(100);
    jets[0].spread = SpreadW'(7);
    jets[0].e_prev = JetEtW'(90);
    index = 16 * 9 + et_bin(stream_bank, jets[0].et);
    thr_write(0, bank_sel_e'(stream_bank), index, ThrW'(0));
    thr_write(1, bank_sel_e'(stream_bank), index, ThrW'(-1000));

    for (int frac = 76; frac <= 77; frac++) begin
      while (expect_beat.size() != 0) @(negedge clk);
      cfg[stream_bank].oot_en   = 1'b1;
      cfg[stream_bank].oot_thr  = JetEtW'(50);
      cfg[stream_bank].oot_frac = OotFracW'(frac);
      send_jets(stream_bank, jets, 1'b1, SeedCountW'(1), refs);
      check(
          refs[0].vetoed == (frac == 76) && refs[0].delayed == (frac == 77), $sformatf(
          "reference at OOT_FRAC %0d: vetoed %0d delayed %0d", frac, refs[0].vetoed, refs[0].delayed
          ));
    end
  endtask

  // Directed shape cases, one jet per row so that each has an isolation entry of its own
  function automatic tjet_t shape_jet(input int row, input int et, input int e_core);
    tjet_t j;
    j = '0;
    j.valid = 1'b1;
    j.eta = RowW'(row);
    j.phi = ColW'(12);
    j.et = JetEtW'(et);
    j.e_core = CoreEW'(e_core);
    j.spread = SpreadW'(3);
    return j;
  endfunction

  task automatic set_iso(input tjet_t jet, input int limit);
    iso_write(bank_sel_e'(stream_bank), 16 * int'(jet.eta) + et_bin(stream_bank, jet.et),
              TauIsoW'(limit));
  endtask

  task automatic expect_shape(input fjet_t f, input bit narrow, input bit tau, input int e_iso,
                              input string what);
    check(f.narrow == narrow && f.tau == tau && int'(f.e_iso) == e_iso, $sformatf(
          "reference for %s: narrow %0d tau %0d E_iso field %0d, expected %0d %0d %0d",
          what,
          f.narrow,
          f.tau,
          f.e_iso,
          narrow,
          tau,
          e_iso
          ));
  endtask

  task automatic shape_cases();
    tjet_t jets[NumJets];
    fjet_t refs[NumJets];
    int et[9] = '{512, 512, 512, 512, 200, 200, 213, 214, 212};
    int e_core[9] = '{200, 199, 250, 250, 150, 149, 150, 150, 150};
    int limit[9] = '{312, 1000, 262, 261, 50, 51, 100, 100, 61};

    // NARROW_FRAC 100 and TAU_ET_MIN 150. 256 · 200 = 100 · 512 exactly.
    while (expect_beat.size() != 0) @(negedge clk);
    shape_cfg[stream_bank].narrow_frac = NarrowFracW'(100);
    shape_cfg[stream_bank].tau_et_min  = TauEtMinW'(150);
    foreach (jets[r]) jets[r] = '0;
    for (int r = 0; r < 9; r++) begin
      jets[r] = shape_jet(4 + r, et[r], e_core[r]);
      set_iso(jets[r], limit[r]);
    end
    send_jets(stream_bank, jets, 1'b0, SeedCountW'(9), refs);
    expect_shape(refs[0], 1, 1, 63, "256 E_core equal to NARROW_FRAC ET");
    expect_shape(refs[1], 0, 0, 63, "256 E_core one step below NARROW_FRAC ET");
    expect_shape(refs[2], 1, 1, 63, "E_iso at its limit");
    expect_shape(refs[3], 1, 0, 63, "E_iso one above its limit");
    expect_shape(refs[4], 1, 1, 50, "E_core at TAU_ET_MIN");
    expect_shape(refs[5], 1, 0, 51, "E_core one below TAU_ET_MIN");
    expect_shape(refs[6], 1, 1, 63, "E_iso of 63");
    expect_shape(refs[7], 1, 1, 63, "E_iso of 64");
    expect_shape(refs[8], 1, 0, 62, "E_iso of 62 above its limit");
    expect_shape(refs[9], 0, 0, 0, "an empty rank");

    // NARROW_FRAC 0 makes every jet narrow, and TAU_ET_MIN 0 passes every core
    while (expect_beat.size() != 0) @(negedge clk);
    shape_cfg[stream_bank].narrow_frac = '0;
    shape_cfg[stream_bank].tau_et_min  = '0;
    foreach (jets[r]) jets[r] = '0;
    jets[0] = shape_jet(4, 1000, 0);
    jets[1] = shape_jet(5, 1, 0);
    set_iso(jets[0], 1000);
    set_iso(jets[1], 0);
    send_jets(stream_bank, jets, 1'b0, SeedCountW'(2), refs);
    expect_shape(refs[0], 1, 1, 63, "NARROW_FRAC 0 with no core energy");
    expect_shape(refs[1], 1, 0, 1, "NARROW_FRAC 0 with E_iso 1 over a limit of 0");

    // NARROW_FRAC 256 needs the whole jet in the core. A single tower of ET 1 passes.
    while (expect_beat.size() != 0) @(negedge clk);
    shape_cfg[stream_bank].narrow_frac = NarrowFracW'(MaxNarrowFrac);
    shape_cfg[stream_bank].tau_et_min  = TauEtMinW'(1);
    foreach (jets[r]) jets[r] = '0;
    jets[0] = shape_jet(4, 1, 1);
    jets[1] = shape_jet(5, 700, 700);
    jets[2] = shape_jet(6, 700, 699);
    for (int r = 0; r < 3; r++) set_iso(jets[r], 0);
    send_jets(stream_bank, jets, 1'b0, SeedCountW'(3), refs);
    expect_shape(refs[0], 1, 1, 0, "a single tower of ET 1 at NARROW_FRAC 256");
    expect_shape(refs[1], 1, 1, 0, "the whole jet in its core at NARROW_FRAC 256");
    expect_shape(refs[2], 0, 0, 1, "one count outside the core at NARROW_FRAC 256");

    // A narrow late jet that is vetoed is not narrow and delayed, the one kept is
    while (expect_beat.size() != 0) @(negedge clk);
    shape_cfg[stream_bank].narrow_frac = NarrowFracW'(128);
    shape_cfg[stream_bank].tau_et_min = TauEtMinW'(TauEtMinReset);
    cfg[stream_bank].oot_en = 1'b1;
    cfg[stream_bank].oot_thr = JetEtW'(50);
    cfg[stream_bank].oot_frac = OotFracW'(76);
    foreach (jets[r]) jets[r] = '0;
    for (int r = 0; r < 2; r++) begin
      int index;
      jets[r] = shape_jet(4 + r, 300, 200);
      jets[r].s0_pos = 1'b1;
      jets[r].e = JetEW'(1000);
      jets[r].e_timed = JetEW'(1000);
      jets[r].time_q = JetTimeW'(100);
      jets[r].e_prev = JetEtW'(r == 0 ? 90 : 0);
      index = 16 * (4 + r) + et_bin(stream_bank, jets[r].et);
      thr_write(0, bank_sel_e'(stream_bank), index, ThrW'(0));
      thr_write(1, bank_sel_e'(stream_bank), index, ThrW'(-1000));
    end
    send_jets(stream_bank, jets, 1'b1, SeedCountW'(2), refs);
    check(refs[0].vetoed && !refs[0].delayed && refs[0].narrow,
          "reference for a narrow vetoed jet");
    check(refs[1].delayed && refs[1].narrow, "reference for a narrow delayed jet");
  endtask

  // Stored words, through the macro models. Word w of a copy is row w % 256 of macro w / 256.
  function automatic logic [33:0] peek(input int copy, input int table_sel, input int word);
    int row;
    logic [33:0] value;
    row   = word % 256;
    value = 'x;
    case (6 * table_sel + 3 * copy + word / 256)
      0:
      value = u_dut.g_copy[0].g_table[0].u_thr.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[row];
      1:
      value = u_dut.g_copy[0].g_table[0].u_thr.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[row];
      2:
      value = u_dut.g_copy[0].g_table[0].u_thr.g_macro.g_depth[2].g_width[0].g_256x34.u_macro.mem[row];
      3:
      value = u_dut.g_copy[1].g_table[0].u_thr.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[row];
      4:
      value = u_dut.g_copy[1].g_table[0].u_thr.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[row];
      5:
      value = u_dut.g_copy[1].g_table[0].u_thr.g_macro.g_depth[2].g_width[0].g_256x34.u_macro.mem[row];
      6:
      value = u_dut.g_copy[0].g_table[1].u_thr.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[row];
      7:
      value = u_dut.g_copy[0].g_table[1].u_thr.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[row];
      8:
      value = u_dut.g_copy[0].g_table[1].u_thr.g_macro.g_depth[2].g_width[0].g_256x34.u_macro.mem[row];
      9:
      value = u_dut.g_copy[1].g_table[1].u_thr.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[row];
      10:
      value = u_dut.g_copy[1].g_table[1].u_thr.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[row];
      11:
      value = u_dut.g_copy[1].g_table[1].u_thr.g_macro.g_depth[2].g_width[0].g_256x34.u_macro.mem[row];
      12: value = u_dut.g_copy[0].u_iso.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[row];
      13: value = u_dut.g_copy[0].u_iso.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[row];
      14: value = u_dut.g_copy[0].u_iso.g_macro.g_depth[2].g_width[0].g_256x34.u_macro.mem[row];
      15: value = u_dut.g_copy[1].u_iso.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[row];
      16: value = u_dut.g_copy[1].u_iso.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[row];
      17: value = u_dut.g_copy[1].u_iso.g_macro.g_depth[2].g_width[0].g_256x34.u_macro.mem[row];
      default: $fatal(1, "peek of copy %0d table %0d word %0d", copy, table_sel, word);
    endcase
    return value;
  endfunction

  task automatic poke(input int copy, input int table_sel, input int word,
                      input logic [33:0] value);
    int row;
    row = word % 256;
    case (6 * table_sel + 3 * copy + word / 256)
      0:
      u_dut.g_copy[0].g_table[0].u_thr.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[row] = value;
      1:
      u_dut.g_copy[0].g_table[0].u_thr.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[row] = value;
      2:
      u_dut.g_copy[0].g_table[0].u_thr.g_macro.g_depth[2].g_width[0].g_256x34.u_macro.mem[row] = value;
      3:
      u_dut.g_copy[1].g_table[0].u_thr.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[row] = value;
      4:
      u_dut.g_copy[1].g_table[0].u_thr.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[row] = value;
      5:
      u_dut.g_copy[1].g_table[0].u_thr.g_macro.g_depth[2].g_width[0].g_256x34.u_macro.mem[row] = value;
      6:
      u_dut.g_copy[0].g_table[1].u_thr.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[row] = value;
      7:
      u_dut.g_copy[0].g_table[1].u_thr.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[row] = value;
      8:
      u_dut.g_copy[0].g_table[1].u_thr.g_macro.g_depth[2].g_width[0].g_256x34.u_macro.mem[row] = value;
      9:
      u_dut.g_copy[1].g_table[1].u_thr.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[row] = value;
      10:
      u_dut.g_copy[1].g_table[1].u_thr.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[row] = value;
      11:
      u_dut.g_copy[1].g_table[1].u_thr.g_macro.g_depth[2].g_width[0].g_256x34.u_macro.mem[row] = value;
      12: u_dut.g_copy[0].u_iso.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[row] = value;
      13: u_dut.g_copy[0].u_iso.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[row] = value;
      14: u_dut.g_copy[0].u_iso.g_macro.g_depth[2].g_width[0].g_256x34.u_macro.mem[row] = value;
      15: u_dut.g_copy[1].u_iso.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[row] = value;
      16: u_dut.g_copy[1].u_iso.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[row] = value;
      17: u_dut.g_copy[1].u_iso.g_macro.g_depth[2].g_width[0].g_256x34.u_macro.mem[row] = value;
      default: $fatal(1, "poke of copy %0d table %0d word %0d", copy, table_sel, word);
    endcase
  endtask

  // The code of the specification: data bit i has the i-th integer from 3 up that is not a
  // power of two as its column, five check bits above the field and even parity on top
  function automatic int code_column(input int bit_index);
    int value;
    int seen;
    value = 2;
    seen  = -1;
    while (seen < bit_index) begin
      value++;
      if ((value & (value - 1)) != 0) seen++;
    end
    return value;
  endfunction

  function automatic logic [33:0] code_word(input logic [31:0] field, input int width);
    logic [ 4:0] check_bits;
    logic [33:0] word;
    check_bits = '0;
    word = '0;
    for (int i = 0; i < width; i++) begin
      if (field[i]) check_bits ^= 5'(code_column(i));
      word[i] = field[i];
    end
    word[width+:5] = check_bits;
    word[width+5]  = ^word;
    return word;
  endfunction

  function automatic int field_width(input int table_sel);
    return table_sel == 2 ? TauIsoW : ThrW;
  endfunction

  // The word that every copy of a table should hold, from the model
  function automatic logic [33:0] model_word(input int table_sel, input int word);
    logic [31:0] value;
    int bank;
    int index;
    bank  = word / ThrEntries;
    index = word % ThrEntries;
    value = '0;
    if (table_sel == 2) value[TauIsoW-1:0] = iso_model[bank][index];
    else value[ThrW-1:0] = thr_model[table_sel][bank][index];
    return code_word(value, field_width(table_sel));
  endfunction

  function automatic int jet_word(input logic bank, input tjet_t jet);
    return int'(ThrEntries) * int'(bank) + 16 * int'(jet.eta) + et_bin(bank, jet.et);
  endfunction

  // One or two bits of a stored word inverted
  task automatic flip(input int copy, input int table_sel, input int word, input int bits);
    logic [33:0] value;
    int width;
    int first;
    int second;
    width = field_width(table_sel) + 6;
    value = peek(copy, table_sel, word);
    first = $urandom_range(width - 1);
    value[first] = ~value[first];
    if (bits == 2) begin
      do second = $urandom_range(width - 1); while (second == first);
      value[second] = ~value[second];
      bad_word[copy][table_sel][word] = 1'b1;
    end
    poke(copy, table_sel, word, value);
  endtask

  // Every word of every copy back to its model value
  task automatic restore_tables();
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < 3; t++) begin
        for (int w = 0; w < 2 * int'(ThrEntries); w++) begin
          poke(c, t, w, model_word(t, w));
          bad_word[c][t][w] = 1'b0;
        end
      end
    end
  endtask

  function automatic bit word_clean(input int copy, input int table_sel, input int word);
    return peek(copy, table_sel, word) === model_word(table_sel, word);
  endfunction

  // Reports, summed over the test
  typedef struct packed {
    upset_mem_e memory;
    logic [UpsetCopyW-1:0] copy;
    logic [UpsetAddrW-1:0] addr;
  } location_t;

  longint unsigned seen_corr;
  longint unsigned seen_uncorr;
  location_t found_list[$];
  logic [3:0] en_history;
  int unsigned vote_upsets;
  int unsigned vote_errors;

  always @(negedge clk) begin
    if (rst_n) begin
      check(!$isunknown(upset) && !$isunknown(tmr_err), "unknown upset report");
      if (en_history == '0 && !upset_en) check(upset == '0, "upset report while UPSET_EN is clear");
      seen_corr += longint'(upset.corrected);
      seen_uncorr += longint'(upset.uncorrectable);
      if (upset.found) found_list.push_back('{upset.memory, upset.copy, upset.addr});
      if (tmr_err) vote_errors++;
    end
    en_history <= {en_history[2:0], upset_en};
  end

  function automatic bit found_at(input upset_mem_e memory, input int copy, input int word);
    foreach (found_list[i]) begin
      if (found_list[i].memory == memory && int'(found_list[i].copy) == copy &&
          int'(found_list[i].addr) == word)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic drain();
    while (expect_beat.size() != 0 || expect_sum.size() != 0) @(negedge clk);
    repeat (6) @(negedge clk);
  endtask

  // Random single upsets in words that hold their model value, while the stream runs
  task automatic flip_traffic();
    while (!stream_done) begin
      int copy;
      int table_sel;
      int word;
      repeat ($urandom_range(60, 10)) @(negedge clk);
      copy = $urandom_range(1);
      table_sel = $urandom_range(2);
      word = $urandom_range(2 * ThrEntries - 1);

      // Half of them just ahead of the scrubber, so that its write-backs meet the LUT traffic
      if ($urandom_range(1) == 0) begin
        word = (int'(u_dut.scrub_q.addr) + $urandom_range(1, 4)) % (2 * ThrEntries);
      end
      if (word_clean(copy, table_sel, word)) flip(copy, table_sel, word, 1);
    end
  endtask

  // A timed jet of its own row, so that each has its own words
  function automatic tjet_t upset_jet(input int row, input int et, input int e_core,
                                      input bit timed);
    tjet_t j;
    j = shape_jet(row, et, e_core);
    j.s0_pos = timed;
    j.e = JetEW'(1000);
    j.e_timed = JetEW'(1000);
    j.time_q = JetTimeW'(100);
    j.e_prev = JetEtW'($urandom_range(1000));
    return j;
  endfunction

  // Jets that are delayed and tau on clean words
  task automatic upset_jets(output tjet_t jets[NumJets]);
    for (int r = 0; r < NumJets; r++) begin
      jets[r] = upset_jet(4 + r, 200 + 7 * r, 150, 1'b1);
      thr_write(0, bank_sel_e'(stream_bank), jet_word(stream_bank, jets[r]) % ThrEntries,
                ThrW'(-5000));
      thr_write(1, bank_sel_e'(stream_bank), jet_word(stream_bank, jets[r]) % ThrEntries,
                ThrW'(-6000));
      set_iso(jets[r], 1000);
    end
  endtask

  task automatic lut_read_raw(input int table_sel, input int word, output logic [31:0] rdata,
                              output logic err);
    lut_id_e id;
    id = table_sel == 0 ? LutThrDelayed : (table_sel == 1 ? LutThrEarly : LutTauIso);
    lut_access(1'b0, id, bank_sel_e'(word / ThrEntries), word % ThrEntries, '0, rdata, err);
  endtask

  task automatic upset_cases();
    tjet_t jets[NumJets];
    fjet_t refs[NumJets];
    longint unsigned uncorr_before;
    longint unsigned corr_before;
    logic [31:0] rdata;
    logic err;
    int word;

    drain();
    upset_en = 1'b0;
    cell_bit_next = 0;
    repeat (5) @(negedge clk);
    restore_tables();
    cfg[stream_bank].oot_en = 1'b0;
    cfg[stream_bank].frac_min = FracW'(128);
    shape_cfg[stream_bank].narrow_frac = '0;
    shape_cfg[stream_bank].tau_et_min = TauEtMinW'(100);
    upset_jets(jets);
    upset_en = 1'b1;

    // One bad bit in each of the three words of every jet changes nothing
    for (int r = 0; r < NumJets; r++) begin
      for (int t = 0; t < 3; t++) flip(r % 2, t, jet_word(stream_bank, jets[r]), 1);
    end
    uncorr_before = seen_uncorr;
    send_jets(stream_bank, jets, 1'b0, SeedCountW'(NumJets), refs);
    drain();
    check(seen_uncorr == uncorr_before, "single upsets counted as uncorrectable");
    for (int r = 0; r < NumJets; r++) begin
      check(refs[r].delayed && refs[r].tau, $sformatf("reference jet %0d not delayed and tau", r));
    end

    // Two bad bits in each table and copy. A timed jet with a bad threshold word is untimed,
    // a used isolation word gives tau 0, and words that are not used change nothing.
    for (int pass = 0; pass < 2; pass++) begin
      upset_en = pass == 0;
      repeat (5) @(negedge clk);
      restore_tables();
      jets[7].s0_pos = 1'b0;
      jets[6].e_core = CoreEW'(99);
      flip(0, 0, jet_word(stream_bank, jets[0]), 2);
      flip(1, 0, jet_word(stream_bank, jets[1]), 2);
      flip(0, 1, jet_word(stream_bank, jets[2]), 2);
      flip(1, 1, jet_word(stream_bank, jets[3]), 2);
      flip(0, 2, jet_word(stream_bank, jets[4]), 2);
      flip(1, 2, jet_word(stream_bank, jets[5]), 2);
      flip(0, 2, jet_word(stream_bank, jets[6]), 2);
      flip(1, 0, jet_word(stream_bank, jets[7]), 2);
      flip(1, 1, jet_word(stream_bank, jets[7]), 2);
      for (int t = 0; t < 3; t++) flip(0, t, jet_word(stream_bank, jets[8]), 2);
      flip(1, 1, jet_word(stream_bank, jets[11]), 2);
      uncorr_before = seen_uncorr;
      found_list.delete();
      send_jets(stream_bank, jets, 1'b0, SeedCountW'(NumJets), refs);
      drain();
      for (int r = 0; r < 4; r++) begin
        check(!refs[r].timed && !refs[r].delayed && refs[r].tau, $sformatf(
              "reference jet %0d with a bad threshold word", r));
      end
      check(refs[4].delayed && !refs[4].tau && refs[5].delayed && !refs[5].tau,
            "reference jets with a bad isolation word");
      check(refs[6].delayed && !refs[6].tau, "reference jet whose core fails");
      check(!refs[7].timed && refs[7].tau, "reference untimed jet with bad threshold words");
      check(!refs[8].timed && !refs[8].tau && refs[9].delayed && refs[9].tau,
            "reference jet with three bad words");
      check(!refs[11].timed && refs[11].tau, "reference jet with a bad early threshold word");

      // A pair reports the lowest table, then the lowest copy
      if (pass == 0) begin
        check(seen_uncorr - uncorr_before == 10, $sformatf(
              "%0d uncorrectable words counted, expected 10", seen_uncorr - uncorr_before));
        check(found_at(MemThrDelayed, 0, jet_word(stream_bank, jets[0])) && found_at(
              MemThrEarly, 0, jet_word(stream_bank, jets[2])) && found_at(
              MemTauIso, 0, jet_word(stream_bank, jets[4])) && found_at(
              MemThrDelayed, 0, jet_word(stream_bank, jets[8])) && found_at(
              MemThrEarly, 1, jet_word(stream_bank, jets[11])),
              "uncorrectable words used by jets not located");
      end else begin
        check(seen_uncorr == uncorr_before && found_list.size() == 0,
              "uncorrectable words reported while UPSET_EN is clear");
      end
    end

    // Only words that are not used are bad: no upset bit and no count
    upset_en = 1'b1;
    repeat (5) @(negedge clk);
    restore_tables();
    flip(0, 2, jet_word(stream_bank, jets[6]), 2);
    flip(1, 0, jet_word(stream_bank, jets[7]), 2);
    flip(1, 1, jet_word(stream_bank, jets[7]), 2);
    uncorr_before = seen_uncorr;
    send_jets(stream_bank, jets, 1'b0, SeedCountW'(NumJets), refs);
    drain();
    check(seen_uncorr == uncorr_before, "unused uncorrectable words counted");

    // LUT reads: a corrected word reads right and counts once, an uncorrectable one ends with
    // an error and reads 0. The words lie half a walk from the scrubber.
    restore_tables();
    word = (int'(u_dut.scrub_q.addr) + int'(ThrEntries)) % (2 * ThrEntries);
    flip(0, 0, word, 1);
    corr_before   = seen_corr;
    uncorr_before = seen_uncorr;
    lut_read_raw(0, word, rdata, err);
    repeat (3) @(negedge clk);
    check(!err && rdata == {14'b0, thr_model[0][word/ThrEntries][word%ThrEntries]},
          "LUT read of a corrected word");
    check(seen_corr - corr_before == 1 && seen_uncorr == uncorr_before,
          "LUT read of a corrected word not counted once");
    word = (word + 1) % (2 * ThrEntries);
    flip(0, 2, word, 2);
    lut_read_raw(2, word, rdata, err);
    repeat (3) @(negedge clk);
    check(err && rdata == '0, "LUT read of an uncorrectable word");
    check(seen_uncorr - uncorr_before == 1 && found_at(MemTauIso, 0, word),
          "LUT read of an uncorrectable word not counted and located");
    upset_en = 1'b0;
    repeat (5) @(negedge clk);
    lut_read_raw(2, word, rdata, err);
    check(err && rdata == '0, "LUT read of an uncorrectable word with UPSET_EN clear");
    upset_en = 1'b1;

    // A LUT write to a word whose write-back the scrubber holds stands
    restore_tables();
    word = (int'(u_dut.scrub_q.addr) + 3) % (2 * ThrEntries);
    flip(0, 0, word, 1);
    begin
      int waited;
      waited = 0;
      while (!u_dut.wb_valid_q[0][0] && waited < 200) begin
        @(negedge clk);
        waited++;
      end
      check(u_dut.wb_valid_q[0][0], "scrubber never held the write-back");
    end
    corr_before = seen_corr;
    thr_write(0, bank_sel_e'(word / ThrEntries), word % ThrEntries, ThrW'($urandom()));
    repeat (40) @(negedge clk);
    check(word_clean(0, 0, word) && word_clean(1, 0, word),
          "LUT write overwritten by a write-back");
    check(seen_corr == corr_before, "cancelled write-back counted");
    thr_read_check(0, word / ThrEntries, word % ThrEntries);
    cell_bit_next = -1;
  endtask

  // The scrubber restarts at word 0 when UPSET_EN rises or an initialization ends, and repairs
  // word a within 11 (a + R + 1) + 16 + 11 cycles, R the write-back steps before it
  typedef struct {
    int copy;
    int table_sel;
    int word;
  } upset_at_t;

  task automatic repair_check(input upset_at_t flips[$], input longint unsigned start,
                              input bit vote_upset);
    longint unsigned deadline[$];
    bit repaired[$];
    longint unsigned last;
    longint unsigned corr_before;
    int words[$];

    corr_before = seen_corr;
    last = 0;
    foreach (flips[i]) begin
      bit known;
      known = 1'b0;
      foreach (words[k]) if (words[k] == flips[i].word) known = 1'b1;
      if (!known) words.push_back(flips[i].word);
    end
    foreach (flips[i]) begin
      int steps_before;
      steps_before = 0;
      foreach (words[k]) if (words[k] < flips[i].word) steps_before++;
      deadline.push_back(start + 11 * longint'(flips[i].word + steps_before + 1) + 16 + 11);
      repaired.push_back(1'b0);
      if (deadline[i] > last) last = deadline[i];
    end
    while (cycle <= last + 20) begin
      @(negedge clk);
      if (vote_upset && cycle == start + 3000) begin
        u_dut.u_scrub.copy_q[1] = ~u_dut.u_scrub.copy_q[1];
        vote_upsets++;
      end
      foreach (flips[i]) begin
        if (!repaired[i] && word_clean(flips[i].copy, flips[i].table_sel, flips[i].word)) begin
          repaired[i] = 1'b1;
          check(cycle <= deadline[i], $sformatf(
                "copy %0d table %0d word %0d repaired at %0d, bound %0d",
                flips[i].copy,
                flips[i].table_sel,
                flips[i].word,
                cycle - start,
                deadline[i] - start
                ));
        end
      end
    end
    foreach (flips[i]) begin
      check(repaired[i], $sformatf(
            "copy %0d table %0d word %0d never repaired",
            flips[i].copy,
            flips[i].table_sel,
            flips[i].word
            ));
    end
    check(seen_corr - corr_before == longint'(flips.size()), $sformatf(
          "%0d write-backs counted, expected %0d", seen_corr - corr_before, flips.size()));
  endtask

  task automatic scrub_cases();
    upset_at_t flips[$];
    logic [31:0] rdata;
    logic err;
    longint unsigned start;

    // From the rise of UPSET_EN, with a one-copy upset of the scrub address on the way
    drain();
    upset_en = 1'b0;
    repeat (5) @(negedge clk);
    restore_tables();
    flips = '{'{0, 0, 3}, '{1, 2, 3}, '{1, 1, 200}, '{0, 2, 767}};
    foreach (flips[i]) flip(flips[i].copy, flips[i].table_sel, flips[i].word, 1);
    upset_en = 1'b1;
    start = cycle;
    repair_check(flips, start, 1'b1);

    // Power-up contents, then memory initialization with the scrubber running
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < 3; t++) begin
        for (int w = 0; w < 2 * int'(ThrEntries); w++) poke(c, t, w, 34'({$urandom(), $urandom()}));
      end
    end
    repeat (100) @(negedge clk);
    for (int k = 0; k < int'(MemInitWords); k++) begin
      mem_init = '{valid: 1'b1, addr: MemInitAddrW'(k)};
      @(negedge clk);
    end
    mem_init = '0;
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < 3; t++) begin
        for (int w = 0; w < 2 * int'(ThrEntries); w++) begin
          check(peek(c, t, w) == '0, $sformatf(
                "copy %0d table %0d word %0d is %h after initialization", c, t, w, peek(c, t, w)));
        end
      end
    end
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < int'(ThrEntries); i++) begin
        thr_model[0][b][i] = '0;
        thr_model[1][b][i] = '0;
        iso_model[b][i] = '0;
      end
    end
    flips = '{'{0, 1, 0}, '{1, 0, 50}, '{0, 2, 400}};
    foreach (flips[i]) flip(flips[i].copy, flips[i].table_sel, flips[i].word, 1);
    start = cycle;
    repair_check(flips, start, 1'b0);
    for (int k = 0; k < 20; k++) begin
      lut_read_raw($urandom_range(2), $urandom_range(2 * ThrEntries - 1), rdata, err);
      check(!err && rdata == '0, "LUT read after initialization");
    end
    send_crossing(stream_bank, 12, 0, 1'b1);
    drain();
  endtask

  initial begin
    logic [31:0] rdata;
    logic err;

    void'($urandom(Seed));
    make_cfg(0);
    make_cfg(1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Load both tables, each bank alone, then some entries through both banks at once
    for (int t = 0; t < 2; t++) begin
      for (int b = 0; b < 2; b++) begin
        for (int i = 0; i < int'(ThrEntries); i++) begin
          thr_write(t, bank_sel_e'(b), i, ThrW'($urandom()));
        end
      end
    end
    for (int k = 0; k < 40; k++) begin
      thr_write($urandom_range(1), BankSelBoth, $urandom_range(ThrEntries - 1), ThrW'($urandom()));
    end

    // Writing one table leaves the other alone
    for (int k = 0; k < 40; k++) begin
      thr_read_check($urandom_range(1), $urandom_range(1), $urandom_range(ThrEntries - 1));
    end

    // Entries past the table end are refused
    lut_access(1'b0, LutThrEarly, BankSel0, ThrEntries, '0, rdata, err);
    check(err, "read of index 384 not refused");

    // With TAU_ET_MIN at its reset value no jet is tau, though the isolation table holds
    // nothing yet. NARROW_FRAC 0 on bank 0 makes every jet narrow.
    for (int b = 0; b < 2; b++) begin
      shape_cfg[b].tau_core = TauCoreW'(TauCoreReset);
      shape_cfg[b].narrow_frac = b == 0 ? '0 : NarrowFracW'($urandom_range(MaxNarrowFrac));
      shape_cfg[b].tau_et_min = TauEtMinW'(TauEtMinReset);
    end
    for (int n = 0; n < 40; n++) begin
      send_crossing(1'(n % 2), 12, n % 4, 1'b1);
      repeat (n % 3) @(negedge clk);
    end
    while (expect_beat.size() != 0 || expect_sum.size() != 0) @(negedge clk);

    // Load the isolation table like the thresholds, and check it through the reads
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < int'(TauIsoEntries); i++) iso_write(bank_sel_e'(b), i, random_iso());
    end
    for (int k = 0; k < 40; k++) begin
      iso_write(BankSelBoth, $urandom_range(TauIsoEntries - 1), random_iso());
    end
    iso_loaded = 1'b1;
    for (int k = 0; k < 60; k++) begin
      int t;
      t = $urandom_range(2);
      if (t == 2) iso_read_check($urandom_range(1), $urandom_range(TauIsoEntries - 1));
      else thr_read_check(t, $urandom_range(1), $urandom_range(ThrEntries - 1));
    end
    lut_access(1'b0, LutTauIso, BankSel1, TauIsoEntries, '0, rdata, err);
    check(err, "isolation read of index 384 not refused");
    lut_access(1'b1, LutTauIso, BankSelBoth, TauIsoEntries, '1, rdata, err);
    check(err, "isolation write of index 384 not refused");
    make_shape(0);
    make_shape(1);

    // Crossings every 11 cycles with shadow-bank traffic, then back to back
    stream_bank = 1'b0;
    fork
      shadow_traffic();
      begin
        wait (flips_on);
        flip_traffic();
      end
      begin
        for (int n = 0; n < int'(Crossings); n++) begin
          int gap;
          if (n == Crossings / 2) begin
            // Swap the bank the stream uses once the traffic has let go of it, and from then on
            // scrub and put single upsets into the tables
            while (expect_beat.size() != 0) @(negedge clk);
            lut_lock.get(1);
            stream_bank = !stream_bank;
            upset_en = 1'b1;
            flips_on = 1'b1;
            lut_lock.put(1);
          end
          send_crossing(stream_bank, n % 13 == 0 ? 0 : (n % 3 == 0 ? $urandom_range(11) : 12),
                        n % 5 == 4 ? 3 : n % 3, n % 7 != 0);
          gap = n < 3 * Crossings / 4 ? 11 - 7 : $urandom_range(2);
          repeat (gap) @(negedge clk);
        end
        stream_done = 1'b1;
      end
    join
    check(seen_uncorr == 0 && found_list.size() == 0,
          "single upsets reported as uncorrectable words");
    check(seen_corr != 0, "no corrected word counted under single upsets");
    upset_en = 1'b0;

    // Out-of-time settings at their limits, each changed while no crossing is in flight
    oot_phase(1'b1, 0, 0, 1'b1);
    oot_phase(1'b1, 0, 0, 1'b0);
    oot_phase(1'b0, 0, 0, 1'b1);
    oot_phase(1'b0, 131071, 1023, 1'b1);
    oot_phase(1'b1, 131071, 0, 1'b1);
    oot_phase(1'b1, 0, 1023, 1'b1);
    oot_phase(1'b1, 131071, 1023, 1'b1);
    oot_phase(1'b1, $urandom_range(100000, 1), 0, 1'b1);
    oot_phase(1'b1, 0, $urandom_range(1022, 1), 1'b1);
    for (int k = 0; k < 4; k++) begin
      oot_phase(1'b1, $urandom_range(3000), $urandom_range(1023), 1'b1);
    end
    spec_example();
    shape_cases();
    check(code_word(32'h0001, 16) == 34'h230001, "code of the specification's example");
    upset_cases();
    scrub_cases();
    check(vote_errors == vote_upsets, $sformatf(
          "%0d cycles of copies that differ, %0d upsets of one copy", vote_errors, vote_upsets));
    check(cell_bits_seen != 0 && jet_upsets_seen != 0, "upset bits of the summary not covered");

    repeat (20) @(negedge clk);
    check(expect_beat.size() == 0 && expect_sum.size() == 0,
          "beats or summaries missing at the end");

    // Coverage of the cases the test is about
    for (int l = 0; l < 2; l++) begin
      for (int b = 0; b < 16; b++) begin
        check(bin_seen[l][b] != 0, $sformatf("ET bin %0d never seen in jet lane %0d", b, l));
      end
    end
    for (int f = 0; f < 5; f++)
    check(flags_seen[f] != 0, $sformatf("flag class %0d never seen", f));
    for (int v = 0; v < NumVetoCases; v++) begin
      veto_case_e veto_case;
      veto_case = veto_case_e'(v);
      check(veto_seen[v] != 0, $sformatf("veto case %s never seen", veto_case.name()));
      $display("tb_classify: veto case %s seen %0d times", veto_case.name(), veto_seen[v]);
    end
    for (int c = 0; c < NumShapeCases; c++) begin
      shape_case_e shape_case;
      shape_case = shape_case_e'(c);
      check(shape_seen[c] != 0, $sformatf("shape case %s never seen", shape_case.name()));
      $display("tb_classify: shape case %s seen %0d times", shape_case.name(), shape_seen[c]);
    end
    check(frac_edge_seen != 0, "fraction boundary never hit");
    $display("tb_classify: %0d LUT accesses, %0d jets at the fraction boundary", lut_accesses,
             frac_edge_seen);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_classify: %0d checks failed", failed);
    $finish;
  end

endmodule
