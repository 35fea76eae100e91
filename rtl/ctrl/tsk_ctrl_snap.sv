// Monitor snapshot request, freeze and release
//
// A request waits for the next crossing-0 launch, which marks the ended orbit for freezing.
// The monitor's last count of that orbit lands within OutLatency + 11 cycles of the launch,
// so the snapshot is declared held then. Like the timer, this runs in port time, and a
// synchronizing launch is handled one cycle late with the request state of the cycle before.
// The armed request is a software command and is held in three copies. The freeze and hold
// state are monitor state and stay single.
module tsk_ctrl_snap
  import tsk_pkg::*;
  import tsk_ctrl_pkg::*;
#(
    parameter int unsigned OutLatency = 240
) (
    input logic clk_i,
    input logic rst_ni,

    input logic boundary_i,
    input logic sync_launch_i,
    input logic [31:0] orbit_i,
    input logic request_i,
    input logic release_i,

    output logic take_o,
    output logic ready_o,
    output logic release_o,
    output snap_view_t view_o,
    output logic tmr_err_o
);

  `include "tsk_assert.svh"

  localparam int unsigned FrameDone = OutLatency + CyclesPerCrossing;
  localparam int unsigned FreezeW = $clog2(FrameDone + 1);

  `TSK_ASSERT_ELAB(a_freeze_in_orbit, FrameDone < MinOrbitCycles)

  logic armed_q, armed_d;
  logic armed_prev_q;
  logic [1:0] request_q;
  logic freezing_q, freezing_d;
  logic [FreezeW-1:0] freeze_left_q, freeze_left_d;
  logic held_q, held_d;
  logic [31:0] orbit_q, orbit_d;
  logic [31:0] skipped_q, skipped_d;
  logic release_q;

  // A release in the same cycle as a launch acts first
  logic held_now;
  logic release_now;
  logic take_steady;
  logic take_sync;
  logic skip;
  logic freeze_done;
  logic [31:0] skipped_inc;

  assign release_now = release_i && held_q;
  assign held_now = held_q && !release_i;
  assign take_steady = boundary_i && armed_q && !freezing_q && !held_now;
  assign take_sync = sync_launch_i && armed_prev_q && !freezing_q && !held_q;
  assign skip = (boundary_i && held_now) || (sync_launch_i && held_q);
  assign freeze_done = freezing_q && freeze_left_q == FreezeW'(1);
  assign skipped_inc = &skipped_q ? skipped_q : skipped_q + 1'b1;

  always_comb begin
    armed_d = armed_q;
    freezing_d = freezing_q;
    freeze_left_d = freeze_left_q != '0 ? freeze_left_q - 1'b1 : '0;
    held_d = held_q;
    orbit_d = orbit_q;
    skipped_d = skip ? skipped_inc : skipped_q;

    // Freeze and hold
    if (freeze_done) begin
      freezing_d = 1'b0;
      held_d = 1'b1;
    end
    if (take_steady || take_sync) begin
      armed_d = 1'b0;
      freezing_d = 1'b1;
      freeze_left_d = take_sync ? FreezeW'(FrameDone - 2) : FreezeW'(FrameDone - 1);
      orbit_d = orbit_i;
      skipped_d = '0;
    end
    if (release_now) held_d = 1'b0;

    // New request, ignored while one is pending or held
    if (request_i && !armed_q && !freezing_q && !held_now) armed_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freezing_q <= 1'b0;
      freeze_left_q <= '0;
      held_q <= 1'b0;
      orbit_q <= '0;
      skipped_q <= '0;
      release_q <= 1'b0;
    end else begin
      freezing_q <= freezing_d;
      freeze_left_q <= freeze_left_d;
      held_q <= held_d;
      orbit_q <= orbit_d;
      skipped_q <= skipped_d;
      release_q <= release_now;
    end
  end

  // Armed request and its value in the cycle before
  tsk_tmr_reg #(
      .Width(2)
  ) u_request (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (1'b1),
      .d_i   ({armed_d, armed_q}),
      .q_o   (request_q),
      .err_o (tmr_err_o)
  );

  assign {armed_q, armed_prev_q} = request_q;

  assign take_o = take_steady || take_sync;
  assign ready_o = freeze_done;
  assign release_o = release_q;

  assign view_o.pending = armed_q || freezing_q;
  assign view_o.held = held_q;
  assign view_o.orbit = orbit_q;
  // A release never meets the first access cycle of a read, so the view can skip the release
  // term of the count and keep it off the read data path
  assign view_o.skipped = (boundary_i || sync_launch_i) && held_q ? skipped_inc : skipped_q;

  `TSK_ASSERT_NEVER(a_take_while_busy, take_o && (freezing_q || held_now))
  `TSK_ASSERT_NEVER(a_pending_and_held, (armed_q || freezing_q) && held_q)
  `TSK_ASSERT_NEVER(a_boundary_while_freezing, (boundary_i || sync_launch_i) && freezing_q)
  `TSK_ASSERT_KNOWN(a_release_known, release_o)

endmodule
