// Weighting of one lane pair
//
// The weight comes from the slice's copy of the table at {bank, energy}, stored as a code
// word and decoded on its way into the weight registers. The energy cut drops a cell, while a
// saturated or out-of-time cell, or one whose weight word is uncorrectable, keeps its energy
// with a zero weight.
// The products w*t and w*t*t are summed from their partial product rows. One stage reduces
// them to two carry-save rows and adds the low half of those, and the next adds the high
// half. The slice takes five cycles from corr_i to wcell_o.
module tsk_weight_slice
  import tsk_pkg::*;
#(
    localparam int unsigned LocalIndexW = $clog2(WeightEntries),
    localparam int unsigned WeightAddrW = $clog2(2 * WeightEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    input corr_cell_t                   corr_i,
    input logic       [1:0][CellEW-1:0] e_min_i,
    input logic       [1:0][TCorrW-1:0] t_max_i,

    input  logic                   lut_en_i,
    input  logic                   lut_we_i,
    input  logic                   lut_bank_i,
    input  logic [LocalIndexW-1:0] lut_index_i,
    input  logic [WeightCodeW-1:0] lut_code_i,
    output logic [    WeightW-1:0] lut_rdata_o,
    output logic                   lut_bad_o,

    input mem_init_t mem_init_i,

    input  logic                   scrub_read_i,
    input  logic                   scrub_write_i,
    input  logic                   scrub_drop_i,
    input  logic [WeightAddrW-1:0] scrub_addr_i,
    output logic                   scrub_held_o,

    input  logic                  report_en_i,
    output logic                  report_corrected_o,
    output logic                  report_uncorrectable_o,
    output logic                  report_found_o,
    output logic [UpsetAddrW-1:0] report_addr_o,
    output logic                  tmr_err_o,

    output wcell_t wcell_o,
    output logic   upset_o
);

  `include "tsk_assert.svh"

  localparam int unsigned WeightWords = 2 * WeightEntries;
  localparam int unsigned SquareW = 2 * TCorrW - 1;
  localparam int unsigned ProductW = 2 * TCorrW;
  localparam int unsigned NumFactors = 6;

  // Rows of w*t: one per magnitude bit of t, the sign bit's row inverted and its carry of one
  localparam int unsigned TimeRows = TCorrW + 1;

  typedef logic [WtW:0] weighted_t;
  typedef logic [Wt2W-1:0] wide_t;

  // Bits of each product added in stage 4, about half, which splits its carry chain evenly
  // between the stages
  localparam int unsigned WeightedLowW = $bits(weighted_t) / 2;
  localparam int unsigned SquaredLowW = Wt2W / 2;

  // First row of each group of rows that shares a copy of w, for w*t and for w*t*t
  localparam int unsigned TimeCuts[3] = '{0, 7, TimeRows};
  localparam int unsigned SquareCuts[5] = '{0, 8, 16, 21, SquareW};

  // The depth is not needed past the time correction
  logic unused_depth;

  assign unused_depth = ^corr_i.depth;

  // Stage 1: table read, cuts and t*t
  logic valid1_q;
  logic lane_odd1_q;
  logic [TowerIdxW-1:0] tower1_q;
  logic [CellEW-1:0] energy1_q;
  logic sat1_q;
  tcorr_t time1_q;
  logic bank1_q;
  logic seq_par1_q;
  logic upset1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      upset1_q <= 1'b0;
    end else begin
      valid1_q <= corr_i.valid;
      upset1_q <= corr_i.valid && corr_i.upset;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_odd1_q <= corr_i.lane_odd;
    tower1_q <= corr_i.tower;
    energy1_q <= corr_i.energy;
    sat1_q <= corr_i.sat;
    time1_q <= corr_i.tcorr;
    bank1_q <= corr_i.bank;
    seq_par1_q <= corr_i.seq_par;
  end

  // Weight port: LUT bus, memory initialization, scrubber, then the cell
  logic init;
  logic write_back;
  logic weight_req;
  logic weight_we;
  logic [WeightAddrW-1:0] weight_addr;
  logic [WeightCodeW-1:0] weight_wdata;
  logic [WeightCodeW-1:0] weight_rcode;
  logic [WeightCodeW-1:0] held_code;

  assign init = mem_init_i.valid && (32'(mem_init_i.addr) < WeightWords);
  assign write_back = scrub_write_i && scrub_held_o;
  assign weight_req = valid1_q || lut_en_i || init || scrub_read_i || write_back;

  always_comb begin
    if (lut_en_i) begin
      weight_we = lut_we_i;
      weight_addr = {lut_bank_i, lut_index_i};
      weight_wdata = lut_code_i;
    end else if (init) begin
      weight_we = 1'b1;
      weight_addr = mem_init_i.addr[WeightAddrW-1:0];
      weight_wdata = '0;
    end else if (scrub_read_i || write_back) begin
      weight_we = write_back;
      weight_addr = scrub_addr_i;
      weight_wdata = held_code;
    end else begin
      weight_we = 1'b0;
      weight_addr = {bank1_q, energy1_q};
      weight_wdata = held_code;
    end
  end

  tsk_ram_sp #(
      .Words(WeightWords),
      .Width(WeightCodeW)
  ) u_weight (
      .clk_i  (clk_i),
      .req_i  (weight_req),
      .we_i   (weight_we),
      .addr_i (weight_addr),
      .wdata_i(weight_wdata),
      .rdata_o(weight_rcode)
  );

  // Decode. The cell takes the direct decode, the bus and the scrubber its register.
  logic [WeightW-1:0] weight_rdata;
  logic weight_double;
  logic [WeightW-1:0] data3;
  logic single3;
  logic double3;
  logic [WeightAddrW-1:0] addr3;
  logic scrubbed3;

  tsk_scrub_copy #(
      .DataW(WeightW),
      .Words(WeightWords)
  ) u_weight_copy (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (weight_req),
      .we_i         (weight_we),
      .addr_i       (weight_addr),
      .scrub_read_i (scrub_read_i),
      .scrub_write_i(write_back),
      .rdata_i      (weight_rcode),
      .scrub_addr_i (scrub_addr_i),
      .drop_i       (scrub_drop_i),
      .held_o       (scrub_held_o),
      .held_code_o  (held_code),
      .dec_data_o   (weight_rdata),
      .dec_double_o (weight_double),
      .data_o       (data3),
      .single_o     (single3),
      .double_o     (double3),
      .addr_o       (addr3),
      .scrubbed_o   (scrubbed3),
      .tmr_err_o    (tmr_err_o)
  );

  assign lut_rdata_o = data3;
  assign lut_bad_o   = double3;

  // Bus reads, kept until the decode register
  logic lut_read2_q;
  logic lut_read3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lut_read2_q <= 1'b0;
      lut_read3_q <= 1'b0;
    end else begin
      lut_read2_q <= lut_en_i && !lut_we_i;
      lut_read3_q <= lut_read2_q;
    end
  end

  logic keep1;
  logic [TCorrW-1:0] magnitude1;
  logic inside1;
  logic signed [ProductW-1:0] square1;

  // The magnitude of -4096 is 4096, which still fits 13 unsigned bits
  assign keep1 = energy1_q >= e_min_i[bank1_q];
  assign magnitude1 = time1_q[TCorrW-1] ? TCorrW'(-time1_q) : TCorrW'(time1_q);
  assign inside1 = magnitude1 <= t_max_i[bank1_q];
  assign square1 = time1_q * time1_q;

  // Stage 2: zero weight for saturated and out-of-time cells
  logic valid2_q;
  logic zero2_q;
  logic lane_odd2_q;
  logic [TowerIdxW-1:0] tower2_q;
  logic [CellEW-1:0] energy2_q;
  tcorr_t time2_q;
  logic [SquareW-1:0] square2_q;
  logic seq_par2_q;
  logic upset2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
      upset2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q && keep1;
      upset2_q <= upset1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    zero2_q <= sat1_q || !inside1;
    lane_odd2_q <= lane_odd1_q;
    tower2_q <= tower1_q;
    energy2_q <= energy1_q;
    time2_q <= time1_q;
    square2_q <= square1[SquareW-1:0];
    seq_par2_q <= seq_par1_q;
  end

  // Stage 3: weight. A kept cell in time and not saturated uses its word.
  logic used2;
  logic zero2;

  assign used2 = valid2_q && !zero2_q;
  assign zero2 = zero2_q || weight_double;

  logic valid3_q;
  logic used3_q;
  logic upset3_q;
  logic [WeightW-1:0] weight3_q;

  // Each group of partial product rows gets its own copy of the weight, kept apart in
  // synthesis, so that no copy drives more than eight rows
  (* keep *) logic [NumFactors-1:0][WeightW-1:0] factor3_q;
  logic lane_odd3_q;
  logic [TowerIdxW-1:0] tower3_q;
  logic [CellEW-1:0] energy3_q;
  tcorr_t time3_q;
  logic [SquareW-1:0] square3_q;
  logic seq_par3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
      used3_q  <= 1'b0;
      upset3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
      used3_q  <= used2;
      upset3_q <= upset2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    weight3_q <= zero2 ? '0 : weight_rdata;
    for (int f = 0; f < NumFactors; f++) factor3_q[f] <= zero2 ? '0 : weight_rdata;
    lane_odd3_q <= lane_odd2_q;
    tower3_q <= tower2_q;
    energy3_q <= energy2_q;
    time3_q <= time2_q;
    square3_q <= square2_q;
    seq_par3_q <= seq_par2_q;
  end

  // Reports of the reads decoded in this cycle. A cell's own upset joins that of its time.
  logic bad3;

  assign bad3 = used3_q && double3;
  assign report_corrected_o = report_en_i && single3 && lut_read3_q;
  assign report_uncorrectable_o = report_en_i && double3 && (used3_q || lut_read3_q);
  assign report_found_o = report_en_i && double3 && (used3_q || lut_read3_q || scrubbed3);
  assign report_addr_o = addr3;

  // Stage 4: partial product rows, reduced to carry-save rows, and the low half added. The
  // sign bit of t weighs -4096, so its row is w*4096 inverted with a one added in a row of
  // its own.
  weighted_t [TimeRows-1:0] time_rows3;
  wide_t [SquareW-1:0] square_rows3;
  weighted_t [1:0] weighted3;
  wide_t [1:0] squared3;

  for (genvar p = 0; p < 2; p++) begin : g_time_group
    for (genvar i = TimeCuts[p]; i < TimeCuts[p+1]; i++) begin : g_row
      if (i < TCorrW - 1) begin : g_magnitude
        assign time_rows3[i] = time3_q[i] ? weighted_t'(factor3_q[p]) << i : '0;
      end else if (i == TCorrW - 1) begin : g_sign
        assign time_rows3[i] = time3_q[i] ? ~(weighted_t'(factor3_q[p]) << i) : '0;
      end else begin : g_sign_carry
        assign time_rows3[i] = weighted_t'(time3_q[TCorrW-1]);
      end
    end
  end

  for (genvar p = 0; p < 4; p++) begin : g_square_group
    for (genvar i = SquareCuts[p]; i < SquareCuts[p+1]; i++) begin : g_row
      assign square_rows3[i] = square3_q[i] ? wide_t'(factor3_q[2+p]) << i : '0;
    end
  end

  tsk_carry_save #(
      .Rows (TimeRows),
      .Width($bits(weighted_t))
  ) u_weighted_rows (
      .row_i(time_rows3),
      .row_o(weighted3)
  );

  tsk_carry_save #(
      .Rows (SquareW),
      .Width(Wt2W)
  ) u_squared_rows (
      .row_i(square_rows3),
      .row_o(squared3)
  );

  logic [WeightedLowW:0] weighted_low3;
  logic [ SquaredLowW:0] squared_low3;

  assign weighted_low3 = (WeightedLowW + 1)'(weighted3[0][WeightedLowW-1:0]) +
      (WeightedLowW + 1)'(weighted3[1][WeightedLowW-1:0]);
  assign squared_low3 = (SquaredLowW + 1)'(squared3[0][SquaredLowW-1:0]) +
      (SquaredLowW + 1)'(squared3[1][SquaredLowW-1:0]);

  logic valid4_q;
  logic [WeightW-1:0] weight4_q;
  logic [WeightedLowW:0] weighted_low4_q;
  logic [1:0][WtW:WeightedLowW] weighted_high4_q;
  logic [SquaredLowW:0] squared_low4_q;
  logic [1:0][Wt2W-1:SquaredLowW] squared_high4_q;
  logic lane_odd4_q;
  logic [TowerIdxW-1:0] tower4_q;
  logic [CellEW-1:0] energy4_q;
  logic seq_par4_q;
  logic upset4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
      upset4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
      upset4_q <= upset3_q || (bad3 && report_en_i);
    end
  end

  always_ff @(posedge clk_i) begin
    weight4_q <= weight3_q;
    weighted_low4_q <= weighted_low3;
    squared_low4_q <= squared_low3;
    for (int r = 0; r < 2; r++) begin
      weighted_high4_q[r] <= weighted3[r][WtW:WeightedLowW];
      squared_high4_q[r]  <= squared3[r][Wt2W-1:SquaredLowW];
    end
    lane_odd4_q <= lane_odd3_q;
    tower4_q <= tower3_q;
    energy4_q <= energy3_q;
    seq_par4_q <= seq_par3_q;
  end

  // Stage 5: the high half added with the carry of the low half, and the output register
  logic signed [WtW:0] weighted4;
  wide_t squared4;

  assign weighted4[WeightedLowW-1:0] = weighted_low4_q[WeightedLowW-1:0];
  assign weighted4[WtW:WeightedLowW] = weighted_high4_q[0] + weighted_high4_q[1] +
      (WtW + 1 - WeightedLowW)'(weighted_low4_q[WeightedLowW]);
  assign squared4[SquaredLowW-1:0] = squared_low4_q[SquaredLowW-1:0];
  assign squared4[Wt2W-1:SquaredLowW] = squared_high4_q[0] + squared_high4_q[1] +
      (Wt2W - SquaredLowW)'(squared_low4_q[SquaredLowW]);

  logic valid5_q;
  logic timed5_q;
  logic [WeightW-1:0] weight5_q;
  logic signed [WtW-1:0] weighted5_q;
  logic [Wt2W-1:0] squared5_q;
  logic lane_odd5_q;
  logic [TowerIdxW-1:0] tower5_q;
  logic [CellEW-1:0] energy5_q;
  logic seq_par5_q;
  logic upset5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5_q <= 1'b0;
      upset5_q <= 1'b0;
    end else begin
      valid5_q <= valid4_q;
      upset5_q <= upset4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    timed5_q <= weight4_q != '0;
    weight5_q <= weight4_q;
    weighted5_q <= weighted4[WtW-1:0];
    squared5_q <= squared4;
    lane_odd5_q <= lane_odd4_q;
    tower5_q <= tower4_q;
    energy5_q <= energy4_q;
    seq_par5_q <= seq_par4_q;
  end

  assign wcell_o = '{
          valid: valid5_q,
          lane_odd: lane_odd5_q,
          tower: tower5_q,
          energy: energy5_q,
          timed: timed5_q,
          w: weight5_q,
          wt: weighted5_q,
          wt2: squared5_q,
          seq_par: seq_par5_q
      };

  assign upset_o = upset5_q;

  `TSK_ASSERT_NEVER(a_lut_collision, valid1_q && lut_en_i)
  `TSK_ASSERT_NEVER(a_init_alone, mem_init_i.valid && (valid1_q || lut_en_i))
  `TSK_ASSERT_NEVER(a_scrub_alone,
                    (scrub_read_i || scrub_write_i) && (valid1_q || lut_en_i || init))
  `TSK_ASSERT_NEVER(a_scrub_read_write, scrub_read_i && scrub_write_i)
  `TSK_ASSERT(a_bad_zero, bad3 |-> weight3_q == '0)
  `TSK_COVER(c_bad_cell, bad3)
  `TSK_COVER(c_bad_unused, valid3_q && !used3_q && double3)
  `TSK_ASSERT(a_square_sign, valid1_q |-> !square1[ProductW-1])
  `TSK_ASSERT(a_weighted_range, valid4_q |-> weighted4[WtW] == weighted4[WtW-1])

`ifndef SYNTHESIS
  // The carry-save rows hold the exact products
  weighted_t weighted_exact3;
  wide_t squared_exact3;

  assign weighted_exact3 = weighted_t'($signed({1'b0, weight3_q}) * time3_q);
  assign squared_exact3  = wide_t'(weight3_q) * wide_t'(square3_q);

  `TSK_ASSERT(a_weighted_rows, valid3_q |-> weighted3[0] + weighted3[1] == weighted_exact3)
  `TSK_ASSERT(a_squared_rows, valid3_q |-> squared3[0] + squared3[1] == squared_exact3)
`endif

endmodule
