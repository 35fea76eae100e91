// Lane receiver deskew on every lane, the properties of tsk_rx.sby for simulation
module tsk_rx_props
  import tsk_pkg::*;
  import tsk_rx_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic        [ NumLanes-1:0]       lane_valid_i,
    input logic        [ NumLanes-1:0]       lane_sof_i,
    input logic        [ NumLanes-1:0][31:0] lane_data_i,
    input logic                              lane_reset_i,
    input logic                              launch_i,
    input ctx_t                              ctx_i,
    input slice_cell_t [NumSlices-1:0]       cell_o,
    input logic                              cell_start_o,
    input ctx_t                              cell_ctx_o,
    input logic                              et_valid_o,
    input logic        [          2:0]       et_group_o,
    input et_rows_t                          et_rows_o,
    input logic                              err_valid_o,
    input ctx_t                              err_ctx_o,
    input lane_err_t   [ NumLanes-1:0]       err_o
);

  localparam int Next = 0;
  localparam int Cur = 1;
  localparam int Prev = 2;
  localparam int Old = 3;
  localparam logic [4:0] AgeMax = 5'd31;
  localparam int unsigned FirstRecord = EnergyWords + 1;

  // Crossings of the launch schedule
  typedef struct packed {
    logic launched;
    logic live;
    logic [4:0] age;
    xing_t xing;
    seq_t seq;
  } crossing_t;

  // What one lane has charged to one crossing
  typedef struct packed {
    logic live;
    logic skip;
    logic complete;
    logic twice;
    logic [CountW-1:0] count;
    logic [WordsPerFrame-1:1][31:0] words;
    logic bad_count;
    logic bad_length;
    logic bad_xing;
    logic bad_window;
    logic late_next;
    logic late_zero;
  } charge_t;

  // Frame open on one lane
  typedef struct packed {
    logic open;
    logic [1:0] open_role;
    logic [WordCountW-1:0] words;
    logic [CountW-1:0] count;
    logic [WordsPerFrame-1:1][31:0] data;
    logic done;
    logic [1:0] done_role;
  } frame_t;

  crossing_t [3:0] xing_q, xing_d;
  charge_t [NumLanes-1:0][3:0] charge_q, charge_d;
  frame_t [NumLanes-1:0] frame_q, frame_d;
  logic read;
  crossing_t read_xing;
  charge_t [NumLanes-1:0] read_charge;

  always_comb begin
    int read_role;

    xing_d = xing_q;
    charge_d = charge_q;
    frame_d = frame_q;
    read = 1'b0;
    read_role = 0;
    read_xing = '0;
    read_charge = '0;

    // Launch
    if (launch_i) begin
      xing_d[Old]  = xing_q[Prev];
      xing_d[Prev] = xing_q[Cur];
      xing_d[Cur]  = '{launched: 1'b1, live: 1'b1, age: '0, xing: ctx_i.xing, seq: ctx_i.seq};
      for (int lane = 0; lane < NumLanes; lane++) begin
        charge_d[lane][Old] = charge_q[lane][Prev];
        charge_d[lane][Prev] = charge_q[lane][Cur];
        charge_d[lane][Cur] = charge_q[lane][Next];
        charge_d[lane][Cur].live = 1'b1;
        charge_d[lane][Cur].bad_xing = ctx_i.xing == '0 ? charge_q[lane][Next].late_zero :
            charge_q[lane][Next].late_next;
        charge_d[lane][Next] = '0;
        if (frame_q[lane].open_role >= 2'(Prev)) frame_d[lane].open = 1'b0;
        if (frame_q[lane].done_role >= 2'(Prev)) frame_d[lane].done = 1'b0;
        frame_d[lane].open_role = frame_q[lane].open_role + 2'd1;
        frame_d[lane].done_role = frame_q[lane].done_role + 2'd1;
      end
    end

    // Readout at cycle 19 after the launch
    for (int role = Cur; role <= Prev; role++) begin
      if (xing_d[role].live && xing_d[role].age == 5'(ReadoutCycle)) begin
        read = 1'b1;
        read_role = role;
      end
    end
    if (read) begin
      read_xing = xing_d[read_role];
      xing_d[read_role].live = 1'b0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        read_charge[lane] = charge_d[lane][read_role];
        charge_d[lane][read_role].live = 1'b0;
        if (frame_d[lane].open_role == 2'(read_role)) frame_d[lane].open = 1'b0;
        if (frame_d[lane].done_role == 2'(read_role)) frame_d[lane].done = 1'b0;
      end
    end

    // No launch one crossing after the last one drops what its late headers charged
    if (!launch_i && xing_d[Cur].launched && xing_d[Cur].age == 5'(CyclesPerCrossing)) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        charge_d[lane][Next] = '0;
        if (frame_d[lane].open_role == 2'(Next)) frame_d[lane].open = 1'b0;
      end
    end

    // A lane reset cuts every frame without a trace, which the proof leaves out, so the
    // crossings in flight go unchecked
    if (lane_reset_i) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        frame_d[lane].open = 1'b0;
        frame_d[lane].done = 1'b0;
        for (int role = Next; role <= Prev; role++) charge_d[lane][role].skip = 1'b1;
      end
    end

    // Lane words
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic [31:0] data;
      data = lane_data_i[lane];
      if (lane_valid_i[lane] && lane_sof_i[lane]) begin
        if (frame_d[lane].open) charge_d[lane][frame_d[lane].open_role].bad_length = 1'b1;
        frame_d[lane].open = 1'b0;
        frame_d[lane].done = 1'b0;
        if (xing_d[Cur].live && xing_d[Cur].age <= 5'(MaxSkew)) begin
          frame_d[lane].open = 1'b1;
          frame_d[lane].open_role = 2'(Cur);
          charge_d[lane][Cur].bad_count |= data[XingW+:CountW] > CountW'(CellsPerFrame);
          charge_d[lane][Cur].bad_xing |= data[XingW-1:0] != xing_d[Cur].xing;
        end else if (xing_d[Cur].live && xing_d[Cur].age < 5'(CyclesPerCrossing)) begin
          frame_d[lane].open = 1'b1;
          frame_d[lane].open_role = 2'(Next);
          charge_d[lane][Next].live = 1'b1;
          charge_d[lane][Next].bad_window = 1'b1;
          charge_d[lane][Next].bad_count |= data[XingW+:CountW] > CountW'(CellsPerFrame);
          charge_d[lane][Next].late_next |= data[XingW-1:0] != xing_d[Cur].xing + 1'b1;
          charge_d[lane][Next].late_zero |= data[XingW-1:0] != '0;
        end
        frame_d[lane].words = WordCountW'(1);
        frame_d[lane].count = data[XingW+:CountW];
      end else if (lane_valid_i[lane]) begin
        if (frame_d[lane].open) begin
          frame_d[lane].data[frame_d[lane].words] = data;
          if (frame_d[lane].words == WordCountW'(WordsPerFrame - 1)) begin
            charge_d[lane][frame_d[lane].open_role].twice |=
                charge_d[lane][frame_d[lane].open_role].complete;
            charge_d[lane][frame_d[lane].open_role].complete = 1'b1;
            charge_d[lane][frame_d[lane].open_role].count = frame_d[lane].count;
            charge_d[lane][frame_d[lane].open_role].words = frame_d[lane].data;
            frame_d[lane].open = 1'b0;
            frame_d[lane].done = 1'b1;
            frame_d[lane].done_role = frame_d[lane].open_role;
          end else begin
            frame_d[lane].words = frame_d[lane].words + 1'b1;
          end
        end else if (frame_d[lane].done) begin
          charge_d[lane][frame_d[lane].done_role].bad_length = 1'b1;
        end
      end
    end
  end

  // What the readout must show, from the cycle after the readout
  logic result_q;
  logic shown_q;
  logic [3:0] result_age_q;
  crossing_t result_xing_q;
  charge_t [NumLanes-1:0] result_q_charge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xing_q <= '0;
      for (int role = Cur; role <= Old; role++) xing_q[role].age <= AgeMax;
      charge_q <= '0;
      frame_q <= '0;
      result_q <= 1'b0;
      shown_q <= 1'b0;
      result_xing_q <= '0;
      result_q_charge <= '0;
    end else begin
      xing_q <= xing_d;
      for (int role = Cur; role <= Old; role++) begin
        if (xing_d[role].age != AgeMax) xing_q[role].age <= xing_d[role].age + 1'b1;
      end
      charge_q <= charge_d;
      frame_q  <= frame_d;
      result_q <= read;
      if (read) begin
        shown_q <= 1'b1;
        result_xing_q <= read_xing;
        result_q_charge <= read_charge;
      end
    end
  end

  tsk_formal_counter #(
      .Width(4)
  ) u_result_age (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (read),
      .count_o(result_age_q)
  );

  // Every launched crossing is read out once, 20 cycles after its launch, with its context
  a_readout_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o == result_q)
  else $error("[%m] assertion %s failed", "a_readout_once");

  a_readout_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cell_start_o == result_q)
  else $error("[%m] assertion %s failed", "a_readout_start");

  a_readout_ctx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_o |-> err_ctx_o.seq == result_xing_q.seq && err_ctx_o.xing == result_xing_q.xing)
  else $error("[%m] assertion %s failed", "a_readout_ctx");

  a_readout_et_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_o |-> et_valid_o && et_group_o == '0 ##1 et_valid_o && et_group_o == 3'd1)
  else $error("[%m] assertion %s failed", "a_readout_et_beats");

  a_et_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      et_valid_o == (shown_q && result_age_q < 4'(NumRowGroups)) &&
      (!et_valid_o || et_group_o == 3'(result_age_q)))
  else $error("[%m] assertion %s failed", "a_et_beats");

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    localparam int unsigned Slice = lane / 2;
    localparam int unsigned FirstStep = (lane % 2) * CellsPerFrame;

    charge_t result;
    logic checked;
    logic masked;
    logic [TowersPerLane-1:0][TowerEtW-1:0] towers;
    logic [3:0] step;
    logic in_steps;

    assign result = result_q_charge[lane];
    assign checked = shown_q && !result.skip;
    assign masked = cell_ctx_o.lane_mask[lane];
    assign towers = {
      result.words[5], result.words[4], result.words[3], result.words[2], result.words[1]
    };
    assign step = result_age_q - 4'(FirstStep);
    assign in_steps = result_age_q >= 4'(FirstStep) && result_age_q < 4'(FirstStep + CellsPerFrame);

    // Error kinds 1 to 5 from the frames charged to the crossing, and a CRC error only on a
    // complete frame
    a_err_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        err_valid_o && checked |-> err_o[lane][ErrCount] == result.bad_count)
    else $error("[%m] assertion %s failed", "a_err_count");

    a_err_length :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        err_valid_o && checked |-> err_o[lane][ErrLength] == result.bad_length)
    else $error("[%m] assertion %s failed", "a_err_length");

    a_err_xing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        err_valid_o && checked |-> err_o[lane][ErrXing] == result.bad_xing)
    else $error("[%m] assertion %s failed", "a_err_xing");

    a_err_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        err_valid_o && checked |-> err_o[lane][ErrWindow] == result.bad_window)
    else $error("[%m] assertion %s failed", "a_err_window");

    a_err_missing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        err_valid_o && checked |-> err_o[lane][ErrMissing] == !result.complete)
    else $error("[%m] assertion %s failed", "a_err_missing");

    a_err_crc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        err_valid_o && checked && err_o[lane][ErrCrc] |-> result.complete)
    else $error("[%m] assertion %s failed", "a_err_crc");

    a_used_good :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        err_valid_o && !masked |-> err_o[lane] == '0)
    else $error("[%m] assertion %s failed", "a_used_good");

    // Most checks of the lane hold only for readouts that the reference checks, so they would
    // all pass if it skipped every crossing. We count the checked readouts, and the test fails
    // at its end when there were none.
    int unsigned checked_count;

    always_ff @(posedge clk_i) begin
      if (rst_ni && err_valid_o && checked) checked_count <= checked_count + 1;
    end

    final begin
      a_lane_checked :
      assert (checked_count != 0)
      else $error("[%m] assertion %s failed", "a_lane_checked");
    end

    // The frame's words in the ET rows and cell slots of its own readout only
    for (genvar tower = 0; tower < TowersPerLane; tower++) begin : g_tower
      localparam int unsigned Row = lane_first_row(lane) + tower / 4;
      localparam int unsigned Col = lane_first_col(lane) + tower % 4;

      a_et :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          shown_q && et_valid_o && et_group_o == 3'(Row / RowsPerGroup) &&
          result_age_q == 4'(Row / RowsPerGroup) && (masked || checked) |->
          et_rows_o[Row%RowsPerGroup][Col] == (masked ? '0 : towers[tower]))
      else $error("[%m] assertion %s failed", "a_et");
    end

    a_cell_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        shown_q && in_steps && (masked || checked) |->
        cell_o[Slice].valid == (!masked && 32'(step) < 32'(result.count)))
    else $error("[%m] assertion %s failed", "a_cell_valid");

    a_cell_record :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        shown_q && in_steps && checked && cell_o[Slice].valid |->
        cell_o[Slice].rec == result.words[FirstRecord+step])
    else $error("[%m] assertion %s failed", "a_cell_record");
  end

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    a_cell_in_readout :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cell_o[slice].valid |-> shown_q && result_age_q < 4'(CellSlots) &&
        cell_o[slice].lane_odd == (result_age_q >= 4'(CellsPerFrame)))
    else $error("[%m] assertion %s failed", "a_cell_in_readout");
  end

  // The reference never charges two complete frames to one crossing
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_once
    for (genvar role = Cur; role <= Old; role++) begin : g_role
      a_one_frame :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !charge_q[lane][role].twice)
      else $error("[%m] assertion %s failed", "a_one_frame");
    end
  end

endmodule

bind tsk_rx tsk_rx_props u_formal_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lane_valid_i(lane_valid_i),
    .lane_sof_i  (lane_sof_i),
    .lane_data_i (lane_data_i),
    .lane_reset_i(lane_reset_i),
    .launch_i    (launch_i),
    .ctx_i       (ctx_i),
    .cell_o      (cell_o),
    .cell_start_o(cell_start_o),
    .cell_ctx_o  (cell_ctx_o),
    .et_valid_o  (et_valid_o),
    .et_group_o  (et_group_o),
    .et_rows_o   (et_rows_o),
    .err_valid_o (err_valid_o),
    .err_ctx_o   (err_ctx_o),
    .err_o       (err_o)
);
