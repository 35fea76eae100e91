// Time and spread of one jet per cycle from its window sums
//
// The front splits S0*S2 - S1^2 and S0^2 into 16 x 16 products and sums them by weight, so
// V stays exact. The time divider runs beside the front and the spread divider, and its
// result is delayed to meet the square root. A jet with S0 = 0 leaves with zeros.
module tsk_jettime_calc
  import tsk_pkg::*;
  import tsk_jettime_pkg::*;
(
    input logic clk_i,
    // Assertions disable on the asynchronous reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                     valid_i,
    input logic        [JetS0W-1:0] s0_i,
    input logic signed [JetS1W-1:0] s1_i,
    input logic        [JetS2W-1:0] s2_i,
    input jet_info_t                info_i,

    output logic                       valid_o,
    output logic signed [JetTimeW-1:0] time_o,
    output logic        [ SpreadW-1:0] spread_o,
    output logic                       s0_pos_o,
    output jet_info_t                  info_o
);

  `include "tsk_assert.svh"

  // The sums come from the lane's bank pick, so they are registered as they are, and the time
  // dividend and |S1| are formed a stage later
  logic a_valid_q;
  logic a_s0_pos_q;
  logic [JetS0W-1:0] a_s0_q;
  logic signed [JetS1W-1:0] a_s1_q;
  logic [JetS2W-1:0] a_s2_q;
  jet_info_t a_info_q;

  always_ff @(posedge clk_i) begin
    a_s0_pos_q <= s0_i != '0;
    a_s0_q     <= s0_i;
    a_s1_q     <= s1_i;
    a_s2_q     <= s2_i;
    a_info_q   <= info_i;
  end

  // Time dividend and |S1|
  logic signed [TimeNumW:0] numerator;
  logic [JetS1W-1:0] s1_abs;

  assign numerator = ((TimeNumW + 1)'(a_s1_q) <<< 5) + (TimeNumW + 1)'($signed({1'b0, a_s0_q}));
  assign s1_abs = a_s1_q[JetS1W-1] ? $unsigned(-a_s1_q) : $unsigned(a_s1_q);

  logic f_valid_q;
  logic signed [TimeNumW:0] f_num_q;
  logic [JetS0W-1:0] f_s0_q;
  logic f_s0_pos_q;
  jet_info_t f_info_q;

  always_ff @(posedge clk_i) begin
    f_num_q <= numerator;
    f_s0_q  <= a_s0_q;
  end

  // The dividend's sign selects every bit of its magnitude, so that select takes a stage of its
  // own instead of following the carry chain. Floor division of a negative dividend n is
  // ~floor(~n / d), so only the bits flip.
  logic t_valid_q;
  logic t_neg_q;
  logic [TimeNumW-1:0] t_mag_q;
  logic [JetS0W-1:0] t_s0_q;
  logic t_s0_pos_q;

  always_ff @(posedge clk_i) begin
    t_neg_q <= f_num_q[TimeNumW];
    t_mag_q <= f_num_q[TimeNumW] ? ~f_num_q[TimeNumW-1:0] : f_num_q[TimeNumW-1:0];
    t_s0_q <= f_s0_q;
    t_s0_pos_q <= f_s0_pos_q;
  end

  // Time divider
  logic time_valid;
  logic [TimeQuoW-1:0] time_quo;
  logic [1:0] time_flags;
  logic signed [JetTimeW-1:0] time_value;

  tsk_jettime_div #(
      .NumW    (TimeNumW),
      .DenW    (TimeDenW),
      .QuoW    (TimeQuoW),
      .PayloadW(2)
  ) u_time_div (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (t_valid_q),
      .num_i    (t_mag_q),
      .den_i    ({t_s0_q, 1'b0}),
      .payload_i({t_neg_q, t_s0_pos_q}),
      .valid_o  (time_valid),
      .quo_o    (time_quo),
      .payload_o(time_flags)
  );

  always_comb begin
    time_value = '0;
    if (time_flags[0]) time_value = time_flags[1] ? ~{1'b0, time_quo} : {1'b0, time_quo};
  end

  logic [TimeDelay-1:0] time_ready_q;
  logic signed [TimeDelay-1:0][JetTimeW-1:0] time_delay_q;

  always_ff @(posedge clk_i) begin
    time_ready_q[0] <= time_valid;
    time_delay_q[0] <= time_value;
    for (int unsigned k = 1; k < TimeDelay; k++) begin
      time_ready_q[k] <= time_ready_q[k-1];
      time_delay_q[k] <= time_delay_q[k-1];
    end
  end

  // Factor copies. Every product reads its own copy of each factor, kept apart in synthesis,
  // because a factor register that drives several products misses the clock. The copies take
  // a stage of their own, so no product waits for the fanout of the input. |S1| is formed on
  // the way into its copies.
  //
  // Copies by product: a0 of p00, p01, p02, z00, z01; a1 of p10, p11, p12, z01, z11; b0 of
  // p00, p10; b1 of p01, p11; b2 of p02, p12; c0 of q00, q01, q02; c1 of q01, q11, q12; c2 of
  // q02, q12, q22
  (* keep *) logic [4:0][15:0] a0_copy_q;
  (* keep *) logic [4:0][JetS0W-17:0] a1_copy_q;
  (* keep *) logic [1:0][15:0] b0_copy_q;
  (* keep *) logic [1:0][15:0] b1_copy_q;
  (* keep *) logic [1:0][15:0] b2_copy_q;
  (* keep *) logic [2:0][15:0] c0_copy_q;
  (* keep *) logic [2:0][15:0] c1_copy_q;
  (* keep *) logic [2:0][JetS1W-33:0] c2_copy_q;

  always_ff @(posedge clk_i) begin
    f_s0_pos_q <= a_s0_pos_q;
    f_info_q   <= a_info_q;
    for (int unsigned k = 0; k < 5; k++) begin
      a0_copy_q[k] <= a_s0_q[15:0];
      a1_copy_q[k] <= a_s0_q[JetS0W-1:16];
    end
    for (int unsigned k = 0; k < 2; k++) begin
      b0_copy_q[k] <= a_s2_q[15:0];
      b1_copy_q[k] <= a_s2_q[31:16];
      b2_copy_q[k] <= 16'(a_s2_q[JetS2W-1:32]);
    end
    for (int unsigned k = 0; k < 3; k++) begin
      c0_copy_q[k] <= s1_abs[15:0];
      c1_copy_q[k] <= s1_abs[31:16];
      c2_copy_q[k] <= s1_abs[JetS1W-1:32];
    end
  end

  // Products in 8 x 8 pieces. A 16 x 16 product has four pieces, indexed by the bytes of its
  // factors, and a square three (low by low, low by high, high by high). Pieces of the upper
  // S0 piece take one byte of the other factor each. Larger pieces miss the clock, because
  // their partial product selects fan out too far.
  logic b1_valid_q;
  logic b1_s0_pos_q;
  jet_info_t b1_info_q;
  logic [1:0][1:0][15:0] p00_q;
  logic [1:0][1:0][15:0] p01_q;
  logic [1:0][1:0][15:0] p02_q;
  logic [1:0][1:0][15:0] q01_q;
  logic [2:0][15:0] q00_q;
  logic [2:0][15:0] q11_q;
  logic [2:0][15:0] z00_q;
  logic [1:0][13:0] p10_q;
  logic [1:0][13:0] p11_q;
  logic [1:0][13:0] p12_q;
  logic [1:0][13:0] z01_q;
  logic [18:0] q02_q;
  logic [18:0] q12_q;
  logic [5:0] q22_q;
  logic [11:0] z11_q;

  always_ff @(posedge clk_i) begin
    b1_s0_pos_q <= f_s0_pos_q;
    b1_info_q   <= f_info_q;
    for (int unsigned i = 0; i < 2; i++) begin
      for (int unsigned j = 0; j < 2; j++) begin
        p00_q[i][j] <= 16'(a0_copy_q[0][8*i+:8]) * 16'(b0_copy_q[0][8*j+:8]);
        p01_q[i][j] <= 16'(a0_copy_q[1][8*i+:8]) * 16'(b1_copy_q[0][8*j+:8]);
        p02_q[i][j] <= 16'(a0_copy_q[2][8*i+:8]) * 16'(b2_copy_q[0][8*j+:8]);
        q01_q[i][j] <= 16'(c0_copy_q[1][8*i+:8]) * 16'(c1_copy_q[0][8*j+:8]);
      end
      p10_q[i] <= 14'(a1_copy_q[0]) * 14'(b0_copy_q[1][8*i+:8]);
      p11_q[i] <= 14'(a1_copy_q[1]) * 14'(b1_copy_q[1][8*i+:8]);
      p12_q[i] <= 14'(a1_copy_q[2]) * 14'(b2_copy_q[1][8*i+:8]);
      z01_q[i] <= 14'(a0_copy_q[4][8*i+:8]) * 14'(a1_copy_q[3]);
    end
    q00_q[0] <= 16'(c0_copy_q[0][7:0]) * 16'(c0_copy_q[0][7:0]);
    q00_q[1] <= 16'(c0_copy_q[0][7:0]) * 16'(c0_copy_q[0][15:8]);
    q00_q[2] <= 16'(c0_copy_q[0][15:8]) * 16'(c0_copy_q[0][15:8]);
    q11_q[0] <= 16'(c1_copy_q[1][7:0]) * 16'(c1_copy_q[1][7:0]);
    q11_q[1] <= 16'(c1_copy_q[1][7:0]) * 16'(c1_copy_q[1][15:8]);
    q11_q[2] <= 16'(c1_copy_q[1][15:8]) * 16'(c1_copy_q[1][15:8]);
    z00_q[0] <= 16'(a0_copy_q[3][7:0]) * 16'(a0_copy_q[3][7:0]);
    z00_q[1] <= 16'(a0_copy_q[3][7:0]) * 16'(a0_copy_q[3][15:8]);
    z00_q[2] <= 16'(a0_copy_q[3][15:8]) * 16'(a0_copy_q[3][15:8]);
    q02_q <= 19'(c0_copy_q[2]) * 19'(c2_copy_q[0]);
    q12_q <= 19'(c1_copy_q[2]) * 19'(c2_copy_q[1]);
    q22_q <= 6'(c2_copy_q[2]) * 6'(c2_copy_q[2]);
    z11_q <= 12'(a1_copy_q[4]) * 12'(a1_copy_q[4]);
  end

  // Whole products, and S1^2 at 32 joined with its cross term
  logic [31:0] p00_full;
  logic [31:0] p01_full;
  logic [29:0] p02_full;
  logic [31:0] q00_full;
  logic [31:0] q01_full;
  logic [32:0] q11_cross;
  logic [31:0] z00_full;
  logic [21:0] p10_full;
  logic [21:0] p11_full;
  logic [19:0] p12_full;
  logic [21:0] z01_full;

  tsk_add4 #(
      .Width(32)
  ) u_p00 (
      .term_i({
        32'(p00_q[1][1]) << 16, 32'(p00_q[1][0]) << 8, 32'(p00_q[0][1]) << 8, 32'(p00_q[0][0])
      }),
      .sum_o(p00_full)
  );

  tsk_add4 #(
      .Width(32)
  ) u_p01 (
      .term_i({
        32'(p01_q[1][1]) << 16, 32'(p01_q[1][0]) << 8, 32'(p01_q[0][1]) << 8, 32'(p01_q[0][0])
      }),
      .sum_o(p01_full)
  );

  // The pieces of a0 * b2 fit 30 bits, since b2 has 14
  tsk_add4 #(
      .Width(30)
  ) u_p02 (
      .term_i({
        30'(p02_q[1][1]) << 16, 30'(p02_q[1][0]) << 8, 30'(p02_q[0][1]) << 8, 30'(p02_q[0][0])
      }),
      .sum_o(p02_full)
  );

  tsk_add4 #(
      .Width(32)
  ) u_q01 (
      .term_i({
        32'(q01_q[1][1]) << 16, 32'(q01_q[1][0]) << 8, 32'(q01_q[0][1]) << 8, 32'(q01_q[0][0])
      }),
      .sum_o(q01_full)
  );

  tsk_add4 #(
      .Width(32)
  ) u_q00 (
      .term_i({32'd0, 32'(q00_q[2]) << 16, 32'(q00_q[1]) << 9, 32'(q00_q[0])}),
      .sum_o (q00_full)
  );

  tsk_add4 #(
      .Width(33)
  ) u_q11_cross (
      .term_i({33'({q02_q, 1'b0}), 33'(q11_q[2]) << 16, 33'(q11_q[1]) << 9, 33'(q11_q[0])}),
      .sum_o (q11_cross)
  );

  tsk_add4 #(
      .Width(32)
  ) u_z00 (
      .term_i({32'd0, 32'(z00_q[2]) << 16, 32'(z00_q[1]) << 9, 32'(z00_q[0])}),
      .sum_o (z00_full)
  );

  tsk_add4 #(
      .Width(22)
  ) u_p10 (
      .term_i({22'd0, 22'd0, 22'(p10_q[1]) << 8, 22'(p10_q[0])}),
      .sum_o (p10_full)
  );

  tsk_add4 #(
      .Width(22)
  ) u_p11 (
      .term_i({22'd0, 22'd0, 22'(p11_q[1]) << 8, 22'(p11_q[0])}),
      .sum_o (p11_full)
  );

  // The pieces of a1 * b2 fit 20 bits
  tsk_add4 #(
      .Width(20)
  ) u_p12 (
      .term_i({20'd0, 20'd0, 20'(p12_q[1]) << 8, 20'(p12_q[0])}),
      .sum_o (p12_full)
  );

  tsk_add4 #(
      .Width(22)
  ) u_z01 (
      .term_i({22'd0, 22'd0, 22'(z01_q[1]) << 8, 22'(z01_q[0])}),
      .sum_o (z01_full)
  );

  logic b2_valid_q;
  logic b2_s0_pos_q;
  jet_info_t b2_info_q;
  logic [31:0] p00_full_q;
  logic [31:0] p01_full_q;
  logic [29:0] p02_full_q;
  logic [31:0] q00_full_q;
  logic [31:0] q01_full_q;
  logic [32:0] q11_cross_q;
  logic [31:0] z00_full_q;
  logic [21:0] p10_full_q;
  logic [21:0] p11_full_q;
  logic [19:0] p12_full_q;
  logic [21:0] z01_full_q;
  logic [18:0] q12_d_q;
  logic [5:0] q22_d_q;
  logic [11:0] z11_d_q;

  always_ff @(posedge clk_i) begin
    b2_s0_pos_q <= b1_s0_pos_q;
    b2_info_q   <= b1_info_q;
    p00_full_q  <= p00_full;
    p01_full_q  <= p01_full;
    p02_full_q  <= p02_full;
    q00_full_q  <= q00_full;
    q01_full_q  <= q01_full;
    q11_cross_q <= q11_cross;
    z00_full_q  <= z00_full;
    p10_full_q  <= p10_full;
    p11_full_q  <= p11_full;
    p12_full_q  <= p12_full;
    z01_full_q  <= z01_full;
    q12_d_q     <= q12_q;
    q22_d_q     <= q22_q;
    z11_d_q     <= z11_q;
  end

  // V by 16-bit weight, and S0^2. A difference is a sum with the inverted word and a one.
  logic [35:0] v0;
  logic [35:0] v16;
  logic [35:0] v32;
  logic [SpreadDenW-1:0] s0_sq;

  tsk_add4 #(
      .Width(36)
  ) u_v0 (
      .term_i({36'd0, 36'd1, ~36'(q00_full_q), 36'(p00_full_q)}),
      .sum_o (v0)
  );

  tsk_add4 #(
      .Width(36)
  ) u_v16 (
      .term_i({36'd1, ~36'({q01_full_q, 1'b0}), 36'(p10_full_q), 36'(p01_full_q)}),
      .sum_o (v16)
  );

  tsk_add4 #(
      .Width(36)
  ) u_v32 (
      .term_i({36'd1, ~36'(q11_cross_q), 36'(p11_full_q), 36'(p02_full_q)}),
      .sum_o (v32)
  );

  tsk_add4 #(
      .Width(SpreadDenW)
  ) u_s0_sq (
      .term_i({
        SpreadDenW'(0), {z11_d_q, 32'b0}, SpreadDenW'({z01_full_q, 17'b0}), SpreadDenW'(z00_full_q)
      }),
      .sum_o(s0_sq)
  );

  logic c_valid_q;
  logic c_s0_pos_q;
  jet_info_t c_info_q;
  logic signed [35:0] v0_q;
  logic signed [35:0] v16_q;
  logic signed [35:0] v32_q;
  logic signed [23:0] v48_q;
  logic signed [7:0] v64_q;
  logic [SpreadDenW-1:0] s0_sq_q;

  always_ff @(posedge clk_i) begin
    c_s0_pos_q <= b2_s0_pos_q;
    c_info_q <= b2_info_q;
    v0_q <= v0;
    v16_q <= v16;
    v32_q <= v32;
    v48_q <= $signed(24'(p12_full_q)) - $signed({4'b0, q12_d_q, 1'b0});
    v64_q <= -$signed(8'(q22_d_q));
    s0_sq_q <= s0_sq;
  end

  // Low 32 bits of V with their carry, and the bits from 32 up
  logic [35:0] low;
  logic [41:0] high;

  tsk_add4 #(
      .Width(36)
  ) u_low (
      .term_i({36'd0, 36'd0, 36'({v16_q[15:0], 16'b0}), v0_q}),
      .sum_o (low)
  );

  tsk_add4 #(
      .Width(42)
  ) u_high (
      .term_i({42'(v64_q) << 32, 42'(v48_q) << 16, 42'(v32_q), 42'($signed(v16_q[35:16]))}),
      .sum_o (high)
  );

  logic d1_valid_q;
  logic d1_s0_pos_q;
  jet_info_t d1_info_q;
  logic [34:0] low_q;
  logic signed [41:0] high_q;
  logic [SpreadDenW-1:0] d1_s0_sq_q;

  // The sign of the low part's carry fills 39 bits of the next add. It has four kept copies,
  // so that no copy drives more than ten of them.
  (* keep *) logic [3:0] low_sign_q;

  always_ff @(posedge clk_i) begin
    d1_s0_pos_q <= c_s0_pos_q;
    d1_info_q   <= c_info_q;
    d1_s0_sq_q  <= s0_sq_q;
    low_q       <= low[34:0];
    high_q      <= high;
    low_sign_q  <= {4{low[35]}};
  end

  // V
  logic [41:0] var_high;
  logic [41:0] carry_term;

  assign carry_term[2:0] = low_q[34:32];

  for (genvar b = 3; b < 42; b++) begin : g_carry_sign
    assign carry_term[b] = low_sign_q[(b-3)/10];
  end

  tsk_add4 #(
      .Width(42)
  ) u_var_high (
      .term_i({42'd0, 42'd0, carry_term, high_q}),
      .sum_o (var_high)
  );

  logic d2_valid_q;
  logic d2_s0_pos_q;
  jet_info_t d2_info_q;
  logic signed [41:0] var_high_q;
  logic [31:0] var_low_q;
  logic [SpreadDenW-1:0] d2_s0_sq_q;

  always_ff @(posedge clk_i) begin
    d2_s0_pos_q <= d1_s0_pos_q;
    d2_info_q   <= d1_info_q;
    d2_s0_sq_q  <= d1_s0_sq_q;
    var_high_q  <= var_high;
    var_low_q   <= low_q[31:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q  <= 1'b0;
      f_valid_q  <= 1'b0;
      t_valid_q  <= 1'b0;
      b1_valid_q <= 1'b0;
      b2_valid_q <= 1'b0;
      c_valid_q  <= 1'b0;
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else begin
      a_valid_q  <= valid_i;
      f_valid_q  <= a_valid_q;
      t_valid_q  <= f_valid_q;
      b1_valid_q <= f_valid_q;
      b2_valid_q <= b1_valid_q;
      c_valid_q  <= b2_valid_q;
      d1_valid_q <= c_valid_q;
      d2_valid_q <= d1_valid_q;
    end
  end

  // Spread divider, Q = floor(256 V / S0^2)
  logic [VarW-1:0] variance;
  logic spread_valid;
  logic [SpreadQuoW-1:0] spread_quo;
  jet_info_t spread_info;
  logic spread_s0_pos;

  assign variance = {var_high_q[VarW-33:0], var_low_q};

  tsk_jettime_div #(
      .NumW    (SpreadNumW),
      .DenW    (SpreadDenW),
      .QuoW    (SpreadQuoW),
      .PayloadW($bits(jet_info_t) + 1)
  ) u_spread_div (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (d2_valid_q),
      .num_i    ({variance, 8'b0}),
      .den_i    (d2_s0_sq_q),
      .payload_i({d2_info_q, d2_s0_pos_q}),
      .valid_o  (spread_valid),
      .quo_o    (spread_quo),
      .payload_o({spread_info, spread_s0_pos})
  );

  // Square root
  logic root_valid;
  logic [SpreadW-1:0] root;
  jet_info_t root_info;
  logic root_s0_pos;

  tsk_jettime_sqrt #(
      .InW     (RootInW),
      .PayloadW($bits(jet_info_t) + 1)
  ) u_sqrt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (spread_valid),
      .radicand_i(spread_quo[RootInW-1:0]),
      .payload_i ({spread_info, spread_s0_pos}),
      .valid_o   (root_valid),
      .root_o    (root),
      .payload_o ({root_info, root_s0_pos})
  );

  assign valid_o  = root_valid;
  assign time_o   = time_delay_q[TimeDelay-1];
  assign spread_o = root_s0_pos ? root : '0;
  assign s0_pos_o = root_s0_pos;
  assign info_o   = root_info;

  // Operand ranges on the S0 > 0 path
  `TSK_ASSERT(a_var_sign, d2_valid_q && d2_s0_pos_q |-> !var_high_q[41])
  `TSK_ASSERT(a_var_width, d2_valid_q && d2_s0_pos_q |-> var_high_q[41:VarW-32] == '0)
  `TSK_ASSERT(a_time_aligned, root_valid |-> time_ready_q[TimeDelay-1])
  `TSK_ASSERT(a_spread_width, spread_valid && spread_s0_pos |-> !spread_quo[SpreadQuoW-1])

endmodule
