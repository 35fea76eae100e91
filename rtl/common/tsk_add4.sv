// Sum of four words as carry-save rows and a carry-select add
//
// Two carry-save rows take the four terms to two. The carry-propagate add is split into
// segments of at most SegW bits, each upper segment formed for both carries in, and the
// carries pick the segments in turn, so no carry runs the full width. The segment sums are
// kept, because synthesis otherwise joins them into one ripple carry that misses the clock.
// The sum wraps at Width bits, and unused terms are tied to zero.
module tsk_add4 #(
    parameter int unsigned Width = 32,
    parameter int unsigned SegW  = 12
) (
    input  logic [      3:0][Width-1:0] term_i,
    output logic [Width-1:0]            sum_o
);

  `include "tsk_assert.svh"

  localparam int unsigned NumSegs = (Width + SegW - 1) / SegW;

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
  logic [NumSegs:0] seg_carry;
  logic unused_carry;

  assign seg_carry[0] = 1'b0;
  assign unused_carry = ^{seg_carry[0], seg_carry[NumSegs]};

  for (genvar g = 0; g < NumSegs; g++) begin : g_seg
    localparam int unsigned Lo = g * SegW;
    localparam int unsigned SegWidth = (g == NumSegs - 1) ? Width - Lo : SegW;

    logic [SegWidth:0] picked;

    if (g == 0) begin : g_low
      (* keep *) logic [SegWidth:0] plain;

      assign plain  = (SegWidth + 1)'(a[Lo+:SegWidth]) + (SegWidth + 1)'(b[Lo+:SegWidth]);
      assign picked = plain;
    end else begin : g_high
      (* keep *)logic [SegWidth:0] plain;
      (* keep *)logic [SegWidth:0] plus;

      assign plain  = (SegWidth + 1)'(a[Lo+:SegWidth]) + (SegWidth + 1)'(b[Lo+:SegWidth]);
      assign plus   = (SegWidth + 1)'(a[Lo+:SegWidth]) + (SegWidth + 1)'(b[Lo+:SegWidth]) + 1'b1;
      assign picked = seg_carry[g] ? plus : plain;
    end

    assign sum_o[Lo+:SegWidth] = picked[SegWidth-1:0];
    assign seg_carry[g+1] = picked[SegWidth];
  end

  `TSK_ASSERT_ELAB(a_width, Width >= 1 && SegW >= 1)

endmodule
