// Weighting of one lane pair
//
// The weight comes from the slice's copy of the table at {bank, energy}. The energy cut
// drops a cell, while a saturated or out-of-time cell keeps its energy with a zero weight.
// The products w*t and w*t*t are summed from their partial product rows. One stage reduces
// them to two carry-save rows and adds the low half of those, and the next adds the high
// half. The slice takes five cycles from corr_i to wcell_o.
module tsk_weight_slice
  import tsk_pkg::*;
#(
    localparam int unsigned LocalIndexW = $clog2(WeightEntries)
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
    input  logic [    WeightW-1:0] lut_wdata_i,
    output logic [    WeightW-1:0] lut_rdata_o,

    output wcell_t wcell_o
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

  assign unused_depth = ^{corr_i.depth, corr_i.upset};

  // Stage 1: table read, cuts and t*t
  logic valid1_q;
  logic lane_odd1_q;
  logic [TowerIdxW-1:0] tower1_q;
  logic [CellEW-1:0] energy1_q;
  logic sat1_q;
  tcorr_t time1_q;
  logic bank1_q;
  logic seq_par1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid1_q <= 1'b0;
    else valid1_q <= corr_i.valid;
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

  logic [WeightW-1:0] weight_rdata;

  tsk_ram_sp #(
      .Words(WeightWords),
      .Width(WeightW)
  ) u_weight (
      .clk_i  (clk_i),
      .req_i  (valid1_q || lut_en_i),
      .we_i   (lut_en_i && lut_we_i),
      .addr_i (lut_en_i ? {lut_bank_i, lut_index_i} : {bank1_q, energy1_q}),
      .wdata_i(lut_wdata_i),
      .rdata_o(weight_rdata)
  );

  assign lut_rdata_o = weight_rdata;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid2_q <= 1'b0;
    else valid2_q <= valid1_q && keep1;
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

  // Stage 3: weight
  logic valid3_q;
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
    if (!rst_ni) valid3_q <= 1'b0;
    else valid3_q <= valid2_q;
  end

  always_ff @(posedge clk_i) begin
    weight3_q <= zero2_q ? '0 : weight_rdata;
    for (int f = 0; f < NumFactors; f++) factor3_q[f] <= zero2_q ? '0 : weight_rdata;
    lane_odd3_q <= lane_odd2_q;
    tower3_q <= tower2_q;
    energy3_q <= energy2_q;
    time3_q <= time2_q;
    square3_q <= square2_q;
    seq_par3_q <= seq_par2_q;
  end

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid4_q <= 1'b0;
    else valid4_q <= valid3_q;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid5_q <= 1'b0;
    else valid5_q <= valid4_q;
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

  `TSK_ASSERT_NEVER(a_lut_collision, valid1_q && lut_en_i)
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
