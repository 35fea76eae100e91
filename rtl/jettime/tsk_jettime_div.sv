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
  localparam int unsigned SegW = 16;
  localparam int unsigned NumSegs = (DenW + SegW) / SegW;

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

    // Carry-select difference. Each upper segment is formed for both borrows in, and the
    // borrows pick the segments in turn, so no carry runs the full width in one chain. The
    // segment results are kept, or synthesis joins them into one ripple carry again.
    logic [DenW:0] subtrahend;
    (* keep *) logic [NumSegs-1:0] borrow;

    assign subtrahend = {1'b0, den_in};

    for (genvar g = 0; g < NumSegs; g++) begin : g_seg
      localparam int unsigned Lo = g * SegW;
      localparam int unsigned Width = (g == NumSegs - 1) ? DenW + 1 - Lo : SegW;
      localparam int unsigned OutW = (g == NumSegs - 1) ? Width : Width + 1;

      (* keep *)logic [OutW-1:0] plain;
      (* keep *)logic [OutW-1:0] less;
      logic [OutW-1:0] picked;

      assign plain = OutW'(trial[Lo+:Width]) - OutW'(subtrahend[Lo+:Width]);
      if (g == 0) begin : g_low
        assign less = plain;
      end else begin : g_high
        assign less = OutW'(trial[Lo+:Width]) - OutW'(subtrahend[Lo+:Width]) - 1'b1;
      end
      assign picked = (g > 0 && borrow[g]) ? less : plain;
      assign diff[Lo+:Width] = picked[Width-1:0];
      if (g < NumSegs - 1) begin : g_borrow
        assign borrow[g+1] = picked[Width];
      end
    end

    assign borrow[0] = 1'b0;

    assign fits = !diff[DenW];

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
