// Formal wrapper: a three-copy register against a plain reference register. The proof task
// replaces one copy by a free value in every cycle, the worst a lasting upset can do.
module tsk_tmr_formal
  import tsk_pkg::*;
#(
    parameter int unsigned Width = 8,
    parameter logic [Width-1:0] ResetValue = 8'hA5
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             we_i,
    input logic [Width-1:0] d_i
);

  logic [Width-1:0] value;

  tsk_tmr_reg #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (we_i),
      .d_i   (d_i),
      .q_o   (value),
      .err_o ()
  );

  logic [Width-1:0] ref_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ref_q <= ResetValue;
    else if (we_i) ref_q <= d_i;
  end

  // Reset in the first cycle, free after it
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q && rst_ni) assert (value == ref_q);
  end

endmodule
