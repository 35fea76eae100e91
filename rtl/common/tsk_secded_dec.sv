// SECDED decoder
//
// The syndrome is the stored check bits against those of the stored field. With odd overall
// parity one bit is wrong: a syndrome that names a data column flips that bit, and one of
// zero or a power of two means the error sits in a check bit, so the field is good. A nonzero
// syndrome with even parity, or odd parity with a syndrome that names no bit, is
// uncorrectable, and then data_o is the raw field, which a caller must never use.
module tsk_secded_dec
  import tsk_pkg::*;
#(
    parameter  int unsigned DataW = 16,
    localparam int unsigned CodeW = DataW + SecdedCheckW
) (
    input  logic [CodeW-1:0] code_i,
    output logic [DataW-1:0] data_o,
    output logic             single_o,
    output logic             double_o
);

  `include "tsk_assert.svh"

  logic [DataW-1:0] field;
  logic [SecdedHammingW-1:0] stored;
  logic [SecdedHammingW-1:0] syndrome;
  logic [DataW-1:0] flip;
  logic parity_odd;
  logic names_check;

  assign field = code_i[DataW-1:0];
  assign stored = code_i[DataW+:SecdedHammingW];
  assign parity_odd = ^code_i;
  assign names_check = (syndrome & (syndrome - 1'b1)) == '0;

  always_comb begin
    syndrome = stored;
    for (int unsigned i = 0; i < DataW; i++) begin
      if (field[i]) syndrome ^= secded_column(i);
    end
  end

  for (genvar i = 0; i < DataW; i++) begin : g_flip
    assign flip[i] = syndrome == secded_column(i);
  end

  assign data_o   = parity_odd ? field ^ flip : field;
  assign single_o = parity_odd && (names_check || (|flip));
  assign double_o = !single_o && (syndrome != '0 || parity_odd);

  // Clean words pass untouched
  logic [CodeW-1:0] clean_code;

  tsk_secded_enc #(
      .DataW(DataW)
  ) u_check (
      .data_i(field),
      .code_o(clean_code)
  );

  `TSK_ASSERT_COMB(a_clean_word,
                   code_i != clean_code || (!single_o && !double_o && data_o == field))
  `TSK_ASSERT_COMB(a_one_verdict, !(single_o && double_o))
  `TSK_ASSERT_ELAB(a_width, DataW >= 1 && DataW <= SecdedMaxDataW)

endmodule
