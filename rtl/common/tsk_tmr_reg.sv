// Three-copy register
//
// Every user sees the bitwise majority of the three copies, and every cycle each copy reloads
// from that majority, or from d_i when we_i is high, so an upset in one copy lasts one cycle.
// err_o is high in a cycle in which the copies differ. Synthesis must keep the copies apart,
// which the synthesis script sees to.
module tsk_tmr_reg #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0,
    parameter bit HasReset = 1'b1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o,
    output logic             err_o
);

  `include "tsk_assert.svh"

  localparam int unsigned Copies = 3;

  logic [Width-1:0] copy_q[Copies];
  logic [Width-1:0] vote;
  logic [Width-1:0] next;

  assign vote = (copy_q[0] & copy_q[1]) | (copy_q[0] & copy_q[2]) | (copy_q[1] & copy_q[2]);
  assign next = we_i ? d_i : vote;

  for (genvar c = 0; c < Copies; c++) begin : g_copy
    if (HasReset) begin : g_reset
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) copy_q[c] <= ResetValue;
        else copy_q[c] <= next;
      end
    end else begin : g_plain
      always_ff @(posedge clk_i) begin
        copy_q[c] <= next;
      end
    end
  end

  assign q_o   = vote;
  assign err_o = (copy_q[0] != copy_q[1]) || (copy_q[0] != copy_q[2]);

  // Upsets come one at a time, so at most one copy may be off the vote
  logic [1:0] copies_off;

  always_comb begin
    copies_off = '0;
    for (int unsigned c = 0; c < Copies; c++) copies_off += 2'(copy_q[c] != vote);
  end

  `TSK_ASSERT(a_one_copy_off, copies_off <= 2'd1)
  `TSK_ASSERT(a_vote_reloads, err_o |=> !err_o)

endmodule
