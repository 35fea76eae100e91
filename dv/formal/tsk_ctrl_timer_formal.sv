// Crossing timer launch spacing, bank swap, software view and write hold
module tsk_ctrl_timer_formal
  import tsk_pkg::*;
  import tsk_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic bc0_i,
    input logic [XingW-1:0] orbit_len_i,
    input logic commit_i,
    input logic resync_i,
    input logic snap_take_i,
    input logic servo_giveback_change_i,
    input logic servo_unsynced_busy_i
);

  localparam int unsigned OutLatency = 20;
  localparam int unsigned FrameSent = OutLatency + CyclesPerCrossing;
  localparam int unsigned GapMax = FrameSent;
  localparam int unsigned GapW = $clog2(GapMax + 1);

  logic launch;
  ctx_t ctx;
  logic boundary;
  logic sync_launch;
  logic [31:0] orbit;
  logic bc0_err;
  timer_view_t view;
  logic hold_next;
  logic copies_differ;

  tsk_ctrl_timer #(
      .OutLatency(OutLatency)
  ) u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .bc0_i                  (bc0_i),
      .orbit_len_i            (orbit_len_i),
      .commit_i               (commit_i),
      .resync_i               (resync_i),
      .snap_take_i            (snap_take_i),
      // The servo's inputs are left free, so the proofs hold for any give-back and copy pass
      .servo_stamp_o          (),
      .servo_stamp_first_o    (),
      .servo_stamp_sync_o     (),
      .servo_stamp_bank_o     (),
      .servo_synced_o         (),
      .servo_resync_o         (),
      .servo_drained_o        (),
      .servo_giveback_change_i(servo_giveback_change_i),
      .servo_unsynced_busy_i  (servo_unsynced_busy_i),
      .launch_o               (launch),
      .ctx_o                  (ctx),
      .boundary_o             (boundary),
      .sync_launch_o          (sync_launch),
      .orbit_o                (orbit),
      .bc0_err_o              (bc0_err),
      .view_o                 (view),
      .hold_next_o            (hold_next),
      .hold_start_o           (),
      .tmr_err_o              (copies_differ)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
    assume (orbit_len_i >= XingW'(MinOrbitLen));
  end

  // Cycles since the last launch, saturating
  logic launched_q;
  logic [GapW-1:0] gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) launched_q <= 1'b0;
    else if (launch) launched_q <= 1'b1;
  end

  tsk_formal_counter #(
      .Width    (GapW),
      .LoadValue(GapW'(1)),
      .Limit    (GapW'(GapMax))
  ) u_gap (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (launch),
      .count_o(gap_q)
  );

  // A command in cycle c acts on launches from c + 2 on, as the launch in c + 1 was decided in c.
  // These track commands old enough to act, since the last launch and the one before it.
  logic resync_prev_q;
  logic commit_prev_q;
  logic cut_q;
  logic armed_q;
  logic bank_q;
  logic flip;

  assign flip = launch && launched_q && ctx.bank != bank_q;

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
      cut_q <= launch ? resync_prev_q : cut_q || resync_prev_q;
      armed_q <= (armed_q && !(launch && ctx.first)) || commit_prev_q;
      if (launch) bank_q <= ctx.bank;
    end
  end

  // A resync in the port cycle of the synchronizing bc0 keeps the timer resyncing after that
  // launch, where resync_seen_q has cleared. The main proof leaves that cycle out and keeps the
  // stronger invariant, and the at_sync task keeps the cycle and the weaker one.
`ifdef NO_COMMAND_AT_SYNC
  always_comb begin
    if (resync_prev_q || commit_prev_q) assume (!bc0_i);
  end
`endif

  // Hold left from a swap or a resync, in cycles including this one
  logic resync_seen_q;
  logic [GapW-1:0] swap_left_q;
  logic [GapW-1:0] swap_left;
  logic [GapW-1:0] flight_left;

  assign swap_left = flip && !cut_q ? GapW'(FrameSent - 1) - gap_q : swap_left_q;
  assign flight_left = launch ? GapW'(FrameSent - 1) :
      (gap_q < GapW'(FrameSent - 1) ? GapW'(FrameSent - 1) - gap_q : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_seen_q <= 1'b0;
      swap_left_q   <= '0;
    end else begin
      if (resync_i) resync_seen_q <= 1'b1;
      else if (launch && cut_q) resync_seen_q <= 1'b0;
      swap_left_q <= swap_left != '0 ? swap_left - 1'b1 : '0;
    end
  end

  // View of the last two cycles
  timer_view_t view_prev_q;
  timer_view_t view_prev2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_prev_q  <= '0;
      view_prev2_q <= '0;
    end else begin
      view_prev_q  <= view;
      view_prev2_q <= view_prev_q;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Launch spacing and the restart after a resync
      if (launch && launched_q && !cut_q) assert (gap_q == GapW'(CyclesPerCrossing));
      if (launch && launched_q && cut_q) assert (gap_q == GapW'(GapMax));
      if (launched_q && !cut_q && gap_q == GapW'(CyclesPerCrossing)) assert (launch);
      if (launch && (cut_q || !launched_q)) assert (bc0_i && ctx.first);

      // Bank swap only at a crossing 0, and only when armed
      if (flip) assert (ctx.first && armed_q);
      if (launch && launched_q && ctx.first && armed_q) assert (flip);

      // Shadow state against the timer, to make the proof inductive
      if (!launch) assert (bank_q == u_dut.bank_q);
      if (launched_q && !cut_q && !resync_prev_q) assert (u_dut.synced_q);
      if (u_dut.synced_q && launched_q) begin
        assert (u_dut.phase_q < 4'(CyclesPerCrossing));
        if (u_dut.phase_q == 4'd1)
          assert (gap_q == GapW'(CyclesPerCrossing));
          else
            assert (32'(gap_q) == (32'(u_dut.phase_q) + CyclesPerCrossing - 1) % CyclesPerCrossing);
      end
      if (!launch && !commit_prev_q) assert (u_dut.commit_q == armed_q);
      assert (u_dut.resync_q == (cut_q || resync_prev_q));
      if (resync_seen_q) assert (cut_q || resync_prev_q);
`ifdef NO_COMMAND_AT_SYNC
      assert (resync_seen_q == u_dut.resync_q);
`endif

      // With no upset the three copies of the timer never differ, so the vote is every copy
      assert (!copies_differ);

      // The view of the cycle that decides a steady launch shows it and a swap at it, and the
      // cycle before shows the crossing before in its last phase, so the time read back never
      // runs back. A synchronizing launch shows in its own cycle.
      if (launch && !sync_launch) begin
        assert (view_prev_q.xing == ctx.xing && view_prev_q.phase == '0);
        assert (view_prev_q.bank == ctx.bank);
        assert (view_prev_q.orbit == view_prev2_q.orbit + 32'(ctx.first));
        assert (view_prev2_q.phase == 4'(CyclesPerCrossing - 1));
        if (ctx.first)
          assert (view_prev2_q.xing == view_prev2_q.orbit_len_active - 1'b1);
          else assert (ctx.xing == view_prev2_q.xing + 1'b1);
        if (flip) assert (!view_prev_q.commit);
      end
      if (sync_launch) assert (view.xing == '0 && view.bank == ctx.bank);

      // Held writes
      if (swap_left != '0) assert (view.hold);
      if (resync_seen_q && launched_q && !(launch && cut_q) && flight_left != '0)
        assert (view.hold);
    end
  end

endmodule
