// Classifier against a reference built from the specification's classification rules
module tb_classify;
  import tsk_pkg::*;

  localparam int unsigned Seed = 11;
  localparam int unsigned Crossings = 400;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned FjetLatency = 4;
  localparam int unsigned SummaryLatency = 10;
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

  // Reference classification. The table is only looked at once narrow and the core test
  // pass, so an entry never loaded stays out of the flag.
  function automatic fjet_t ref_jet(input tjet_t jet, input logic bank, input logic prev_used);
    fjet_t f;
    int bin;
    longint lhs;
    longint rhs;
    int index;
    bit late;
    bit vetoed;
    longint e_iso;

    f = '0;
    if (!jet.valid) return f;
    bin = et_bin(bank, jet.et);
    lhs = 256 * longint'(jet.e_timed);
    rhs = longint'(cfg[bank].frac_min) * longint'(jet.e);
    index = 16 * int'(jet.eta) + bin;
    f.valid = 1'b1;
    f.timed = jet.s0_pos && jet.e > 0 && lhs >= rhs;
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
    if (f.narrow && ref_core_ok(bank, jet)) f.tau = e_iso <= longint'(iso_model[bank][index]);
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
      if (bank == BankSelBoth || int'(bank) == b) thr_model[table_sel][b][index] = value;
    end
  endtask

  task automatic iso_write(input bank_sel_e bank, input int unsigned index,
                           input logic [TauIsoW-1:0] value);
    logic [31:0] rdata;
    logic err;
    lut_access(1'b1, LutTauIso, bank, index, {15'($urandom()), value}, rdata, err);
    check(!err, "isolation write answered with an error");
    for (int b = 0; b < 2; b++) begin
      if (bank == BankSelBoth || int'(bank) == b) iso_model[b][index] = value;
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

  // One crossing of given jets, with its expected beats and summary
  task automatic send_jets(input logic bank, input tjet_t jets[NumJets], input logic prev_used,
                           input logic [SeedCountW-1:0] seeds, output fjet_t refs[NumJets]);
    summary_t sum;
    ctx_t ctx;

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
    for (int r = 0; r < NumJets; r++) begin
      refs[r] = ref_jet(jets[r], bank, prev_used);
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

    for (int p = 0; p < PairsPerCrossing; p++) begin
      beat_t b;
      @(negedge clk);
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
        for (int n = 0; n < int'(Crossings); n++) begin
          int gap;
          if (n == Crossings / 2) begin
            // Swap the bank the stream uses once the traffic has let go of it
            while (expect_beat.size() != 0) @(negedge clk);
            lut_lock.get(1);
            stream_bank = !stream_bank;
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
