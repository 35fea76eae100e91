// Lane receiver
//
// We keep the crossing phase from the launches and charge every lane frame to a crossing by
// the arrival window of its header, writing it into the deskew slot given by the crossing's
// sequence number modulo 3. Each crossing is read out from all lanes 19 cycles after its
// launch, where the lane health is updated and its event time is formed, and leaves 20 cycles
// after its launch as 11 cell slots, 8 ET row groups and one error event, all starting in the
// same cycle.
module tsk_rx
  import tsk_pkg::*;
  import tsk_rx_pkg::*;
#(
    // Lanes built, fewer only in the reduced-size layout build
    parameter int unsigned BuiltLanes = NumLanes
) (
    input logic clk_i,
    // The assertions sample the reset in their disable condition, so lint sees it used both ways
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic [NumLanes-1:0]       lane_valid_i,
    input logic [NumLanes-1:0]       lane_sof_i,
    input logic [NumLanes-1:0][31:0] lane_data_i,
    input logic                      lane_reset_i,

    input logic                  vtx_valid_i,
    input logic      [XingW-1:0] vtx_crossing_i,
    input logic      [   ZW-1:0] vtx_z_i,
    input logic                  vtx_t_valid_i,
    input vtx_time_t             vtx_t_i,

    input logic                      launch_i,
    input ctx_t                      ctx_i,
    input servo_ctx_t                servo_ctx_i,
    input cfg_t       [         1:0] cfg_i,
    input logic       [RecoverW-1:0] recover_count_i,

    output health_t health_o,
    output logic    health_save_o,
    input  logic    health_load_i,
    input  health_t health_i,

    output lane_mask_t lane_sticky_o,
    output logic       lane_bad_o,

    output logic               vtx_done_o,
    output logic               vtx_taken_o,
    output logic      [ZW-1:0] vtx_taken_z_o,
    output logic               vtx_taken_t_valid_o,
    output vtx_time_t          vtx_taken_t_o,

    output slice_cell_t [NumSlices-1:0] cell_o,
    output logic                        cell_start_o,
    output ctx_t                        cell_ctx_o,
    output servo_ctx_t                  cell_servo_o,
    output event_time_t                 event_time_o,

    output logic           et_valid_o,
    output logic     [2:0] et_group_o,
    output et_rows_t       et_rows_o,
    output ctx_t           et_ctx_o,

    output logic                     err_valid_o,
    output ctx_t                     err_ctx_o,
    output lane_err_t [NumLanes-1:0] err_o
);

  `include "tsk_assert.svh"

  localparam int unsigned PipeLen = ReadStart - 1;

  function automatic logic [SlotW-1:0] slot_inc(input logic [SlotW-1:0] slot);
    return (slot == SlotW'(DeskewSlots - 1)) ? '0 : slot + SlotW'(1);
  endfunction

  function automatic slot_ctx_t slot_ctx_at(input slot_ctx_t [DeskewSlots-1:0] table_q,
                                            input logic [SlotW-1:0] slot);
    slot_ctx_t value;
    value = '0;
    for (int unsigned index = 0; index < DeskewSlots; index++) begin
      if (slot == SlotW'(index)) value = table_q[index];
    end
    return value;
  endfunction

  function automatic logic [DeskewSlots-1:0] slot_onehot(input logic [SlotW-1:0] slot);
    return DeskewSlots'(1) << slot;
  endfunction

  // Crossing phase. The launch cycle is phase 0 and phase_q counts 1 to 10 after it.
  logic active_q;
  logic [PhaseW-1:0] phase_q;
  logic window_end_q;
  xing_t xing_q;
  xing_t next_xing_q;
  logic [SlotW-1:0] slot_q;
  logic bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      phase_q <= '0;
      window_end_q <= 1'b0;
      xing_q <= '0;
      next_xing_q <= '0;
      slot_q <= '0;
      bank_q <= 1'b0;
    end else begin
      window_end_q <= active_q && phase_q == PhaseW'(LastPhase);
      if (launch_i) begin
        active_q <= 1'b1;
        phase_q <= PhaseW'(1);
        xing_q <= ctx_i.xing;
        next_xing_q <= ctx_i.xing + XingW'(1);
        slot_q <= ctx_i.seq_mod3;
        bank_q <= ctx_i.bank;
      end else if (active_q) begin
        if (phase_q == PhaseW'(LastPhase)) active_q <= 1'b0;
        phase_q <= phase_q + PhaseW'(1);
      end
    end
  end

  logic window;
  logic late;
  logic gap;
  logic [SlotW-1:0] cur_slot;
  logic [SlotW-1:0] next_slot;
  xing_t cur_xing;

  // Header windows. Phases 9 and 10 belong to the next crossing, and a cycle after phase 10
  // without a launch starts a gap, which drops what those phases charged to it.
  assign window = launch_i || (active_q && phase_q <= PhaseW'(MaxSkew));
  assign late = !launch_i && active_q && phase_q > PhaseW'(MaxSkew);
  assign gap = window_end_q && !launch_i;
  assign cur_slot = launch_i ? ctx_i.seq_mod3 : slot_q;
  assign next_slot = slot_inc(slot_q);
  assign cur_xing = launch_i ? ctx_i.xing : xing_q;

  // Vertex
  logic [1:0][NumZEdges-1:0][ZW-1:0] z_edge;
  logic zbin_valid;
  logic [SlotW-1:0] zbin_slot;
  logic zbin_taken;
  zbin_t zbin;

  assign z_edge[0] = cfg_i[0].z_edge;
  assign z_edge[1] = cfg_i[1].z_edge;

  tsk_rx_vtx u_vtx (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .vtx_valid_i        (vtx_valid_i),
      .vtx_crossing_i     (vtx_crossing_i),
      .vtx_z_i            (vtx_z_i),
      .vtx_t_valid_i      (vtx_t_valid_i),
      .vtx_t_i            (vtx_t_i),
      .launch_i           (launch_i),
      .active_i           (active_q),
      .xing_i             (cur_xing),
      .window_end_i       (window_end_q),
      .bank_i             (bank_q),
      .slot_i             (slot_q),
      .z_edge_i           (z_edge),
      .vtx_done_o         (vtx_done_o),
      .vtx_taken_o        (vtx_taken_o),
      .vtx_taken_z_o      (vtx_taken_z_o),
      .vtx_taken_t_valid_o(vtx_taken_t_valid_o),
      .vtx_taken_t_o      (vtx_taken_t_o),
      .zbin_valid_o       (zbin_valid),
      .zbin_slot_o        (zbin_slot),
      .zbin_taken_o       (zbin_taken),
      .zbin_o             (zbin)
  );

  // Crossing fields per slot. The vertex time is kept from the end of the window, when
  // slot_q still names the crossing of the window.
  slot_ctx_t [DeskewSlots-1:0] slot_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_ctx_q <= '0;
    end else begin
      if (vtx_done_o) begin
        slot_ctx_q[slot_q].vtx_t_valid <= vtx_taken_t_valid_o;
        slot_ctx_q[slot_q].vtx_t <= vtx_taken_t_o;
      end
      if (zbin_valid) begin
        slot_ctx_q[zbin_slot].vtx_valid <= zbin_taken;
        slot_ctx_q[zbin_slot].zbin <= zbin;
      end
      if (launch_i) begin
        slot_ctx_q[ctx_i.seq_mod3] <= '{
            xing: ctx_i.xing,
            seq: ctx_i.seq,
            seq_mod3: ctx_i.seq_mod3,
            bank: ctx_i.bank,
            first: ctx_i.first,
            snap: ctx_i.snap,
            servo: servo_ctx_i,
            vtx_valid: 1'b0,
            zbin: '0,
            vtx_t_valid: 1'b0,
            vtx_t: '0
        };
      end
    end
  end

  // Readout schedule
  logic [PipeLen-1:0] launch_pipe_q;
  logic [PipeLen-1:0][SlotW-1:0] slot_pipe_q;
  logic read_start;
  logic [SlotW-1:0] read_start_slot;
  logic read_q;
  logic [StepW-1:0] read_step_q;
  logic [SlotW-1:0] read_slot_q;
  logic fill_q;
  logic [StepW-1:0] fill_step_q;
  slot_ctx_t fill_ctx_q;
  logic eval;

  assign read_start = launch_pipe_q[PipeLen-1];
  assign read_start_slot = slot_pipe_q[PipeLen-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_pipe_q <= '0;
      slot_pipe_q <= '0;
      read_q <= 1'b0;
      read_step_q <= '0;
      read_slot_q <= '0;
      fill_q <= 1'b0;
      fill_step_q <= '0;
      health_save_o <= 1'b0;
    end else begin
      launch_pipe_q <= {launch_pipe_q[PipeLen-2:0], launch_i};
      slot_pipe_q   <= {slot_pipe_q[PipeLen-2:0], ctx_i.seq_mod3};

      if (read_start) begin
        read_q <= 1'b1;
        read_step_q <= '0;
        read_slot_q <= read_start_slot;
      end else if (read_q) begin
        if (read_step_q == StepW'(LastSlot)) read_q <= 1'b0;
        read_step_q <= read_step_q + StepW'(1);
      end

      fill_q <= read_q;
      fill_step_q <= read_step_q;
      health_save_o <= read_start && slot_ctx_at(slot_ctx_q, read_start_slot).first;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q && read_step_q == '0) fill_ctx_q <= slot_ctx_at(slot_ctx_q, read_slot_q);
  end

  assign eval = fill_q && fill_step_q == '0;

  // Slots in use, for the assertions of the lanes
  logic [DeskewSlots-1:0] busy_q;
  logic [DeskewSlots-1:0] slot_live;
  logic [DeskewSlots-1:0] launch_slot;
  logic [DeskewSlots-1:0] late_slot;

  assign launch_slot = launch_i ? slot_onehot(ctx_i.seq_mod3) : '0;
  assign late_slot   = late ? slot_onehot(next_slot) : '0;
  assign slot_live   = busy_q | launch_slot | late_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~(eval ? slot_onehot(read_slot_q) : '0)) | launch_slot;
    end
  end

  // Lanes
  lane_err_t [NumLanes-1:0] lane_err;
  logic [NumLanes-1:0][CountW-1:0] lane_count;
  logic [NumLanes-1:0][EnergyBits-1:0] lane_energy;
  logic [NumLanes-1:0][31:0] lane_record;
  logic energy_re;
  logic even_re;
  logic odd_re;
  logic [RecordAddrW-1:0] record_base;
  logic [RecordAddrW-1:0] even_raddr;
  logic [RecordAddrW-1:0] odd_raddr;

  // Even lanes give slots 0 to 4 and odd lanes slots 5 to 9, one record a cycle
  assign energy_re = read_q && read_step_q < StepW'(NumRowGroups);
  assign even_re = read_q && read_step_q < StepW'(CellsPerFrame);
  assign odd_re = read_q && read_step_q >= StepW'(CellsPerFrame) && read_step_q < StepW'(CellSlots);
  assign record_base = {read_slot_q, 2'b00} + RecordAddrW'(read_slot_q);
  assign even_raddr = record_base + read_step_q;
  assign odd_raddr = record_base + read_step_q - StepW'(CellsPerFrame);

  `TSK_ASSERT_ELAB(a_built_lanes, BuiltLanes >= 1 && BuiltLanes <= NumLanes)

  for (genvar lane = 0; lane < BuiltLanes; lane++) begin : g_lane
    tsk_rx_lane u_lane (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .valid_i         (lane_valid_i[lane]),
        .sof_i           (lane_sof_i[lane]),
        .data_i          (lane_data_i[lane]),
        .lane_reset_i    (lane_reset_i),
        .window_i        (window),
        .late_i          (late),
        .slot_i          (cur_slot),
        .next_slot_i     (next_slot),
        .xing_i          (cur_xing),
        .next_xing_i     (next_xing_q),
        .drop_i          (gap),
        .slot_live_i     (slot_live),
        .eval_i          (eval),
        .eval_slot_i     (read_slot_q),
        .eval_xing_zero_i(fill_ctx_q.xing == '0),
        .err_o           (lane_err[lane]),
        .count_o         (lane_count[lane]),
        .energy_re_i     (energy_re),
        .energy_raddr_i  (read_slot_q),
        .energy_o        (lane_energy[lane]),
        .record_re_i     (lane % 2 == 0 ? even_re : odd_re),
        .record_raddr_i  (lane % 2 == 0 ? even_raddr : odd_raddr),
        .record_o        (lane_record[lane])
    );
  end

  // A lane left out sends no records and reports no errors
  for (genvar lane = BuiltLanes; lane < NumLanes; lane++) begin : g_absent_lane
    assign lane_err[lane] = '0;
    assign lane_count[lane] = '0;
    assign lane_energy[lane] = '0;
    assign lane_record[lane] = '0;

    logic unused_lane;
    assign unused_lane = ^{lane_valid_i[lane], lane_sof_i[lane], lane_data_i[lane]};
  end

  // Readout and lane health
  lane_mask_t bad;
  lane_mask_t mask;
  lane_err_t err_any;
  lane_mask_t sticky_q;
  logic [NumLanes-1:0][RecoverW-1:0] recover_q;

  always_comb begin
    err_any = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      bad[lane]  = lane_err[lane] != '0;
      mask[lane] = bad[lane] || sticky_q[lane];
      err_any |= lane_err[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q  <= '0;
      recover_q <= '0;
    end else if (health_load_i) begin
      sticky_q  <= health_i.sticky;
      recover_q <= health_i.count;
    end else if (eval) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (bad[lane]) begin
          sticky_q[lane]  <= 1'b1;
          recover_q[lane] <= '0;
        end else if (sticky_q[lane]) begin
          recover_q[lane] <= recover_q[lane] + RecoverW'(1);
          // A count at or above RECOVER_COUNT clears, so lowering it never strands a lane
          if ({1'b0, recover_q[lane]} + (RecoverW + 1)'(1) >= {1'b0, recover_count_i}) begin
            sticky_q[lane] <= 1'b0;
          end
        end
      end
    end
  end

  assign health_o = '{sticky: sticky_q, count: recover_q};
  assign lane_sticky_o = sticky_q;

  // Event time, from the vertex or T0 of the crossing's bank
  logic time_en;
  logic signed [T0W-1:0] time_offset;
  logic signed [T0W-1:0] t0;
  logic time_from_vtx;
  event_time_t event_time;
  event_time_t event_time_q;

  assign time_en = cfg_i[fill_ctx_q.bank].vtx_time_en;
  assign time_offset = cfg_i[fill_ctx_q.bank].vtx_t_offset;
  assign t0 = cfg_i[fill_ctx_q.bank].t0;
  assign time_from_vtx = time_en && fill_ctx_q.vtx_t_valid;
  assign event_time = time_from_vtx ? EventTimeW'(time_offset) + EventTimeW'(fill_ctx_q.vtx_t) :
      EventTimeW'(t0);

  always_ff @(posedge clk_i) begin
    if (eval) event_time_q <= event_time;
  end

  assign event_time_o = event_time_q;

  // Context and error event
  ctx_t ctx_q;
  servo_ctx_t servo_q;
  lane_mask_t mask_q;
  logic [NumLanes-1:0][CountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      lane_bad_o  <= 1'b0;
    end else begin
      err_valid_o <= eval;
      lane_bad_o  <= eval && bad != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (eval) begin
      ctx_q <= '{
          xing: fill_ctx_q.xing,
          seq: fill_ctx_q.seq,
          seq_mod3: fill_ctx_q.seq_mod3,
          bank: fill_ctx_q.bank,
          first: fill_ctx_q.first,
          snap: fill_ctx_q.snap,
          lane_mask: mask,
          err: err_any,
          vtx_valid: fill_ctx_q.vtx_valid,
          zbin: fill_ctx_q.zbin,
          time_from_vtx: time_from_vtx,
          prev_used: 1'b0
      };
      servo_q <= fill_ctx_q.servo;
      err_o <= lane_err;
      mask_q <= mask;
      count_q <= lane_count;
    end
  end

  assign cell_ctx_o   = ctx_q;
  assign cell_servo_o = servo_q;
  assign et_ctx_o     = ctx_q;
  assign err_ctx_o    = ctx_q;

  // The first slot and row group are filled in the readout cycle itself, so they take the
  // mask and counts straight from the lanes
  lane_mask_t fill_mask;
  logic [NumLanes-1:0][CountW-1:0] fill_count;

  assign fill_mask  = eval ? mask : mask_q;
  assign fill_count = eval ? lane_count : count_q;

  // Cell slots
  slice_cell_t [NumSlices-1:0] cell_d;
  logic [NumSlices-1:0] cell_valid;

  always_comb begin
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      logic odd;
      logic [StepW-1:0] record;
      logic [LaneW-1:0] lane;

      odd = fill_step_q >= StepW'(CellsPerFrame);
      record = odd ? fill_step_q - StepW'(CellsPerFrame) : fill_step_q;
      lane = LaneW'(2 * slice) + LaneW'(odd);

      cell_d[slice] = '0;
      if (fill_q) begin
        cell_d[slice].valid = fill_step_q < StepW'(CellSlots) && !fill_mask[lane] &&
            record < StepW'(fill_count[lane]);
        cell_d[slice].lane_odd = odd && fill_step_q < StepW'(CellSlots);
        cell_d[slice].rec = cell_d[slice].valid ? cell_rec_t'(lane_record[lane]) : '0;
        cell_d[slice].bank = fill_ctx_q.bank;
        cell_d[slice].obank = fill_ctx_q.servo.obank;
        cell_d[slice].mark = fill_ctx_q.servo.mark;
        cell_d[slice].zbin = fill_ctx_q.zbin;
        cell_d[slice].seq_par = fill_ctx_q.seq[0];
      end
      cell_valid[slice] = cell_d[slice].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_o <= '0;
      cell_start_o <= 1'b0;
    end else begin
      cell_o <= cell_d;
      cell_start_o <= eval;
    end
  end

  // ET row groups
  et_rows_t [NumRowGroups-1:0] group_rows;

  for (genvar group = 0; group < NumRowGroups; group++) begin : g_group
    for (genvar row = 0; row < RowsPerGroup; row++) begin : g_row
      for (genvar col = 0; col < NumCols; col++) begin : g_col
        localparam int unsigned Eta = RowsPerGroup * group + row;
        localparam int unsigned Lane = tower_lane(Eta, col);
        localparam int unsigned Tower = 4 * (Eta % 4) + col % 4;

        assign group_rows[group][row][col] = fill_mask[Lane] ? '0 :
            lane_energy[Lane][TowerEtW*Tower+:TowerEtW];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      et_valid_o <= 1'b0;
      et_group_o <= '0;
      et_rows_o  <= '0;
    end else if (fill_q && fill_step_q < StepW'(NumRowGroups)) begin
      et_valid_o <= 1'b1;
      et_group_o <= fill_step_q[2:0];
      et_rows_o  <= group_rows[fill_step_q[2:0]];
    end else begin
      et_valid_o <= 1'b0;
      et_group_o <= '0;
      et_rows_o  <= '0;
    end
  end

  // Fields of ctx_i and cfg_i that the receiver fills in or does not use
  logic unused_inputs;
  assign unused_inputs = ^{ctx_i, cfg_i};

  // Assertions
`ifndef SYNTHESIS
  logic seen_q;
  seq_t last_seq_q;
  logic [SlotW-1:0] last_mod3_q;
  logic [ReadoutCycle:1] launch_hist_q;
  seq_t [ReadoutCycle:1] seq_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      last_seq_q <= '0;
      last_mod3_q <= '0;
      launch_hist_q <= '0;
      seq_hist_q <= '0;
    end else begin
      if (launch_i) begin
        seen_q <= 1'b1;
        last_seq_q <= ctx_i.seq;
        last_mod3_q <= ctx_i.seq_mod3;
      end
      launch_hist_q <= {launch_hist_q[ReadoutCycle-1:1], launch_i};
      seq_hist_q <= {seq_hist_q[ReadoutCycle-1:1], ctx_i.seq};
    end
  end

  logic seq_step;
  logic et_last;
  logic [2:0] et_next;

  assign seq_step = ctx_i.seq == last_seq_q + SeqW'(1) && ctx_i.seq_mod3 == slot_inc(last_mod3_q);
  assign et_last  = et_group_o == 3'(NumRowGroups - 1);

  always_ff @(posedge clk_i) et_next <= et_group_o + 3'd1;

  `TSK_ASSERT_KNOWN(a_launch_known, launch_i)
  `TSK_ASSERT_KNOWN(a_lane_reset_known, lane_reset_i)
  `TSK_ASSERT_KNOWN(a_health_load_known, health_load_i)
  `TSK_ASSERT(a_ctx_known, launch_i |-> !$isunknown({ctx_i.xing, ctx_i.seq, ctx_i.seq_mod3,
                                                     ctx_i.bank, ctx_i.first, ctx_i.snap}))
  `TSK_ASSERT_KNOWN(a_servo_known, launch_i ? servo_ctx_i : '0)
  `TSK_ASSERT(a_launch_spacing, launch_i |-> !active_q)
  `TSK_ASSERT(a_mod3_range, launch_i |-> ctx_i.seq_mod3 < SlotW'(DeskewSlots))
  `TSK_ASSERT(a_seq_step, launch_i && seen_q |-> seq_step)
  `TSK_ASSERT(a_xing_step,
              launch_i && window_end_q |-> ctx_i.xing == next_xing_q || ctx_i.xing == '0)
  `TSK_ASSERT(a_slot_free, launch_i |-> !busy_q[ctx_i.seq_mod3])
  `TSK_ASSERT(a_readout_time, eval == launch_hist_q[ReadoutCycle])
  `TSK_ASSERT(a_readout_seq, eval |-> fill_ctx_q.seq == seq_hist_q[ReadoutCycle])
  `TSK_ASSERT(a_readout_busy, eval |-> busy_q[read_slot_q])
  `TSK_ASSERT(a_vtx_done_time, vtx_done_o == launch_hist_q[CyclesPerCrossing])
  `TSK_ASSERT(a_load_at_save, health_load_i |-> health_save_o)
  `TSK_ASSERT(a_save_before_eval, health_save_o |=> eval)
  `TSK_ASSERT(a_recover_count, recover_count_i != '0)

  `TSK_ASSERT_KNOWN(a_cell_start_known, cell_start_o)
  `TSK_ASSERT_KNOWN(a_et_valid_known, et_valid_o)
  `TSK_ASSERT_KNOWN(a_err_valid_known, err_valid_o)
  `TSK_ASSERT_KNOWN(a_lane_bad_known, lane_bad_o)
  `TSK_ASSERT_KNOWN(a_health_save_known, health_save_o)
  `TSK_ASSERT_KNOWN(a_vtx_done_known, vtx_done_o)
  `TSK_ASSERT(a_start_aligned, cell_start_o |-> et_valid_o && et_group_o == '0 && err_valid_o)
  `TSK_ASSERT(a_err_aligned, err_valid_o |-> cell_start_o)
  `TSK_ASSERT(a_start_spacing, cell_start_o |=> !cell_start_o [* LastSlot])
  `TSK_ASSERT(a_et_groups, et_valid_o && !et_last |=> et_valid_o && et_group_o == et_next)
  `TSK_ASSERT(a_et_first, et_valid_o && !$past(et_valid_o) |-> et_group_o == '0)
  `TSK_ASSERT(a_cells_in_crossing, !fill_q |-> cell_d == '0)
  `TSK_ASSERT(a_last_slot_empty, fill_q && fill_step_q >= StepW'(CellSlots) |-> cell_valid == '0)
  `TSK_ASSERT(a_fill_known, fill_q |-> !$isunknown(cell_d))
  `TSK_ASSERT(a_ctx_out_known, cell_start_o |-> !$isunknown(cell_ctx_o))
  `TSK_ASSERT(a_servo_out_known, cell_start_o |-> !$isunknown(cell_servo_o))
  `TSK_ASSERT(a_event_time_known, cell_start_o |-> !$isunknown(event_time_o))
  `TSK_ASSERT(a_time_with_vertex, eval && fill_ctx_q.vtx_t_valid |-> fill_ctx_q.vtx_valid)
  `TSK_ASSERT(a_event_time_t0,
              cell_start_o && !cell_ctx_o.time_from_vtx |-> event_time_o == EventTimeW'($past(t0)))

  `TSK_COVER(c_late_header, late && lane_valid_i != '0 && (lane_valid_i & lane_sof_i) != '0)
  `TSK_COVER(c_gap, gap)
  `TSK_COVER(c_lane_bad, lane_bad_o)
  `TSK_COVER(c_event_from_vertex, cell_start_o && cell_ctx_o.time_from_vtx)
`else
  logic unused_cell_valid;
  assign unused_cell_valid = ^cell_valid;
`endif

endmodule
