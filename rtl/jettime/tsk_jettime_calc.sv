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
  logic [JetS0W-17:0] a1;
  logic [15:0] b0;
  logic [15:0] b1;
  logic [JetS2W-33:0] b2;
  logic [15:0] c0;
  logic [15:0] c1;
  logic [JetS1W-33:0] c2;

  assign a0 = a_s0_q[15:0];
  assign a1 = a_s0_q[JetS0W-1:16];
  assign b0 = a_s2_q[15:0];
  assign b1 = a_s2_q[31:16];
  assign b2 = a_s2_q[JetS2W-1:32];
  assign c0 = a_s1_abs_q[15:0];
  assign c1 = a_s1_abs_q[31:16];
  assign c2 = a_s1_abs_q[JetS1W-1:32];

  logic b_valid_q;
  logic b_s0_pos_q;
  jet_info_t b_info_q;
  logic [31:0] p00_q;
  logic [31:0] p01_q;
  logic [21:0] p10_q;
  logic [29:0] p02_q;
  logic [21:0] p11_q;
  logic [19:0] p12_q;
  logic [31:0] q00_q;
  logic [31:0] q01_q;
  logic [31:0] q11_q;
  logic [18:0] q02_q;
  logic [18:0] q12_q;
  logic [5:0] q22_q;
  logic [31:0] z00_q;
  logic [21:0] z01_q;
  logic [11:0] z11_q;

  always_ff @(posedge clk_i) begin
    b_s0_pos_q <= a_s0_pos_q;
    b_info_q   <= a_info_q;
    p00_q      <= 32'(a0) * 32'(b0);
    p01_q      <= 32'(a0) * 32'(b1);
    p10_q      <= 22'(a1) * 22'(b0);
    p02_q      <= 30'(a0) * 30'(b2);
    p11_q      <= 22'(a1) * 22'(b1);
    p12_q      <= 20'(a1) * 20'(b2);
    q00_q      <= 32'(c0) * 32'(c0);
    q01_q      <= 32'(c0) * 32'(c1);
    q11_q      <= 32'(c1) * 32'(c1);
    q02_q      <= 19'(c0) * 19'(c2);
    q12_q      <= 19'(c1) * 19'(c2);
    q22_q      <= 6'(c2) * 6'(c2);
    z00_q      <= 32'(a0) * 32'(a0);
    z01_q      <= 22'(a0) * 22'(a1);
    z11_q      <= 12'(a1) * 12'(a1);
  end

  // V by 16-bit weight, and S0^2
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
    c_s0_pos_q <= b_s0_pos_q;
    c_info_q <= b_info_q;
    v0_q <= $signed(36'(p00_q)) - $signed(36'(q00_q));
    v16_q <= $signed(36'(p01_q)) + $signed(36'(p10_q)) - $signed({3'b0, q01_q, 1'b0});
    v32_q <= $signed(
        36'(p02_q)
    ) + $signed(
        36'(p11_q)
    ) - $signed(
        36'(q11_q)
    ) - $signed(
        {16'b0, q02_q, 1'b0}
    );
    v48_q <= $signed(24'(p12_q)) - $signed({4'b0, q12_q, 1'b0});
    v64_q <= -$signed(8'(q22_q));
    s0_sq_q <= SpreadDenW'(z00_q) + SpreadDenW'({z01_q, 17'b0}) + {z11_q, 32'b0};
  end

  // Low 32 bits of V with their carry, and the bits from 32 up
  logic d1_valid_q;
  logic d1_s0_pos_q;
  jet_info_t d1_info_q;
  logic signed [35:0] low_q;
  logic signed [41:0] high_q;
  logic [SpreadDenW-1:0] d1_s0_sq_q;

  always_ff @(posedge clk_i) begin
    d1_s0_pos_q <= c_s0_pos_q;
    d1_info_q   <= c_info_q;
    d1_s0_sq_q  <= s0_sq_q;
    low_q       <= v0_q + $signed({4'b0, v16_q[15:0], 16'b0});
    high_q      <= 42'(v16_q >>> 16) + 42'(v32_q) + (42'(v48_q) <<< 16) + (42'(v64_q) <<< 32);
  end

  // V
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
    var_high_q  <= high_q + 42'(low_q >>> 32);
    var_low_q   <= low_q[31:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q  <= 1'b0;
      b_valid_q  <= 1'b0;
      c_valid_q  <= 1'b0;
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else begin
      a_valid_q  <= valid_i;
      b_valid_q  <= a_valid_q;
      c_valid_q  <= b_valid_q;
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
