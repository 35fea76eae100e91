// Saturating shadow counter, shared by the proof wrappers and their simulation twins
module tsk_formal_counter #(
    parameter int unsigned Width = 5,
    parameter logic [Width-1:0] ResetValue = '0,
    parameter logic [Width-1:0] LoadValue = '0,
    parameter logic [Width-1:0] Limit = '1,
    parameter bit Down = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             load_i,
    output logic [Width-1:0] count_o
);

  logic [Width-1:0] count_q;

  // Counts towards Limit and stays there until the next load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_q <= ResetValue;
    else if (load_i) count_q <= LoadValue;
    else if (count_q != Limit) count_q <= Down ? count_q - 1'b1 : count_q + 1'b1;
  end

  assign count_o = count_q;

endmodule
