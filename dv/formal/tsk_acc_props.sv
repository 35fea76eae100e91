// Tower accumulator copies of every lane bank, the properties of tsk_acc.sby for simulation
module tsk_acc_props
  import tsk_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input wcell_t     [NumSlices-1:0]                    wcell_i,
    input logic                                          wcell_start_i,
    input ctx_t                                          wcell_ctx_i,
    input tower_mom_t [          1:0][TowersPerLane-1:0] lane_mom       [NumLanes],
    input logic       [          1:0][TowersPerLane-1:0] lane_touched   [NumLanes],
    input logic       [ NumLanes-1:0]                    lane_write,
    input logic       [ NumLanes-1:0]                    lane_write_copy
);

  localparam int unsigned LastSlot = CyclesPerCrossing - 1;
  localparam logic [4:0] AgeMax = 5'd31;

  // Slot of the crossing at the input
  logic [4:0] slot_q;
  logic [4:0] slot;
  logic parity_q;
  logic parity;

  assign slot   = wcell_start_i ? '0 : slot_q;
  assign parity = wcell_start_i ? wcell_ctx_i.seq[0] : parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) parity_q <= 1'b0;
    else parity_q <= parity;
  end

  tsk_formal_counter #(
      .Width     (5),
      .ResetValue(AgeMax),
      .LoadValue (5'd1),
      .Limit     (AgeMax)
  ) u_slot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (wcell_start_i),
      .count_o(slot_q)
  );

  // Sequential reference: every tower's sums over the cells of each copy's last crossing
  tower_mom_t [1:0][TowersPerLane-1:0] ref_q[NumLanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int lane = 0; lane < NumLanes; lane++) ref_q[lane] <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        wcell_t in_cell;
        tower_mom_t sum;

        in_cell = wcell_i[lane/2];
        sum = ref_q[lane][parity][in_cell.tower];
        if (wcell_start_i) begin
          ref_q[lane][parity] <= '0;
          sum = '0;
        end
        if (in_cell.valid && in_cell.lane_odd == lane[0]) begin
          sum.s0 += TowS0W'(in_cell.w);
          sum.s1 += TowS1W'(in_cell.wt);
          sum.s2 += TowS2W'(in_cell.wt2);
          sum.e += TowEW'(in_cell.energy);
          sum.e_timed += in_cell.timed ? TowEW'(in_cell.energy) : '0;
          ref_q[lane][parity][in_cell.tower] <= sum;
        end
      end
    end
  end

  // The crossing that ended last is read out from the cycle after its slot 10 for nine cycles.
  // Its selects take the touched bits in the first eight, and the data stage reads the sums in
  // the last eight.
  logic [4:0] read_age_q;
  logic read_parity_q;
  logic reading;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_parity_q <= 1'b0;
    else if (slot == 5'(LastSlot)) read_parity_q <= parity;
  end

  tsk_formal_counter #(
      .Width     (5),
      .ResetValue(AgeMax),
      .LoadValue (5'd1),
      .Limit     (AgeMax)
  ) u_read_age (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (slot == 5'(LastSlot)),
      .count_o(read_age_q)
  );

  assign reading = read_age_q >= 5'd2 && read_age_q <= 5'(NumRowGroups + 1);

  // The readout checks below hold only while reading is high, so a slot count that never
  // reaches slot 10 would pass them all. We check that every start opens the eight-cycle
  // window of data reads on time and that no cell comes outside slots 0 to 9 of a crossing.
  a_read_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wcell_start_i |-> ##(CyclesPerCrossing + 1) reading [* NumRowGroups] ##1 !reading)
  else $error("[%m] assertion %s failed", "a_read_window");

  // Touched bits of the cycle before, as the read-out selects took them
  logic [1:0][TowersPerLane-1:0] touched_prev_q[NumLanes];

  always_ff @(posedge clk_i) touched_prev_q <= lane_touched;

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    a_cell_in_crossing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wcell_i[slice].valid |-> slot < 5'(CellSlots))
    else $error("[%m] assertion %s failed", "a_cell_in_crossing");
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    // The copy under readout is not written
    a_read_copy_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        reading |-> !(lane_write[lane] && lane_write_copy[lane] == read_parity_q))
    else $error("[%m] assertion %s failed", "a_read_copy_kept");

    // A tower reads as the sum of its own crossing's cells, and zero when untouched
    for (genvar tower = 0; tower < TowersPerLane; tower++) begin : g_tower
      tower_mom_t seen;

      assign seen = touched_prev_q[lane][read_parity_q][tower] ?
          lane_mom[lane][read_parity_q][tower] : '0;

      a_read_sum :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          reading |-> seen == ref_q[lane][read_parity_q][tower])
      else $error("[%m] assertion %s failed", "a_read_sum");
    end
  end

endmodule

bind tsk_acc tsk_acc_props u_formal_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .wcell_i        (wcell_i),
    .wcell_start_i  (wcell_start_i),
    .wcell_ctx_i    (wcell_ctx_i),
    .lane_mom       (lane_mom),
    .lane_touched   (lane_touched),
    .lane_write     (lane_write),
    .lane_write_copy(lane_write_copy)
);
