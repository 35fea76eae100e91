// Time correction of every cell, 18 slices in lockstep
//
// Each slice corrects one cell per cycle with its own copies of the offset, walk and path
// tables, so the slot schedule of the cell stream is kept and the start and context are only
// delayed. Every slice subtracts the event time taken with the crossing's start. The LUT bus
// agent uses the slice RAMs in cycles where their cell is invalid. In slot 10 of a crossing
// marked for a servo pass the offset RAMs belong to the calibration servo instead. One
// scrubber per table walks all 18 copies in slot 10 whenever the servo and the bus leave it
// free, and every cycle's reads of uncorrectable or corrected words are summed into upset_o.
module tsk_tcorr
  import tsk_pkg::*;
(
    input logic clk_i,
    // Lint takes the assertions' disable iff for a synchronous use of the reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input slice_cell_t [NumSlices-1:0] cell_i,
    input logic                        cell_start_i,
    input ctx_t                        cell_ctx_i,
    input servo_ctx_t                  cell_servo_i,
    input event_time_t                 event_time_i,

    input cfg_t [1:0] cfg_i,

    input  lut_req_t lut_req_i,
    output lut_rsp_t lut_rsp_o,

    output logic                                           servo_slot_o,
    input  servo_offset_req_t [NumSlices-1:0]              servo_req_i,
    output logic              [NumSlices-1:0][OffsetW-1:0] servo_rdata_o,

    output corr_cell_t [NumSlices-1:0] corr_o,
    output logic       [NumSlices-1:0] corr_mark_o,
    output logic                       corr_start_o,
    output ctx_t                       corr_ctx_o,

    input  logic                          upset_en_i,
    input  mem_init_t                     mem_init_i,
    output upset_report_t                 upset_o,
    output logic                          tmr_err_o,
    output logic          [NumSlices-1:0] servo_bad_o
);

  `include "tsk_assert.svh"

  localparam int unsigned Latency = 5;

  // Start, context and event time
  logic [Latency-1:0] start_q;
  ctx_t ctx_q;
  event_time_t event_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) start_q <= '0;
    else start_q <= {start_q[Latency-2:0], cell_start_i};
  end

  // A crossing is at least 11 cycles long, so one context register outlives the latency. The
  // slices read the event time one cycle after each cell, so even a cell in the eleventh slot
  // reads it in the next crossing's start cycle, before the new value is loaded.
  always_ff @(posedge clk_i) begin
    if (cell_start_i) begin
      ctx_q <= cell_ctx_i;
      event_time_q <= event_time_i;
    end
  end

  assign corr_start_o = start_q[Latency-1];
  assign corr_ctx_o   = ctx_q;

  // Servo slot, slot 10 of a pass crossing
  localparam int unsigned ServoSlot = CyclesPerCrossing - 1;

  logic [ServoSlot-1:0] pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pass_q <= '0;
    else pass_q <= {pass_q[ServoSlot-2:0], cell_start_i && cell_servo_i.pass};
  end

  assign servo_slot_o = pass_q[ServoSlot-1];

  // LUT bus
  logic [NumSlices-1:0] busy;
  logic [NumSlices-1:0] lut_offset_en;
  logic [NumSlices-1:0] lut_walk_en;
  logic [NumSlices-1:0] lut_path_en;
  logic lut_we;
  logic lut_bank;
  logic [$clog2(WalkEntries)-1:0] lut_index;
  logic [OffsetCodeW-1:0] lut_code;
  logic [NumSlices-1:0][OffsetW-1:0] offset_rdata;
  logic [NumSlices-1:0][WalkW-1:0] walk_rdata;
  logic [NumSlices-1:0][FlightW-1:0] path_rdata;
  logic [NumSlices-1:0][2:0] rdata_bad;

  // The LUT bus keeps off the offset RAMs in the servo's cycle. Walk and path accesses may
  // still take it, because with every lane full slot 10 is their only free cycle.
  logic servo_hold;

  assign servo_hold = servo_slot_o && (lut_req_i.id == LutOffset);

  for (genvar s = 0; s < NumSlices; s++) begin : g_busy
    assign busy[s] = cell_i[s].valid || servo_hold;
  end

  assign servo_rdata_o = offset_rdata;

  tsk_tcorr_lut u_lut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (lut_req_i),
      .rsp_o         (lut_rsp_o),
      .busy_i        (busy),
      .offset_en_o   (lut_offset_en),
      .walk_en_o     (lut_walk_en),
      .path_en_o     (lut_path_en),
      .we_o          (lut_we),
      .bank_o        (lut_bank),
      .index_o       (lut_index),
      .code_o        (lut_code),
      .offset_rdata_i(offset_rdata),
      .walk_rdata_i  (walk_rdata),
      .path_rdata_i  (path_rdata),
      .rdata_bad_i   (rdata_bad)
  );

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
    if (cell_start_i) scrub_slot_d = ScrubSlotW'(1);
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

  // Scrubbers. The servo, the LUT bus and initialization take a table first.
  localparam int unsigned OffsetAddrW = $clog2(2 * OffsetSliceEntries);
  localparam int unsigned WalkAddrW = $clog2(2 * WalkEntries);
  localparam int unsigned PathAddrW = $clog2(2 * PathSliceEntries);

  logic [NumSlices-1:0][2:0] scrub_held;
  logic [2:0] held;
  logic [2:0] taken;
  logic [2:0] scrub_read;
  logic [2:0] scrub_write;
  logic [2:0] scrub_err;
  logic [OffsetAddrW-1:0] scrub_offset_addr;
  logic [WalkAddrW-1:0] scrub_walk_addr;
  logic [PathAddrW-1:0] scrub_path_addr;
  logic servo_any;

  always_comb begin
    held = '0;
    servo_any = 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      held |= scrub_held[s];
      servo_any |= servo_req_i[s].en;
    end
  end

  assign taken[0] = (|lut_offset_en) || servo_any || mem_init_i.valid;
  assign taken[1] = (|lut_walk_en) || mem_init_i.valid;
  assign taken[2] = (|lut_path_en) || mem_init_i.valid;

  tsk_scrub #(
      .Words(2 * OffsetSliceEntries)
  ) u_offset_scrub (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (upset_en_q),
      .restart_i(scrub_restart),
      .step_i   (scrub_step),
      .taken_i  (taken[0]),
      .held_i   (held[0]),
      .read_o   (scrub_read[0]),
      .write_o  (scrub_write[0]),
      .addr_o   (scrub_offset_addr),
      .tmr_err_o(scrub_err[0])
  );

  tsk_scrub #(
      .Words(2 * WalkEntries)
  ) u_walk_scrub (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (upset_en_q),
      .restart_i(scrub_restart),
      .step_i   (scrub_step),
      .taken_i  (taken[1]),
      .held_i   (held[1]),
      .read_o   (scrub_read[1]),
      .write_o  (scrub_write[1]),
      .addr_o   (scrub_walk_addr),
      .tmr_err_o(scrub_err[1])
  );

  tsk_scrub #(
      .Words(2 * PathSliceEntries)
  ) u_path_scrub (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (upset_en_q),
      .restart_i(scrub_restart),
      .step_i   (scrub_step),
      .taken_i  (taken[2]),
      .held_i   (held[2]),
      .read_o   (scrub_read[2]),
      .write_o  (scrub_write[2]),
      .addr_o   (scrub_path_addr),
      .tmr_err_o(scrub_err[2])
  );

  // Slices
  logic [NumSlices-1:0][2:0] report_corrected;
  logic [NumSlices-1:0][2:0] report_uncorrectable;
  logic [NumSlices-1:0][2:0] report_found;
  logic [NumSlices-1:0][2:0][UpsetAddrW-1:0] report_addr;
  logic [NumSlices-1:0] slice_err;

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    tsk_tcorr_slice u_slice (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .cell_i                (cell_i[s]),
        .event_time_i          (event_time_q),
        .event_par_i           (ctx_q.seq[0]),
        .lut_offset_en_i       (lut_offset_en[s]),
        .lut_walk_en_i         (lut_walk_en[s]),
        .lut_path_en_i         (lut_path_en[s]),
        .lut_we_i              (lut_we),
        .lut_bank_i            (lut_bank),
        .lut_index_i           (lut_index),
        .lut_code_i            (lut_code),
        .offset_rdata_o        (offset_rdata[s]),
        .walk_rdata_o          (walk_rdata[s]),
        .path_rdata_o          (path_rdata[s]),
        .rdata_bad_o           (rdata_bad[s]),
        .servo_req_i           (servo_req_i[s]),
        .servo_bad_o           (servo_bad_o[s]),
        .mem_init_i            (mem_init_i),
        .scrub_read_i          (scrub_read),
        .scrub_write_i         (scrub_write),
        .scrub_drop_i          (scrub_drop),
        .scrub_offset_addr_i   (scrub_offset_addr),
        .scrub_walk_addr_i     (scrub_walk_addr),
        .scrub_path_addr_i     (scrub_path_addr),
        .scrub_held_o          (scrub_held[s]),
        .report_en_i           (report_en3_q),
        .report_corrected_o    (report_corrected[s]),
        .report_uncorrectable_o(report_uncorrectable[s]),
        .report_found_o        (report_found[s]),
        .report_addr_o         (report_addr[s]),
        .tmr_err_o             (slice_err[s]),
        .corr_o                (corr_o[s]),
        .corr_mark_o           (corr_mark_o[s])
    );
  end

  // Reports of the cycle. Scrub write-backs count as they are written, the reads at their
  // decode. The lowest table, then copy, is located.
  upset_report_t report;

  always_comb begin
    report = '0;
    for (int t = 2; t >= 0; t--) begin
      for (int s = NumSlices - 1; s >= 0; s--) begin
        report.corrected += UpsetCountW'(report_corrected[s][t])
            + UpsetCountW'(scrub_write[t] && scrub_held[s][t]);
        report.uncorrectable += UpsetCountW'(report_uncorrectable[s][t]);
        if (report_found[s][t]) begin
          report.found  = 1'b1;
          report.memory = upset_mem_e'(t);
          report.copy   = UpsetCopyW'(s);
          report.addr   = report_addr[s][t];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_o   <= '0;
      tmr_err_o <= 1'b0;
    end else begin
      upset_o   <= report;
      tmr_err_o <= scrub_slot_err || (|scrub_err) || (|slice_err);
    end
  end

`ifndef SYNTHESIS
  // Slot schedule of the input stream
  logic [3:0] slot_q;
  logic run_q;
  logic [3:0] slot;
  logic in_crossing;
  servo_ctx_t servo_q;
  logic crossing_bank;
  logic crossing_obank;
  logic crossing_mark;
  logic crossing_parity;
  logic signed [T0W-1:0] crossing_t0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      run_q  <= 1'b0;
    end else if (cell_start_i) begin
      slot_q <= 4'd1;
      run_q  <= 1'b1;
    end else if (run_q) begin
      slot_q <= slot_q + 4'd1;
      run_q  <= slot_q != 4'(CyclesPerCrossing - 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cell_start_i) servo_q <= cell_servo_i;
  end

  assign slot = cell_start_i ? '0 : slot_q;
  assign in_crossing = cell_start_i || run_q;
  assign crossing_bank = cell_start_i ? cell_ctx_i.bank : ctx_q.bank;
  assign crossing_obank = cell_start_i ? cell_servo_i.obank : servo_q.obank;
  assign crossing_mark = cell_start_i ? cell_servo_i.mark : servo_q.mark;
  assign crossing_parity = cell_start_i ? cell_ctx_i.seq[0] : ctx_q.seq[0];
  assign crossing_t0 = cfg_i[cell_ctx_i.bank].t0;

  `TSK_ASSERT_NEVER(a_start_spacing, cell_start_i && run_q)
  `TSK_ASSERT(
      a_event_time_t0,
      cell_start_i && !cell_ctx_i.time_from_vtx |-> event_time_i == EventTimeW'(crossing_t0))
  `TSK_ASSERT(a_event_time_enabled,
              cell_start_i && cell_ctx_i.time_from_vtx |-> cfg_i[cell_ctx_i.bank].vtx_time_en)

  for (genvar s = 0; s < NumSlices; s++) begin : g_check
    `TSK_ASSERT(a_slot, cell_i[s].valid |-> in_crossing && (slot < 4'(CellSlots)))
    `TSK_ASSERT(a_lane, cell_i[s].valid |-> cell_i[s].lane_odd == (slot >= 4'(CellsPerFrame)))
    `TSK_ASSERT(a_bank, cell_i[s].valid |-> cell_i[s].bank == crossing_bank)
    `TSK_ASSERT(a_obank, cell_i[s].valid |-> cell_i[s].obank == crossing_obank)
    `TSK_ASSERT(a_mark, cell_i[s].valid |-> cell_i[s].mark == crossing_mark)
    `TSK_ASSERT(a_parity, cell_i[s].valid |-> cell_i[s].seq_par == crossing_parity)
  end

  // Offset banks still read or carried by a crossing in the unit. A crossing's cells stay in
  // the slices for Latency cycles after its last slot.
  logic [1:0] obank_live;
  logic [1:0][Latency-1:0] obank_tail_q;
  logic [1:0] obank_used;
  logic servo_slot_q;

  for (genvar b = 0; b < 2; b++) begin : g_live
    assign obank_live[b] = in_crossing && (crossing_obank == 1'(b));
    assign obank_used[b] = obank_live[b] || (|obank_tail_q[b]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) obank_tail_q[b] <= '0;
      else obank_tail_q[b] <= {obank_tail_q[b][Latency-2:0], obank_live[b]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) servo_slot_q <= 1'b0;
    else servo_slot_q <= servo_slot_o;
  end

  `TSK_ASSERT(a_servo_slot, servo_slot_o |-> run_q && (slot == 4'(ServoSlot)) && servo_q.pass)

  // The scrub step falls in the RAM cycle of slot 10, where no cell reads
  `TSK_ASSERT(a_scrub_slot, run_q && (slot == 4'(ServoSlot)) |=> scrub_step)

  // Memory initialization counts up one word per cycle, with no crossing, bus or servo access
  `TSK_ASSERT(
      a_init_next,
      mem_init_i.valid && (mem_init_i.addr != '1) |=> mem_init_i.valid && (mem_init_i.addr == $past
      (mem_init_i.addr) + 1'b1))
  `TSK_ASSERT_NEVER(a_init_crossing, mem_init_i.valid && (cell_start_i || run_q))
  `TSK_ASSERT_NEVER(
      a_init_lut,
      mem_init_i.valid && lut_req_i.valid && (lut_req_i.id inside {LutOffset, LutWalk, LutPath}))
  `TSK_COVER(c_scrub_restart, upset_en_q && !report_en2_q)

  // Reports stay within the reads of one cycle
  `TSK_ASSERT(a_report_memory,
              upset_o.found |-> upset_o.memory inside {MemOffset, MemWalk, MemPath})
  `TSK_ASSERT(a_report_gated, !report_en3_q && !upset_en_q |=> upset_o == '0)
  `TSK_COVER(c_servo_hold, servo_hold && lut_req_i.valid)

  // Servo accesses come in the cycle after the servo slot, or with no crossing in the unit.
  // A write never goes to an offset bank that a crossing in the unit reads.
  for (genvar s = 0; s < NumSlices; s++) begin : g_servo
    `TSK_ASSERT(a_servo_cycle, servo_req_i[s].en |-> servo_slot_q || (obank_used == '0))
    `TSK_ASSERT_NEVER(a_servo_live_bank,
                      servo_req_i[s].en && servo_req_i[s].we && obank_used[servo_req_i[s].bank])
  end
`else
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, cell_servo_i.obank, cell_servo_i.mark};
`endif

endmodule
