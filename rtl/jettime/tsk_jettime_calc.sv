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

  // Time dividend and |S1|
  logic signed [TimeNumW:0] numerator;
  logic [JetS1W-1:0] s1_abs;

  assign numerator = ((TimeNumW + 1)'(s1_i) <<< 5) + (TimeNumW + 1)'($signed({1'b0, s0_i}));
  assign s1_abs = s1_i[JetS1W-1] ? $unsigned(-s1_i) : $unsigned(s1_i);

  logic a_valid_q;
  logic a_neg_q;
  logic [TimeNumW-1:0] a_mag_q;
  logic a_s0_pos_q;
  logic [JetS0W-1:0] a_s0_q;
  logic [JetS2W-1:0] a_s2_q;
  logic [JetS1W-1:0] a_s1_abs_q;
  jet_info_t a_info_q;

  // Every byte product below reads its own copy of its 16-bit factor, and every product of
  // the upper S0 piece its own copy of that piece. The copies are kept, because one register
  // driving all of them misses the clock.
  (* keep *) logic [7:0][15:0] a0_copy_q;
  (* keep *) logic [3:0][15:0] c0_copy_q;
  (* keep *) logic [1:0][15:0] c1_copy_q;
  (* keep *) logic [4:0][JetS0W-17:0] a1_copy_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 8; k++) a0_copy_q[k] <= s0_i[15:0];
    for (int unsigned k = 0; k < 4; k++) c0_copy_q[k] <= s1_abs[15:0];
    for (int unsigned k = 0; k < 2; k++) c1_copy_q[k] <= s1_abs[31:16];
    for (int unsigned k = 0; k < 5; k++) a1_copy_q[k] <= s0_i[JetS0W-1:16];
  end

  // Floor division of a negative dividend n is ~floor(~n / d), so only the bits flip
  always_ff @(posedge clk_i) begin
    a_neg_q    <= numerator[TimeNumW];
    a_mag_q    <= numerator[TimeNumW] ? ~numerator[TimeNumW-1:0] : numerator[TimeNumW-1:0];
    a_s0_pos_q <= s0_i != '0;
    a_s0_q     <= s0_i;
    a_s2_q     <= s2_i;
    a_s1_abs_q <= s1_abs;
    a_info_q   <= info_i;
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
      .valid_i  (a_valid_q),
      .num_i    (a_mag_q),
      .den_i    ({a_s0_q, 1'b0}),
      .payload_i({a_neg_q, a_s0_pos_q}),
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

  // Products of 16-bit pieces
  logic [15:0] a0;
  logic [15:0] b0;
  logic [15:0] b1;
  logic [JetS2W-33:0] b2;
  logic [15:0] c0;
  logic [15:0] c1;
  logic [JetS1W-33:0] c2;

  assign a0 = a_s0_q[15:0];
  assign b0 = a_s2_q[15:0];
  assign b1 = a_s2_q[31:16];
  assign b2 = a_s2_q[JetS2W-1:32];
  assign c0 = a_s1_abs_q[15:0];
  assign c1 = a_s1_abs_q[31:16];
  assign c2 = a_s1_abs_q[JetS1W-1:32];

  logic [15:0] b2_wide;

  assign b2_wide = 16'(b2);

  // The 16 x 16 products are formed in bytes of their second factor and joined a stage
  // later. Whole, their operands fan out too far to meet the clock.
  logic b1_valid_q;
  logic b1_s0_pos_q;
  jet_info_t b1_info_q;
  logic [1:0][23:0] p00_q;
  logic [1:0][23:0] p01_q;
  logic [1:0][23:0] p02_q;
  logic [1:0][23:0] q00_q;
  logic [1:0][23:0] q01_q;
  logic [1:0][23:0] q11_q;
  logic [1:0][23:0] z00_q;
  logic [21:0] p10_q;
  logic [21:0] p11_q;
  logic [19:0] p12_q;
  logic [18:0] q02_q;
  logic [18:0] q12_q;
  logic [5:0] q22_q;
  logic [21:0] z01_q;
  logic [11:0] z11_q;

  always_ff @(posedge clk_i) begin
    b1_s0_pos_q <= a_s0_pos_q;
    b1_info_q   <= a_info_q;
    for (int unsigned h = 0; h < 2; h++) begin
      p00_q[h] <= 24'(a0_copy_q[h]) * 24'(b0[8*h+:8]);
      p01_q[h] <= 24'(a0_copy_q[2+h]) * 24'(b1[8*h+:8]);
      p02_q[h] <= 24'(a0_copy_q[4+h]) * 24'(b2_wide[8*h+:8]);
      q00_q[h] <= 24'(c0_copy_q[h]) * 24'(c0[8*h+:8]);
      q01_q[h] <= 24'(c0_copy_q[2+h]) * 24'(c1[8*h+:8]);
      q11_q[h] <= 24'(c1_copy_q[h]) * 24'(c1[8*h+:8]);
      z00_q[h] <= 24'(a0_copy_q[6+h]) * 24'(a0[8*h+:8]);
    end
    p10_q <= 22'(a1_copy_q[0]) * 22'(b0);
    p11_q <= 22'(a1_copy_q[1]) * 22'(b1);
    p12_q <= 20'(a1_copy_q[2]) * 20'(b2);
    q02_q <= 19'(c0) * 19'(c2);
    q12_q <= 19'(c1) * 19'(c2);
    q22_q <= 6'(c2) * 6'(c2);
    z01_q <= 22'(a0) * 22'(a1_copy_q[3]);
    z11_q <= 12'(a1_copy_q[4]) * 12'(a1_copy_q[4]);
  end

  // Whole products, and S1^2 at 32 joined with its cross term
  logic [5:0][31:0] joined;
  logic [1:0][23:0] pieces[6];
  logic [32:0] q11_cross;

  assign pieces = '{p00_q, p01_q, p02_q, q00_q, q01_q, z00_q};

  for (genvar k = 0; k < 6; k++) begin : g_join
    tsk_add4 #(
        .Width(32)
    ) u_join (
        .term_i({32'd0, 32'd0, 32'(pieces[k][1]) << 8, 32'(pieces[k][0])}),
        .sum_o (joined[k])
    );
  end

  tsk_add4 #(
      .Width(33)
  ) u_q11_cross (
      .term_i({33'd0, 33'({q02_q, 1'b0}), 33'(q11_q[1]) << 8, 33'(q11_q[0])}),
      .sum_o (q11_cross)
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
  logic [21:0] p10_d_q;
  logic [21:0] p11_d_q;
  logic [19:0] p12_d_q;
  logic [18:0] q12_d_q;
  logic [5:0] q22_d_q;
  logic [21:0] z01_d_q;
  logic [11:0] z11_d_q;

  always_ff @(posedge clk_i) begin
    b2_s0_pos_q <= b1_s0_pos_q;
    b2_info_q   <= b1_info_q;
    p00_full_q  <= joined[0];
    p01_full_q  <= joined[1];
    p02_full_q  <= joined[2][29:0];
    q00_full_q  <= joined[3];
    q01_full_q  <= joined[4];
    q11_cross_q <= q11_cross;
    z00_full_q  <= joined[5];
    p10_d_q     <= p10_q;
    p11_d_q     <= p11_q;
    p12_d_q     <= p12_q;
    q12_d_q     <= q12_q;
    q22_d_q     <= q22_q;
    z01_d_q     <= z01_q;
    z11_d_q     <= z11_q;
  end

  // The top bits of the p02 join are zero
  logic unused_join;
  assign unused_join = ^joined[2][31:30];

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
      .term_i({36'd1, ~36'({q01_full_q, 1'b0}), 36'(p10_d_q), 36'(p01_full_q)}),
      .sum_o (v16)
  );

  tsk_add4 #(
      .Width(36)
  ) u_v32 (
      .term_i({36'd1, ~36'(q11_cross_q), 36'(p11_d_q), 36'(p02_full_q)}),
      .sum_o (v32)
  );

  tsk_add4 #(
      .Width(SpreadDenW)
  ) u_s0_sq (
      .term_i({
        SpreadDenW'(0), {z11_d_q, 32'b0}, SpreadDenW'({z01_d_q, 17'b0}), SpreadDenW'(z00_full_q)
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
    v48_q <= $signed(24'(p12_d_q)) - $signed({4'b0, q12_d_q, 1'b0});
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
      b1_valid_q <= 1'b0;
      b2_valid_q <= 1'b0;
      c_valid_q  <= 1'b0;
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else begin
      a_valid_q  <= valid_i;
      b1_valid_q <= a_valid_q;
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
