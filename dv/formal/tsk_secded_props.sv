// Simulation twins of the SECDED proof, bound into its wrapper and clocked by the testbench
module tsk_secded_props
  import tsk_pkg::*;
#(
    parameter  int unsigned DataW = 16,
    localparam int unsigned CodeW = DataW + SecdedCheckW,
    localparam int unsigned BitW  = $clog2(CodeW)
) (
    input logic             clk_i,
    input logic [DataW-1:0] data_i,
    input logic [ BitW-1:0] first_i,
    input logic [ BitW-1:0] second_i,
    input logic [CodeW-1:0] code,
    input logic [DataW-1:0] clean_data,
    input logic             clean_single,
    input logic             clean_double,
    input logic [DataW-1:0] one_data,
    input logic             one_single,
    input logic             one_double,
    input logic             two_single,
    input logic             two_double
);

  `include "tsk_assert.svh"

  logic legal;
  assign legal = 32'(first_i) < CodeW && 32'(second_i) < CodeW && first_i != second_i;

  `TSK_ASSERT(a_zero_word, data_i == '0 |-> code == '0, clk_i, 1'b1)
  `TSK_ASSERT(a_clean_passes, !clean_single && !clean_double && clean_data == data_i, clk_i, 1'b1)
  `TSK_ASSERT(a_single_corrected, legal |-> one_single && !one_double && one_data == data_i, clk_i,
              1'b1)
  `TSK_ASSERT(a_double_flagged, legal |-> !two_single && two_double, clk_i, 1'b1)

endmodule
