// Weighting of one lane pair
//
// The weight comes from the slice's copy of the table at {bank, energy}. The energy cut
// drops a cell, while a saturated or out-of-time cell keeps its energy with a zero weight.
// The products w*t and w*t*t are built from narrow pieces of t and t*t over two stages, and
// the slice takes five cycles from corr_i to wcell_o.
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
  localparam int unsigned TimeLowW = 7;
  localparam int unsigned TimeHighW = TCorrW - TimeLowW;
  localparam int unsigned NumFactors = 6;

  typedef logic [Wt2W-1:0] wide_t;

  // Offsets of the pieces of t*t that w is multiplied by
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

  // Each product gets its own copy of the weight, kept apart in synthesis, so that no copy
  // drives more than one multiplier
  (* keep *) logic [NumFactors-1:0][WeightW-1:0] factor3_q;
  logic lane_odd3_q;
  logic [TowerIdxW-1:0] tower3_q;
  logic [CellEW-1:0] energy3_q;
  logic [TimeHighW-1:0] time_high3_q;
  (* keep *) logic [1:0][TimeLowW-1:0] time_low3_q;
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
    time_high3_q <= time2_q[TCorrW-1:TimeLowW];
    for (int h = 0; h < 2; h++) time_low3_q[h] <= time2_q[TimeLowW-1:0];
    square3_q  <= square2_q;
    seq_par3_q <= seq_par2_q;
  end

  // Stage 4: w*t in two pieces of t, and w*t*t in four pieces of t*t. The low piece of t
  // has a kept copy for each byte of w, which halves the load on each bit.
  logic [WeightW+TimeLowW-1:0] weighted_low3;
  logic signed [WeightW+TimeHighW:0] weighted_high3;
  logic [3:0][WeightW+7:0] squared3;

  assign weighted_low3 = ((WeightW + TimeLowW)'(factor3_q[0][WeightW-1:8] * time_low3_q[1]) << 8) +
      (WeightW + TimeLowW)'(factor3_q[0][7:0] * time_low3_q[0]);
  assign weighted_high3 = $signed({1'b0, factor3_q[1]}) * $signed(time_high3_q);

  for (genvar p = 0; p < 4; p++) begin : g_square_piece
    localparam int unsigned Lo = SquareCuts[p];
    localparam int unsigned Width = SquareCuts[p+1] - SquareCuts[p];

    assign squared3[p] = (WeightW + 8)'(factor3_q[2+p]) * (WeightW + 8)'(square3_q[Lo+:Width]);
  end

  logic valid4_q;
  logic [WeightW-1:0] weight4_q;
  logic [WeightW+TimeLowW-1:0] weighted_low4_q;
  logic signed [WeightW+TimeHighW:0] weighted_high4_q;
  logic [3:0][WeightW+7:0] squared4_q;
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
    weighted_high4_q <= weighted_high3;
    squared4_q <= squared3;
    lane_odd4_q <= lane_odd3_q;
    tower4_q <= tower3_q;
    energy4_q <= energy3_q;
    seq_par4_q <= seq_par3_q;
  end

  // Stage 5: the pieces joined, and the output register
  logic signed [WtW:0] weighted4;
  wide_t squared4;

  assign weighted4 = ((WtW + 1)'(weighted_high4_q) <<< TimeLowW) + (WtW + 1)'(weighted_low4_q);

  tsk_add4 #(
      .Width(Wt2W)
  ) u_squared (
      .term_i({
        wide_t'(squared4_q[3]) << SquareCuts[3],
        wide_t'(squared4_q[2]) << SquareCuts[2],
        wide_t'(squared4_q[1]) << SquareCuts[1],
        wide_t'(squared4_q[0]) << SquareCuts[0]
      }),
      .sum_o(squared4)
  );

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

endmodule
