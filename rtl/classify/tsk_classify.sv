// Jet classifier
//
// Each beat brings the two timed jets of one rank pair. We bin the jet ET against the bank's
// edges, read the delayed and early thresholds and the isolation limit of (seed row, bin) from
// the jet lane's own copy of the tables, and flag the jet delayed, early or prompt, vetoed when
// E_prev passes both out-of-time cuts, and narrow or tau. All three fraction products are left
// as carry-save rows and only resolved by their compares a stage later. The table words are
// SECDED code words, decoded and registered before the compares. A scrubber walks the six
// table copies in free cycles, and the LUT bus uses the same ports when no pair is being looked
// up. The crossing summary leaves one cycle after the beat of pair 5, with the upset bit of the
// crossing's cells and jets.
module tsk_classify
  import tsk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     tjet_valid_i,
    input logic  [             2:0] tjet_pair_i,
    input tjet_t [JetsPerCycle-1:0] tjet_i,
    input logic  [  SeedCountW-1:0] seed_count_i,
    input ctx_t                     tjet_ctx_i,

    input cfg_t       [1:0] cfg_i,
    input shape_cfg_t [1:0] shape_cfg_i,

    input  lut_req_t lut_req_i,
    output lut_rsp_t lut_rsp_o,

    input  logic          upset_en_i,
    input  mem_init_t     mem_init_i,
    output upset_report_t upset_o,
    output logic          tmr_err_o,
    input  xing_upset_t   xing_upset_i,

    output logic                        fjet_valid_o,
    output logic     [             2:0] fjet_pair_o,
    output fjet_t    [JetsPerCycle-1:0] fjet_o,
    output logic                        summary_valid_o,
    output summary_t                    summary_o,
    output logic     [  SeedCountW-1:0] seed_count_o,
    output ctx_t                        fjet_ctx_o
);

  `include "tsk_assert.svh"

  localparam int unsigned ThrIndexW = $clog2(ThrEntries);
  localparam int unsigned ThrWords = 2 * ThrEntries;
  localparam int unsigned ThrAddrW = $clog2(ThrWords);
  localparam int unsigned ProdW = FracW + JetEW;
  localparam int unsigned OotProdW = OotFracW + JetEtW;
  localparam int unsigned NarrowProdW = NarrowFracW + JetEtW;
  localparam int unsigned FracProdW = (ProdW > OotProdW) ? ProdW : OotProdW;
  localparam int unsigned CompareW = ((FracProdW > NarrowProdW) ? FracProdW : NarrowProdW) + 1;
  localparam int unsigned NumTables = 2;
  localparam int unsigned LutTables = NumTables + 1;
  localparam int unsigned LutTableW = $clog2(LutTables);
  localparam int unsigned IsoTable = NumTables;
  localparam int unsigned LastPair = PairsPerCrossing - 1;
  localparam int unsigned MaxIso = 2 ** IsoFieldW - 1;
  localparam int unsigned ScrubCountW = $clog2(ScrubSpacing);
  localparam int unsigned XingSlots = 16;
  localparam int unsigned XingSlotW = $clog2(XingSlots);

  typedef logic [ThrAddrW-1:0] thr_addr_t;
  typedef logic [CompareW-1:0] compare_t;
  typedef logic [LutTableW-1:0] lut_table_t;

  // The isolation table shares the threshold address
  `TSK_ASSERT_ELAB(a_iso_entries, TauIsoEntries == ThrEntries)

  // Table word of an entry index in a bank. Bank 1 sits above the 384 entries of bank 0.
  function automatic thr_addr_t thr_addr(input logic bank, input logic [ThrIndexW-1:0] index);
    return bank ? thr_addr_t'(index) + thr_addr_t'(ThrEntries) : thr_addr_t'(index);
  endfunction

  // The bank offset leaves the bin bits alone, so the row base is formed a stage before the bin
  // and the bin is ORed in without a carry.
  `TSK_ASSERT_ELAB(a_bank_offset_aligned, ThrEntries % (2 ** EtBinW) == 0)

  // Whether value >= row0 + row1, from the sign of value - row0 - row1. That is value + ~row0
  // + ~row1 + 2, whose three words are reduced to two first, so the compare is a single carry
  // chain and not an add followed by a compare. One of the two ones fills the free low bit of
  // the carry row and the other is the carry in.
  function automatic logic covers(input compare_t value, input compare_t row0,
                                  input compare_t row1);
    compare_t sum;
    compare_t carry;
    compare_t difference;

    sum = value ^ ~row0 ^ ~row1;
    carry = (((value & ~row0) | (value & ~row1) | (~row0 & ~row1)) << 1) | compare_t'(1);
    difference = sum + carry + compare_t'(1);
    return !difference[CompareW-1];
  endfunction

  // Stage 1: edge compares, fractions, out-of-time threshold and row base
  logic s1_valid_q;
  logic [2:0] s1_pair_q;
  ctx_t s1_ctx_q;
  logic [SeedCountW-1:0] s1_seed_q;
  tjet_t [JetsPerCycle-1:0] s1_jet_q;
  logic [JetsPerCycle-1:0][NumEtEdges-1:0] s1_ge_q;
  // One copy of FRAC_MIN and OOT_FRAC per jet, each feeding only its own product
  logic [JetsPerCycle-1:0][FracW-1:0] s1_frac_q;
  logic [JetsPerCycle-1:0][OotFracW-1:0] s1_oot_frac_q;
  logic [JetsPerCycle-1:0] s1_oot_thr_ok_q;
  logic s1_oot_on_q;
  thr_addr_t [JetsPerCycle-1:0] s1_base_q;
  logic [JetsPerCycle-1:0][NarrowFracW-1:0] s1_narrow_frac_q;
  logic [JetsPerCycle-1:0] s1_core_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else s1_valid_q <= tjet_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (tjet_valid_i) begin
      s1_pair_q <= tjet_pair_i;
      s1_ctx_q  <= tjet_ctx_i;
      s1_seed_q <= seed_count_i;
      s1_jet_q  <= tjet_i;
      for (int j = 0; j < JetsPerCycle; j++) begin
        s1_frac_q[j] <= cfg_i[tjet_ctx_i.bank].frac_min;
        s1_oot_frac_q[j] <= cfg_i[tjet_ctx_i.bank].oot_frac;
        s1_oot_thr_ok_q[j] <= tjet_i[j].e_prev >= cfg_i[tjet_ctx_i.bank].oot_thr;
        for (int i = 0; i < NumEtEdges; i++) begin
          s1_ge_q[j][i] <= tjet_i[j].et >= cfg_i[tjet_ctx_i.bank].et_edge[i];
        end
        s1_base_q[j] <= thr_addr(tjet_ctx_i.bank, {tjet_i[j].eta, EtBinW'(0)});
        s1_narrow_frac_q[j] <= shape_cfg_i[tjet_ctx_i.bank].narrow_frac;
        s1_core_ok_q[j] <= tjet_i[j].e_core >= shape_cfg_i[tjet_ctx_i.bank].tau_et_min;
      end
      s1_oot_on_q <= cfg_i[tjet_ctx_i.bank].oot_en && tjet_ctx_i.prev_used;
    end
  end

  // Stage 2: bin, table address, E_iso, and the partial product rows of the three fraction
  // products, reduced to two carry-save rows each. The rows are compared on the way into stage
  // 3, which only needs the timed, veto and narrow bits with the table words.
  logic s2_valid_q;
  logic [2:0] s2_pair_q;
  ctx_t s2_ctx_q;
  logic [SeedCountW-1:0] s2_seed_q;
  fjet_t [JetsPerCycle-1:0] s2_jet_q;
  thr_addr_t [JetsPerCycle-1:0] s2_addr_q;
  logic [JetsPerCycle-1:0][1:0][ProdW-1:0] s2_prod_q;
  logic [JetsPerCycle-1:0][ProdW-1:0] s2_scaled_q;
  logic [JetsPerCycle-1:0] s2_may_time_q;
  logic [JetsPerCycle-1:0][1:0][OotProdW-1:0] s2_oot_prod_q;
  logic [JetsPerCycle-1:0][OotProdW-1:0] s2_prev_scaled_q;
  logic [JetsPerCycle-1:0] s2_may_veto_q;
  logic [JetsPerCycle-1:0][1:0][NarrowProdW-1:0] s2_narrow_prod_q;
  logic [JetsPerCycle-1:0][NarrowProdW-1:0] s2_core_scaled_q;
  logic [JetsPerCycle-1:0] s2_may_narrow_q;
  logic [JetsPerCycle-1:0] s2_core_ok_q;
  logic [JetsPerCycle-1:0][JetEtW-1:0] s2_e_iso_q;

  fjet_t [JetsPerCycle-1:0] s1_fjet;
  thr_addr_t [JetsPerCycle-1:0] s1_addr;
  logic [JetsPerCycle-1:0][1:0][ProdW-1:0] s1_prod;
  logic [JetsPerCycle-1:0][1:0][OotProdW-1:0] s1_oot_prod;
  logic [JetsPerCycle-1:0][1:0][NarrowProdW-1:0] s1_narrow_prod;
  logic [JetsPerCycle-1:0][JetEtW-1:0] s1_e_iso;

  // Partial product rows, one per fraction bit
  for (genvar j = 0; j < JetsPerCycle; j++) begin : g_product
    logic [FracW-1:0][ProdW-1:0] rows;
    logic [OotFracW-1:0][OotProdW-1:0] oot_rows;
    logic [NarrowFracW-1:0][NarrowProdW-1:0] narrow_rows;

    for (genvar i = 0; i < FracW; i++) begin : g_row
      assign rows[i] = s1_frac_q[j][i] ? ProdW'(s1_jet_q[j].e) << i : '0;
    end

    for (genvar i = 0; i < OotFracW; i++) begin : g_oot_row
      assign oot_rows[i] = s1_oot_frac_q[j][i] ? OotProdW'(s1_jet_q[j].et) << i : '0;
    end

    for (genvar i = 0; i < NarrowFracW; i++) begin : g_narrow_row
      assign narrow_rows[i] = s1_narrow_frac_q[j][i] ? NarrowProdW'(s1_jet_q[j].et) << i : '0;
    end

    tsk_carry_save #(
        .Rows (FracW),
        .Width(ProdW)
    ) u_prod (
        .row_i(rows),
        .row_o(s1_prod[j])
    );

    tsk_carry_save #(
        .Rows (OotFracW),
        .Width(OotProdW)
    ) u_oot_prod (
        .row_i(oot_rows),
        .row_o(s1_oot_prod[j])
    );

    tsk_carry_save #(
        .Rows (NarrowFracW),
        .Width(NarrowProdW)
    ) u_narrow_prod (
        .row_i(narrow_rows),
        .row_o(s1_narrow_prod[j])
    );
  end

  // E_iso never wraps, because the core lies inside the window
  always_comb begin
    for (int j = 0; j < JetsPerCycle; j++) begin
      s1_e_iso[j] = s1_jet_q[j].et - JetEtW'(s1_jet_q[j].e_core);
    end
  end

  always_comb begin
    for (int j = 0; j < JetsPerCycle; j++) begin
      logic [EtBinW-1:0] bin;

      bin = '0;
      for (int i = 0; i < NumEtEdges; i++) bin += EtBinW'(s1_ge_q[j][i]);
      s1_fjet[j] = '0;
      if (s1_jet_q[j].valid) begin
        s1_fjet[j].valid = 1'b1;
        s1_fjet[j].et_bin = bin;
        s1_fjet[j].et = s1_jet_q[j].et;
        s1_fjet[j].eta = s1_jet_q[j].eta;
        s1_fjet[j].phi = s1_jet_q[j].phi;
        s1_fjet[j].time_q = s1_jet_q[j].time_q;
        s1_fjet[j].spread = s1_jet_q[j].spread;
        s1_fjet[j].e_prev = s1_jet_q[j].e_prev;
        s1_fjet[j].e_iso = (s1_e_iso[j] > JetEtW'(MaxIso)) ? IsoFieldW'(MaxIso) :
            IsoFieldW'(s1_e_iso[j]);
      end
      s1_addr[j] = s1_base_q[j] | thr_addr_t'(bin);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s2_valid_q <= 1'b0;
    else s2_valid_q <= s1_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_pair_q <= s1_pair_q;
      s2_ctx_q  <= s1_ctx_q;
      s2_seed_q <= s1_seed_q;
      s2_jet_q  <= s1_fjet;
      s2_addr_q <= s1_addr;
      for (int j = 0; j < JetsPerCycle; j++) begin
        s2_prod_q[j] <= s1_prod[j];
        s2_scaled_q[j] <= ProdW'({s1_jet_q[j].e_timed, 8'b0});
        s2_may_time_q[j] <= s1_jet_q[j].valid && s1_jet_q[j].s0_pos && (s1_jet_q[j].e != '0);
        s2_oot_prod_q[j] <= s1_oot_prod[j];
        s2_prev_scaled_q[j] <= OotProdW'({s1_jet_q[j].e_prev, 8'b0});
        s2_may_veto_q[j] <= s1_oot_on_q && s1_oot_thr_ok_q[j];
        s2_narrow_prod_q[j] <= s1_narrow_prod[j];
        s2_core_scaled_q[j] <= NarrowProdW'({s1_jet_q[j].e_core, 8'b0});
        s2_may_narrow_q[j] <= s1_jet_q[j].valid;
        s2_core_ok_q[j] <= s1_jet_q[j].valid && s1_core_ok_q[j];
        s2_e_iso_q[j] <= s1_e_iso[j];
      end
    end
  end

  // LUT bus. A read returns its word three cycles after the table access, once it has passed
  // the decoder and its register.
  logic lut_mine;
  logic lut_go;
  logic lut_in_range;
  logic lut_access;
  logic lut_last;
  logic lut_hold_q;
  logic lut_second_q;
  logic lut_read_q;
  logic lut_check_q;
  lut_table_t lut_table_q;
  lut_table_t lut_check_table_q;
  lut_table_t lut_table;
  logic lut_bank;
  thr_addr_t lut_addr;
  thr_addr_t lut_addr_q;
  thr_addr_t lut_check_addr_q;
  lut_rsp_t lut_rsp_q;

  // A LUT request waits while memory initialization runs, though control sends none then
  assign lut_mine = lut_req_i.valid && !lut_hold_q &&
      (lut_req_i.id == LutThrDelayed || lut_req_i.id == LutThrEarly || lut_req_i.id == LutTauIso);
  assign lut_go = lut_mine && !s2_valid_q && !mem_init_i.valid;
  assign lut_in_range = 32'(lut_req_i.index) < ThrEntries;
  assign lut_access = lut_go && lut_in_range;
  always_comb begin
    case (lut_req_i.id)
      LutThrEarly: lut_table = lut_table_t'(1);
      LutTauIso: lut_table = lut_table_t'(IsoTable);
      default: lut_table = lut_table_t'(0);
    endcase
  end

  assign lut_bank = (lut_req_i.bank == BankSel1) || (lut_req_i.bank == BankSelBoth && lut_second_q);
  assign lut_addr = thr_addr(lut_bank, lut_req_i.index[ThrIndexW-1:0]);

  // A write to both banks takes two table cycles
  assign lut_last = !lut_in_range || !lut_req_i.write || lut_req_i.bank != BankSelBoth ||
      lut_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lut_hold_q <= 1'b0;
      lut_second_q <= 1'b0;
      lut_read_q <= 1'b0;
      lut_check_q <= 1'b0;
      lut_table_q <= '0;
      lut_check_table_q <= '0;
      lut_addr_q <= '0;
      lut_check_addr_q <= '0;
    end else begin
      if (lut_go && lut_last) lut_hold_q <= 1'b1;
      else if (!lut_req_i.valid) lut_hold_q <= 1'b0;
      if (lut_go) lut_second_q <= !lut_last;
      lut_read_q <= lut_access && !lut_req_i.write;
      lut_check_q <= lut_read_q;
      lut_table_q <= lut_table;
      lut_check_table_q <= lut_table_q;
      lut_addr_q <= lut_addr;
      lut_check_addr_q <= lut_addr_q;
    end
  end

  // Memory initialization writes the zero code word into every word of all six arrays
  logic init_write;
  thr_addr_t init_addr;

  assign init_write = mem_init_i.valid && 32'(mem_init_i.addr) < ThrWords;
  assign init_addr  = thr_addr_t'(mem_init_i.addr);

  // Decoded words of every table copy
  logic [JetsPerCycle-1:0][LutTables-1:0][ThrW-1:0] field;
  logic [JetsPerCycle-1:0][LutTables-1:0] corrected;
  logic [JetsPerCycle-1:0][LutTables-1:0] uncorrectable;
  logic [JetsPerCycle-1:0][LutTables-1:0][ThrW-1:0] field_q;
  logic [JetsPerCycle-1:0][LutTables-1:0] corrected_q;
  logic [JetsPerCycle-1:0][LutTables-1:0] uncorrectable_q;

  // Scrubber. Its address and step count are three-copy registers. A step that falls on a jet
  // lookup waits for the next cycle without one, at most six cycles, and the count runs on, so
  // steps stay 11 cycles apart on average. A LUT access in the step's cycle takes the port and
  // the step is lost.
  typedef struct packed {
    thr_addr_t addr;
    logic [ScrubCountW-1:0] count;
  } scrub_t;

  scrub_t scrub_q;
  scrub_t scrub_d;
  logic scrub_err;
  logic upset_en_seen_q;
  logic init_seen_q;
  logic scrub_restart;
  logic scrub_flush;
  logic step_wait_q;
  logic step_want;
  logic scrub_go;
  logic scrub_read;
  logic scrub_write;
  logic [1:0] scrub_read_q;
  logic scrub_check;
  logic scrub_advance;
  logic [JetsPerCycle-1:0][LutTables-1:0] wb_valid_q;
  logic [JetsPerCycle-1:0][LutTables-1:0][ThrCodeW-1:0] wb_code_q;
  logic [JetsPerCycle-1:0][LutTables-1:0] wb_keep;
  logic [JetsPerCycle-1:0][LutTables-1:0][ThrCodeW-1:0] wb_code;
  logic [JetsPerCycle-1:0][LutTables-1:0] scrub_hit;
  logic [JetsPerCycle-1:0][LutTables-1:0] scrub_hit_q;

  tsk_tmr_reg #(
      .Width     ($bits(scrub_t)),
      .ResetValue('0)
  ) u_scrub (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (1'b1),
      .d_i   (scrub_d),
      .q_o   (scrub_q),
      .err_o (scrub_err)
  );

  assign scrub_restart = (upset_en_i && !upset_en_seen_q) || (init_seen_q && !mem_init_i.valid);
  assign scrub_flush = !upset_en_i || mem_init_i.valid || scrub_restart;
  assign step_want = upset_en_i && (scrub_q.count == '0 || step_wait_q);
  assign scrub_go = step_want && !s2_valid_q && !lut_access && !scrub_flush;
  assign scrub_write = scrub_go && wb_valid_q != '0;
  assign scrub_read = scrub_go && wb_valid_q == '0;
  assign scrub_check = scrub_read_q[1] && !scrub_flush;
  assign scrub_advance = scrub_write || (scrub_check && corrected_q == '0);

  always_comb begin
    scrub_d = scrub_q;
    scrub_d.count = (scrub_q.count == '0) ? ScrubCountW'(ScrubSpacing - 1) : scrub_q.count - 1'b1;
    if (scrub_restart) scrub_d.addr = '0;
    else if (scrub_advance) begin
      scrub_d.addr = (scrub_q.addr == thr_addr_t'(ThrWords - 1)) ? '0 : scrub_q.addr + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_en_seen_q <= 1'b0;
      init_seen_q <= 1'b0;
      step_wait_q <= 1'b0;
      scrub_read_q <= '0;
      scrub_hit_q <= '0;
      wb_valid_q <= '0;
    end else begin
      upset_en_seen_q <= upset_en_i;
      init_seen_q <= mem_init_i.valid;
      step_wait_q <= step_want && s2_valid_q && !scrub_flush;
      scrub_read_q <= scrub_flush ? '0 : {scrub_read_q[0], scrub_read};
      scrub_hit_q <= scrub_read ? '0 : scrub_hit_q | scrub_hit;
      if (scrub_flush || scrub_write) wb_valid_q <= '0;
      else if (scrub_check) wb_valid_q <= wb_keep;
      else wb_valid_q <= wb_valid_q & ~scrub_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_check) wb_code_q <= wb_code;
  end

  // Table ports, in order of precedence: jet lookup, initialization, LUT bus, scrubber
  logic [JetsPerCycle-1:0][LutTables-1:0] port_req;
  logic [JetsPerCycle-1:0][LutTables-1:0] port_we;
  thr_addr_t [JetsPerCycle-1:0][LutTables-1:0] port_addr;
  logic [JetsPerCycle-1:0][LutTables-1:0] other_write;
  logic [ThrCodeW-1:0] lut_thr_code;
  logic [TauIsoCodeW-1:0] lut_iso_code;

  tsk_secded_enc #(
      .DataW(ThrW)
  ) u_lut_thr_code (
      .data_i(lut_req_i.wdata[ThrW-1:0]),
      .code_o(lut_thr_code)
  );

  tsk_secded_enc #(
      .DataW(TauIsoW)
  ) u_lut_iso_code (
      .data_i(lut_req_i.wdata[TauIsoW-1:0]),
      .code_o(lut_iso_code)
  );

  always_comb begin
    for (int j = 0; j < JetsPerCycle; j++) begin
      for (int t = 0; t < LutTables; t++) begin
        logic lut_here;

        lut_here = lut_access && (lut_table == lut_table_t'(t)) && (lut_req_i.write || j == 0);
        port_req[j][t] = s2_valid_q || init_write || lut_here || scrub_read ||
            (scrub_write && wb_valid_q[j][t]);
        port_we[j][t] = !s2_valid_q && (init_write || (lut_here && lut_req_i.write) || scrub_write);
        other_write[j][t] = !s2_valid_q && (init_write || (lut_here && lut_req_i.write));
        if (s2_valid_q) port_addr[j][t] = s2_addr_q[j];
        else if (init_write) port_addr[j][t] = init_addr;
        else if (lut_here) port_addr[j][t] = lut_addr;
        else port_addr[j][t] = scrub_q.addr;
        scrub_hit[j][t] = other_write[j][t] && port_addr[j][t] == scrub_q.addr;
      end
    end
  end

  // Threshold and isolation tables, one copy per jet lane, each word a SECDED code word. The
  // isolation table is an array of its own because the RAM wrapper has no write mask, and a
  // word shared with a threshold table would cost a read-modify-write on every LUT write.
  // Every copy has one decoder, whose result is registered for the jet lookup, the LUT bus and
  // the scrubber alike, since a macro read, the decoder and the threshold compares do not fit
  // in one cycle.

  for (genvar j = 0; j < JetsPerCycle; j++) begin : g_copy
    for (genvar t = 0; t < NumTables; t++) begin : g_table
      logic [ThrCodeW-1:0] wdata;
      logic [ThrCodeW-1:0] rdata;

      assign wdata = (init_write || s2_valid_q) ? '0 :
          (scrub_write ? wb_code_q[j][t] : lut_thr_code);

      tsk_ram_sp #(
          .Words(ThrWords),
          .Width(ThrCodeW)
      ) u_thr (
          .clk_i  (clk_i),
          .req_i  (port_req[j][t]),
          .we_i   (port_we[j][t]),
          .addr_i (port_addr[j][t]),
          .wdata_i(wdata),
          .rdata_o(rdata)
      );

      tsk_secded_dec #(
          .DataW(ThrW)
      ) u_decode (
          .code_i  (rdata),
          .data_o  (field[j][t]),
          .single_o(corrected[j][t]),
          .double_o(uncorrectable[j][t])
      );

      tsk_secded_enc #(
          .DataW(ThrW)
      ) u_rewrite (
          .data_i(field_q[j][t]),
          .code_o(wb_code[j][t])
      );
    end

    logic [TauIsoCodeW-1:0] iso_wdata;
    logic [TauIsoCodeW-1:0] iso_rdata;
    logic [TauIsoCodeW-1:0] iso_rewrite;

    assign iso_wdata = (init_write || s2_valid_q) ? '0 :
        (scrub_write ? wb_code_q[j][IsoTable][TauIsoCodeW-1:0] : lut_iso_code);

    tsk_ram_sp #(
        .Words(ThrWords),
        .Width(TauIsoCodeW)
    ) u_iso (
        .clk_i  (clk_i),
        .req_i  (port_req[j][IsoTable]),
        .we_i   (port_we[j][IsoTable]),
        .addr_i (port_addr[j][IsoTable]),
        .wdata_i(iso_wdata),
        .rdata_o(iso_rdata)
    );

    logic [TauIsoW-1:0] iso_field;

    tsk_secded_dec #(
        .DataW(TauIsoW)
    ) u_iso_decode (
        .code_i  (iso_rdata),
        .data_o  (iso_field),
        .single_o(corrected[j][IsoTable]),
        .double_o(uncorrectable[j][IsoTable])
    );

    assign field[j][IsoTable] = ThrW'(iso_field);

    tsk_secded_enc #(
        .DataW(TauIsoW)
    ) u_iso_rewrite (
        .data_i(field_q[j][IsoTable][TauIsoW-1:0]),
        .code_o(iso_rewrite)
    );

    assign wb_code[j][IsoTable] = ThrCodeW'(iso_rewrite);
  end

  always_ff @(posedge clk_i) begin
    field_q <= field;
    corrected_q <= corrected;
    uncorrectable_q <= uncorrectable;
  end

  // Scrub decision, two cycles after the read. A copy written by the LUT bus or the
  // initialization since the read keeps no write-back, and the address stays for a re-read.
  assign wb_keep = corrected_q & ~(scrub_hit_q | scrub_hit);

  // LUT read response. The table number is two bits for three tables, and its fourth value,
  // which only an upset or a start without reset gives, reads as a zero word with no upset. An
  // index past the array would make the response and the upset report unknown.
  logic [LutTables-1:0] lut_check_sel;
  logic lut_bad;
  logic lut_fixed;
  logic [ThrW-1:0] lut_field;

  always_comb begin
    lut_bad   = 1'b0;
    lut_fixed = 1'b0;
    lut_field = '0;
    for (int t = 0; t < LutTables; t++) begin
      lut_check_sel[t] = lut_check_table_q == lut_table_t'(t);
      if (lut_check_sel[t]) begin
        lut_bad   = uncorrectable_q[0][t];
        lut_fixed = corrected_q[0][t];
        lut_field = field_q[0][t];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lut_rsp_q <= '0;
    end else begin
      lut_rsp_q.ack   <= (lut_go && lut_last && !(lut_access && !lut_req_i.write)) || lut_check_q;
      lut_rsp_q.err   <= (lut_go && !lut_in_range) || (lut_check_q && lut_bad);
      lut_rsp_q.rdata <= (lut_check_q && !lut_bad) ? 32'(lut_field) : '0;
    end
  end

  assign lut_rsp_o = lut_rsp_q;

  // Fractions against the carry-save rows
  logic [JetsPerCycle-1:0] s2_frac_ok;
  logic [JetsPerCycle-1:0] s2_oot_frac_ok;
  logic [JetsPerCycle-1:0] s2_narrow_ok;

  always_comb begin
    for (int j = 0; j < JetsPerCycle; j++) begin
      s2_frac_ok[j] = covers(compare_t'(s2_scaled_q[j]), compare_t'(s2_prod_q[j][0]),
                             compare_t'(s2_prod_q[j][1]));
      s2_oot_frac_ok[j] = covers(
        compare_t'(s2_prev_scaled_q[j]),
        compare_t'(s2_oot_prod_q[j][0]),
        compare_t'(s2_oot_prod_q[j][1])
      );
      s2_narrow_ok[j] = covers(
        compare_t'(s2_core_scaled_q[j]),
        compare_t'(s2_narrow_prod_q[j][0]),
        compare_t'(s2_narrow_prod_q[j][1])
      );
    end
  end

  // Read stage: the table words pass the decoders
  logic sr_valid_q;
  logic [2:0] sr_pair_q;
  ctx_t sr_ctx_q;
  logic [SeedCountW-1:0] sr_seed_q;
  fjet_t [JetsPerCycle-1:0] sr_jet_q;
  logic [JetsPerCycle-1:0] sr_oot_cut_q;
  logic [JetsPerCycle-1:0] sr_narrow_q;
  logic [JetsPerCycle-1:0] sr_core_ok_q;
  logic [JetsPerCycle-1:0][JetEtW-1:0] sr_e_iso_q;
  thr_addr_t [JetsPerCycle-1:0] sr_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sr_valid_q <= 1'b0;
    else sr_valid_q <= s2_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      sr_pair_q <= s2_pair_q;
      sr_ctx_q  <= s2_ctx_q;
      sr_seed_q <= s2_seed_q;
      sr_jet_q  <= s2_jet_q;
      sr_addr_q <= s2_addr_q;
      for (int j = 0; j < JetsPerCycle; j++) begin
        sr_jet_q[j].timed <= s2_may_time_q[j] && s2_frac_ok[j];
        sr_oot_cut_q[j]   <= s2_may_veto_q[j] && s2_oot_frac_ok[j];
        sr_narrow_q[j]    <= s2_may_narrow_q[j] && s2_narrow_ok[j];
        sr_core_ok_q[j]   <= s2_core_ok_q[j];
        sr_e_iso_q[j]     <= s2_e_iso_q[j];
      end
    end
  end

  // Stage 3: thresholds and isolation limits arrive
  logic s3_valid_q;
  logic [2:0] s3_pair_q;
  ctx_t s3_ctx_q;
  logic [SeedCountW-1:0] s3_seed_q;
  fjet_t [JetsPerCycle-1:0] s3_jet_q;
  logic [JetsPerCycle-1:0] s3_oot_cut_q;
  logic [JetsPerCycle-1:0] s3_narrow_q;
  logic [JetsPerCycle-1:0] s3_core_ok_q;
  logic [JetsPerCycle-1:0][JetEtW-1:0] s3_e_iso_q;
  thr_addr_t [JetsPerCycle-1:0] s3_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s3_valid_q <= 1'b0;
    else s3_valid_q <= sr_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (sr_valid_q) begin
      s3_pair_q    <= sr_pair_q;
      s3_ctx_q     <= sr_ctx_q;
      s3_seed_q    <= sr_seed_q;
      s3_jet_q     <= sr_jet_q;
      s3_oot_cut_q <= sr_oot_cut_q;
      s3_narrow_q  <= sr_narrow_q;
      s3_core_ok_q <= sr_core_ok_q;
      s3_e_iso_q   <= sr_e_iso_q;
      s3_addr_q    <= sr_addr_q;
    end
  end

  // A timed jet uses both threshold words, and a narrow jet whose core passes uses its
  // isolation word. An uncorrectable threshold word leaves the jet untimed, and an
  // uncorrectable isolation word clears tau.
  fjet_t [JetsPerCycle-1:0] s3_fjet;
  logic [JetsPerCycle-1:0] s3_late;
  logic [JetsPerCycle-1:0] s3_iso_ok;
  logic [JetsPerCycle-1:0][LutTables-1:0] s3_bad_used;

  always_comb begin
    for (int j = 0; j < JetsPerCycle; j++) begin
      logic signed [ThrW-1:0] thr_delayed;
      logic signed [ThrW-1:0] thr_early;
      logic timed;

      thr_delayed = field_q[j][0];
      thr_early = field_q[j][1];
      s3_bad_used[j][0] = s3_jet_q[j].timed && uncorrectable_q[j][0];
      s3_bad_used[j][1] = s3_jet_q[j].timed && uncorrectable_q[j][1];
      s3_bad_used[j][IsoTable] = s3_narrow_q[j] && s3_core_ok_q[j] && uncorrectable_q[j][IsoTable];
      timed = s3_jet_q[j].timed && !uncorrectable_q[j][0] && !uncorrectable_q[j][1];
      s3_late[j] = timed && (s3_jet_q[j].time_q > thr_delayed);
      s3_fjet[j] = s3_jet_q[j];
      s3_fjet[j].timed = timed;
      s3_fjet[j].vetoed = s3_late[j] && s3_oot_cut_q[j];
      s3_fjet[j].delayed = s3_late[j] && !s3_oot_cut_q[j];
      s3_fjet[j].early = timed && !s3_late[j] && (s3_jet_q[j].time_q < thr_early);
      s3_fjet[j].prompt = timed && !s3_late[j] && !s3_fjet[j].early;

      // An isolation entry that was never loaded reads as x. A failing core compare masks it,
      // so keep the AND and do not turn it into a select.
      s3_iso_ok[j] = s3_e_iso_q[j] <= JetEtW'(field_q[j][IsoTable]);
      s3_fjet[j].narrow = s3_narrow_q[j];
      s3_fjet[j].tau = s3_narrow_q[j] & s3_core_ok_q[j] & s3_iso_ok[j] &
          ~uncorrectable_q[j][IsoTable];
    end
  end

  // UPSET_EN as it stood at each table read, two cycles before the decoded word is seen
  logic [1:0] read_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_en_q <= '0;
    else read_en_q <= {read_en_q[0], upset_en_i};
  end

  // Flagged jets
  logic fjet_valid_q;
  logic [2:0] fjet_pair_q;
  ctx_t fjet_ctx_q;
  logic [SeedCountW-1:0] fjet_seed_q;
  fjet_t [JetsPerCycle-1:0] fjet_q;
  logic fjet_upset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fjet_valid_q <= 1'b0;
    else fjet_valid_q <= s3_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      fjet_pair_q  <= s3_pair_q;
      fjet_ctx_q   <= s3_ctx_q;
      fjet_seed_q  <= s3_seed_q;
      fjet_q       <= s3_fjet;
      fjet_upset_q <= read_en_q[1] && s3_bad_used != '0;
    end
  end

  assign fjet_valid_o = fjet_valid_q;
  assign fjet_pair_o  = fjet_pair_q;
  assign fjet_o       = fjet_q;
  assign seed_count_o = fjet_seed_q;
  assign fjet_ctx_o   = fjet_ctx_q;

  // Cell-side upset bits by sequence number. Weighting sends a crossing's bit after its last
  // cell, about 90 cycles before its summary here, and the bits of the eight or nine crossings
  // launched in between arrive meanwhile. Sixteen slots leave room for that and for stages
  // added upstream.
  logic [XingSlots-1:0] xing_written_q;
  logic [XingSlots-1:0] xing_upset_q;
  logic xing_take;
  logic [XingSlotW-1:0] xing_slot;
  logic [XingSlotW-1:0] xing_take_slot;

  assign xing_slot = xing_upset_i.seq[XingSlotW-1:0];
  assign xing_take = fjet_valid_q && (fjet_pair_q == 3'(LastPair));
  assign xing_take_slot = fjet_ctx_q.seq[XingSlotW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xing_written_q <= '0;
      xing_upset_q   <= '0;
    end else begin
      if (xing_take) xing_written_q[xing_take_slot] <= 1'b0;
      if (xing_upset_i.valid) begin
        xing_written_q[xing_slot] <= 1'b1;
        xing_upset_q[xing_slot]   <= xing_upset_i.upset;
      end
    end
  end

  // Summary over the six beats
  summary_t run_q;
  summary_t run_next;
  logic summary_valid_q;
  summary_t summary_q;

  always_comb begin
    run_next = (fjet_pair_q == '0) ? '0 : run_q;
    for (int j = 0; j < JetsPerCycle; j++) begin
      run_next.n_delayed += JetCountW'(fjet_q[j].delayed);
      run_next.n_early += JetCountW'(fjet_q[j].early);
      run_next.n_prompt += JetCountW'(fjet_q[j].prompt);
      run_next.n_vetoed += JetCountW'(fjet_q[j].vetoed);
      run_next.n_narrow += JetCountW'(fjet_q[j].narrow);
      run_next.n_tau += JetCountW'(fjet_q[j].tau);
      run_next.n_narrow_delayed += JetCountW'(fjet_q[j].narrow && fjet_q[j].delayed);
      if (fjet_q[j].delayed) run_next.ht_delayed += HtW'(fjet_q[j].et);
    end
    run_next.upset = run_next.upset || fjet_upset_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) summary_valid_q <= 1'b0;
    else summary_valid_q <= xing_take;
  end

  always_ff @(posedge clk_i) begin
    if (fjet_valid_q) run_q <= run_next;
    if (xing_take) begin
      summary_q <= run_next;
      summary_q.upset <= run_next.upset || xing_upset_q[xing_take_slot];
    end
  end

  assign summary_valid_o = summary_valid_q;
  assign summary_o = summary_q;

  // Upset report of the cycle. The decoded words come from one kind of read at a time,
  // because the lookup, the LUT bus and the scrubber share the table ports.
  upset_report_t report;
  upset_report_t upset_q;
  logic tmr_err_q;

  always_comb begin
    logic [JetsPerCycle-1:0][LutTables-1:0] bad;
    thr_addr_t [JetsPerCycle-1:0][LutTables-1:0] bad_addr;

    report = '0;
    bad = '0;
    bad_addr = '0;
    if (s3_valid_q && read_en_q[1]) begin
      bad = s3_bad_used;
      for (int j = 0; j < JetsPerCycle; j++) begin
        for (int t = 0; t < LutTables; t++) bad_addr[j][t] = s3_addr_q[j];
      end
      for (int j = 0; j < JetsPerCycle; j++) begin
        for (int t = 0; t < LutTables; t++) report.uncorrectable += UpsetCountW'(bad[j][t]);
      end
    end
    if (lut_check_q && read_en_q[1]) begin
      for (int t = 0; t < LutTables; t++) begin
        if (lut_check_sel[t]) begin
          bad[0][t] = lut_bad;
          bad_addr[0][t] = lut_check_addr_q;
        end
      end
      report.uncorrectable += UpsetCountW'(lut_bad);
      report.corrected += UpsetCountW'(lut_fixed);
    end
    if (scrub_check) begin
      bad = uncorrectable_q;
      for (int j = 0; j < JetsPerCycle; j++) begin
        for (int t = 0; t < LutTables; t++) bad_addr[j][t] = scrub_q.addr;
      end
    end
    if (scrub_write) begin
      for (int j = 0; j < JetsPerCycle; j++) begin
        for (int t = 0; t < LutTables; t++) report.corrected += UpsetCountW'(wb_valid_q[j][t]);
      end
    end

    // Lowest table, then copy
    for (int t = LutTables - 1; t >= 0; t--) begin
      for (int j = JetsPerCycle - 1; j >= 0; j--) begin
        if (bad[j][t]) begin
          report.found  = 1'b1;
          report.memory = upset_mem_e'(MemThrDelayed + 4'(t));
          report.copy   = UpsetCopyW'(j);
          report.addr   = UpsetAddrW'(bad_addr[j][t]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_q   <= '0;
      tmr_err_q <= 1'b0;
    end else begin
      upset_q   <= report;
      tmr_err_q <= scrub_err;
    end
  end

  assign upset_o   = upset_q;
  assign tmr_err_o = tmr_err_q;

  // Stream shape and LUT bus. Verilator takes the disable condition of an assertion for a
  // synchronous use of the reset, so that warning is off for the checks.
  // verilator lint_off SYNCASYNCNET
  `TSK_ASSERT(
      a_pair_order,
      s1_valid_q && s1_pair_q != 3'(LastPair) |-> tjet_valid_i && tjet_pair_i == s1_pair_q + 3'd1)
  `TSK_ASSERT(a_pair_start, tjet_valid_i && !s1_valid_q |-> tjet_pair_i == '0)
  `TSK_ASSERT(a_pair_range, tjet_valid_i |-> tjet_pair_i <= 3'(LastPair))
  `TSK_ASSERT(a_lut_idle, lut_access |-> !s2_valid_q)
  `TSK_ASSERT(a_lut_ack_pulse, lut_rsp_q.ack |=> !lut_rsp_q.ack)
  `TSK_ASSERT(a_lut_ack_held, lut_rsp_q.ack |-> lut_req_i.valid)
  `TSK_ASSERT(a_lut_table_range, lut_access |-> 32'(lut_table) < LutTables)
  `TSK_ASSERT(
      a_lut_iso_width,
      lut_check_q && lut_check_table_q == lut_table_t'(IsoTable) |=> lut_rsp_q.rdata[31:TauIsoW] == '0)
  `TSK_ASSERT(a_lut_bad_zero, lut_rsp_q.err |-> lut_rsp_q.rdata == '0)
  `TSK_ASSERT_KNOWN(a_fjet_valid_known, fjet_valid_o)
  `TSK_ASSERT_KNOWN(a_summary_valid_known, summary_valid_o)

  // Initialization runs alone, one word per cycle from word 0
  `TSK_ASSERT(a_init_alone, mem_init_i.valid |-> !s2_valid_q && !lut_req_i.valid)
  `TSK_ASSERT(a_init_first, mem_init_i.valid && !init_seen_q |-> mem_init_i.addr == '0)
  `TSK_ASSERT(a_init_next, mem_init_i.valid && init_seen_q |-> mem_init_i.addr == $past
                           (mem_init_i.addr) + 1'b1)

  // Scrub steps, the cell-side bits and the report
  `TSK_ASSERT(a_scrub_port, scrub_go |-> !s2_valid_q && !lut_access && !init_write)
  `TSK_ASSERT(a_step_wait_short, step_wait_q |-> scrub_q.count != '0)
  `TSK_ASSERT(a_scrub_check_alone, scrub_check |-> !s3_valid_q && !lut_check_q)
  `TSK_ASSERT(a_xing_slot_free, xing_upset_i.valid |-> !xing_written_q[xing_slot])
  `TSK_ASSERT(a_xing_slot_written, xing_take |-> xing_written_q[xing_take_slot])
  `TSK_ASSERT(
      a_upset_location,
      upset_q.found |-> upset_q.memory inside {MemThrDelayed, MemThrEarly, MemTauIso} && upset_q.copy < UpsetCopyW'(JetsPerCycle) && upset_q.addr < UpsetAddrW'(ThrWords))
  `TSK_ASSERT_KNOWN(a_upset_known, upset_o)
  `TSK_ASSERT_KNOWN(a_tmr_err_known, tmr_err_o)
  `TSK_ASSERT_KNOWN(a_xing_valid_known, xing_upset_i.valid)

`ifndef SYNTHESIS
  // E_prev of the jets that entered FlagStages cycles ago. Verilator shares the history of a
  // $past between the iterations of a generate loop, so the history is kept here instead.
  localparam int unsigned FlagStages = 5;

  logic [FlagStages-1:0][JetsPerCycle-1:0][JetEtW-1:0] e_prev_in_q;
  logic [FlagStages-1:0][JetsPerCycle-1:0][CoreEW-1:0] e_core_in_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < JetsPerCycle; j++) begin
      e_prev_in_q[0][j] <= tjet_i[j].valid ? tjet_i[j].e_prev : '0;
      e_core_in_q[0][j] <= tjet_i[j].valid ? tjet_i[j].e_core : '0;
    end
    e_prev_in_q[FlagStages-1:1] <= e_prev_in_q[FlagStages-2:0];
    e_core_in_q[FlagStages-1:1] <= e_core_in_q[FlagStages-2:0];
  end

  // Jets as the jet finder forms them
  for (genvar j = 0; j < JetsPerCycle; j++) begin : g_check_in
    `TSK_ASSERT(a_jet_et_nonzero, tjet_valid_i && tjet_i[j].valid |-> tjet_i[j].et != '0)
    `TSK_ASSERT(a_core_in_window,
                tjet_valid_i && tjet_i[j].valid |-> JetEtW'(tjet_i[j].e_core) <= tjet_i[j].et)
  end

  // Classes and the veto
  for (genvar j = 0; j < JetsPerCycle; j++) begin : g_check
    logic [3:0] flags;
    logic signed [ThrW-1:0] thr_delayed;

    assign flags = {fjet_q[j].delayed, fjet_q[j].vetoed, fjet_q[j].early, fjet_q[j].prompt};
    assign thr_delayed = field_q[j][0];

    `TSK_ASSERT(a_class_one, fjet_valid_q && fjet_q[j].timed |-> $onehot(flags))
    `TSK_ASSERT(a_class_none, fjet_valid_q && !fjet_q[j].timed |-> flags == '0)
    `TSK_ASSERT(
        a_veto_late,
        s3_valid_q && s3_fjet[j].vetoed |-> s3_jet_q[j].timed && (s3_jet_q[j].time_q > thr_delayed))
    `TSK_ASSERT(a_veto_prev_used, fjet_valid_q && !fjet_ctx_q.prev_used |-> !fjet_q[j].vetoed)
    `TSK_ASSERT(a_veto_enable, fjet_valid_q && !cfg_i[fjet_ctx_q.bank].oot_en |-> !fjet_q[j].vetoed)
    `TSK_ASSERT(a_e_prev_kept, fjet_valid_q |-> fjet_q[j].e_prev == e_prev_in_q[FlagStages-1][j])
  end

  // Shape flags
  for (genvar j = 0; j < JetsPerCycle; j++) begin : g_check_shape
    logic [JetEtW-1:0] e_iso;

    assign e_iso = fjet_q[j].et - JetEtW'(e_core_in_q[FlagStages-1][j]);

    `TSK_ASSERT(a_tau_narrow, fjet_valid_q && fjet_q[j].tau |-> fjet_q[j].narrow)
    `TSK_ASSERT(a_shape_empty,
                fjet_valid_q && !fjet_q[j].valid |-> !fjet_q[j].narrow && !fjet_q[j].tau && fjet_q[j].e_iso == '0)
    `TSK_ASSERT(a_e_iso_field,
                fjet_valid_q && fjet_q[j].valid |-> fjet_q[j].e_iso == ((e_iso > JetEtW'(MaxIso)) ? IsoFieldW'(MaxIso) : IsoFieldW'(e_iso)))
  end

  // Shape counts against the reported jets of the crossing
  logic [JetCountW-1:0] reported_run_q;
  logic [JetCountW-1:0] reported_run_next;
  logic [JetCountW-1:0] reported_q;

  always_comb begin
    reported_run_next = (fjet_pair_q == '0) ? '0 : reported_run_q;
    for (int j = 0; j < JetsPerCycle; j++) reported_run_next += JetCountW'(fjet_q[j].valid);
  end

  always_ff @(posedge clk_i) begin
    if (fjet_valid_q) reported_run_q <= reported_run_next;
    if (fjet_valid_q && (fjet_pair_q == 3'(LastPair))) reported_q <= reported_run_next;
  end

  `TSK_ASSERT(a_count_narrow, summary_valid_q |-> summary_q.n_narrow <= reported_q)
  `TSK_ASSERT(a_count_tau, summary_valid_q |-> summary_q.n_tau <= reported_q)
  `TSK_ASSERT(a_count_narrow_delayed, summary_valid_q |-> summary_q.n_narrow_delayed <= reported_q)
  `TSK_ASSERT(a_count_tau_narrow, summary_valid_q |-> summary_q.n_tau <= summary_q.n_narrow)
  `TSK_ASSERT(
      a_count_narrow_delayed_subset,
      summary_valid_q |-> summary_q.n_narrow_delayed <= summary_q.n_narrow && summary_q.n_narrow_delayed <= summary_q.n_delayed)

  // The carry-save rows add up to the exact products, with no carry lost past their width
  for (genvar j = 0; j < JetsPerCycle; j++) begin : g_check_rows
    logic [ProdW:0] prod_sum;
    logic [ProdW:0] prod_exact;
    logic [OotProdW:0] oot_prod_sum;
    logic [OotProdW:0] oot_prod_exact;
    logic [NarrowProdW:0] narrow_prod_sum;
    logic [NarrowProdW:0] narrow_prod_exact;

    assign prod_sum = (ProdW + 1)'(s1_prod[j][0]) + (ProdW + 1)'(s1_prod[j][1]);
    assign prod_exact = (ProdW + 1)'(s1_frac_q[j]) * (ProdW + 1)'(s1_jet_q[j].e);
    assign oot_prod_sum = (OotProdW + 1)'(s1_oot_prod[j][0]) + (OotProdW + 1)'(s1_oot_prod[j][1]);
    assign oot_prod_exact = (OotProdW + 1)'(s1_oot_frac_q[j]) * (OotProdW + 1)'(s1_jet_q[j].et);

    `TSK_ASSERT(a_prod_rows, s1_valid_q |-> prod_sum == prod_exact)
    assign narrow_prod_sum = (NarrowProdW + 1)'(s1_narrow_prod[j][0]) +
        (NarrowProdW + 1)'(s1_narrow_prod[j][1]);
    assign narrow_prod_exact = (NarrowProdW + 1)'(s1_narrow_frac_q[j]) *
        (NarrowProdW + 1)'(s1_jet_q[j].et);

    `TSK_ASSERT(a_oot_prod_rows, s1_valid_q |-> oot_prod_sum == oot_prod_exact)
    `TSK_ASSERT(a_narrow_prod_rows, s1_valid_q |-> narrow_prod_sum == narrow_prod_exact)
  end

  // Each slot of the cell-side bits is read for the crossing that wrote it
  seq_t [XingSlots-1:0] xing_seq_q;

  always_ff @(posedge clk_i) begin
    if (xing_upset_i.valid) xing_seq_q[xing_slot] <= xing_upset_i.seq;
  end

  `TSK_ASSERT(a_xing_slot_crossing, xing_take |-> xing_seq_q[xing_take_slot] == fjet_ctx_q.seq)

  // A write-back lands only on the word its read saw, untouched by any other write since
  thr_addr_t scrub_read_addr_q;
  logic [JetsPerCycle-1:0][LutTables-1:0] touched_q;

  always_ff @(posedge clk_i) begin
    if (scrub_read) begin
      scrub_read_addr_q <= scrub_q.addr;
      touched_q <= '0;
    end else begin
      for (int j = 0; j < JetsPerCycle; j++) begin
        for (int t = 0; t < LutTables; t++) begin
          if (port_req[j][t] && port_we[j][t] && !scrub_write &&
              port_addr[j][t] == scrub_read_addr_q)
            touched_q[j][t] <= 1'b1;
        end
      end
    end
  end

  for (genvar j = 0; j < JetsPerCycle; j++) begin : g_check_scrub
    for (genvar t = 0; t < LutTables; t++) begin : g_table
      `TSK_ASSERT(
          a_write_back_fresh,
          scrub_write && wb_valid_q[j][t] |-> !touched_q[j][t] && scrub_q.addr == scrub_read_addr_q)
    end
  end
`endif

  // verilator lint_on SYNCASYNCNET

endmodule
