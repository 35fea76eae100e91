// Cell weighting, 18 slices in lockstep
//
// Each slice applies the energy and time cuts to one corrected cell per cycle and forms w,
// w*t and w*t*t from its own copy of the weight table. The slot schedule is kept, so start
// and context are only delayed. The LUT bus agent writes all copies and reads slice 0.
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
  logic [WeightW-1:0] lut_wdata;
  logic [NumSlices-1:0][WeightW-1:0] lut_rdata;

  for (genvar s = 0; s < NumSlices; s++) begin : g_busy
    assign busy[s] = corr_i[s].valid;
  end

  tsk_weight_lut u_lut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (lut_req_i),
      .rsp_o  (lut_rsp_o),
      .busy_i (busy),
      .en_o   (lut_en),
      .we_o   (lut_we),
      .bank_o (lut_bank),
      .index_o(lut_index),
      .wdata_o(lut_wdata),
      .rdata_i(lut_rdata[0])
  );

  // Only slice 0 answers reads
  logic unused_rdata;

  assign unused_rdata = ^lut_rdata[NumSlices-1:1];

  // Slices
  logic [1:0][CellEW-1:0] e_min;
  logic [1:0][TCorrW-1:0] t_max;

  assign e_min = {cfg_i[1].e_min, cfg_i[0].e_min};
  assign t_max = {cfg_i[1].t_max, cfg_i[0].t_max};

  `TSK_ASSERT_INIT(a_built_slices, BuiltSlices >= 1 && BuiltSlices <= NumSlices)

  for (genvar s = 0; s < BuiltSlices; s++) begin : g_slice
    tsk_weight_slice u_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .corr_i     (corr_i[s]),
        .e_min_i    (e_min),
        .t_max_i    (t_max),
        .lut_en_i   (lut_en[s]),
        .lut_we_i   (lut_we),
        .lut_bank_i (lut_bank),
        .lut_index_i(lut_index),
        .lut_wdata_i(lut_wdata),
        .lut_rdata_o(lut_rdata[s]),
        .wcell_o    (wcell_o[s])
    );
  end

  // A slice left out passes no cells, and its table copy is never read
  for (genvar s = BuiltSlices; s < NumSlices; s++) begin : g_absent_slice
    assign wcell_o[s]   = '0;
    assign lut_rdata[s] = '0;

    logic unused_slice;
    assign unused_slice = ^{corr_i[s], lut_en[s]};
  end

  // Upset protection
  logic unused_upset;

  assign unused_upset = ^{upset_en_i, mem_init_i};
  assign upset_o = '0;
  assign tmr_err_o = 1'b0;
  assign xing_upset_o = '0;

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
