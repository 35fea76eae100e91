// Cell weighting, 18 slices in lockstep
//
// Each slice applies the energy and time cuts to one corrected cell per cycle and forms w,
// w*t and w*t*t from its own copy of the weight table. The slot schedule is kept, so start
// and context are only delayed. The LUT bus agent writes all copies and reads slice 0. One
// scrubber walks all copies in slot 10, and once per crossing we tell the classifier whether
// a cell of the crossing used an uncorrectable word, here or in time correction.
module tsk_weight
  import tsk_pkg::*;
#(
    // Slices built, fewer only in the reduced-size layout build
    parameter int unsigned BuiltSlices = NumSlices
) (
    input logic clk_i,
    // Lint takes the assertions' disable iff for a synchronous use of the reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input corr_cell_t [NumSlices-1:0] corr_i,
    input logic                       corr_start_i,
    input ctx_t                       corr_ctx_i,

    input cfg_t [1:0] cfg_i,

    input  lut_req_t lut_req_i,
    output lut_rsp_t lut_rsp_o,

    output wcell_t [NumSlices-1:0] wcell_o,
    output logic                   wcell_start_o,
    output ctx_t                   wcell_ctx_o,

    input  logic          upset_en_i,
    input  mem_init_t     mem_init_i,
    output upset_report_t upset_o,
    output logic          tmr_err_o,
    output xing_upset_t   xing_upset_o
);

  `include "tsk_assert.svh"

  localparam int unsigned Latency = 5;
  localparam int unsigned LocalIndexW = $clog2(WeightEntries);

  // Start and context
  logic [Latency-1:0] start_q;
  ctx_t ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) start_q <= '0;
    else start_q <= {start_q[Latency-2:0], corr_start_i};
  end

  // A crossing is at least 11 cycles long, so one context register outlives the latency
  always_ff @(posedge clk_i) begin
    if (corr_start_i) ctx_q <= corr_ctx_i;
  end

  assign wcell_start_o = start_q[Latency-1];
  assign wcell_ctx_o   = ctx_q;

  // LUT bus
  logic [NumSlices-1:0] busy;
  logic [NumSlices-1:0] lut_en;
  logic lut_we;
  logic lut_bank;
  logic [LocalIndexW-1:0] lut_index;
  logic [WeightCodeW-1:0] lut_code;
  logic [NumSlices-1:0][WeightW-1:0] lut_rdata;
  logic [NumSlices-1:0] lut_bad;

  for (genvar s = 0; s < NumSlices; s++) begin : g_busy
    assign busy[s] = corr_i[s].valid;
  end

  tsk_weight_lut u_lut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (lut_req_i),
      .rsp_o      (lut_rsp_o),
      .busy_i     (busy),
      .en_o       (lut_en),
      .we_o       (lut_we),
      .bank_o     (lut_bank),
      .index_o    (lut_index),
      .code_o     (lut_code),
      .rdata_i    (lut_rdata[0]),
      .rdata_bad_i(lut_bad[0])
  );

  // Only slice 0 answers reads
  logic unused_rdata;

  assign unused_rdata = ^{lut_rdata[NumSlices-1:1], lut_bad[NumSlices-1:1]};

  // Upset enable, registered on entry and kept beside the reads up to their decode
  logic upset_en_q;
  logic report_en2_q;
  logic report_en3_q;
  logic scrub_restart;
  logic scrub_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_en_q   <= 1'b0;
      report_en2_q <= 1'b0;
      report_en3_q <= 1'b0;
    end else begin
      upset_en_q   <= upset_en_i;
      report_en2_q <= upset_en_q;
      report_en3_q <= report_en2_q;
    end
  end

  assign scrub_restart = mem_init_i.valid || (upset_en_q && !report_en2_q);
  assign scrub_drop = scrub_restart || !upset_en_q;

  // Scrub slot, the RAM cycle of slot 10. Without crossings it keeps its 11-cycle spacing.
  localparam int unsigned ScrubSlotW = $clog2(ScrubSpacing);

  logic [ScrubSlotW-1:0] scrub_slot;
  logic [ScrubSlotW-1:0] scrub_slot_d;
  logic scrub_step;
  logic scrub_slot_err;

  assign scrub_step = scrub_slot == '0;

  always_comb begin
    if (corr_start_i) scrub_slot_d = ScrubSlotW'(1);
    else if (scrub_slot >= ScrubSlotW'(ScrubSpacing - 1)) scrub_slot_d = '0;
    else scrub_slot_d = scrub_slot + 1'b1;
  end

  tsk_tmr_reg #(
      .Width(ScrubSlotW)
  ) u_scrub_slot (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (1'b1),
      .d_i   (scrub_slot_d),
      .q_o   (scrub_slot),
      .err_o (scrub_slot_err)
  );

  // Scrubber. The LUT bus and initialization take the table first.
  localparam int unsigned WeightAddrW = $clog2(2 * WeightEntries);

  logic [NumSlices-1:0] scrub_held;
  logic scrub_read;
  logic scrub_write;
  logic scrub_err;
  logic [WeightAddrW-1:0] scrub_addr;

  tsk_scrub #(
      .Words(2 * WeightEntries)
  ) u_scrub (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (upset_en_q),
      .restart_i(scrub_restart),
      .step_i   (scrub_step),
      .taken_i  ((|lut_en) || mem_init_i.valid),
      .held_i   (|scrub_held),
      .read_o   (scrub_read),
      .write_o  (scrub_write),
      .addr_o   (scrub_addr),
      .tmr_err_o(scrub_err)
  );

  // Slices
  logic [1:0][CellEW-1:0] e_min;
  logic [1:0][TCorrW-1:0] t_max;
  logic [NumSlices-1:0] report_corrected;
  logic [NumSlices-1:0] report_uncorrectable;
  logic [NumSlices-1:0] report_found;
  logic [NumSlices-1:0][UpsetAddrW-1:0] report_addr;
  logic [NumSlices-1:0] slice_err;
  logic [NumSlices-1:0] cell_upset;

  assign e_min = {cfg_i[1].e_min, cfg_i[0].e_min};
  assign t_max = {cfg_i[1].t_max, cfg_i[0].t_max};

  `TSK_ASSERT_ELAB(a_built_slices, BuiltSlices >= 1 && BuiltSlices <= NumSlices)

  for (genvar s = 0; s < BuiltSlices; s++) begin : g_slice
    tsk_weight_slice u_slice (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .corr_i                (corr_i[s]),
        .e_min_i               (e_min),
        .t_max_i               (t_max),
        .lut_en_i              (lut_en[s]),
        .lut_we_i              (lut_we),
        .lut_bank_i            (lut_bank),
        .lut_index_i           (lut_index),
        .lut_code_i            (lut_code),
        .lut_rdata_o           (lut_rdata[s]),
        .lut_bad_o             (lut_bad[s]),
        .mem_init_i            (mem_init_i),
        .scrub_read_i          (scrub_read),
        .scrub_write_i         (scrub_write),
        .scrub_drop_i          (scrub_drop),
        .scrub_addr_i          (scrub_addr),
        .scrub_held_o          (scrub_held[s]),
        .report_en_i           (report_en3_q),
        .report_corrected_o    (report_corrected[s]),
        .report_uncorrectable_o(report_uncorrectable[s]),
        .report_found_o        (report_found[s]),
        .report_addr_o         (report_addr[s]),
        .tmr_err_o             (slice_err[s]),
        .wcell_o               (wcell_o[s]),
        .upset_o               (cell_upset[s])
    );
  end

  // A slice left out passes no cells, and its table copy is never read
  for (genvar s = BuiltSlices; s < NumSlices; s++) begin : g_absent_slice
    assign wcell_o[s] = '0;
    assign lut_rdata[s] = '0;
    assign lut_bad[s] = 1'b0;
    assign scrub_held[s] = 1'b0;
    assign report_corrected[s] = 1'b0;
    assign report_uncorrectable[s] = 1'b0;
    assign report_found[s] = 1'b0;
    assign report_addr[s] = '0;
    assign slice_err[s] = 1'b0;
    assign cell_upset[s] = 1'b0;

    logic unused_slice;
    assign unused_slice = ^{corr_i[s], lut_en[s]};
  end

  // Reports of the cycle. Scrub write-backs count as they are written, the reads at their
  // decode. The lowest copy is located.
  upset_report_t report;

  always_comb begin
    report = '0;
    for (int s = NumSlices - 1; s >= 0; s--) begin
      report.corrected += UpsetCountW'(report_corrected[s])
          + UpsetCountW'(scrub_write && scrub_held[s]);
      report.uncorrectable += UpsetCountW'(report_uncorrectable[s]);
      if (report_found[s]) begin
        report.found  = 1'b1;
        report.memory = MemWeight;
        report.copy   = UpsetCopyW'(s);
        report.addr   = report_addr[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_o   <= '0;
      tmr_err_o <= 1'b0;
    end else begin
      upset_o   <= report;
      tmr_err_o <= scrub_slot_err || scrub_err || (|slice_err);
    end
  end

  // Crossing upset, the OR over the crossing's cells, sent in the slot after its last cell
  localparam int unsigned SlotW = $clog2(CyclesPerCrossing);

  logic [SlotW-1:0] out_slot_q;
  logic out_run_q;
  logic out_last;
  logic xing_any_q;
  seq_t xing_seq_q;
  xing_upset_t xing_q;

  assign out_last = out_run_q && (out_slot_q == SlotW'(CellSlots));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_slot_q <= '0;
      out_run_q <= 1'b0;
      xing_any_q <= 1'b0;
      xing_q <= '0;
    end else begin
      if (wcell_start_o) begin
        out_slot_q <= SlotW'(1);
        out_run_q  <= 1'b1;
      end else if (out_run_q) begin
        out_slot_q <= out_slot_q + 1'b1;
        out_run_q  <= !out_last;
      end
      xing_any_q <= (out_run_q && !out_last && xing_any_q) || (|cell_upset);
      xing_q <= '{valid: out_last, seq: xing_seq_q, upset: out_last && xing_any_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (wcell_start_o) xing_seq_q <= wcell_ctx_o.seq;
  end

  assign xing_upset_o = xing_q;

`ifndef SYNTHESIS
  // Slot schedule of the input stream
  logic [3:0] slot_q;
  logic run_q;
  logic [3:0] slot;
  logic in_crossing;
  logic crossing_bank;
  logic crossing_parity;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      run_q  <= 1'b0;
    end else if (corr_start_i) begin
      slot_q <= 4'd1;
      run_q  <= 1'b1;
    end else if (run_q) begin
      slot_q <= slot_q + 4'd1;
      run_q  <= slot_q != 4'(CyclesPerCrossing - 1);
    end
  end

  assign slot = corr_start_i ? '0 : slot_q;
  assign in_crossing = corr_start_i || run_q;
  assign crossing_bank = corr_start_i ? corr_ctx_i.bank : ctx_q.bank;
  assign crossing_parity = corr_start_i ? corr_ctx_i.seq[0] : ctx_q.seq[0];

  `TSK_ASSERT_NEVER(a_start_spacing, corr_start_i && run_q)

  for (genvar s = 0; s < NumSlices; s++) begin : g_check
    `TSK_ASSERT(a_slot, corr_i[s].valid |-> in_crossing && (slot < 4'(CellSlots)))
    `TSK_ASSERT(a_lane, corr_i[s].valid |-> corr_i[s].lane_odd == (slot >= 4'(CellsPerFrame)))
    `TSK_ASSERT(a_bank, corr_i[s].valid |-> corr_i[s].bank == crossing_bank)
    `TSK_ASSERT(a_parity, corr_i[s].valid |-> corr_i[s].seq_par == crossing_parity)
  end
`endif

endmodule
