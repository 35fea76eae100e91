// Increments of a count RAM that holds code words
//
// An increment reads its code word, registers it, decodes it a cycle later and writes it back
// one higher and encoded again. The RAM read misses the writes of the three increments ahead,
// so their words are forwarded into it, and a key can take an increment every cycle. A word
// that decodes as uncorrectable restarts from zero. The RAM and its other ports belong to the
// caller, whose own reads pass through the same decode stage while no increment is in flight.
// A word holds Fields counters and each increment names one of them. With Freeze set, a word
// with any counter at its maximum is written back unchanged.
//
// The write stage selects the old code word and increments it in place. The check bits of
// the words that may be forwarded are ready in registers, and the carry and its change to the
// check bits both follow from the lowest zero of the field, so no adder or encoder tree sits
// behind the forward select.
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

  `TSK_ASSERT_ELAB(a_fields, Fields >= 1 && (Freeze || Fields == 1))

  typedef logic [KeyW-1:0] key_t;
  typedef logic [FieldSelW-1:0] field_t;
  typedef logic [Fields-1:0][FieldW-1:0] word_t;
  typedef logic [CodeW-1:0] code_t;

  // Sources of the old word: the three writes ahead, then the RAM word
  localparam int unsigned Sources = 4;
  localparam int unsigned FromRam = 3;

  // Each copy of the source select steers at most SelectSpan bits of the code word
  localparam int unsigned SelectSpan = 8;
  localparam int unsigned SelectCopies = (CodeW + SelectSpan - 1) / SelectSpan;

  // Code word of a single set data bit
  function automatic code_t unit_code(input int unsigned index);
    code_t code;
    code = '0;
    code[index] = 1'b1;
    code[WordW+:SecdedHammingW] = secded_column(index);
    code[CodeW-1] = ~^secded_column(index);
    return code;
  endfunction

  // Code words of the runs of set bits from the bottom of each field, by the run's last bit
  typedef logic [Fields-1:0][FieldW-1:0][CodeW-1:0] runs_t;

  function automatic runs_t run_codes();
    runs_t runs;
    code_t code;
    for (int unsigned f = 0; f < Fields; f++) begin
      code = '0;
      for (int unsigned k = 0; k < FieldW; k++) begin
        code ^= unit_code(f * FieldW + k);
        runs[f][k] = code;
      end
    end
    return runs;
  endfunction

  localparam runs_t RunCodes = run_codes();

  // The code is linear, so one more in a field flips the code word by the code word of the
  // bits that the carry runs over, and that run ends at the field's lowest zero. Without
  // Freeze a field of all ones wraps to zero.
  function automatic code_t next_code(input code_t code, input field_t field);
    word_t word;
    logic frozen;
    logic [FieldW-1:0] ones_below;
    logic [FieldW-1:0] first_zero;
    code_t run;

    word   = word_t'(code[WordW-1:0]);
    frozen = 1'b0;
    for (int f = 0; f < Fields; f++) if (Freeze && word[f] == '1) frozen = 1'b1;

    run = '0;
    for (int f = 0; f < Fields; f++) begin
      for (int unsigned k = 0; k < FieldW; k++) begin
        ones_below[k] = &(word[f] | ~((FieldW'(1) << k) - FieldW'(1)));
        first_zero[k] = ones_below[k] && (k == FieldW - 1 || !word[f][k]);
      end
      if (Fields == 1 || field == field_t'(f)) begin
        for (int unsigned k = 0; k < FieldW; k++) if (first_zero[k]) run |= RunCodes[f][k];
      end
    end
    return frozen ? code : code ^ run;
  endfunction

  // Stages: read, RAM word, decode, write, and the three writes still in flight
  logic   r1_valid_q;
  key_t   r1_key_q;
  field_t r1_field_q;
  logic   r2_valid_q;
  key_t   r2_key_q;
  field_t r2_field_q;
  logic   r3_valid_q;
  key_t   r3_key_q;
  field_t r3_field_q;
  code_t  r3_code_q;
  logic   r3_zero_q;
  logic   r4_valid_q;
  key_t   r4_key_q;
  field_t r4_field_q;
  word_t  r4_word_q;
  logic   r4_single_q;
  logic   r4_double_q;
  logic   r4_zero_q;
  logic   r4_fwd1_q;
  logic   r4_fwd2_q;
  logic   r4_fwd3_q;
  logic   w1_valid_q;
  key_t   w1_key_q;
  code_t  w1_code_q;
  logic   w2_valid_q;
  key_t   w2_key_q;
  code_t  w2_code_q;
  logic   w3_valid_q;
  key_t   w3_key_q;
  code_t  w3_code_q;
  word_t  r3_decoded;
  logic   r3_single;
  logic   r3_double;
  logic   r4_forwarded;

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

  // Forward selects. The read at r1 misses the writes of the three increments ahead, which are
  // w1 to w3 by r4. The RAM returns the old word when it is written in the cycle of the read.
  logic [Sources-1:0] r3_hit;
  logic [Sources-1:0] r3_source;

  assign r3_hit[0] = r4_valid_q && r4_key_q == r3_key_q;
  assign r3_hit[1] = w1_valid_q && w1_key_q == r3_key_q;
  assign r3_hit[2] = w2_valid_q && w2_key_q == r3_key_q;
  assign r3_hit[FromRam] = 1'b1;

  always_comb begin
    r3_source = '0;
    for (int s = Sources - 1; s >= 0; s--) if (r3_hit[s]) r3_source = Sources'(1) << s;
  end

  // The one-hot source select steers the whole code word, so it is registered once per slice
  // of the word and the copies are kept apart
  (* keep *) logic [SelectCopies-1:0][Sources-1:0] r4_source_q;

  always_ff @(posedge clk_i) begin
    r4_source_q <= {SelectCopies{r3_source}};
  end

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
    r4_fwd1_q   <= r3_hit[0];
    r4_fwd2_q   <= r3_hit[1];
    r4_fwd3_q   <= r3_hit[2];
    w1_key_q    <= r4_key_q;
    w2_key_q    <= w1_key_q;
    w3_key_q    <= w2_key_q;
  end

  // Old code word
  code_t r4_ram_code;
  code_t [Sources-1:0] r4_source_code;
  code_t r4_old_code;

  tsk_secded_enc #(
      .DataW(WordW)
  ) u_encode (
      .data_i(r4_word_q),
      .code_o(r4_ram_code)
  );

  assign r4_source_code[0] = w1_code_q;
  assign r4_source_code[1] = w2_code_q;
  assign r4_source_code[2] = w3_code_q;
  assign r4_source_code[FromRam] = r4_zero_q || r4_double_q ? '0 : r4_ram_code;

  always_comb begin
    r4_old_code = '0;
    for (int unsigned b = 0; b < CodeW; b++) begin
      for (int s = 0; s < Sources; s++) begin
        if (r4_source_q[b/SelectSpan][s]) r4_old_code[b] |= r4_source_code[s][b];
      end
    end
  end

  // Increment
  assign write_code_o = next_code(r4_old_code, r4_field_q);

  always_ff @(posedge clk_i) begin
    w1_code_q <= write_code_o;
    w2_code_q <= w1_code_q;
    w3_code_q <= w2_code_q;
  end

  assign r4_forwarded = r4_fwd1_q || r4_fwd2_q || r4_fwd3_q;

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

  // Forwarding, the decode stage and no lost increment, against the sum of the old word and
  // its encoder. Verilator takes the disable condition of an assertion for a synchronous use
  // of the reset, so that warning is off for the checks.
  // verilator lint_off SYNCASYNCNET
  word_t w1_data;
  word_t w2_data;
  word_t w3_data;
  word_t r4_old;
  word_t r4_new;
  logic  r4_frozen;
  code_t r4_new_code;

  assign w1_data = word_t'(w1_code_q[WordW-1:0]);
  assign w2_data = word_t'(w2_code_q[WordW-1:0]);
  assign w3_data = word_t'(w3_code_q[WordW-1:0]);

  always_comb begin
    if (r4_fwd1_q) r4_old = w1_data;
    else if (r4_fwd2_q) r4_old = w2_data;
    else if (r4_fwd3_q) r4_old = w3_data;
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
  ) u_new_code (
      .data_i(r4_new),
      .code_o(r4_new_code)
  );

  logic w1_match;
  logic w2_match;
  logic w3_match;
  logic [WordW-1:0] r4_step;

  assign w1_match = w1_valid_q && w1_key_q == r4_key_q;
  assign w2_match = w2_valid_q && w2_key_q == r4_key_q;
  assign w3_match = w3_valid_q && w3_key_q == r4_key_q;
  assign r4_step  = Fields == 1 ? WordW'(1) : WordW'(1) << (FieldW * 32'(r4_field_q));

  `TSK_ASSERT(a_inc_chain1, r4_valid_q && w1_match |-> r4_old == w1_data)
  `TSK_ASSERT(a_inc_chain2, r4_valid_q && w2_match && !w1_match |-> r4_old == w2_data)
  `TSK_ASSERT(a_inc_chain3, r4_valid_q && w3_match && !w1_match && !w2_match |-> r4_old == w3_data)
  `TSK_ASSERT(a_decode_not_replaced, write_used_o |-> !w1_match && !w2_match && !w3_match)
  `TSK_ASSERT(a_decode_used, write_used_o |-> r4_old == (r4_double_q ? '0 : r4_word_q))
  `TSK_ASSERT(a_inc_step, r4_valid_q && !r4_frozen |-> WordW'(r4_new) == WordW'(r4_old) + r4_step)
  `TSK_ASSERT(a_frozen_kept, r4_valid_q && r4_frozen |-> r4_new == r4_old)
  `TSK_ASSERT(a_write_code, r4_valid_q |-> write_code_o == r4_new_code)
  `TSK_ASSERT(a_source_copies, r4_valid_q |-> r4_source_q == {SelectCopies{r4_source_q[0]}})
  `TSK_ASSERT(a_source_one_hot, r4_valid_q |-> $onehot(r4_source_q[0]))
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
