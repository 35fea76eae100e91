// Non-restoring divider, one quotient bit per stage
//
// The quotient must fit QuoW bits, so the dividend bits above the quotient start out as a
// remainder below the divisor. Each stage shifts in the next dividend bit, then subtracts the
// divisor from a remainder that is not negative and adds it to one that is. The quotient bit
// is set where the new remainder is not negative, which is the bit of a restoring divider,
// and no stage waits for a select across its whole remainder. A zero divisor with a zero
// dividend gives a quotient of all ones, which the caller masks.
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
  localparam int unsigned RemW = DenW + 1;
  localparam int unsigned SumW = DenW + 2;
  localparam int unsigned SegW = 12;
  localparam int unsigned NumSegs = (SumW + SegW - 1) / SegW;

  `TSK_ASSERT_INIT(a_head_width, HeadW <= DenW && NumW > QuoW)

  // The remainder lies in [-den, den), so it has a sign bit above the divisor width. Its sign
  // picks add or subtract in every bit of the next stage, so it is registered once per
  // segment and the copies are kept apart.
  logic [QuoW-1:0] valid_q;
  logic [QuoW-2:0][RemW-1:0] rem_q;
  (* keep *) logic [QuoW-2:0][NumSegs-1:0] neg_q;
  logic [QuoW-2:0][DenW-1:0] den_q;
  logic [QuoW-1:0][QuoW-1:0] bits_q;
  logic [QuoW-1:0][PayloadW-1:0] payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[QuoW-2:0], valid_i};
  end

  for (genvar k = 0; k < QuoW; k++) begin : g_stage
    logic [RemW-1:0] rem_in;
    logic [NumSegs-1:0] neg_in;
    logic [DenW-1:0] den_in;
    logic [QuoW-1:0] bits_in;
    logic [SumW-1:0] trial;
    logic [SumW-1:0] divisor;
    logic [SumW-1:0] sum;
    logic fits;

    // Remaining dividend bits sit above the quotient bits found so far
    if (k == 0) begin : g_first
      assign rem_in  = RemW'(num_i[NumW-1:QuoW]);
      assign neg_in  = '0;
      assign den_in  = den_i;
      assign bits_in = num_i[QuoW-1:0];
    end else begin : g_next
      assign rem_in  = rem_q[k-1];
      assign neg_in  = neg_q[k-1];
      assign den_in  = den_q[k-1];
      assign bits_in = bits_q[k-1];
    end

    assign trial   = {rem_in, bits_in[QuoW-1]};
    assign divisor = SumW'(den_in);

    // Carry-select sum. Each upper segment is formed for both carries in, and the carries
    // pick the segments in turn, so no carry runs the full width in one chain. The segment
    // results are kept, or synthesis joins them into one ripple carry again.
    (* keep *) logic [NumSegs-1:0] carry;

    assign carry[0] = !neg_in[0];

    for (genvar g = 0; g < NumSegs; g++) begin : g_seg
      localparam int unsigned Lo = g * SegW;
      localparam int unsigned Width = (g == NumSegs - 1) ? SumW - Lo : SegW;

      logic [Width-1:0] addend;
      logic [  Width:0] picked;

      // A subtraction adds the inverted divisor and a carry of one
      assign addend = divisor[Lo+:Width] ^ {Width{!neg_in[g]}};

      if (g == 0) begin : g_low
        assign picked = (Width + 1)'(trial[Lo+:Width]) + (Width + 1)'(addend) + (Width + 1)'(carry[0]);
      end else begin : g_high
        (* keep *)logic [Width:0] plain;
        (* keep *)logic [Width:0] plus;

        assign plain  = (Width + 1)'(trial[Lo+:Width]) + (Width + 1)'(addend);
        assign plus   = (Width + 1)'(trial[Lo+:Width]) + (Width + 1)'(addend) + 1'b1;
        assign picked = carry[g] ? plus : plain;
      end

      assign sum[Lo+:Width] = picked[Width-1:0];
      if (g < NumSegs - 1) begin : g_carry_out
        assign carry[g+1] = picked[Width];
      end else begin : g_top
        logic unused_carry;
        assign unused_carry = picked[Width];
      end
    end

    assign fits = !sum[SumW-1];

    always_ff @(posedge clk_i) begin
      bits_q[k] <= {bits_in[QuoW-2:0], fits};
    end

    if (k < QuoW - 1) begin : g_carry
      always_ff @(posedge clk_i) begin
        rem_q[k] <= sum[RemW-1:0];
        neg_q[k] <= {NumSegs{sum[SumW-1]}};
        den_q[k] <= den_in;
      end
    end else begin : g_last
      logic unused_rem;
      assign unused_rem = ^sum[SumW-2:0];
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
