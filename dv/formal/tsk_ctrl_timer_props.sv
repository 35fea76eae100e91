// Crossing timer launch spacing, bank swap, software view and write hold, as proved, for simulation
module tsk_ctrl_timer_props
  import tsk_pkg::*;
  import tsk_ctrl_pkg::*;
#(
    parameter int unsigned OutLatency = 240
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        bc0_i,
    input logic        commit_i,
    input logic        resync_i,
    input logic        launch_o,
    input logic        sync_launch_o,
    input ctx_t        ctx_o,
    input timer_view_t view_o
);

  localparam int unsigned FrameSent = OutLatency + CyclesPerCrossing;
  localparam int unsigned GapW = $clog2(FrameSent + 1);

  // Cycles since the last launch, saturating
  logic launched_q;
  logic [GapW-1:0] gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) launched_q <= 1'b0;
    else if (launch_o) launched_q <= 1'b1;
  end

  tsk_formal_counter #(
      .Width    (GapW),
      .LoadValue(GapW'(1)),
      .Limit    (GapW'(FrameSent))
  ) u_gap (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (launch_o),
      .count_o(gap_q)
  );

  // Commands old enough to act on a launch, since the last launch and the one before it
  logic resync_prev_q;
  logic commit_prev_q;
  logic cut_q;
  logic armed_q;
  logic bank_q;
  logic flip;

  assign flip = launch_o && launched_q && ctx_o.bank != bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_prev_q <= 1'b0;
      commit_prev_q <= 1'b0;
      cut_q <= 1'b0;
      armed_q <= 1'b0;
      bank_q <= 1'b0;
    end else begin
      resync_prev_q <= resync_i;
      commit_prev_q <= commit_i;
      cut_q <= launch_o ? resync_prev_q : cut_q || resync_prev_q;
      armed_q <= (armed_q && !(launch_o && ctx_o.first)) || commit_prev_q;
      if (launch_o) bank_q <= ctx_o.bank;
    end
  end

  // Hold left from a swap, in cycles including this one, and the frame still in flight
  logic resync_seen_q;
  logic [GapW-1:0] swap_left_q;
  logic [GapW-1:0] swap_left;
  logic [GapW-1:0] flight_left;

  assign swap_left = flip && !cut_q ? GapW'(FrameSent - 1) - gap_q : swap_left_q;
  assign flight_left = launch_o ? GapW'(FrameSent - 1) :
      (gap_q < GapW'(FrameSent - 1) ? GapW'(FrameSent - 1) - gap_q : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_seen_q <= 1'b0;
      swap_left_q   <= '0;
    end else begin
      if (resync_i) resync_seen_q <= 1'b1;
      else if (launch_o && cut_q) resync_seen_q <= 1'b0;
      swap_left_q <= swap_left != '0 ? swap_left - 1'b1 : '0;
    end
  end

  // Launch spacing, and the restart after a resync
  a_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_o && launched_q && !cut_q |-> gap_q == GapW'(CyclesPerCrossing))
  else $error("[%m] assertion %s failed", "a_spacing");

  a_restart_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_o && launched_q && cut_q |-> gap_q == GapW'(FrameSent))
  else $error("[%m] assertion %s failed", "a_restart_gap");

  a_steady_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launched_q && !cut_q && gap_q == GapW'(CyclesPerCrossing) |-> launch_o)
  else $error("[%m] assertion %s failed", "a_steady_launch");

  a_restart_bc0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_o && (cut_q || !launched_q) |-> bc0_i && ctx_o.first)
  else $error("[%m] assertion %s failed", "a_restart_bc0");

  // Bank swap only at a crossing 0, and only when armed
  a_swap_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flip |-> ctx_o.first && armed_q)
  else $error("[%m] assertion %s failed", "a_swap_armed");

  a_swap_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_o && launched_q && ctx_o.first && armed_q |-> flip)
  else $error("[%m] assertion %s failed", "a_swap_taken");

  // View of the last two cycles
  timer_view_t view_prev_q;
  timer_view_t view_prev2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_prev_q  <= '0;
      view_prev2_q <= '0;
    end else begin
      view_prev_q  <= view_o;
      view_prev2_q <= view_prev_q;
    end
  end

  // The view of the cycle that decides a steady launch shows it and a swap at it, and the
  // cycle before shows the crossing before in its last phase. A synchronizing launch shows in
  // its own cycle.
  a_view_at_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_o && !sync_launch_o |-> ctx_o.xing == view_prev_q.xing &&
      view_prev_q.phase == '0 && ctx_o.bank == view_prev_q.bank && (!flip || !view_prev_q.commit))
  else $error("[%m] assertion %s failed", "a_view_at_launch");

  a_view_before_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_o && !sync_launch_o |-> view_prev2_q.phase == 4'(CyclesPerCrossing - 1) &&
      view_prev_q.orbit == view_prev2_q.orbit + 32'(ctx_o.first) && (ctx_o.first ?
      view_prev2_q.xing == view_prev2_q.orbit_len_active - 1'b1 :
      ctx_o.xing == view_prev2_q.xing + 1'b1))
  else $error("[%m] assertion %s failed", "a_view_before_launch");

  a_view_at_sync :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_launch_o |-> view_o.xing == '0 && view_o.bank == ctx_o.bank)
  else $error("[%m] assertion %s failed", "a_view_at_sync");

  // Writes held after a swap and after a resync
  a_swap_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_left != '0 |-> view_o.hold)
  else $error("[%m] assertion %s failed", "a_swap_hold");

  a_resync_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resync_seen_q && launched_q && !(launch_o && cut_q) && flight_left != '0 |-> view_o.hold)
  else $error("[%m] assertion %s failed", "a_resync_hold");

  // The hold checks look only inside windows that this model opens, so they would pass if it
  // opened none. A swap off a steady launch must open one, and so must a resync during a frame.
  a_swap_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flip && !cut_q |-> swap_left == GapW'(OutLatency - 1))
  else $error("[%m] assertion %s failed", "a_swap_window");

  a_resync_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resync_i && launched_q && flight_left > GapW'(1) |=> resync_seen_q && flight_left != '0)
  else $error("[%m] assertion %s failed", "a_resync_window");

endmodule

bind tsk_ctrl_timer tsk_ctrl_timer_props #(
    .OutLatency(OutLatency)
) u_formal_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .bc0_i        (bc0_i),
    .commit_i     (commit_i),
    .resync_i     (resync_i),
    .launch_o     (launch_o),
    .sync_launch_o(sync_launch_o),
    .ctx_o        (ctx_o),
    .view_o       (view_o)
);
