// Increments of a count RAM that holds code words
//
// An increment reads its code word, registers it, decodes it a cycle later and writes it back
// one higher and encoded again. The RAM read misses the writes of the three increments ahead,
// so their words are forwarded into it, and a key can take an increment every cycle. A word
// that decodes as uncorrectable restarts from zero. The RAM and its other ports belong to the
// caller, whose own reads pass through the same decode stage while no increment is in flight.
// A word holds Fields counters and each increment names one of them. With Freeze set, a word
// with any counter at its maximum is written back unchanged.
module tsk_mon_increment
  import tsk_pkg::*;
#(
    parameter  int unsigned KeyW      = 8,
    parameter  int unsigned Fields    = 1,
    parameter  int unsigned FieldW    = 8,
    parameter  bit          Freeze    = 1'b0,
    localparam int unsigned FieldSelW = Fields > 1 ? $clog2(Fields) : 1,
    localparam int unsigned WordW     = Fields * FieldW,
    localparam int unsigned CodeW     = WordW + SecdedCheckW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 inc_i,
    input logic [     KeyW-1:0] inc_key_i,
    input logic [FieldSelW-1:0] inc_field_i,

    output logic            read_o,
    output logic [KeyW-1:0] read_key_o,

    output logic [ KeyW-1:0] word_key_o,
    input  logic [CodeW-1:0] word_i,
    input  logic             word_zero_i,

    output logic [WordW-1:0] decoded_o,
    output logic             decoded_single_o,
    output logic             decoded_double_o,

    output logic             write_o,
    output logic [ KeyW-1:0] write_key_o,
    output logic [CodeW-1:0] write_code_o,
    output logic             write_used_o,

    output logic busy_o
);

  `include "tsk_assert.svh"

  `TSK_ASSERT_INIT(a_fields, Fields >= 1 && (Freeze || Fields == 1))

  typedef logic [KeyW-1:0] key_t;
  typedef logic [FieldSelW-1:0] field_t;
  typedef logic [Fields-1:0][FieldW-1:0] word_t;

  // Stages: read, RAM word, decode, write, and the three writes still in flight
  logic r1_valid_q;
  key_t r1_key_q;
  field_t r1_field_q;
  logic r2_valid_q;
  key_t r2_key_q;
  field_t r2_field_q;
  logic r3_valid_q;
  key_t r3_key_q;
  field_t r3_field_q;
  logic [CodeW-1:0] r3_code_q;
  logic r3_zero_q;
  logic r4_valid_q;
  key_t r4_key_q;
  field_t r4_field_q;
  word_t r4_word_q;
  logic r4_single_q;
  logic r4_double_q;
  logic r4_zero_q;
  logic r4_fwd1_q;
  logic r4_fwd2_q;
  logic r4_fwd3_q;
  logic w1_valid_q;
  key_t w1_key_q;
  word_t w1_data_q;
  logic w2_valid_q;
  key_t w2_key_q;
  word_t w2_data_q;
  logic w3_valid_q;
  key_t w3_key_q;
  word_t w3_data_q;
  word_t r3_decoded;
  logic r3_single;
  logic r3_double;
  logic r4_forwarded;
  word_t r4_old;
  word_t r4_new;
  logic r4_frozen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
      r4_valid_q <= 1'b0;
      w1_valid_q <= 1'b0;
      w2_valid_q <= 1'b0;
      w3_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= inc_i;
      r2_valid_q <= r1_valid_q;
      r3_valid_q <= r2_valid_q;
      r4_valid_q <= r3_valid_q;
      w1_valid_q <= r4_valid_q;
      w2_valid_q <= w1_valid_q;
      w3_valid_q <= w2_valid_q;
    end
  end

  // Decode
  tsk_secded_dec #(
      .DataW(WordW)
  ) u_decode (
      .code_i  (r3_code_q),
      .data_o  (r3_decoded),
      .single_o(r3_single),
      .double_o(r3_double)
  );

  // The read at r1 misses the writes of the three increments ahead, which are w1 to w3 by r4.
  // The RAM returns the old word when it is written in the cycle of the read.
  always_ff @(posedge clk_i) begin
    r1_key_q    <= inc_key_i;
    r1_field_q  <= inc_field_i;
    r2_key_q    <= r1_key_q;
    r2_field_q  <= r1_field_q;
    r3_key_q    <= r2_key_q;
    r3_field_q  <= r2_field_q;
    r3_code_q   <= word_i;
    r3_zero_q   <= word_zero_i;
    r4_key_q    <= r3_key_q;
    r4_field_q  <= r3_field_q;
    r4_word_q   <= r3_decoded;
    r4_single_q <= r3_single;
    r4_double_q <= r3_double;
    r4_zero_q   <= r3_zero_q;
    r4_fwd1_q   <= r4_valid_q && r4_key_q == r3_key_q;
    r4_fwd2_q   <= w1_valid_q && w1_key_q == r3_key_q;
    r4_fwd3_q   <= w2_valid_q && w2_key_q == r3_key_q;
    w1_key_q    <= r4_key_q;
    w1_data_q   <= r4_new;
    w2_key_q    <= w1_key_q;
    w2_data_q   <= w1_data_q;
    w3_key_q    <= w2_key_q;
    w3_data_q   <= w2_data_q;
  end

  // Increment
  assign r4_forwarded = r4_fwd1_q || r4_fwd2_q || r4_fwd3_q;

  always_comb begin
    if (r4_fwd1_q) r4_old = w1_data_q;
    else if (r4_fwd2_q) r4_old = w2_data_q;
    else if (r4_fwd3_q) r4_old = w3_data_q;
    else if (r4_zero_q || r4_double_q) r4_old = '0;
    else r4_old = r4_word_q;

    r4_frozen = 1'b0;
    for (int f = 0; f < Fields; f++) if (Freeze && r4_old[f] == '1) r4_frozen = 1'b1;

    r4_new = r4_old;
    for (int f = 0; f < Fields; f++) begin
      if (!r4_frozen && (Fields == 1 || r4_field_q == field_t'(f))) begin
        r4_new[f] = r4_old[f] + FieldW'(1);
      end
    end
  end

  tsk_secded_enc #(
      .DataW(WordW)
  ) u_encode (
      .data_i(r4_new),
      .code_o(write_code_o)
  );

  assign read_o = r1_valid_q;
  assign read_key_o = r1_key_q;
  assign word_key_o = r2_key_q;
  assign decoded_o = r4_word_q;
  assign decoded_single_o = r4_single_q;
  assign decoded_double_o = r4_double_q;
  assign write_o = r4_valid_q;
  assign write_key_o = r4_key_q;
  assign write_used_o = r4_valid_q && !r4_forwarded && !r4_zero_q;
  assign busy_o = r1_valid_q || r2_valid_q || r3_valid_q || r4_valid_q;

  // Forwarding, the decode stage and no lost increment. Verilator takes the disable condition
  // of an assertion for a synchronous use of the reset, so that warning is off for the checks.
  // verilator lint_off SYNCASYNCNET
  logic w1_match;
  logic w2_match;
  logic w3_match;
  logic [WordW-1:0] r4_step;

  assign w1_match = w1_valid_q && w1_key_q == r4_key_q;
  assign w2_match = w2_valid_q && w2_key_q == r4_key_q;
  assign w3_match = w3_valid_q && w3_key_q == r4_key_q;
  assign r4_step  = Fields == 1 ? WordW'(1) : WordW'(1) << (FieldW * 32'(r4_field_q));

  `TSK_ASSERT(a_inc_chain1, r4_valid_q && w1_match |-> r4_old == w1_data_q)
  `TSK_ASSERT(a_inc_chain2, r4_valid_q && w2_match && !w1_match |-> r4_old == w2_data_q)
  `TSK_ASSERT(a_inc_chain3,
              r4_valid_q && w3_match && !w1_match && !w2_match |-> r4_old == w3_data_q)
  `TSK_ASSERT(a_decode_not_replaced, write_used_o |-> !w1_match && !w2_match && !w3_match)
  `TSK_ASSERT(a_decode_used, write_used_o |-> r4_old == (r4_double_q ? '0 : r4_word_q))
  `TSK_ASSERT(a_inc_step, r4_valid_q && !r4_frozen |-> WordW'(r4_new) == WordW'(r4_old) + r4_step)
  `TSK_ASSERT(a_frozen_kept, r4_valid_q && r4_frozen |-> r4_new == r4_old)
  `TSK_ASSERT(a_field_range, r4_valid_q |-> Fields == 1 || 32'(r4_field_q) < Fields)
  `TSK_ASSERT_KNOWN(a_inc_known, inc_i)
  `TSK_ASSERT(a_key_known, inc_i |-> !$isunknown(inc_key_i))
  `TSK_COVER(c_forward1, r4_valid_q && r4_fwd1_q)
  `TSK_COVER(c_forward2, r4_valid_q && r4_fwd2_q && !r4_fwd1_q)
  `TSK_COVER(c_forward3, r4_valid_q && r4_fwd3_q && !r4_fwd1_q && !r4_fwd2_q)
  `TSK_COVER(c_restart, write_used_o && r4_double_q)
  `TSK_COVER(c_corrected, write_used_o && r4_single_q)
  if (Freeze) begin : g_frozen_cover
    `TSK_COVER(c_frozen, r4_valid_q && r4_frozen)
  end
  // verilator lint_on SYNCASYNCNET

endmodule
