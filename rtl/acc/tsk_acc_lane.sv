// Tower moments of one lane, two copies of 16 towers
//
// A cell reads its tower in the first stage and writes the sum at the end of the second, so
// the only hazard is a cell that hits the tower of the cell just before it, and that one
// takes the sum from the last-write register instead. A tower whose touched bit is clear
// reads as zero, which lets a crossing start its copy with a single clear of those bits.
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

  // Read
  logic clearing;
  tower_mom_t read;

  assign clearing = clear_i && (clear_copy_i == cell_copy_i);
  assign read = (touched_q[cell_copy_i][cell_tower_i] && !clearing) ?
      mom_q[cell_copy_i][cell_tower_i] : '0;

  logic valid_q;
  logic forward_q;
  logic [TowerIdxW-1:0] tower_q;
  logic copy_q;
  tower_mom_t read_q;
  tower_mom_t delta_q;

  // The cell now in the add stage is the last write when this one gets there, so the
  // forward decision is registered here and stays off the adder path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      forward_q <= 1'b0;
    end else begin
      valid_q   <= cell_valid_i;
      forward_q <= cell_valid_i && valid_q && (cell_tower_i == tower_q) && (cell_copy_i == copy_q);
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
  tower_mom_t base;
  tower_mom_t sum;

  assign base = forward_q ? last_q : read_q;

  assign sum.s0 = base.s0 + delta_q.s0;
  assign sum.s1 = base.s1 + delta_q.s1;
  assign sum.s2 = base.s2 + delta_q.s2;
  assign sum.e = base.e + delta_q.e;
  assign sum.e_timed = base.e_timed + delta_q.e_timed;

  always_ff @(posedge clk_i) begin
    last_q <= sum;
  end

  // Write
  for (genvar p = 0; p < 2; p++) begin : g_copy
    for (genvar t = 0; t < TowersPerLane; t++) begin : g_tower
      logic hit;

      assign hit = valid_q && (copy_q == p) && (tower_q == t);

      always_ff @(posedge clk_i) begin
        if (hit) mom_q[p][t] <= sum;
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) touched_q[p][t] <= 1'b0;
        else if (hit) touched_q[p][t] <= 1'b1;
        else if (clear_i && (clear_copy_i == p)) touched_q[p][t] <= 1'b0;
      end
    end
  end

  assign mom_o = mom_q;
  assign touched_o = touched_q;
  assign write_o = valid_q;
  assign write_copy_o = copy_q;

`ifndef SYNTHESIS
  // Without forwarding the tower must not have changed since it was read, and a forwarded
  // sum is what the last write left in the tower
  tower_mom_t stored;

  assign stored = touched_q[copy_q][tower_q] ? mom_q[copy_q][tower_q] : '0;

  `TSK_ASSERT(a_read_current, valid_q && !forward_q |-> read_q == stored)
  `TSK_ASSERT(a_forward_current, forward_q |-> last_q == stored)
`endif
  `TSK_ASSERT_NEVER(a_clear_write, valid_q && clear_i && (clear_copy_i == copy_q))
  `TSK_COVER(c_forward, forward_q)

endmodule
