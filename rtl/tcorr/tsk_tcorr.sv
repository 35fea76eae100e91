// Time correction of every cell, 18 slices in lockstep
//
// Each slice corrects one cell per cycle with its own copies of the offset, walk and path
// tables, so the slot schedule of the cell stream is kept and the start and context are only
// delayed. Every slice subtracts the event time taken with the crossing's start. The LUT bus
// agent uses the slice RAMs in cycles where their cell is invalid. In slot 10 of a crossing
// marked for a servo pass the offset RAMs belong to the calibration servo instead.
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

  localparam int unsigned Latency = 4;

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
  logic [OffsetW-1:0] lut_wdata;
  logic [NumSlices-1:0][OffsetW-1:0] offset_rdata;
  logic [NumSlices-1:0][WalkW-1:0] walk_rdata;
  logic [NumSlices-1:0][FlightW-1:0] path_rdata;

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
      .wdata_o       (lut_wdata),
      .offset_rdata_i(offset_rdata),
      .walk_rdata_i  (walk_rdata),
      .path_rdata_i  (path_rdata)
  );

  // Slices

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    tsk_tcorr_slice u_slice (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .cell_i         (cell_i[s]),
        .event_time_i   (event_time_q),
        .event_par_i    (ctx_q.seq[0]),
        .lut_offset_en_i(lut_offset_en[s]),
        .lut_walk_en_i  (lut_walk_en[s]),
        .lut_path_en_i  (lut_path_en[s]),
        .lut_we_i       (lut_we),
        .lut_bank_i     (lut_bank),
        .lut_index_i    (lut_index),
        .lut_wdata_i    (lut_wdata),
        .offset_rdata_o (offset_rdata[s]),
        .walk_rdata_o   (walk_rdata[s]),
        .path_rdata_o   (path_rdata[s]),
        .servo_req_i    (servo_req_i[s]),
        .corr_o         (corr_o[s]),
        .corr_mark_o    (corr_mark_o[s])
    );
  end

  // Upset protection
  logic unused_upset;

  assign unused_upset = ^{upset_en_i, mem_init_i};
  assign upset_o = '0;
  assign tmr_err_o = 1'b0;
  assign servo_bad_o = '0;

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
