// Simulation twin of the three-copy register proof, bound into every tsk_tmr_reg of a test
module tsk_tmr_props #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0,
    parameter bit HasReset = 1'b1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             we_i,
    input logic [Width-1:0] d_i,
    input logic [Width-1:0] q_o
);

  `include "tsk_assert.svh"

  logic [Width-1:0] ref_q;
  logic ref_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q <= ResetValue;
      ref_valid_q <= HasReset;
    end else begin
      if (we_i) begin
        ref_q <= d_i;
        ref_valid_q <= 1'b1;
      end
    end
  end

  `TSK_ASSERT(a_vote_hides_copy, ref_valid_q |-> q_o == ref_q)

endmodule
