// Pile-up subtraction for the three rows of one beat
//
// Each row is its own ring. We count the unmasked towers below the seed threshold and sum
// them, divide through the reciprocal table and subtract the mean from the towers below
// the threshold. The raw rows wait in a delay line while the mean is formed.
module tsk_jetfind_pileup
  import tsk_pkg::*;
  import tsk_jetfind_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input beat_t      beat_i,
    input et_rows_t   et_rows_i,
    input lane_mask_t lane_mask_i,

    output beat_t    beat_o,
    output et_rows_t et_rows_o
);

  `include "tsk_assert.svh"

  localparam int unsigned QuadSize = 4;
  localparam int unsigned NumQuads = NumCols / QuadSize;
  localparam int unsigned QuadSumW = TowerEtW + 2;
  localparam int unsigned ReciprocalHalfW = ReciprocalW / 2;
  localparam int unsigned PartProductW = RingSumW + ReciprocalHalfW;

  `TSK_ASSERT_ELAB(a_quads_fit, NumQuads * QuadSize == NumCols)

  beat_t [PileupStages:1] beat_q;
  et_rows_t [PileupStages-1:1] et_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q <= {beat_q[PileupStages-1:1], beat_i};
    end
  end

  always_ff @(posedge clk_i) begin
    et_q <= {et_q[PileupStages-2:1], et_rows_i};
  end

  // Masked lanes. We pad the mask to eight block rows so that every row decode reads a
  // defined bit.
  logic [2**(RowW-2)-1:0][LaneBlockCols-1:0] lane_blocks;
  assign lane_blocks = $bits(lane_blocks)'(lane_mask_i);

  for (genvar k = 0; k < RowsPerGroup; k++) begin : g_row
    logic [RowW-3:0] block_row;
    logic [NumCols-1:0] below;
    logic [NumCols-1:0] below_q;

    // Towers that enter the mean
    assign block_row = (RowW - 2)'((RowsPerGroup * beat_i.group + k) >> 2);

    for (genvar c = 0; c < NumCols; c++) begin : g_col
      assign below[c] = !lane_blocks[block_row][c/4] && et_rows_i[k][c] < beat_i.seed_thr;
    end

    always_ff @(posedge clk_i) begin
      below_q <= below;
    end

    // Sums of four towers and the ring count
    logic [NumQuads-1:0][QuadSumW-1:0] quad_sum;
    logic [RingCountW-1:0] count;
    logic [NumQuads-1:0][QuadSumW-1:0] quad_sum_q;
    logic [RingCountW-1:0] count_q;

    always_comb begin
      count = '0;
      for (int q = 0; q < NumQuads; q++) begin
        quad_sum[q] = '0;
        for (int i = 0; i < QuadSize; i++) begin
          if (below_q[QuadSize*q+i])
            quad_sum[q] = quad_sum[q] + QuadSumW'(et_q[1][k][QuadSize*q+i]);
        end
      end
      for (int c = 0; c < NumCols; c++) begin
        count = count + RingCountW'(below_q[c]);
      end
    end

    always_ff @(posedge clk_i) begin
      quad_sum_q <= quad_sum;
      count_q <= count;
    end

    // Ring sum and reciprocal
    logic [RingSumW-1:0] sum;
    logic [RingSumW-1:0] sum_q;
    reciprocal_t reciprocal_q;
    logic use_rho_q;

    always_comb begin
      sum = '0;
      for (int q = 0; q < NumQuads; q++) begin
        sum = sum + RingSumW'(quad_sum_q[q]);
      end
    end

    always_ff @(posedge clk_i) begin
      sum_q <= sum;
      reciprocal_q <= ReciprocalTable[count_q];
      use_rho_q <= beat_q[2].pu_en && count_q != '0;
    end

    // Division by multiplication, in two halves of the reciprocal
    logic [PartProductW-1:0] product_low_q;
    logic [PartProductW-1:0] product_high_q;
    logic [ReciprocalShiftW-1:0] shift_q;
    logic use_rho_d_q;

    always_ff @(posedge clk_i) begin
      product_low_q <= PartProductW'(sum_q) * PartProductW'(reciprocal_q.multiplier[ReciprocalHalfW-1:0]);
      product_high_q <= PartProductW'(sum_q) * PartProductW'(reciprocal_q.multiplier[ReciprocalW-1:ReciprocalHalfW]);
      shift_q <= reciprocal_q.shift;
      use_rho_d_q <= use_rho_q;
    end

    // Quotient and the towers that keep their ET
    //
    // We shift the product and register rho in this stage, so the subtract starts from a
    // register. Behind the shift, every rho bit reached all 24 columns late through a buffer
    // tree and the subtract stage had too little slack.
    logic [ProductW-1:0] product;
    logic [RingSumW-1:0] quotient;
    logic [NumCols-1:0] keep;
    logic [RhoW-1:0] rho_q;
    logic [NumCols-1:0] keep_q;

    assign product  = ProductW'(product_low_q) + (ProductW'(product_high_q) << ReciprocalHalfW);
    assign quotient = RingSumW'(product >> (RingSumW + 32'(shift_q)));

    for (genvar c = 0; c < NumCols; c++) begin : g_keep
      assign keep[c] = et_q[PileupStages-2][k][c] >= beat_q[PileupStages-2].seed_thr;
    end

    always_ff @(posedge clk_i) begin
      rho_q  <= use_rho_d_q ? RhoW'(quotient) : '0;
      keep_q <= keep;
    end

    // Subtraction, clamped at zero by its borrow
    logic [NumCols-1:0][TowerEtW-1:0] corrected;
    logic [NumCols-1:0][TowerEtW-1:0] corrected_q;

    for (genvar c = 0; c < NumCols; c++) begin : g_sub
      logic [TowerEtW-1:0] et;
      logic [  TowerEtW:0] difference;
      assign et = et_q[PileupStages-1][k][c];
      assign difference = {1'b0, et} - {1'b0, rho_q};
      assign corrected[c] = keep_q[c] ? et : difference[TowerEtW] ? '0 : difference[TowerEtW-1:0];
    end

    always_ff @(posedge clk_i) begin
      corrected_q <= corrected;
    end

    assign et_rows_o[k] = corrected_q;

    // The mean of towers below the threshold is below the threshold too
    `TSK_ASSERT(a_rho_range,
                beat_q[PileupStages-2].valid && use_rho_d_q |->
                quotient < RingSumW'(beat_q[PileupStages-2].seed_thr))
  end

  assign beat_o = beat_q[PileupStages];

endmodule
