// Integer square root, one root bit per stage
//
// Digit by digit, each stage brings down the next two radicand bits and subtracts 4y + 1
// when it fits, y being the root so far. The remainder stays at or below 2y.
module tsk_jettime_sqrt #(
    parameter int unsigned InW = 32,
    parameter int unsigned PayloadW = 1,
    localparam int unsigned RootW = InW / 2
) (
    input logic clk_i,
    // Assertions disable on the asynchronous reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                valid_i,
    input logic [     InW-1:0] radicand_i,
    input logic [PayloadW-1:0] payload_i,

    output logic                valid_o,
    output logic [   RootW-1:0] root_o,
    output logic [PayloadW-1:0] payload_o
);

  `include "tsk_assert.svh"

  localparam int unsigned RemW = RootW + 1;

  `TSK_ASSERT_ELAB(a_even_width, InW % 2 == 0 && RootW > 1)

  logic [RootW-1:0] valid_q;
  logic [RootW-1:0][RemW-1:0] rem_q;
  logic [RootW-1:0][RootW-1:0] root_q;
  logic [RootW-1:0][PayloadW-1:0] payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[RootW-2:0], valid_i};
  end

  for (genvar k = 0; k < RootW; k++) begin : g_stage
    localparam int unsigned RestW = InW - 2 * (k + 1);

    logic [RemW-1:0] rem_in;
    logic [RootW-1:0] root_in;
    logic [1:0] pair;
    logic [RemW+1:0] trial;
    logic [RemW+1:0] sub;
    logic [RemW-1:0] diff;
    logic fits;

    // Radicand bits not yet brought down shrink by two per stage
    if (k == 0) begin : g_first
      assign rem_in  = '0;
      assign root_in = '0;
      assign pair    = radicand_i[InW-1-:2];
    end else begin : g_next
      assign rem_in  = rem_q[k-1];
      assign root_in = root_q[k-1];
      assign pair    = g_stage[k-1].g_rest.rest_q[RestW+1-:2];
    end

    if (k < RootW - 1) begin : g_rest
      logic [RestW-1:0] rest_q;

      if (k == 0) begin : g_load
        always_ff @(posedge clk_i) rest_q <= radicand_i[RestW-1:0];
      end else begin : g_shift
        always_ff @(posedge clk_i) rest_q <= g_stage[k-1].g_rest.rest_q[RestW-1:0];
      end
    end

    assign trial = {rem_in, pair};
    assign sub   = {1'b0, root_in, 2'b01};
    assign diff  = RemW'(trial - sub);
    assign fits  = trial >= sub;

    always_ff @(posedge clk_i) begin
      rem_q[k]  <= fits ? diff : trial[RemW-1:0];
      root_q[k] <= {root_in[RootW-2:0], fits};
    end

    // Remainder bound that keeps RemW bits enough
    `TSK_ASSERT(a_rem_bound, valid_q[k] |-> (RemW + 1)'(rem_q[k]) <= {1'b0, root_q[k], 1'b0})
  end

  always_ff @(posedge clk_i) begin
    payload_q[0] <= payload_i;
    for (int unsigned k = 1; k < RootW; k++) payload_q[k] <= payload_q[k-1];
  end

  assign valid_o   = valid_q[RootW-1];
  assign root_o    = root_q[RootW-1];
  assign payload_o = payload_q[RootW-1];

endmodule
