// Tower moments of one lane, two copies of 16 towers
//
// A cell reads its tower in the first stage, adds in the second and writes the registered sum
// in the third. A cell that hits the tower of the cell just before it takes the sum from the
// last-sum register in the add stage, and one that hits the tower of the cell two before it
// reads the sum being written instead of the tower. A tower whose touched bit is clear reads
// as zero, which lets a crossing start its copy with a single clear of those bits.
module tsk_acc_lane
  import tsk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       cell_valid_i,
    input logic       [TowerIdxW-1:0] cell_tower_i,
    input logic                       cell_copy_i,
    input tower_mom_t                 cell_delta_i,

    input logic clear_i,
    input logic clear_copy_i,

    output tower_mom_t [1:0][TowersPerLane-1:0] mom_o,
    output logic       [1:0][TowersPerLane-1:0] touched_o,
    output logic                                write_o,
    output logic                                write_copy_o
);

  `include "tsk_assert.svh"

  // Tower copies
  tower_mom_t [1:0][TowersPerLane-1:0] mom_q;
  logic [1:0][TowersPerLane-1:0] touched_q;

  // Write stage
  logic write_valid_q;
  logic [TowerIdxW-1:0] write_tower_q;
  logic write_copy_q;
  tower_mom_t write_sum_q;

  // Read, with the sum of the write stage passed around its tower
  logic clearing;
  logic bypass;
  tower_mom_t read;

  assign clearing = clear_i && (clear_copy_i == cell_copy_i);
  assign bypass = write_valid_q && (write_tower_q == cell_tower_i) && (write_copy_q == cell_copy_i);

  always_comb begin
    if (bypass) read = write_sum_q;
    else if (touched_q[cell_copy_i][cell_tower_i] && !clearing)
      read = mom_q[cell_copy_i][cell_tower_i];
    else read = '0;
  end

  // The forward select steers the whole moment word, so it is registered once per slice of
  // the word and kept apart, which holds each copy to 16 loads
  localparam int unsigned MomW = $bits(tower_mom_t);
  localparam int unsigned ForwardSlices = 8;
  localparam int unsigned ForwardSliceW = (MomW + ForwardSlices - 1) / ForwardSlices;

  logic valid_q;
  (* keep *) logic [ForwardSlices-1:0] forward_q;
  logic [TowerIdxW-1:0] tower_q;
  logic copy_q;
  tower_mom_t read_q;
  tower_mom_t delta_q;

  // The cell now in the add stage is the last write when this one gets there, so the
  // forward decision is registered here and stays off the adder path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      forward_q <= '0;
    end else begin
      valid_q <= cell_valid_i;
      forward_q <= {ForwardSlices{
          cell_valid_i && valid_q && (cell_tower_i == tower_q) && (cell_copy_i == copy_q)
      }};
    end
  end

  always_ff @(posedge clk_i) begin
    tower_q <= cell_tower_i;
    copy_q  <= cell_copy_i;
    read_q  <= read;
    delta_q <= cell_delta_i;
  end

  // Add, with the previous cell's sum forwarded
  tower_mom_t last_q;
  tower_mom_t sum;
  logic [MomW-1:0] last_bits;
  logic [MomW-1:0] read_bits;
  logic [MomW-1:0] base;
  logic [MomW-1:0] delta_bits;
  logic [MomW-1:0] sum_bits;

  assign last_bits  = last_q;
  assign read_bits  = read_q;
  assign delta_bits = delta_q;

  for (genvar b = 0; b < MomW; b++) begin : g_base
    assign base[b] = forward_q[b/ForwardSliceW] ? last_bits[b] : read_bits[b];
  end

  // Fields from the low end of the word: e_timed, e, s2, s1 and s0
  localparam int unsigned NumFields = 5;
  localparam int unsigned SegW = 12;

  function automatic int unsigned field_width(input int unsigned field);
    case (field)
      0, 1: return TowEW;
      2: return TowS2W;
      3: return TowS1W;
      default: return TowS0W;
    endcase
  endfunction

  function automatic int unsigned field_lo(input int unsigned field);
    int unsigned lo;
    lo = 0;
    for (int unsigned f = 0; f < field; f++) lo += field_width(f);
    return lo;
  endfunction

  // Each field adds in segments of SegW bits, every upper segment for both carries in. The
  // carry into a segment picks its sum and follows from the two carries out of the segment
  // below through one AND-OR, so the picks of a field come one gate apart. The segment sums
  // are kept, because synthesis otherwise joins them into one ripple carry across the field.
  for (genvar f = 0; f < NumFields; f++) begin : g_field
    localparam int unsigned Lo = field_lo(f);
    localparam int unsigned Width = field_width(f);
    localparam int unsigned NumSegs = (Width + SegW - 1) / SegW;

    logic [NumSegs-2:0] seg_zero;
    logic [NumSegs-2:0] seg_one;
    (* keep *)logic [NumSegs-1:0] seg_in;

    assign seg_in[0] = 1'b0;

    for (genvar g = 1; g < NumSegs; g++) begin : g_chain
      assign seg_in[g] = seg_zero[g-1] | (seg_one[g-1] & seg_in[g-1]);
    end

    for (genvar g = 0; g < NumSegs; g++) begin : g_seg
      localparam int unsigned SegLo = Lo + g * SegW;
      localparam int unsigned SegWidth = (g == NumSegs - 1) ? Width - g * SegW : SegW;
      localparam int unsigned OutW = (g == NumSegs - 1) ? SegWidth : SegWidth + 1;

      (* keep *) logic [OutW-1:0] plain;

      assign plain = OutW'(base[SegLo+:SegWidth]) + OutW'(delta_bits[SegLo+:SegWidth]);

      if (g == 0) begin : g_low
        assign sum_bits[SegLo+:SegWidth] = plain[SegWidth-1:0];
        assign seg_zero[g] = plain[SegWidth];
        assign seg_one[g] = plain[SegWidth];
      end else begin : g_high
        (* keep *) logic [OutW-1:0] plus;

        assign plus = OutW'(base[SegLo+:SegWidth]) + OutW'(delta_bits[SegLo+:SegWidth]) + OutW'(1);
        assign sum_bits[SegLo+:SegWidth] = seg_in[g] ? plus[SegWidth-1:0] : plain[SegWidth-1:0];

        if (g < NumSegs - 1) begin : g_carry
          assign seg_zero[g] = plain[SegWidth];
          assign seg_one[g]  = plus[SegWidth];
        end
      end
    end
  end

  assign sum = sum_bits;

  // The sum is registered twice. The copy that is written to the towers drives 33 loads, and
  // the forward copy keeps that load off the add.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) write_valid_q <= 1'b0;
    else write_valid_q <= valid_q;
  end

  always_ff @(posedge clk_i) begin
    last_q <= sum;
    write_sum_q <= sum;
    write_tower_q <= tower_q;
    write_copy_q <= copy_q;
  end

  // Write
  logic [1:0][TowersPerLane-1:0] hit;

  for (genvar p = 0; p < 2; p++) begin : g_copy
    for (genvar t = 0; t < TowersPerLane; t++) begin : g_tower
      assign hit[p][t] = write_valid_q && (write_copy_q == p) && (write_tower_q == t);

      always_ff @(posedge clk_i) begin
        if (hit[p][t]) mom_q[p][t] <= write_sum_q;
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) touched_q[p][t] <= 1'b0;
        else if (hit[p][t]) touched_q[p][t] <= 1'b1;
        else if (clear_i && (clear_copy_i == p)) touched_q[p][t] <= 1'b0;
      end
    end
  end

  // The touched bits include the tower being written, so the read-out select of the row group
  // that starts in the write cycle of a crossing's last cell already sees it. Its sum is in
  // place by the data stage.
  assign mom_o = mom_q;
  assign touched_o = touched_q | hit;
  assign write_o = write_valid_q;
  assign write_copy_o = write_copy_q;

`ifndef SYNTHESIS
  // Without forwarding the tower must not have changed since it was read, counting the sum
  // in the write stage as written. A forwarded sum is the one in the write stage for the
  // same tower, and a sum read around the write stage is in the tower a cycle later.
  tower_mom_t stored;
  tower_mom_t current;

  assign stored  = touched_q[copy_q][tower_q] ? mom_q[copy_q][tower_q] : '0;
  assign current = hit[copy_q][tower_q] ? write_sum_q : stored;

  `TSK_ASSERT(a_read_current, valid_q && !forward_q[0] |-> read_q == current)
  `TSK_ASSERT(a_forward_current, forward_q[0] |-> hit[copy_q][tower_q] && (last_q == write_sum_q))
  `TSK_ASSERT(a_bypass_current, cell_valid_i && bypass |=> forward_q[0] || (read_q == stored))
`endif
  // A copy is never cleared while a cell of it is in the add or the write stage
  `TSK_ASSERT_NEVER(a_clear_add, valid_q && clear_i && (clear_copy_i == copy_q))
  `TSK_ASSERT_NEVER(a_clear_write, write_valid_q && clear_i && (clear_copy_i == write_copy_q))
  `TSK_COVER(c_forward, forward_q[0])
  `TSK_COVER(c_bypass, cell_valid_i && bypass)

  `TSK_ASSERT_ELAB(a_fields, field_lo(NumFields) == MomW && TowEW > SegW)

endmodule
