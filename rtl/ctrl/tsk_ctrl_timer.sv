// Crossing timer, bank swap and configuration hold
//
// The state here runs in the time of the block's ports, so in any cycle it holds the result of
// every event of earlier port cycles. A steady launch at port cycle T is decided in cycle T and
// leaves as launch_o in T + 1, the cycle in which the top's registered bc0 of T arrives. The bc0
// that synchronizes the timer is only seen in T + 1, so that launch comes straight from bc0_i,
// uses the state saved in cycle T and is folded into the view that software reads.
module tsk_ctrl_timer
  import tsk_pkg::*;
  import tsk_ctrl_pkg::*;
#(
    parameter int unsigned OutLatency = 240
) (
    input logic clk_i,
    input logic rst_ni,

    input logic bc0_i,
    input logic [XingW-1:0] orbit_len_i,
    input logic commit_i,
    input logic resync_i,
    input logic snap_take_i,

    // Calibration servo
    output logic servo_stamp_o,
    output logic servo_stamp_first_o,
    output logic servo_stamp_sync_o,
    output logic servo_stamp_bank_o,
    output logic servo_synced_o,
    output logic servo_resync_o,
    output logic servo_drained_o,
    input  logic servo_giveback_change_i,
    input  logic servo_unsynced_busy_i,

    output logic launch_o,
    output ctx_t ctx_o,
    output logic boundary_o,
    output logic sync_launch_o,
    output logic [31:0] orbit_o,
    output logic bc0_err_o,

    output timer_view_t view_o,
    output logic hold_next_o,
    output logic hold_start_o
);

  `include "tsk_assert.svh"

  localparam int unsigned FrameDone = OutLatency + CyclesPerCrossing;
  localparam int unsigned FlightCountW = $clog2(FrameDone + 1);
  localparam int unsigned AgeW = $clog2(MinOrbitCycles + 1);
  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(CyclesPerCrossing - 1);
  localparam logic [PhaseW-1:0] PhaseUnsynced = '1;
  localparam logic [FlightCountW-1:0] FlightStart = FlightCountW'(FrameDone - 1);
  localparam logic [AgeW-1:0] AgeFull = AgeW'(MinOrbitCycles);

  `TSK_ASSERT_INIT(a_latency_range, OutLatency > CyclesPerCrossing && OutLatency <= MaxOutLatency)

  logic synced_q, synced_d;
  logic [PhaseW-1:0] phase_q, phase_d;
  xing_t xing_q, xing_d;
  logic [31:0] orbit_q, orbit_d;
  logic launched_q, launched_d;
  seq_t seq_q, seq_d;
  logic [1:0] seq_mod3_q, seq_mod3_d;
  logic bank_q, bank_d;
  logic commit_q, commit_d;
  logic resync_q, resync_d;
  logic [XingW-1:0] orbit_len_active_q, orbit_len_active_d;
  logic [FlightCountW-1:0] flight_q, flight_d;
  logic [FlightCountW-1:0] hold_left_q, hold_left_d;
  logic [AgeW-1:0] age_q, age_d;
  logic ready_q, ready_d;
  logic launch_q;
  ctx_t ctx_q, ctx_d;

  // State of the previous cycle, for a synchronizing bc0
  logic synced_prev_q;
  logic commit_prev_q;
  logic commit_cmd_prev_q;
  logic resync_cmd_prev_q;
  logic [XingW-1:0] orbit_len_prev_q;

  // Steady launch
  logic launch_now;
  logic wrap;
  xing_t next_xing;
  logic boundary;
  logic flip_steady;
  logic giveback_hold;

  assign launch_now = synced_q && phase_q == '0;
  // The last crossing of the orbit is known a cycle ahead, so the compare sits behind a flop and
  // not in front of the launch decision, which the servo view and the APB read data follow
  logic wrap_q;

  assign wrap = wrap_q;
  assign next_xing = wrap ? '0 : xing_q + 1'b1;
  assign boundary = launch_now && wrap;
  assign flip_steady = boundary && commit_q;
  assign giveback_hold = launch_now && servo_giveback_change_i;

  // Synchronizing launch
  logic sync_launch;
  logic flip_sync;
  logic [31:0] orbit_next;
  logic [1:0] seq_mod3_next;

  // A copy pass of the servo that starts in this cycle wins over the bc0
  assign sync_launch = bc0_i && ready_q && !servo_unsynced_busy_i;
  assign flip_sync = sync_launch && commit_prev_q;
  assign orbit_next = launched_q ? orbit_q + 1'b1 : '0;
  assign seq_mod3_next = seq_mod3_q == 2'd2 ? 2'd0 : seq_mod3_q + 1'b1;

  always_comb begin
    synced_d = synced_q;
    phase_d = phase_q == LastPhase ? '0 : phase_q + 1'b1;
    xing_d = xing_q;
    orbit_d = orbit_q;
    launched_d = launched_q;
    seq_d = seq_q;
    seq_mod3_d = seq_mod3_q;
    bank_d = bank_q;
    commit_d = commit_q;
    resync_d = resync_q;
    orbit_len_active_d = orbit_len_active_q;
    flight_d = flight_q != '0 ? flight_q - 1'b1 : '0;
    hold_left_d = hold_left_q != '0 ? hold_left_q - 1'b1 : '0;
    age_d = age_q < AgeFull ? age_q + 1'b1 : age_q;
    ctx_d = ctx_q;

    // Synchronization, one cycle after its port cycle
    if (sync_launch) begin
      synced_d = 1'b1;
      phase_d = PhaseW'(2);
      xing_d = '0;
      orbit_d = orbit_next;
      launched_d = 1'b1;
      seq_d = seq_q + 1'b1;
      seq_mod3_d = seq_mod3_next;
      bank_d = bank_q ^ commit_prev_q;
      resync_d = 1'b0;

      // A resync written in the port cycle of this bc0 lets crossing 0 go and no later one
      if (resync_cmd_prev_q) begin
        synced_d = 1'b0;
        resync_d = 1'b1;
      end
      orbit_len_active_d = orbit_len_prev_q;
      flight_d = FlightStart - 1'b1;
      age_d = AgeW'(2);
    end

    // Steady launch
    if (launch_now) begin
      xing_d = next_xing;
      seq_d = seq_q + 1'b1;
      seq_mod3_d = seq_mod3_next;
      flight_d = FlightStart;
      ctx_d = '0;
      ctx_d.xing = next_xing;
      ctx_d.seq = seq_q;
      ctx_d.seq_mod3 = seq_mod3_q;
      ctx_d.bank = bank_q ^ flip_steady;
      ctx_d.first = boundary;
      ctx_d.snap = snap_take_i;
    end

    // Orbit boundary and swap
    if (boundary) begin
      orbit_d = orbit_q + 1'b1;
      age_d   = AgeW'(1);
    end
    // The old bank stays in use until the frame of the launch before this one is out
    if (flip_steady) begin
      bank_d = ~bank_q;
      hold_left_d = flight_q - 1'b1;
    end
    if (giveback_hold) hold_left_d = flight_q - 1'b1;
    // A commit written in the port cycle of a synchronizing bc0 is armed for the next crossing 0
    if (flip_steady || (flip_sync && !commit_cmd_prev_q)) commit_d = 1'b0;

    // Software commands act after this cycle's launch
    if (commit_i) commit_d = 1'b1;
    if (resync_i) begin
      synced_d = 1'b0;
      resync_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wrap_q <= 1'b0;
    else wrap_q <= xing_d == orbit_len_active_d - 1'b1;
  end

  // A bc0 is taken once the last frame is out, 352 cycles have passed since crossing 0 and no
  // copy pass of the servo runs
  assign ready_d = !(synced_q || sync_launch) && flight_q == '0 && age_q == AgeFull &&
      !servo_unsynced_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= 1'b0;
      phase_q <= '0;
      xing_q <= '0;
      orbit_q <= '0;
      launched_q <= 1'b0;
      seq_q <= '0;
      seq_mod3_q <= '0;
      bank_q <= 1'b0;
      commit_q <= 1'b0;
      resync_q <= 1'b0;
      orbit_len_active_q <= XingW'(DefaultOrbitLen);
      flight_q <= '0;
      hold_left_q <= '0;
      age_q <= AgeFull;
      ready_q <= 1'b0;
      launch_q <= 1'b0;
      ctx_q <= '0;
      synced_prev_q <= 1'b0;
      commit_prev_q <= 1'b0;
      commit_cmd_prev_q <= 1'b0;
      resync_cmd_prev_q <= 1'b0;
      orbit_len_prev_q <= XingW'(DefaultOrbitLen);
    end else begin
      synced_q <= synced_d;
      phase_q <= phase_d;
      xing_q <= xing_d;
      orbit_q <= orbit_d;
      launched_q <= launched_d;
      seq_q <= seq_d;
      seq_mod3_q <= seq_mod3_d;
      bank_q <= bank_d;
      commit_q <= commit_d;
      resync_q <= resync_d;
      orbit_len_active_q <= orbit_len_active_d;
      flight_q <= flight_d;
      hold_left_q <= hold_left_d;
      age_q <= age_d;
      ready_q <= ready_d;
      launch_q <= launch_now;
      ctx_q <= ctx_d;
      synced_prev_q <= synced_q || sync_launch;
      commit_prev_q <= commit_q;
      commit_cmd_prev_q <= commit_i;
      resync_cmd_prev_q <= resync_i;
      orbit_len_prev_q <= orbit_len_i;
    end
  end

  // Launch
  always_comb begin
    ctx_o = ctx_q;
    if (sync_launch) begin
      ctx_o = '0;
      ctx_o.seq = seq_q;
      ctx_o.seq_mod3 = seq_mod3_q;
      ctx_o.bank = bank_q ^ commit_prev_q;
      ctx_o.first = 1'b1;
      ctx_o.snap = snap_take_i;
    end
  end

  // Servo stamp, in the cycle in which the context is formed
  assign servo_stamp_o = launch_now || sync_launch;
  assign servo_stamp_first_o = boundary || sync_launch;
  assign servo_stamp_sync_o = sync_launch;
  assign servo_stamp_bank_o = sync_launch ? bank_q ^ commit_prev_q : bank_q ^ flip_steady;
  assign servo_synced_o = synced_q;
  assign servo_drained_o = flight_q == '0;

  // A resync written in the port cycle of a synchronizing bc0 acts after that launch, one cycle
  // later than its write, so the servo sees a second pulse together with the stamp
  assign servo_resync_o = (resync_i && (synced_q || resync_q || sync_launch)) ||
      (sync_launch && resync_cmd_prev_q);

  assign launch_o = launch_q || sync_launch;
  assign boundary_o = boundary;
  assign sync_launch_o = sync_launch;
  assign orbit_o = orbit_q;
  assign bc0_err_o = bc0_i && synced_prev_q && !(launch_o && ctx_o.first);

  // Software view, with the synchronizing launch already applied
  assign view_o.synced = synced_q || (sync_launch && !resync_cmd_prev_q);
  assign view_o.bank = bank_q ^ flip_sync;
  assign view_o.commit = commit_q && !flip_sync;
  assign view_o.resync = resync_q && !(sync_launch && !resync_cmd_prev_q);
  assign view_o.hold = hold_left_q != '0 || (resync_q && flight_q != '0);
  assign view_o.xing = sync_launch ? '0 : xing_q;
  assign view_o.orbit = sync_launch ? orbit_next : orbit_q;
  assign view_o.orbit_len_active = sync_launch ? orbit_len_prev_q : orbit_len_active_q;

  always_comb begin
    if (synced_q) view_o.phase = phase_q;
    else if (sync_launch) view_o.phase = PhaseW'(1);
    else view_o.phase = PhaseUnsynced;
  end

  assign hold_next_o  = hold_left_d != '0 || (resync_d && flight_d != '0);

  // Unlike a commit swap, a give-back that changes the offset bank also holds the writes
  // accepted in its own launch cycle, which would land in the offset bank still being read
  assign hold_start_o = giveback_hold;

  // Launch schedule
  `TSK_ASSERT_NEVER(a_launch_overlap, launch_q && sync_launch)
  `TSK_ASSERT(a_wrap, wrap == (xing_q == orbit_len_active_q - 1'b1))
  `TSK_ASSERT(a_launch_spacing, launch_o |=> !launch_o [* CyclesPerCrossing - 1])
  `TSK_ASSERT(a_first_is_zero, launch_o |-> ctx_o.first == (ctx_o.xing == '0))
  `TSK_ASSERT(a_xing_in_orbit, launch_o |-> ctx_o.xing < orbit_len_active_q || sync_launch)
  `TSK_ASSERT(
      a_rx_fields_zero,
      launch_o |-> ctx_o.lane_mask == '0 && ctx_o.err == '0 && !ctx_o.vtx_valid && ctx_o.zbin == '0)
  `TSK_ASSERT(a_bank_steady, launch_o && !ctx_o.first |-> ctx_o.bank == bank_q)
  `TSK_ASSERT(a_phase_range, synced_q |-> phase_q <= LastPhase)
  `TSK_ASSERT(a_orbit_len_min, orbit_len_active_q >= XingW'(MinOrbitLen))
  `TSK_ASSERT(a_sync_drained, sync_launch |-> flight_q == '0 && hold_left_q == '0)
  `TSK_ASSERT(a_swap_in_flight, flip_steady |-> flight_q != '0)
  `TSK_ASSERT_KNOWN(a_launch_known, launch_o)

  // Servo stamps
  `TSK_ASSERT(a_stamp_steady, launch_now |=> launch_o && ctx_o.bank == $past(servo_stamp_bank_o)
                              && ctx_o.first == $past(servo_stamp_first_o))
  `TSK_ASSERT(a_stamp_sync,
              sync_launch |-> launch_o && ctx_o.first && ctx_o.bank == servo_stamp_bank_o)
  `TSK_ASSERT(a_no_sync_after_busy, servo_unsynced_busy_i |=> !sync_launch)
  `TSK_ASSERT(a_giveback_at_boundary, servo_giveback_change_i |-> launch_now && boundary)
  `TSK_ASSERT(a_giveback_holds, giveback_hold |=> view_o.hold)
  `TSK_ASSERT_KNOWN(a_servo_busy_known, {servo_unsynced_busy_i, servo_giveback_change_i})
  `TSK_ASSERT_KNOWN(a_ctx_known, ctx_o)

endmodule
