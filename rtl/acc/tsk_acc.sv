// Tower accumulator, 36 lane banks and the moment read-out
//
// Each lane bank adds one cell per cycle into its tower, in one of two copies chosen by the
// crossing's sequence parity, so crossing N is read out while N+1 accumulates. The start of
// a crossing clears the touched bits of its copy. After the crossing's last slot, eight beats
// of three rows are read out through registered per-tower selects and an AND-OR tree.
module tsk_acc
  import tsk_pkg::*;
#(
    // Lanes built, fewer only in the reduced-size layout build
    parameter int unsigned BuiltLanes = NumLanes
) (
    input logic clk_i,
    // Lint takes the assertions' disable iff for a synchronous use of the reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input wcell_t [NumSlices-1:0] wcell_i,
    input logic                   wcell_start_i,
    input ctx_t                   wcell_ctx_i,

    output logic            mom_valid_o,
    output logic      [2:0] mom_group_o,
    output mom_rows_t       mom_rows_o,
    output ctx_t            mom_ctx_o
);

  `include "tsk_assert.svh"

  localparam int unsigned LastSlot = CyclesPerCrossing - 1;
  localparam int unsigned GroupW = $clog2(NumRowGroups);

  // Slot of the crossing at the input
  logic [3:0] slot_q;
  logic run_q;
  ctx_t crossing_ctx_q;
  logic crossing_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      run_q  <= 1'b0;
    end else if (wcell_start_i) begin
      slot_q <= 4'd1;
      run_q  <= 1'b1;
    end else if (run_q) begin
      slot_q <= slot_q + 4'd1;
      run_q  <= slot_q != 4'(LastSlot);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wcell_start_i) crossing_ctx_q <= wcell_ctx_i;
  end

  assign crossing_end = run_q && (slot_q == 4'(LastSlot));

  // Cell contributions
  tower_mom_t [NumSlices-1:0] delta;

  for (genvar s = 0; s < NumSlices; s++) begin : g_delta
    assign delta[s] = '{
            s0: TowS0W'(wcell_i[s].w),
            s1: {{(TowS1W - WtW) {wcell_i[s].wt[WtW-1]}}, wcell_i[s].wt},
            s2: TowS2W'(wcell_i[s].wt2),
            e: TowEW'(wcell_i[s].energy),
            e_timed: wcell_i[s].timed ? TowEW'(wcell_i[s].energy) : '0
        };
  end

  // Lane banks
  tower_mom_t [1:0][TowersPerLane-1:0] lane_mom[NumLanes];
  logic [1:0][TowersPerLane-1:0] lane_touched[NumLanes];
  logic [NumLanes-1:0] lane_write;
  logic [NumLanes-1:0] lane_write_copy;

  `TSK_ASSERT_ELAB(a_built_lanes, BuiltLanes >= 1 && BuiltLanes <= NumLanes)

  for (genvar l = 0; l < BuiltLanes; l++) begin : g_lane
    localparam int unsigned Slice = l / 2;
    localparam bit Odd = (l % 2) == 1;

    tsk_acc_lane u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cell_valid_i(wcell_i[Slice].valid && (wcell_i[Slice].lane_odd == Odd)),
        .cell_tower_i(wcell_i[Slice].tower),
        .cell_copy_i (wcell_i[Slice].seq_par),
        .cell_delta_i(delta[Slice]),
        .clear_i     (wcell_start_i),
        .clear_copy_i(wcell_ctx_i.seq[0]),
        .mom_o       (lane_mom[l]),
        .touched_o   (lane_touched[l]),
        .write_o     (lane_write[l]),
        .write_copy_o(lane_write_copy[l])
    );
  end

  // A lane left out reads as never touched, so the read-out never selects it
  for (genvar l = BuiltLanes; l < NumLanes; l++) begin : g_absent_lane
    assign lane_mom[l] = '0;
    assign lane_touched[l] = '0;
    assign lane_write[l] = 1'b0;
    assign lane_write_copy[l] = 1'b0;
  end

  // Read-out select stage, one beat per row group
  logic select_valid_q;
  logic [GroupW-1:0] select_group_q;
  logic select_copy_q;
  ctx_t select_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= 1'b0;
      select_group_q <= '0;
    end else if (crossing_end) begin
      select_valid_q <= 1'b1;
      select_group_q <= '0;
    end else if (select_valid_q) begin
      select_valid_q <= select_group_q != GroupW'(NumRowGroups - 1);
      select_group_q <= select_group_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (crossing_end) begin
      select_copy_q <= crossing_ctx_q.seq[0];
      select_ctx_q  <= crossing_ctx_q;
    end
  end

  logic [1:0][NumRowGroups-1:0] group_enable;

  for (genvar p = 0; p < 2; p++) begin : g_enable
    for (genvar g = 0; g < NumRowGroups; g++) begin : g_group
      assign group_enable[p][g] = select_valid_q && (select_copy_q == p) && (select_group_q == g);
    end
  end

  // One select flop per tower and copy, set for the touched towers of the beat's rows
  logic [1:0][TowersPerLane-1:0] select_q[NumLanes];

  for (genvar l = 0; l < NumLanes; l++) begin : g_select_lane
    for (genvar t = 0; t < TowersPerLane; t++) begin : g_select_tower
      localparam int unsigned Row = lane_first_row(l) + t / 4;
      localparam int unsigned Group = Row / RowsPerGroup;

      for (genvar p = 0; p < 2; p++) begin : g_select_copy
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) select_q[l][p][t] <= 1'b0;
          else select_q[l][p][t] <= group_enable[p][Group] && lane_touched[l][p][t];
        end
      end
    end
  end

  // Data stage control
  logic data_valid_q;
  logic [GroupW-1:0] data_group_q;
  ctx_t data_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) data_valid_q <= 1'b0;
    else data_valid_q <= select_valid_q;
  end

  always_ff @(posedge clk_i) begin
    data_group_q <= select_group_q;
    data_ctx_q   <= select_ctx_q;
  end

  // Read-out data stage, at most one select of the 16 candidates of a position is set
  mom_rows_t rows;

  for (genvar i = 0; i < RowsPerGroup; i++) begin : g_row
    for (genvar c = 0; c < NumCols; c++) begin : g_col
      tower_mom_t [NumRowGroups-1:0][1:0] candidate;
      logic [NumRowGroups-1:0][1:0] picked;

      for (genvar g = 0; g < NumRowGroups; g++) begin : g_group
        localparam int unsigned Row = RowsPerGroup * g + i;
        localparam int unsigned Lane = tower_lane(Row, c);
        localparam int unsigned Tower = (Row % 4) * 4 + c % 4;

        for (genvar p = 0; p < 2; p++) begin : g_copy
          assign picked[g][p] = select_q[Lane][p][Tower];
          assign candidate[g][p] = picked[g][p] ? lane_mom[Lane][p][Tower] : '0;
        end
      end

      always_comb begin
        rows[i][c] = '0;
        for (int unsigned g = 0; g < NumRowGroups; g++) begin
          rows[i][c] = rows[i][c] | candidate[g][0] | candidate[g][1];
        end
      end

      `TSK_ASSERT(a_one_pick, $onehot0(picked))
    end
  end

  // Output register
  logic mom_valid_q;
  logic [GroupW-1:0] mom_group_q;
  mom_rows_t mom_rows_q;
  ctx_t mom_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mom_valid_q <= 1'b0;
    else mom_valid_q <= data_valid_q;
  end

  always_ff @(posedge clk_i) begin
    mom_group_q <= data_group_q;
    mom_rows_q  <= rows;
    mom_ctx_q   <= data_ctx_q;
  end

  assign mom_valid_o = mom_valid_q;
  assign mom_group_o = mom_group_q;
  assign mom_rows_o  = mom_rows_q;
  assign mom_ctx_o   = mom_ctx_q;

`ifndef SYNTHESIS
  // Slot schedule
  logic [3:0] slot;
  logic in_crossing;
  logic crossing_parity;

  assign slot = wcell_start_i ? '0 : slot_q;
  assign in_crossing = wcell_start_i || run_q;
  assign crossing_parity = wcell_start_i ? wcell_ctx_i.seq[0] : crossing_ctx_q.seq[0];

  `TSK_ASSERT_NEVER(a_start_spacing, wcell_start_i && run_q)

  for (genvar s = 0; s < NumSlices; s++) begin : g_check
    `TSK_ASSERT(a_slot, wcell_i[s].valid |-> in_crossing && (slot < 4'(CellSlots)))
    `TSK_ASSERT(a_lane, wcell_i[s].valid |-> wcell_i[s].lane_odd == (slot >= 4'(CellsPerFrame)))
    `TSK_ASSERT(a_parity, wcell_i[s].valid |-> wcell_i[s].seq_par == crossing_parity)
  end

  // A copy under read-out is neither written nor cleared. Only the crossing's last cell may
  // still be written in the first select cycle, whose select sees it through touched_o.
  logic [1:0] copy_written;

  always_comb begin
    copy_written = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (lane_write[l]) copy_written[lane_write_copy[l]] = 1'b1;
    end
  end

  `TSK_ASSERT_NEVER(a_select_write,
                    select_valid_q && (select_group_q != '0) && copy_written[select_copy_q])
  `TSK_ASSERT_NEVER(a_data_write, data_valid_q && copy_written[select_copy_q])
  `TSK_ASSERT_NEVER(
      a_select_clear,
      (select_valid_q || data_valid_q) && wcell_start_i && (wcell_ctx_i.seq[0] == select_copy_q))

  // Beats of a read-out come in consecutive cycles
  logic [GroupW-1:0] beat_next;
  logic beat_more;

  assign beat_next = mom_group_q + 1'b1;
  assign beat_more = mom_valid_q && (mom_group_q != GroupW'(NumRowGroups - 1));

  `TSK_ASSERT(a_beats, beat_more |=> mom_valid_q && (mom_group_q == $past(beat_next)))
  `TSK_COVER(c_back_to_back, wcell_start_i && select_valid_q)
`endif

endmodule
