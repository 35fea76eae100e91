// SECDED encoder: the field, five Hamming check bits above it and an overall parity bit on top
module tsk_secded_enc
  import tsk_pkg::*;
#(
    parameter  int unsigned DataW = 16,
    localparam int unsigned CodeW = DataW + SecdedCheckW
) (
    input  logic [DataW-1:0] data_i,
    output logic [CodeW-1:0] code_o
);

  `include "tsk_assert.svh"

  logic [SecdedHammingW-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned i = 0; i < DataW; i++) begin
      if (data_i[i]) check ^= secded_column(i);
    end
  end

  assign code_o = {^{check, data_i}, check, data_i};

  `TSK_ASSERT_ELAB(a_width, DataW >= 1 && DataW <= SecdedMaxDataW)

endmodule
