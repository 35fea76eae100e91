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
  localparam int unsigned NumSegs = (RemW + SegW - 1) / SegW;

  `TSK_ASSERT_ELAB(a_head_width, HeadW <= DenW && NumW > QuoW)

  // The remainder lies in [-den, den), so it has a sign bit above the divisor width. Its sign
  // picks add or subtract in every bit of the next stage, so it is registered once per
  // segment and the copies are kept apart.
  //
  // A stage leaves its remainder as carry-select pieces: the low segment, both sums of each
  // upper segment and the carries into them. Only the one-bit carry chain that gives the sign
  // runs to the end of the stage, and the next stage picks the segments on its way in. With
  // the pick in the same stage, every carry drove a dozen selects and the chain took most of
  // a cycle.
  logic [QuoW-1:0] valid_q;
  logic [QuoW-2:0][RemW-1:0] plain_q;
  logic [QuoW-2:0][RemW-1:SegW] plus_q;
  logic [QuoW-2:0][NumSegs-1:1] pick_q;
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
    logic [RemW-1:0] plain;
    logic [RemW-1:SegW] plus;
    logic sign;

    // Remaining dividend bits sit above the quotient bits found so far
    if (k == 0) begin : g_first
      assign rem_in  = RemW'(num_i[NumW-1:QuoW]);
      assign neg_in  = '0;
      assign den_in  = den_i;
      assign bits_in = num_i[QuoW-1:0];
    end else begin : g_next
      // Remainder of the stage before, its upper segments picked by their carries
      assign rem_in[SegW-1:0] = plain_q[k-1][SegW-1:0];

      for (genvar g = 1; g < NumSegs; g++) begin : g_pick
        localparam int unsigned Lo = g * SegW;
        localparam int unsigned Width = (g == NumSegs - 1) ? RemW - Lo : SegW;

        assign rem_in[Lo+:Width] = pick_q[k-1][g] ? plus_q[k-1][Lo+:Width] :
            plain_q[k-1][Lo+:Width];
      end

      assign neg_in  = neg_q[k-1];
      assign den_in  = den_q[k-1];
      assign bits_in = bits_q[k-1];
    end

    assign trial   = {rem_in, bits_in[QuoW-1]};
    assign divisor = SumW'(den_in);

    // Segment sums, each upper segment for both carries in. The segment results are kept, or
    // synthesis joins them into one ripple carry again.
    (* keep *) logic [NumSegs:0] carry;

    assign carry[0] = !neg_in[0];

    for (genvar g = 0; g < NumSegs; g++) begin : g_seg
      localparam int unsigned Lo = g * SegW;
      localparam int unsigned Width = (g == NumSegs - 1) ? RemW - Lo : SegW;

      logic [Width-1:0] addend;

      // A subtraction adds the inverted divisor and a carry of one
      assign addend = divisor[Lo+:Width] ^ {Width{!neg_in[g]}};

      if (g == 0) begin : g_low
        logic [Width:0] low;

        assign low = (Width + 1)'(trial[Lo+:Width]) + (Width + 1)'(addend) + (Width + 1)'(carry[0]);
        assign plain[Lo+:Width] = low[Width-1:0];
        assign carry[1] = low[Width];
      end else begin : g_high
        (* keep *)logic [Width:0] seg_plain;
        (* keep *)logic [Width:0] seg_plus;

        assign seg_plain = (Width + 1)'(trial[Lo+:Width]) + (Width + 1)'(addend);
        assign seg_plus = (Width + 1)'(trial[Lo+:Width]) + (Width + 1)'(addend) + 1'b1;
        assign plain[Lo+:Width] = seg_plain[Width-1:0];
        assign plus[Lo+:Width] = seg_plus[Width-1:0];
        assign carry[g+1] = carry[g] ? seg_plus[Width] : seg_plain[Width];
      end
    end

    // The sign bit adds the top bits of the trial and the divisor to the last carry
    assign sign = trial[SumW-1] ^ !neg_in[NumSegs-1] ^ carry[NumSegs];

    always_ff @(posedge clk_i) begin
      bits_q[k] <= {bits_in[QuoW-2:0], !sign};
    end

    if (k < QuoW - 1) begin : g_carry
      always_ff @(posedge clk_i) begin
        plain_q[k] <= plain;
        plus_q[k]  <= plus;
        pick_q[k]  <= carry[NumSegs-1:1];
        neg_q[k]   <= {NumSegs{sign}};
        den_q[k]   <= den_in;
      end
    end else begin : g_last
      logic unused_rem;
      assign unused_rem = ^{plain, plus};
    end

`ifndef SYNTHESIS
    // The picked segments and the sign give the plain sum or difference
    logic stage_valid;
    logic [SumW-1:0] exact;
    logic [RemW-1:0] picked;

    if (k == 0) begin : g_first_valid
      assign stage_valid = valid_i;
    end else begin : g_next_valid
      assign stage_valid = valid_q[k-1];
    end

    assign exact = neg_in[0] ? trial + divisor : trial - divisor;

    always_comb begin
      picked = plain;
      for (int unsigned b = SegW; b < RemW; b++) begin
        if (carry[b/SegW]) picked[b] = plus[b];
      end
    end

    `TSK_ASSERT(a_carry_select, stage_valid |-> {sign, picked} == exact)
`endif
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
