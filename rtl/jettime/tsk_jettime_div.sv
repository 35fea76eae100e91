// Restoring divider, one quotient bit per stage
//
// The quotient must fit QuoW bits, so the dividend bits above the quotient start out as a
// remainder below the divisor. Each stage shifts in the next dividend bit and subtracts the
// divisor when it fits. A zero divisor gives a quotient of all ones, which the caller masks.
module tsk_jettime_div #(
    parameter int unsigned NumW = 40,
    parameter int unsigned DenW = 23,
    parameter int unsigned QuoW = 17,
    parameter int unsigned PayloadW = 1
) (
    input logic clk_i,
    // Assertions disable on the asynchronous reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                valid_i,
    input logic [    NumW-1:0] num_i,
    input logic [    DenW-1:0] den_i,
    input logic [PayloadW-1:0] payload_i,

    output logic                valid_o,
    output logic [    QuoW-1:0] quo_o,
    output logic [PayloadW-1:0] payload_o
);

  `include "tsk_assert.svh"

  localparam int unsigned HeadW = NumW - QuoW;

  `TSK_ASSERT_INIT(a_head_width, HeadW <= DenW && NumW > QuoW)

  logic [QuoW-1:0] valid_q;
  logic [QuoW-2:0][DenW-1:0] rem_q;
  logic [QuoW-2:0][DenW-1:0] den_q;
  logic [QuoW-1:0][QuoW-1:0] bits_q;
  logic [QuoW-1:0][PayloadW-1:0] payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[QuoW-2:0], valid_i};
  end

  for (genvar k = 0; k < QuoW; k++) begin : g_stage
    logic [DenW-1:0] rem_in;
    logic [DenW-1:0] den_in;
    logic [QuoW-1:0] bits_in;
    logic [DenW:0] trial;
    logic [DenW:0] diff;
    logic fits;

    // Remaining dividend bits sit above the quotient bits found so far
    if (k == 0) begin : g_first
      assign rem_in  = DenW'(num_i[NumW-1:QuoW]);
      assign den_in  = den_i;
      assign bits_in = num_i[QuoW-1:0];
    end else begin : g_next
      assign rem_in  = rem_q[k-1];
      assign den_in  = den_q[k-1];
      assign bits_in = bits_q[k-1];
    end

    assign trial = {rem_in, bits_in[QuoW-1]};
    assign diff  = trial - {1'b0, den_in};
    assign fits  = !diff[DenW];

    always_ff @(posedge clk_i) begin
      bits_q[k] <= {bits_in[QuoW-2:0], fits};
    end

    if (k < QuoW - 1) begin : g_carry
      always_ff @(posedge clk_i) begin
        rem_q[k] <= fits ? diff[DenW-1:0] : trial[DenW-1:0];
        den_q[k] <= den_in;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    payload_q[0] <= payload_i;
    for (int unsigned k = 1; k < QuoW; k++) payload_q[k] <= payload_q[k-1];
  end

  assign valid_o   = valid_q[QuoW-1];
  assign quo_o     = bits_q[QuoW-1];
  assign payload_o = payload_q[QuoW-1];

  // The head of the dividend must be below the divisor, or the quotient overflows
  `TSK_ASSERT(a_quotient_fits,
              valid_i && (den_i != '0) |-> (DenW + 1)'(num_i[NumW-1:QuoW]) < (DenW + 1)'(den_i))

endmodule
