// Jet classifier
//
// Each beat brings the two timed jets of one rank pair. We bin the jet ET against the bank's
// edges, read the delayed and early thresholds of (seed row, bin) from the jet lane's own copy
// of the threshold tables, and flag the jet delayed, early or prompt. A late jet is vetoed
// instead of delayed when its crossing had a previous map and E_prev passes both out-of-time
// cuts, which are formed beside the timed fraction. The shape flags ride in the same stages:
// narrow from the core fraction, and tau from narrow, the core energy and the isolation table,
// which is read with the thresholds. All three fraction products are left as carry-save rows
// and only resolved by their compares a stage later. LUT bus accesses use the table ports in
// the cycles in which no pair is being looked up. The crossing summary leaves one cycle after
// the beat of pair 5.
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

  typedef logic [ThrAddrW-1:0] thr_addr_t;
  typedef logic [CompareW-1:0] compare_t;
  typedef logic [LutTableW-1:0] lut_table_t;

  // The isolation table shares the threshold address
  `TSK_ASSERT_INIT(a_iso_entries, TauIsoEntries == ThrEntries)

  // Table word of an entry index in a bank. Bank 1 sits above the 384 entries of bank 0.
  function automatic thr_addr_t thr_addr(input logic bank, input logic [ThrIndexW-1:0] index);
    return bank ? thr_addr_t'(index) + thr_addr_t'(ThrEntries) : thr_addr_t'(index);
  endfunction

  // The bank offset leaves the bin bits alone, so the row base is formed a stage before the bin
  // and the bin is ORed in without a carry.
  `TSK_ASSERT_INIT(a_bank_offset_aligned, ThrEntries % (2 ** EtBinW) == 0)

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

  // LUT bus
  logic lut_mine;
  logic lut_go;
  logic lut_in_range;
  logic lut_access;
  logic lut_last;
  logic lut_hold_q;
  logic lut_second_q;
  logic lut_read_q;
  lut_table_t lut_table_q;
  lut_table_t lut_table;
  logic lut_bank;
  thr_addr_t lut_addr;
  lut_rsp_t lut_rsp_q;

  assign lut_mine = lut_req_i.valid && !lut_hold_q &&
      (lut_req_i.id == LutThrDelayed || lut_req_i.id == LutThrEarly || lut_req_i.id == LutTauIso);
  assign lut_go = lut_mine && !s2_valid_q;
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
      lut_hold_q   <= 1'b0;
      lut_second_q <= 1'b0;
      lut_read_q   <= 1'b0;
      lut_table_q  <= '0;
    end else begin
      if (lut_go && lut_last) lut_hold_q <= 1'b1;
      else if (!lut_req_i.valid) lut_hold_q <= 1'b0;
      if (lut_go) lut_second_q <= !lut_last;
      lut_read_q  <= lut_access && !lut_req_i.write;
      lut_table_q <= lut_table;
    end
  end

  // Threshold and isolation tables, one copy per jet lane. The isolation table is an array of
  // its own because the RAM wrapper has no write mask, and a word shared with a threshold table
  // would cost a read-modify-write on every LUT write.
  logic [JetsPerCycle-1:0][NumTables-1:0][ThrW-1:0] thr_rdata;
  logic [JetsPerCycle-1:0][TauIsoW-1:0] iso_rdata;

  for (genvar j = 0; j < JetsPerCycle; j++) begin : g_copy
    logic iso_lut_here;

    for (genvar t = 0; t < NumTables; t++) begin : g_table
      logic lut_here;
      assign lut_here = lut_access && (lut_table == lut_table_t'(t)) && (lut_req_i.write || j == 0);

      tsk_ram_sp #(
          .Words(ThrWords),
          .Width(ThrW)
      ) u_thr (
          .clk_i  (clk_i),
          .req_i  (s2_valid_q || lut_here),
          .we_i   (!s2_valid_q && lut_req_i.write),
          .addr_i (s2_valid_q ? s2_addr_q[j] : lut_addr),
          .wdata_i(lut_req_i.wdata[ThrW-1:0]),
          .rdata_o(thr_rdata[j][t])
      );
    end

    assign iso_lut_here = lut_access && (lut_table == lut_table_t'(IsoTable)) &&
        (lut_req_i.write || j == 0);

    tsk_ram_sp #(
        .Words(ThrWords),
        .Width(TauIsoW)
    ) u_iso (
        .clk_i  (clk_i),
        .req_i  (s2_valid_q || iso_lut_here),
        .we_i   (!s2_valid_q && lut_req_i.write),
        .addr_i (s2_valid_q ? s2_addr_q[j] : lut_addr),
        .wdata_i(lut_req_i.wdata[TauIsoW-1:0]),
        .rdata_o(iso_rdata[j])
    );
  end

  logic [31:0] lut_rdata;

  always_comb begin
    if (lut_table_q == lut_table_t'(IsoTable)) lut_rdata = 32'(iso_rdata[0]);
    else lut_rdata = 32'(thr_rdata[0][lut_table_q[0]]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lut_rsp_q <= '0;
    end else begin
      lut_rsp_q.ack   <= (lut_go && lut_last && !(lut_access && !lut_req_i.write)) || lut_read_q;
      lut_rsp_q.err   <= lut_go && !lut_in_range;
      lut_rsp_q.rdata <= lut_read_q ? lut_rdata : '0;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s3_valid_q <= 1'b0;
    else s3_valid_q <= s2_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_pair_q <= s2_pair_q;
      s3_ctx_q  <= s2_ctx_q;
      s3_seed_q <= s2_seed_q;
      s3_jet_q  <= s2_jet_q;
      for (int j = 0; j < JetsPerCycle; j++) begin
        s3_jet_q[j].timed <= s2_may_time_q[j] && s2_frac_ok[j];
        s3_oot_cut_q[j]   <= s2_may_veto_q[j] && s2_oot_frac_ok[j];
        s3_narrow_q[j]    <= s2_may_narrow_q[j] && s2_narrow_ok[j];
        s3_core_ok_q[j]   <= s2_core_ok_q[j];
        s3_e_iso_q[j]     <= s2_e_iso_q[j];
      end
    end
  end

  fjet_t [JetsPerCycle-1:0] s3_fjet;
  logic  [JetsPerCycle-1:0] s3_late;
  logic  [JetsPerCycle-1:0] s3_iso_ok;

  always_comb begin
    for (int j = 0; j < JetsPerCycle; j++) begin
      logic signed [ThrW-1:0] thr_delayed;
      logic signed [ThrW-1:0] thr_early;

      thr_delayed = thr_rdata[j][0];
      thr_early = thr_rdata[j][1];
      s3_late[j] = s3_jet_q[j].timed && (s3_jet_q[j].time_q > thr_delayed);
      s3_fjet[j] = s3_jet_q[j];
      s3_fjet[j].vetoed = s3_late[j] && s3_oot_cut_q[j];
      s3_fjet[j].delayed = s3_late[j] && !s3_oot_cut_q[j];
      s3_fjet[j].early = s3_jet_q[j].timed && !s3_late[j] && (s3_jet_q[j].time_q < thr_early);
      s3_fjet[j].prompt = s3_jet_q[j].timed && !s3_late[j] && !s3_fjet[j].early;

      // An isolation entry that was never loaded reads as x. A failing core compare masks it,
      // so keep the AND and do not turn it into a select.
      s3_iso_ok[j] = s3_e_iso_q[j] <= iso_rdata[j];
      s3_fjet[j].narrow = s3_narrow_q[j];
      s3_fjet[j].tau = s3_narrow_q[j] & s3_core_ok_q[j] & s3_iso_ok[j];
    end
  end

  // Flagged jets
  logic fjet_valid_q;
  logic [2:0] fjet_pair_q;
  ctx_t fjet_ctx_q;
  logic [SeedCountW-1:0] fjet_seed_q;
  fjet_t [JetsPerCycle-1:0] fjet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fjet_valid_q <= 1'b0;
    else fjet_valid_q <= s3_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      fjet_pair_q <= s3_pair_q;
      fjet_ctx_q  <= s3_ctx_q;
      fjet_seed_q <= s3_seed_q;
      fjet_q      <= s3_fjet;
    end
  end

  assign fjet_valid_o = fjet_valid_q;
  assign fjet_pair_o  = fjet_pair_q;
  assign fjet_o       = fjet_q;
  assign seed_count_o = fjet_seed_q;
  assign fjet_ctx_o   = fjet_ctx_q;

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
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) summary_valid_q <= 1'b0;
    else summary_valid_q <= fjet_valid_q && (fjet_pair_q == 3'(LastPair));
  end

  always_ff @(posedge clk_i) begin
    if (fjet_valid_q) run_q <= run_next;
    if (fjet_valid_q && (fjet_pair_q == 3'(LastPair))) summary_q <= run_next;
  end

  assign summary_valid_o = summary_valid_q;
  assign summary_o = summary_q;

  // Upset protection, not yet built
  logic unused_upset;
  assign unused_upset = ^{upset_en_i, mem_init_i, xing_upset_i};
  assign upset_o = '0;
  assign tmr_err_o = 1'b0;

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
      lut_read_q && lut_table_q == lut_table_t'(IsoTable) |=> lut_rsp_q.rdata[31:TauIsoW] == '0)
  `TSK_ASSERT_KNOWN(a_fjet_valid_known, fjet_valid_o)
  `TSK_ASSERT_KNOWN(a_summary_valid_known, summary_valid_o)

`ifndef SYNTHESIS
  // E_prev of the jets that entered FlagStages cycles ago. Verilator shares the history of a
  // $past between the iterations of a generate loop, so the history is kept here instead.
  localparam int unsigned FlagStages = 4;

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
    assign thr_delayed = thr_rdata[j][0];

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
`endif

  // verilator lint_on SYNCASYNCNET

endmodule
