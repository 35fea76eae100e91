// Sum of four words as carry-save rows and a carry-select add
//
// Two carry-save rows take the four terms to two, and the carry-propagate add is split in
// halves with the upper half formed for both carries in, so no carry runs the full width. The
// half sums are kept, because synthesis otherwise joins them into one ripple carry that misses
// the clock. The sum wraps at Width bits, and unused terms are tied to zero.
module tsk_add4 #(
    parameter int unsigned Width = 32
) (
    input  logic [      3:0][Width-1:0] term_i,
    output logic [Width-1:0]            sum_o
);

  `include "tsk_assert.svh"

  localparam int unsigned LowW = Width / 2;
  localparam int unsigned HighW = Width - LowW;

  // Carry-save rows
  logic [Width-1:0] part;
  logic [Width-1:0] carry;
  logic [Width-1:0] a;
  logic [Width-1:0] b;

  assign part = term_i[0] ^ term_i[1] ^ term_i[2];
  assign carry = ((term_i[0] & term_i[1]) | (term_i[0] & term_i[2]) | (term_i[1] & term_i[2])) << 1;
  assign a = part ^ carry ^ term_i[3];
  assign b = ((part & carry) | (part & term_i[3]) | (carry & term_i[3])) << 1;

  // Carry-select add
  (* keep *) logic [LowW:0] low;
  (* keep *) logic [HighW-1:0] high;
  (* keep *) logic [HighW-1:0] high_carry;

  assign low = (LowW + 1)'(a[LowW-1:0]) + (LowW + 1)'(b[LowW-1:0]);
  assign high = a[Width-1:LowW] + b[Width-1:LowW];
  assign high_carry = a[Width-1:LowW] + b[Width-1:LowW] + 1'b1;
  assign sum_o = {low[LowW] ? high_carry : high, low[LowW-1:0]};

  `TSK_ASSERT_INIT(a_width, Width >= 2)

endmodule
