// Crossing timer, bank swap and configuration hold
//
// The state here runs in the time of the block's ports, so in any cycle it holds the result of
// every event of earlier port cycles. A steady launch at port cycle T is decided in cycle T and
// leaves as launch_o in T + 1, the cycle in which the top's registered bc0 of T arrives. The bc0
// that synchronizes the timer is only seen in T + 1, so that launch comes straight from bc0_i
// and uses the state saved in cycle T. The view that software reads has either launch applied in
// the cycle in which the timer decides it, while a write keeps the bank from before a steady
// swap. Every register of the timer is held in three copies, and the rest of the unit sees their
// vote.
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
    output logic accept_bank_o,
    output logic hold_next_o,
    output logic hold_start_o,
    output logic tmr_err_o
);

  `include "tsk_assert.svh"

  localparam int unsigned FrameDone = OutLatency + CyclesPerCrossing;
  localparam int unsigned FlightCountW = $clog2(FrameDone + 1);
  localparam int unsigned AgeW = $clog2(MinOrbitCycles + 1);
  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(CyclesPerCrossing - 1);
  localparam logic [PhaseW-1:0] PhaseUnsynced = '1;
  localparam logic [FlightCountW-1:0] FlightStart = FlightCountW'(FrameDone - 1);
  localparam logic [AgeW-1:0] AgeFull = AgeW'(MinOrbitCycles);

  `TSK_ASSERT_ELAB(a_latency_range, OutLatency > CyclesPerCrossing && OutLatency <= MaxOutLatency)

  // Launch context as the timer stamps it. The receiver fills in the rest of ctx_t.
  typedef struct packed {
    xing_t xing;
    seq_t seq;
    logic [1:0] seq_mod3;
    logic bank;
    logic first;
    logic snap;
  } stamp_t;

  // Every register of the timer, held in three copies
  typedef struct packed {
    logic synced;
    logic [PhaseW-1:0] phase;
    xing_t xing;
    logic [31:0] orbit;
    logic launched;
    seq_t seq;
    logic [1:0] seq_mod3;
    logic bank;
    logic commit;
    logic resync;
    logic [XingW-1:0] orbit_len_active;
    logic [FlightCountW-1:0] flight;
    logic [FlightCountW-1:0] hold_left;
    logic [AgeW-1:0] age;
    logic ready;
    logic wrap;
    logic launch;
    stamp_t stamp;
    // State of the previous cycle, for a synchronizing bc0
    logic synced_prev;
    logic commit_prev;
    logic commit_cmd_prev;
    logic resync_cmd_prev;
    logic [XingW-1:0] orbit_len_prev;
  } state_t;

  localparam state_t StateReset = '{
      orbit_len_active: XingW'(DefaultOrbitLen),
      age: AgeFull,
      orbit_len_prev: XingW'(DefaultOrbitLen),
      default: '0
  };

  state_t state_q, state_d;

  tsk_tmr_reg #(
      .Width     ($bits(state_t)),
      .ResetValue(StateReset)
  ) u_state (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (1'b1),
      .d_i   (state_d),
      .q_o   (state_q),
      .err_o (tmr_err_o)
  );

  // Voted state under the names the proofs use
  logic synced_q;
  logic [PhaseW-1:0] phase_q;
  xing_t xing_q;
  logic [31:0] orbit_q;
  logic launched_q;
  seq_t seq_q;
  logic [1:0] seq_mod3_q;
  logic bank_q;
  logic commit_q;
  logic resync_q;
  logic [XingW-1:0] orbit_len_active_q;
  logic [FlightCountW-1:0] flight_q;
  logic [FlightCountW-1:0] hold_left_q;
  logic [AgeW-1:0] age_q;
  logic ready_q;
  logic launch_q;
  stamp_t stamp_q;
  logic synced_prev_q;
  logic commit_prev_q;
  logic commit_cmd_prev_q;
  logic resync_cmd_prev_q;
  logic [XingW-1:0] orbit_len_prev_q;

  assign synced_q = state_q.synced;
  assign phase_q = state_q.phase;
  assign xing_q = state_q.xing;
  assign orbit_q = state_q.orbit;
  assign launched_q = state_q.launched;
  assign seq_q = state_q.seq;
  assign seq_mod3_q = state_q.seq_mod3;
  assign bank_q = state_q.bank;
  assign commit_q = state_q.commit;
  assign resync_q = state_q.resync;
  assign orbit_len_active_q = state_q.orbit_len_active;
  assign flight_q = state_q.flight;
  assign hold_left_q = state_q.hold_left;
  assign age_q = state_q.age;
  assign ready_q = state_q.ready;
  assign launch_q = state_q.launch;
  assign stamp_q = state_q.stamp;
  assign synced_prev_q = state_q.synced_prev;
  assign commit_prev_q = state_q.commit_prev;
  assign commit_cmd_prev_q = state_q.commit_cmd_prev;
  assign resync_cmd_prev_q = state_q.resync_cmd_prev;
  assign orbit_len_prev_q = state_q.orbit_len_prev;

  // Steady launch
  logic  launch_now;
  logic  wrap;
  xing_t next_xing;
  logic  boundary;
  logic  flip_steady;
  logic  giveback_hold;

  assign launch_now = synced_q && phase_q == '0;
  // The last crossing of the orbit is known a cycle ahead, so the compare sits behind a flop and
  // not in front of the launch decision, which the servo view and the APB read data follow
  assign wrap = state_q.wrap;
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
    state_d = state_q;
    state_d.phase = phase_q == LastPhase ? '0 : phase_q + 1'b1;
    state_d.flight = flight_q != '0 ? flight_q - 1'b1 : '0;
    state_d.hold_left = hold_left_q != '0 ? hold_left_q - 1'b1 : '0;
    state_d.age = age_q < AgeFull ? age_q + 1'b1 : age_q;

    // Synchronization, one cycle after its port cycle
    if (sync_launch) begin
      state_d.synced = 1'b1;
      state_d.phase = PhaseW'(2);
      state_d.xing = '0;
      state_d.orbit = orbit_next;
      state_d.launched = 1'b1;
      state_d.seq = seq_q + 1'b1;
      state_d.seq_mod3 = seq_mod3_next;
      state_d.bank = bank_q ^ commit_prev_q;
      state_d.resync = 1'b0;

      // A resync written in the port cycle of this bc0 lets crossing 0 go and no later one
      if (resync_cmd_prev_q) begin
        state_d.synced = 1'b0;
        state_d.resync = 1'b1;
      end
      state_d.orbit_len_active = orbit_len_prev_q;
      state_d.flight = FlightStart - 1'b1;
      state_d.age = AgeW'(2);
    end

    // Steady launch
    if (launch_now) begin
      state_d.xing = next_xing;
      state_d.seq = seq_q + 1'b1;
      state_d.seq_mod3 = seq_mod3_next;
      state_d.flight = FlightStart;
      state_d.stamp = '{
          xing: next_xing,
          seq: seq_q,
          seq_mod3: seq_mod3_q,
          bank: bank_q ^ flip_steady,
          first: boundary,
          snap: snap_take_i
      };
    end

    // Orbit boundary and swap
    if (boundary) begin
      state_d.orbit = orbit_q + 1'b1;
      state_d.age   = AgeW'(1);
    end
    // The old bank stays in use until the frame of the launch before this one is out
    if (flip_steady) begin
      state_d.bank = ~bank_q;
      state_d.hold_left = flight_q - 1'b1;
    end
    if (giveback_hold) state_d.hold_left = flight_q - 1'b1;
    // A commit written in the port cycle of a synchronizing bc0 is armed for the next crossing 0
    if (flip_steady || (flip_sync && !commit_cmd_prev_q)) state_d.commit = 1'b0;

    // Software commands act after this cycle's launch
    if (commit_i) state_d.commit = 1'b1;
    if (resync_i) begin
      state_d.synced = 1'b0;
      state_d.resync = 1'b1;
    end

    // A bc0 is taken once the last frame is out, 352 cycles have passed since crossing 0 and no
    // copy pass of the servo runs
    state_d.ready = !(synced_q || sync_launch) && flight_q == '0 && age_q == AgeFull &&
        !servo_unsynced_busy_i;
    state_d.wrap = state_d.xing == state_d.orbit_len_active - 1'b1;
    state_d.launch = launch_now;
    state_d.synced_prev = synced_q || sync_launch;
    state_d.commit_prev = commit_q;
    state_d.commit_cmd_prev = commit_i;
    state_d.resync_cmd_prev = resync_i;
    state_d.orbit_len_prev = orbit_len_i;
  end

  // Launch
  always_comb begin
    ctx_o = '0;
    ctx_o.xing = stamp_q.xing;
    ctx_o.seq = stamp_q.seq;
    ctx_o.seq_mod3 = stamp_q.seq_mod3;
    ctx_o.bank = stamp_q.bank;
    ctx_o.first = stamp_q.first;
    ctx_o.snap = stamp_q.snap;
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

  // Software view, with the launch of this cycle and its swap already applied. The hold of a
  // swap still starts in the next cycle.
  assign view_o.synced = synced_q || (sync_launch && !resync_cmd_prev_q);
  assign view_o.bank = bank_q ^ flip_sync ^ flip_steady;
  assign view_o.commit = commit_q && !flip_sync && !flip_steady;
  assign view_o.resync = resync_q && !(sync_launch && !resync_cmd_prev_q);
  assign view_o.hold = hold_left_q != '0 || (resync_q && flight_q != '0);
  assign view_o.xing = sync_launch ? '0 : launch_now ? next_xing : xing_q;
  assign view_o.orbit = sync_launch ? orbit_next : boundary ? orbit_q + 1'b1 : orbit_q;
  assign view_o.orbit_len_active = sync_launch ? orbit_len_prev_q : orbit_len_active_q;

  // A write set up in the cycle of a steady swap is accepted before it
  assign accept_bank_o = bank_q ^ flip_sync;

  always_comb begin
    if (synced_q) view_o.phase = phase_q;
    else if (sync_launch) view_o.phase = PhaseW'(1);
    else view_o.phase = PhaseUnsynced;
  end

  assign hold_next_o  = state_d.hold_left != '0 || (state_d.resync && state_d.flight != '0);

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
