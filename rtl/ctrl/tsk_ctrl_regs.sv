// Control, status, error and spy registers, and the read side of every local register
module tsk_ctrl_regs
  import tsk_pkg::*;
  import tsk_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input reg_write_t write_i,
    input logic apb_error_i,

    // Commands at the completion of their write
    output logic commit_o,
    output logic resync_o,
    output logic snap_request_o,
    output logic snap_release_o,

    output logic [XingW-1:0] orbit_len_o,
    output logic [RecoverW-1:0] recover_count_o,
    output logic irq_o,

    input timer_view_t timer_i,
    input logic bc0_err_i,
    input logic sync_launch_i,
    input halo_src_t halo_src_i,
    input snap_view_t snap_i,
    input logic snap_ready_i,
    input lane_mask_t lane_sticky_i,
    input logic lane_bad_i,

    output logic spy_arm_o,
    output logic spy_play_o,
    input  logic spy_capturing_i,
    input  logic spy_playing_i,
    input  logic spy_done_i,

    output logic servo_en_o,
    output logic servo_en_set_o,
    input servo_view_t servo_view_i,
    input logic servo_step_done_i,

    input reg_sel_t read_sel_i,
    input logic [31:0] cfg_read_data_i,
    output logic [31:0] read_data_o
);

  `include "tsk_assert.svh"

  logic [ErrBits-1:0] err_q, err_d;
  logic [ErrBits-1:0] err_set;
  logic [ErrBits-1:0] irq_en_q;
  logic [XingW-1:0] orbit_len_q;
  logic [RecoverW-1:0] recover_count_q;
  logic spy_arm_q, spy_arm_d;
  logic spy_play_q, spy_play_d;
  logic play_hold_q;
  logic servo_en_q;
  logic servo_en_set_q;

  logic unused_write;
  assign unused_write = ^{write_i.edge_index, write_i.bank};

  // The pass state is taken by the offset checks
  logic unused_view;
  assign unused_view = servo_view_i.pass_busy;

  // The banked registers are read in the configuration banks
  logic unused_sel;
  assign unused_sel = ^read_sel_i[RegEtEdge:RegWindow];

  // Register written in this cycle
  logic write_ctrl;
  logic write_err;
  logic write_irq_en;
  logic write_orbit_len;
  logic write_recover_count;
  logic write_mon_ctrl;
  logic write_spy_ctrl;
  logic write_servo_ctrl;

  assign write_ctrl = write_i.valid && write_i.regsel == RegCtrl;
  assign write_err = write_i.valid && write_i.regsel == RegErr;
  assign write_irq_en = write_i.valid && write_i.regsel == RegIrqEn;
  assign write_orbit_len = write_i.valid && write_i.regsel == RegOrbitLen;
  assign write_recover_count = write_i.valid && write_i.regsel == RegRecoverCount;
  assign write_mon_ctrl = write_i.valid && write_i.regsel == RegMonCtrl;
  assign write_spy_ctrl = write_i.valid && write_i.regsel == RegSpyCtrl;
  assign write_servo_ctrl = write_i.valid && write_i.regsel == RegServoCtrl;

  // Commands
  assign commit_o = write_ctrl && write_i.data[0];
  assign resync_o = write_ctrl && write_i.data[1];
  assign snap_request_o = write_mon_ctrl && write_i.data[0];
  assign snap_release_o = write_mon_ctrl && write_i.data[1];

  // Sticky errors, a new event wins over its clear
  always_comb begin
    err_set = '0;
    err_set[ErrBc0] = bc0_err_i;
    err_set[ErrLane] = lane_bad_i;
    err_set[ErrSnapReady] = snap_ready_i;
    err_set[ErrSync] = sync_launch_i;
    err_set[ErrApb] = apb_error_i;
    err_set[ErrSpyDone] = spy_done_i;
    err_set[ErrServoStep] = servo_step_done_i;

    err_d = err_q;
    if (write_err) err_d = err_q & ~write_i.data[ErrBits-1:0];
    err_d = err_d | err_set;
  end

  // Spy commands drop when the monitor reports the run done
  always_comb begin
    spy_arm_d  = spy_arm_q;
    spy_play_d = spy_play_q;
    if (spy_done_i) begin
      spy_arm_d  = 1'b0;
      spy_play_d = 1'b0;
    end
    if (write_spy_ctrl) begin
      spy_arm_d  = write_i.data[0];
      spy_play_d = write_i.data[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      irq_en_q <= '0;
      orbit_len_q <= XingW'(DefaultOrbitLen);
      recover_count_q <= RecoverW'(DefaultRecoverCount);
      spy_arm_q <= 1'b0;
      spy_play_q <= 1'b0;
      play_hold_q <= 1'b0;
      servo_en_q <= 1'b0;
      servo_en_set_q <= 1'b0;
    end else begin
      err_q <= err_d;
      spy_arm_q <= spy_arm_d;
      spy_play_q <= spy_play_d;
      if (write_spy_ctrl) play_hold_q <= 1'b0;
      else if (spy_done_i && spy_play_q) play_hold_q <= 1'b1;
      if (write_irq_en) irq_en_q <= write_i.data[ErrBits-1:0];
      if (write_orbit_len) orbit_len_q <= write_i.data[XingW-1:0];
      if (write_recover_count) recover_count_q <= write_i.data[RecoverW-1:0];
      if (write_servo_ctrl) servo_en_q <= write_i.data[0];
      servo_en_set_q <= write_servo_ctrl && write_i.data[0];
    end
  end

  assign orbit_len_o = orbit_len_q;
  assign recover_count_o = recover_count_q;
  assign irq_o = |(err_q & irq_en_q);
  assign spy_arm_o = spy_arm_q;
  // The lanes stay idle after a playback until software writes SPY_CTRL, although PLAY
  // already reads 0, so the monitor sees PLAY held until that write
  assign spy_play_o = spy_play_q || play_hold_q;

  // The servo sees EN and its set pulse together, from the cycle after the write, so a write
  // that completes with a launch acts from the next launch on
  assign servo_en_o = servo_en_q;
  assign servo_en_set_o = servo_en_set_q;

  // Read side
  logic [StatusBits-1:0] status;
  logic [ServoStatusBits-1:0] servo_status;

  assign status = {
    halo_src_i,
    (StatusHaloLsb - StatusSpyPlaying - 1)'(0),
    spy_playing_i,
    spy_capturing_i,
    snap_i.held,
    snap_i.pending,
    timer_i.hold,
    timer_i.resync,
    timer_i.bank,
    timer_i.commit,
    timer_i.synced
  };

  assign servo_status = {
    servo_view_i.orbit,
    1'b0,
    servo_view_i.phase,
    servo_view_i.release_run,
    servo_view_i.frozen,
    servo_view_i.obank,
    servo_view_i.owned
  };

  // The select is one-hot or zero, so the read is an AND-OR
  always_comb begin
    read_data_o = cfg_read_data_i;
    if (read_sel_i[RegId]) read_data_o |= BlockId;
    if (read_sel_i[RegVersion]) read_data_o |= VersionValue;
    if (read_sel_i[RegCtrl]) read_data_o |= 32'({timer_i.resync, timer_i.commit});
    if (read_sel_i[RegStatus]) read_data_o |= 32'(status);
    if (read_sel_i[RegErr]) read_data_o |= 32'(err_q);
    if (read_sel_i[RegIrqEn]) read_data_o |= 32'(irq_en_q);
    if (read_sel_i[RegOrbitLen]) read_data_o |= 32'(orbit_len_q);
    if (read_sel_i[RegRecoverCount]) read_data_o |= 32'(recover_count_q);
    if (read_sel_i[RegCrossing]) read_data_o |= {12'd0, timer_i.phase, 4'd0, timer_i.xing};
    if (read_sel_i[RegOrbit]) read_data_o |= timer_i.orbit;
    if (read_sel_i[RegLaneSticky0]) read_data_o |= lane_sticky_i[31:0];
    if (read_sel_i[RegLaneSticky1]) read_data_o |= 32'(lane_sticky_i[NumLanes-1:32]);
    if (read_sel_i[RegOrbitLenActive]) read_data_o |= 32'(timer_i.orbit_len_active);
    if (read_sel_i[RegServoCtrl]) read_data_o |= 32'(servo_en_q);
    if (read_sel_i[RegServoStatus]) read_data_o |= 32'(servo_status);
    if (read_sel_i[RegServoSteps]) read_data_o |= servo_view_i.steps;
    if (read_sel_i[RegServoMoves]) read_data_o |= {3'd0, servo_view_i.down, 3'd0, servo_view_i.up};
    if (read_sel_i[RegServoSkips]) begin
      read_data_o |= {3'd0, servo_view_i.clamped, 3'd0, servo_view_i.low};
    end
    if (read_sel_i[RegMonCtrl]) read_data_o |= 32'(snap_i.pending);
    if (read_sel_i[RegSnapOrbit]) read_data_o |= snap_i.orbit;
    if (read_sel_i[RegSnapSkipped]) read_data_o |= snap_i.skipped;
    if (read_sel_i[RegSpyCtrl]) read_data_o |= 32'({spy_play_q, spy_arm_q});
  end

  `TSK_ASSERT_NEVER(a_orbit_len_min, orbit_len_q < XingW'(MinOrbitLen))
  `TSK_ASSERT_NEVER(a_recover_zero, recover_count_q == '0)
  `TSK_ASSERT_NEVER(a_spy_both, spy_arm_q && spy_play_q)
  `TSK_ASSERT_KNOWN(a_irq_known, irq_o)
  `TSK_ASSERT(a_servo_step_err, servo_step_done_i |=> err_q[ErrServoStep])
  `TSK_ASSERT(a_servo_en_set, servo_en_set_o |-> servo_en_o)
  `TSK_ASSERT_KNOWN(a_servo_view_known, {servo_view_i, servo_step_done_i})

endmodule
