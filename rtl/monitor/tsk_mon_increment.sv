// Increments of a count RAM
//
// An increment reads its word, registers it and writes it back one higher. The RAM read
// misses the writes of the two increments ahead, so their words are forwarded into it, and a
// key can take an increment every cycle. The RAM and its other ports belong to the caller. A
// word holds Fields counters and each increment names one of them. With Freeze set, a word
// with any counter at its maximum is written back unchanged.
module tsk_mon_increment #(
    parameter int unsigned KeyW = 8,
    parameter int unsigned Fields = 1,
    parameter int unsigned FieldW = 8,
    parameter bit Freeze = 1'b0,
    localparam int unsigned FieldSelW = Fields > 1 ? $clog2(Fields) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 inc_i,
    input logic [     KeyW-1:0] inc_key_i,
    input logic [FieldSelW-1:0] inc_field_i,

    output logic            read_o,
    output logic [KeyW-1:0] read_key_o,

    output logic [  KeyW-1:0]             word_key_o,
    input  logic [Fields-1:0][FieldW-1:0] word_i,
    input  logic                          word_zero_i,

    output logic                          write_o,
    output logic [  KeyW-1:0]             write_key_o,
    output logic [Fields-1:0][FieldW-1:0] write_data_o,

    output logic busy_o
);

  `include "tsk_assert.svh"

  localparam int unsigned WordW = Fields * FieldW;

  `TSK_ASSERT_INIT(a_fields, Fields >= 1 && (Freeze || Fields == 1))

  typedef logic [KeyW-1:0] key_t;
  typedef logic [FieldSelW-1:0] field_t;
  typedef logic [Fields-1:0][FieldW-1:0] word_t;

  // Stages: read, read word, write, and the two writes still in flight
  logic   r1_valid_q;
  key_t   r1_key_q;
  field_t r1_field_q;
  logic   r2_valid_q;
  key_t   r2_key_q;
  field_t r2_field_q;
  logic   r3_valid_q;
  key_t   r3_key_q;
  field_t r3_field_q;
  word_t  r3_word_q;
  logic   r3_fwd1_q;
  logic   r3_fwd2_q;
  logic   r3_zero_q;
  logic   w1_valid_q;
  key_t   w1_key_q;
  word_t  w1_data_q;
  logic   w2_valid_q;
  key_t   w2_key_q;
  word_t  w2_data_q;
  word_t  r3_old;
  word_t  r3_new;
  logic   r3_frozen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
      w1_valid_q <= 1'b0;
      w2_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= inc_i;
      r2_valid_q <= r1_valid_q;
      r3_valid_q <= r2_valid_q;
      w1_valid_q <= r3_valid_q;
      w2_valid_q <= w1_valid_q;
    end
  end

  // The read at r1 misses the writes of the two increments ahead, which are w1 and w2 by r3
  always_ff @(posedge clk_i) begin
    r1_key_q   <= inc_key_i;
    r1_field_q <= inc_field_i;
    r2_key_q   <= r1_key_q;
    r2_field_q <= r1_field_q;
    r3_key_q   <= r2_key_q;
    r3_field_q <= r2_field_q;
    r3_word_q  <= word_i;
    r3_fwd1_q  <= r3_valid_q && r3_key_q == r2_key_q;
    r3_fwd2_q  <= w1_valid_q && w1_key_q == r2_key_q;
    r3_zero_q  <= word_zero_i;
    w1_key_q   <= r3_key_q;
    w1_data_q  <= r3_new;
    w2_key_q   <= w1_key_q;
    w2_data_q  <= w1_data_q;
  end

  always_comb begin
    if (r3_fwd1_q) r3_old = w1_data_q;
    else if (r3_fwd2_q) r3_old = w2_data_q;
    else if (r3_zero_q) r3_old = '0;
    else r3_old = r3_word_q;

    r3_frozen = 1'b0;
    for (int f = 0; f < Fields; f++) if (Freeze && r3_old[f] == '1) r3_frozen = 1'b1;

    r3_new = r3_old;
    for (int f = 0; f < Fields; f++) begin
      if (!r3_frozen && (Fields == 1 || r3_field_q == field_t'(f))) begin
        r3_new[f] = r3_old[f] + FieldW'(1);
      end
    end
  end

  assign read_o = r1_valid_q;
  assign read_key_o = r1_key_q;
  assign word_key_o = r2_key_q;
  assign write_o = r3_valid_q;
  assign write_key_o = r3_key_q;
  assign write_data_o = r3_new;
  assign busy_o = r1_valid_q || r2_valid_q || r3_valid_q;

  // Forwarding and no lost increment. Verilator takes the disable condition of an assertion
  // for a synchronous use of the reset, so that warning is off for the checks.
  // verilator lint_off SYNCASYNCNET
  logic w1_match;
  logic w2_match;
  logic [WordW-1:0] r3_step;

  assign w1_match = w1_valid_q && w1_key_q == r3_key_q;
  assign w2_match = w2_valid_q && w2_key_q == r3_key_q;
  assign r3_step  = Fields == 1 ? WordW'(1) : WordW'(1) << (FieldW * 32'(r3_field_q));

  `TSK_ASSERT(a_inc_chain1, r3_valid_q && w1_match |-> r3_old == w1_data_q)
  `TSK_ASSERT(a_inc_chain2, r3_valid_q && w2_match && !w1_match |-> r3_old == w2_data_q)
  `TSK_ASSERT(a_inc_step, r3_valid_q && !r3_frozen |-> WordW'(r3_new) == WordW'(r3_old) + r3_step)
  `TSK_ASSERT(a_frozen_kept, r3_valid_q && r3_frozen |-> r3_new == r3_old)
  `TSK_ASSERT(a_field_range, r3_valid_q |-> Fields == 1 || 32'(r3_field_q) < Fields)
  `TSK_COVER(c_forward1, r3_valid_q && r3_fwd1_q)
  `TSK_COVER(c_forward2, r3_valid_q && r3_fwd2_q && !r3_fwd1_q)
  if (Freeze) begin : g_frozen_cover
    `TSK_COVER(c_frozen, r3_valid_q && r3_frozen)
  end
  // verilator lint_on SYNCASYNCNET

endmodule
