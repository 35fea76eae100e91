// Sum of four moment sums, field by field, each wrapping at its jet width
//
// Two carry-save rows take the four terms of a field to two, and the carry-propagate add runs
// in segments of SegW bits, each upper segment formed for both carries in. The carry into a
// segment picks its sum and follows from the two carries out of the segment below through one
// AND-OR, so the picks of a field come one gate apart. Unused terms are tied to zero.
module tsk_jettime_mom_add
  import tsk_pkg::*;
(
    input  jet_mom_t [3:0] term_i,
    output jet_mom_t       sum_o
);

  `include "tsk_assert.svh"

  localparam int unsigned MomW = $bits(jet_mom_t);
  localparam int unsigned NumFields = 5;
  localparam int unsigned SegW = 8;

  // Fields from the low end of the word: e_timed, e, s2, s1 and s0
  function automatic int unsigned field_width(input int unsigned field);
    case (field)
      0, 1: return JetEW;
      2: return JetS2W;
      3: return JetS1W;
      default: return JetS0W;
    endcase
  endfunction

  function automatic int unsigned field_lo(input int unsigned field);
    int unsigned lo;
    lo = 0;
    for (int unsigned f = 0; f < field; f++) lo += field_width(f);
    return lo;
  endfunction

  logic [3:0][MomW-1:0] terms;
  logic [MomW-1:0] sum;

  assign terms = term_i;

  for (genvar f = 0; f < NumFields; f++) begin : g_field
    localparam int unsigned Lo = field_lo(f);
    localparam int unsigned Width = field_width(f);
    localparam int unsigned NumSegs = (Width + SegW - 1) / SegW;

    // Carry-save rows
    logic [3:0][Width-1:0] term;
    logic [Width-1:0] part;
    logic [Width-1:0] carry;
    logic [Width-1:0] a;
    logic [Width-1:0] b;

    for (genvar t = 0; t < 4; t++) begin : g_term
      assign term[t] = terms[t][Lo+:Width];
    end

    assign part = term[0] ^ term[1] ^ term[2];
    assign carry = ((term[0] & term[1]) | (term[0] & term[2]) | (term[1] & term[2])) << 1;
    assign a = part ^ carry ^ term[3];
    assign b = ((part & carry) | (part & term[3]) | (carry & term[3])) << 1;

    // Carries out of each segment for a carry in of zero and of one, and the carries in. The
    // segment sums are kept, because synthesis otherwise joins them into one ripple carry.
    logic [NumSegs-2:0] seg_zero;
    logic [NumSegs-2:0] seg_one;
    (* keep *)logic [NumSegs-1:0] seg_in;

    assign seg_in[0] = 1'b0;

    for (genvar g = 1; g < NumSegs; g++) begin : g_chain
      assign seg_in[g] = seg_zero[g-1] | (seg_one[g-1] & seg_in[g-1]);
    end

    for (genvar g = 0; g < NumSegs; g++) begin : g_seg
      localparam int unsigned SegLo = g * SegW;
      localparam int unsigned SegWidth = (g == NumSegs - 1) ? Width - SegLo : SegW;
      localparam int unsigned OutW = (g == NumSegs - 1) ? SegWidth : SegWidth + 1;

      (* keep *) logic [OutW-1:0] plain;

      assign plain = OutW'(a[SegLo+:SegWidth]) + OutW'(b[SegLo+:SegWidth]);

      if (g == 0) begin : g_low
        assign sum[Lo+SegLo+:SegWidth] = plain[SegWidth-1:0];
        assign seg_zero[g] = plain[SegWidth];
        assign seg_one[g] = plain[SegWidth];
      end else begin : g_high
        (* keep *) logic [OutW-1:0] plus;

        assign plus = OutW'(a[SegLo+:SegWidth]) + OutW'(b[SegLo+:SegWidth]) + OutW'(1);
        assign sum[Lo+SegLo+:SegWidth] = seg_in[g] ? plus[SegWidth-1:0] : plain[SegWidth-1:0];

        if (g < NumSegs - 1) begin : g_carry
          assign seg_zero[g] = plain[SegWidth];
          assign seg_one[g]  = plus[SegWidth];
        end
      end
    end
  end

  assign sum_o = sum;

  `TSK_ASSERT_ELAB(a_fields, field_lo(NumFields) == MomW && JetEW > SegW)

endmodule
