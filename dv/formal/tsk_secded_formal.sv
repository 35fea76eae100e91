// Formal wrapper: a code word of any field, the same word with one bit flipped and with two
module tsk_secded_formal
  import tsk_pkg::*;
#(
    parameter  int unsigned DataW = 16,
    localparam int unsigned CodeW = DataW + SecdedCheckW,
    localparam int unsigned BitW  = $clog2(CodeW)
) (
    input logic [DataW-1:0] data_i,
    input logic [ BitW-1:0] first_i,
    input logic [ BitW-1:0] second_i
);

  logic [CodeW-1:0] code;
  logic [CodeW-1:0] one_flip;
  logic [CodeW-1:0] two_flips;

  tsk_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data_i(data_i),
      .code_o(code)
  );

  assign one_flip  = code ^ (CodeW'(1) << first_i);
  assign two_flips = one_flip ^ (CodeW'(1) << second_i);

  logic [DataW-1:0] clean_data;
  logic [DataW-1:0] one_data;
  logic [DataW-1:0] two_data;
  logic clean_single;
  logic clean_double;
  logic one_single;
  logic one_double;
  logic two_single;
  logic two_double;

  tsk_secded_dec #(
      .DataW(DataW)
  ) u_clean (
      .code_i  (code),
      .data_o  (clean_data),
      .single_o(clean_single),
      .double_o(clean_double)
  );

  tsk_secded_dec #(
      .DataW(DataW)
  ) u_one (
      .code_i  (one_flip),
      .data_o  (one_data),
      .single_o(one_single),
      .double_o(one_double)
  );

  tsk_secded_dec #(
      .DataW(DataW)
  ) u_two (
      .code_i  (two_flips),
      .data_o  (two_data),
      .single_o(two_single),
      .double_o(two_double)
  );

  always_comb begin
    assume (32'(first_i) < CodeW);
    assume (32'(second_i) < CodeW);
    assume (first_i != second_i);

    if (data_i == '0) assert (code == '0);
    assert (!clean_single && !clean_double && clean_data == data_i);
    assert (one_single && !one_double && one_data == data_i);
    assert (!two_single && two_double);
  end

endmodule
