// Control, status, error, spy and upset registers, and the read side of every local register
//
// Every register that software writes here is held in three copies, and so is the word count of
// a memory initialization. The initialization runs for MemInitWords cycles from the cycle after
// its write, one word address per cycle, and the bc0 of each of those port cycles and of the
// write's own cycle is kept from the timer.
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
    output logic spy_write_o,
    input  logic spy_capturing_i,
    input  logic spy_playing_i,
    input  logic spy_done_i,

    output logic servo_en_o,
    output logic servo_en_set_o,
    input servo_view_t servo_view_i,
    input logic servo_step_done_i,

    // Upset protection
    output logic upset_en_o,
    output mem_init_t mem_init_o,
    output logic init_busy_o,
    output logic bc0_block_o,
    input logic upset_found_i,
    input logic [UpsetStatW-1:0] upset_corr_i,
    input logic [UpsetStatW-1:0] upset_uncorr_i,
    input logic [31:0] upset_loc_i,
    input logic [UpsetStatW-1:0] upset_vote_i,
    output logic clear_corr_o,
    output logic clear_uncorr_o,
    output logic clear_loc_o,
    output logic clear_vote_o,
    output logic tmr_err_o,

    input reg_sel_t read_sel_i,
    input logic [31:0] cfg_read_data_i,
    output logic [31:0] read_data_o
);

  `include "tsk_assert.svh"

  localparam reg_state_t StateReset = '{
      orbit_len: XingW'(DefaultOrbitLen),
      recover_count: RecoverW'(DefaultRecoverCount),
      default: '0
  };

  reg_state_t state_q, state_d;
  mem_init_state_t init_q, init_d;
  logic state_err;
  logic init_err;

  logic unused_write;
  assign unused_write = ^{write_i.edge_index, write_i.bank};

  // The pass state is taken by the offset checks, and ownership by the MEM_INIT check
  logic unused_view;
  assign unused_view = ^{servo_view_i.pass_busy, servo_view_i.locked};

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
  logic write_upset_ctrl;

  assign write_ctrl = write_i.valid && write_i.regsel == RegCtrl;
  assign write_err = write_i.valid && write_i.regsel == RegErr;
  assign write_irq_en = write_i.valid && write_i.regsel == RegIrqEn;
  assign write_orbit_len = write_i.valid && write_i.regsel == RegOrbitLen;
  assign write_recover_count = write_i.valid && write_i.regsel == RegRecoverCount;
  assign write_mon_ctrl = write_i.valid && write_i.regsel == RegMonCtrl;
  assign write_spy_ctrl = write_i.valid && write_i.regsel == RegSpyCtrl;
  assign write_servo_ctrl = write_i.valid && write_i.regsel == RegServoCtrl;
  assign write_upset_ctrl = write_i.valid && write_i.regsel == RegUpsetCtrl;

  // Commands
  logic mem_init_start;

  assign commit_o = write_ctrl && write_i.data[CtrlCommit];
  assign resync_o = write_ctrl && write_i.data[CtrlResync];
  assign mem_init_start = write_ctrl && write_i.data[CtrlMemInit];
  assign snap_request_o = write_mon_ctrl && write_i.data[0];
  assign snap_release_o = write_mon_ctrl && write_i.data[1];

  // A write of any value clears an upset report
  assign clear_corr_o = write_i.valid && write_i.regsel == RegUpsetCorr;
  assign clear_uncorr_o = write_i.valid && write_i.regsel == RegUpsetUncorr;
  assign clear_loc_o = write_i.valid && write_i.regsel == RegUpsetLoc;
  assign clear_vote_o = write_i.valid && write_i.regsel == RegUpsetVote;

  // Sticky errors, a new event wins over its clear
  logic [ErrBits-1:0] err_set;

  always_comb begin
    err_set = '0;
    err_set[ErrBc0] = bc0_err_i;
    err_set[ErrLane] = lane_bad_i;
    err_set[ErrSnapReady] = snap_ready_i;
    err_set[ErrSync] = sync_launch_i;
    err_set[ErrApb] = apb_error_i;
    err_set[ErrSpyDone] = spy_done_i;
    err_set[ErrServoStep] = servo_step_done_i;
    err_set[ErrUpset] = upset_found_i;
  end

  // The monitor's done pulse ends the run that it reported last, as spy_ran_play keeps it
  logic capture_done;
  logic play_done;

  assign capture_done = spy_done_i && !state_q.spy_ran_play;
  assign play_done = spy_done_i && state_q.spy_ran_play;

  always_comb begin
    state_d = state_q;

    state_d.err = state_q.err;
    if (write_err) state_d.err = state_q.err & ~write_i.data[ErrBits-1:0];
    state_d.err = state_d.err | err_set;

    // A spy command drops when the monitor reports its own run done. A command written while
    // the other run goes on stays and starts after it.
    if (spy_playing_i) state_d.spy_ran_play = 1'b1;
    else if (spy_capturing_i) state_d.spy_ran_play = 1'b0;
    if (capture_done) state_d.spy_arm = 1'b0;
    if (play_done) state_d.spy_play = 1'b0;
    if (write_spy_ctrl) begin
      state_d.spy_arm  = write_i.data[0];
      state_d.spy_play = write_i.data[1];
    end
    state_d.spy_write = write_spy_ctrl;

    if (write_irq_en) state_d.irq_en = write_i.data[ErrBits-1:0];
    if (write_orbit_len) state_d.orbit_len = write_i.data[XingW-1:0];
    if (write_recover_count) state_d.recover_count = write_i.data[RecoverW-1:0];
    if (write_servo_ctrl) state_d.servo_en = write_i.data[0];
    state_d.servo_en_set = write_servo_ctrl && write_i.data[0];
    if (write_upset_ctrl) state_d.upset_en = write_i.data[0];
  end

  tsk_tmr_reg #(
      .Width     ($bits(reg_state_t)),
      .ResetValue(StateReset)
  ) u_state (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (1'b1),
      .d_i   (state_d),
      .q_o   (state_q),
      .err_o (state_err)
  );

  // Memory initialization
  always_comb begin
    init_d = init_q;
    init_d.tail = init_q.running;
    if (init_q.running) begin
      init_d.addr = init_q.addr + 1'b1;
      if (&init_q.addr) init_d.running = 1'b0;
    end
    if (mem_init_start) begin
      init_d.running = 1'b1;
      init_d.addr = '0;
    end
  end

  tsk_tmr_reg #(
      .Width($bits(mem_init_state_t))
  ) u_mem_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (1'b1),
      .d_i   (init_d),
      .q_o   (init_q),
      .err_o (init_err)
  );

  assign mem_init_o.valid = init_q.running;
  assign mem_init_o.addr = init_q.addr;
  assign init_busy_o = init_q.running;

  // The timer sees the bc0 of port cycle T in T + 1. It must not see one from the cycle of the
  // MEM_INIT write or from a cycle of the run, so the run is stretched by a cycle on each side.
  assign bc0_block_o = init_q.running || init_q.tail;

  assign tmr_err_o = state_err || init_err;

  assign orbit_len_o = state_q.orbit_len;
  assign recover_count_o = state_q.recover_count;
  assign irq_o = |(state_q.err & state_q.irq_en);
  // The spy holds the lanes idle after a playback until the next SPY_CTRL write, which it sees
  // as a pulse beside the two commands
  assign spy_arm_o = state_q.spy_arm;
  assign spy_play_o = state_q.spy_play;
  assign spy_write_o = state_q.spy_write;

  // The servo sees EN and its set pulse together, from the cycle after the write, so a write
  // that completes with a launch acts from the next launch on
  assign servo_en_o = state_q.servo_en;
  assign servo_en_set_o = state_q.servo_en_set;
  assign upset_en_o = state_q.upset_en;

  // Read side
  logic [StatusBits-1:0] status;
  logic [ServoStatusBits-1:0] servo_status;

  assign status = {
    halo_src_i,
    (StatusHaloLsb - StatusInit - 1)'(0),
    init_q.running,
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
    if (read_sel_i[RegCtrl]) begin
      read_data_o |= 32'({init_q.running, timer_i.resync, timer_i.commit});
    end
    if (read_sel_i[RegStatus]) read_data_o |= 32'(status);
    if (read_sel_i[RegErr]) read_data_o |= 32'(state_q.err);
    if (read_sel_i[RegIrqEn]) read_data_o |= 32'(state_q.irq_en);
    if (read_sel_i[RegOrbitLen]) read_data_o |= 32'(state_q.orbit_len);
    if (read_sel_i[RegRecoverCount]) read_data_o |= 32'(state_q.recover_count);
    if (read_sel_i[RegCrossing]) read_data_o |= {12'd0, timer_i.phase, 4'd0, timer_i.xing};
    if (read_sel_i[RegOrbit]) read_data_o |= timer_i.orbit;
    if (read_sel_i[RegLaneSticky0]) read_data_o |= lane_sticky_i[31:0];
    if (read_sel_i[RegLaneSticky1]) read_data_o |= 32'(lane_sticky_i[NumLanes-1:32]);
    if (read_sel_i[RegOrbitLenActive]) read_data_o |= 32'(timer_i.orbit_len_active);
    if (read_sel_i[RegServoCtrl]) read_data_o |= 32'(state_q.servo_en);
    if (read_sel_i[RegServoStatus]) read_data_o |= 32'(servo_status);
    if (read_sel_i[RegServoSteps]) read_data_o |= servo_view_i.steps;
    if (read_sel_i[RegServoMoves]) read_data_o |= {3'd0, servo_view_i.down, 3'd0, servo_view_i.up};
    if (read_sel_i[RegServoSkips]) begin
      read_data_o |= {3'd0, servo_view_i.clamped, 3'd0, servo_view_i.low};
    end
    if (read_sel_i[RegUpsetCtrl]) read_data_o |= 32'(state_q.upset_en);
    if (read_sel_i[RegUpsetCorr]) read_data_o |= upset_corr_i;
    if (read_sel_i[RegUpsetUncorr]) read_data_o |= upset_uncorr_i;
    if (read_sel_i[RegUpsetLoc]) read_data_o |= upset_loc_i;
    if (read_sel_i[RegUpsetVote]) read_data_o |= upset_vote_i;
    if (read_sel_i[RegMonCtrl]) read_data_o |= 32'(snap_i.pending);
    if (read_sel_i[RegSnapOrbit]) read_data_o |= snap_i.orbit;
    if (read_sel_i[RegSnapSkipped]) read_data_o |= snap_i.skipped;
    if (read_sel_i[RegSpyCtrl]) read_data_o |= 32'({state_q.spy_play, state_q.spy_arm});
  end

  `TSK_ASSERT_NEVER(a_orbit_len_min, state_q.orbit_len < XingW'(MinOrbitLen))
  `TSK_ASSERT_NEVER(a_recover_zero, state_q.recover_count == '0)
  `TSK_ASSERT_NEVER(a_spy_both, state_q.spy_arm && state_q.spy_play)
  `TSK_ASSERT(a_spy_done_after_run, spy_done_i |-> $past(spy_capturing_i || spy_playing_i))
  `TSK_ASSERT_NEVER(a_spy_one_run, spy_capturing_i && spy_playing_i)
  `TSK_ASSERT_KNOWN(a_irq_known, irq_o)
  `TSK_ASSERT(a_servo_step_err, servo_step_done_i |=> state_q.err[ErrServoStep])
  `TSK_ASSERT(a_upset_err, upset_found_i |=> state_q.err[ErrUpset])
  `TSK_ASSERT(a_servo_en_set, servo_en_set_o |-> servo_en_o)
  `TSK_ASSERT_KNOWN(a_servo_view_known, {servo_view_i, servo_step_done_i})

  // Memory initialization: accepted only while unsynchronized with no resync waiting, and run
  // over every word address once. A RESYNC in the MEM_INIT write itself starts a wait, which the
  // first bc0 after the run ends.
  `TSK_ASSERT(
      a_init_start_unsynced,
      mem_init_start |-> !init_q.running && !timer_i.synced && !timer_i.resync && !servo_view_i.owned)
  `TSK_ASSERT(a_init_not_synced, init_q.running |-> !timer_i.synced)
  `TSK_ASSERT(a_init_first_word, mem_init_start |=> mem_init_o.valid && mem_init_o.addr == '0)
  `TSK_ASSERT(
      a_init_steps,
      mem_init_o.valid && !(&mem_init_o.addr) |=> mem_init_o.valid && mem_init_o.addr == $past
      (mem_init_o.addr) + 1'b1)
  `TSK_ASSERT(a_init_ends, mem_init_o.valid && &mem_init_o.addr |=> !mem_init_o.valid)
  `TSK_ASSERT_KNOWN(a_mem_init_known, mem_init_o)
  `TSK_ASSERT_KNOWN(a_upset_en_known, upset_en_o)

endmodule
