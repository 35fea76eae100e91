// Sum of four words as carry-save rows and a carry-select add
//
// The carry-propagate add is split in halves, and the upper half is formed for both carries
// in, so no carry runs the full width. The half sums are kept, because synthesis otherwise
// joins them into one ripple carry that misses the clock. Unused terms are tied to zero.
module tsk_jettime_add
  import tsk_jettime_pkg::*;
#(
    parameter int unsigned Width = 46
) (
    input  sum_t [      3:0] term_i,
    output logic [Width-1:0] sum_o
);

  localparam int unsigned LowW = Width / 2;
  localparam int unsigned HighW = Width - LowW;

  carry_save_t row;
  logic [Width-1:0] a;
  logic [Width-1:0] b;

  assign row = carry_save(term_i[0], term_i[1], term_i[2], term_i[3]);
  assign a   = row.part[Width-1:0];
  assign b   = row.carry[Width-1:0];

  if (Width < $bits(sum_t)) begin : g_unused
    logic unused_row;
    assign unused_row = ^{row.part[$bits(sum_t)-1:Width], row.carry[$bits(sum_t)-1:Width]};
  end

  (* keep *) logic [LowW:0] low;
  (* keep *) logic [HighW-1:0] high;
  (* keep *) logic [HighW-1:0] high_carry;

  assign low = (LowW + 1)'(a[LowW-1:0]) + (LowW + 1)'(b[LowW-1:0]);
  assign high = a[Width-1:LowW] + b[Width-1:LowW];
  assign high_carry = a[Width-1:LowW] + b[Width-1:LowW] + 1'b1;
  assign sum_o = {low[LowW] ? high_carry : high, low[LowW-1:0]};

endmodule
