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

  `TSK_ASSERT(a_read_current, valid_q && !forward_q |-> read_q == current)
  `TSK_ASSERT(a_forward_current, forward_q |-> hit[copy_q][tower_q] && (last_q == write_sum_q))
  `TSK_ASSERT(a_bypass_current, cell_valid_i && bypass |=> forward_q || (read_q == stored))
`endif
  // A copy is never cleared while a cell of it is in the add or the write stage
  `TSK_ASSERT_NEVER(a_clear_add, valid_q && clear_i && (clear_copy_i == copy_q))
  `TSK_ASSERT_NEVER(a_clear_write, write_valid_q && clear_i && (clear_copy_i == write_copy_q))
  `TSK_COVER(c_forward, forward_q)
  `TSK_COVER(c_bypass, cell_valid_i && bypass)

endmodule
