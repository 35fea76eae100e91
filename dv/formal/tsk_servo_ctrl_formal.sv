// Calibration servo ownership, offset bank and swaps
module tsk_servo_ctrl_formal
  import tsk_pkg::*;
  import tsk_servo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic stamp_i,
    input logic stamp_first_i,
    input logic stamp_sync_i,
    input logic stamp_bank_i,
    input logic synced_i,
    input logic resync_i,
    input logic drained_i,
    input logic en_i,
    input logic en_set_i,
    input servo_cfg_t [1:0] cfg_i,
    input logic spy_capturing_i,
    input logic spy_playing_i,
    input servo_tally_t tally_i
);

  servo_ctx_t rx_servo;
  logic giveback_change;
  logic unsynced_busy;
  servo_view_t view;
  logic step_done;
  logic pass_start;
  logic pass_stop;
  logic pass_end;
  logic pass_copy;
  logic bank;

  tsk_servo_ctrl u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .stamp_i          (stamp_i),
      .stamp_first_i    (stamp_first_i),
      .stamp_sync_i     (stamp_sync_i),
      .stamp_bank_i     (stamp_bank_i),
      .synced_i         (synced_i),
      .resync_i         (resync_i),
      .drained_i        (drained_i),
      .en_i             (en_i),
      .en_set_i         (en_set_i),
      .cfg_i            (cfg_i),
      .spy_capturing_i  (spy_capturing_i),
      .spy_playing_i    (spy_playing_i),
      .tally_i          (tally_i),
      .rx_servo_o       (rx_servo),
      .giveback_change_o(giveback_change),
      .unsynced_busy_o  (unsynced_busy),
      .view_o           (view),
      .step_done_o      (step_done),
      .pass_start_o     (pass_start),
      .pass_stop_o      (pass_stop),
      .pass_end_o       (pass_end),
      .pass_copy_o      (pass_copy),
      .clear_start_o    (),
      .free_strobe_o    (),
      .bank_o           (bank),
      .cfg_o            (),
      .tally_clear_o    (),
      .tmr_err_o        ()
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // Timer side of the previous cycle
  logic [CyclesPerCrossing-2:0] recent_q;
  logic [CyclesPerCrossing-2:0] recent_first_q;
  logic sync_clean_q;
  logic resync_q;
  logic synced_q;
  logic busy_q;
  logic stamp_bank_q;
  logic capturing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q <= '0;
      recent_first_q <= '0;
      sync_clean_q <= 1'b0;
      resync_q <= 1'b0;
      synced_q <= 1'b0;
      busy_q <= 1'b0;
      stamp_bank_q <= 1'b0;
      capturing_q <= 1'b0;
    end else begin
      recent_q <= {recent_q[CyclesPerCrossing-3:0], stamp_i};
      recent_first_q <= {recent_first_q[CyclesPerCrossing-3:0], stamp_first_i};
      sync_clean_q <= stamp_sync_i && !resync_i;
      resync_q <= resync_i;
      synced_q <= synced_i;
      busy_q <= unsynced_busy;
      stamp_bank_q <= stamp_bank_i;
      capturing_q <= spy_capturing_i;
    end
  end

  // Inputs as the crossing timer drives them
  always_comb begin
    if (started_q) begin
      if (stamp_first_i) assume (stamp_i);
      if (stamp_sync_i) assume (stamp_first_i);
      if (recent_q != '0) assume (!stamp_i);
      if (stamp_i && !stamp_sync_i) assume (synced_i);
      if (stamp_sync_i) assume (!synced_i && !unsynced_busy && !busy_q);
      if (resync_q) assume (!synced_i);
      if (synced_i && !synced_q) assume (sync_clean_q);
      if (stamp_bank_i != stamp_bank_q) assume (stamp_first_i);

      // The frame of a stamp is in flight for at least OutLatency + 10 cycles, and a spy
      // capture starts at the monitor's crossing 0, three or four cycles after its stamp.
      if (recent_q != '0) assume (!drained_i);
      if (spy_capturing_i && !capturing_q) assume (recent_first_q != '0);

      for (int b = 0; b < 2; b++) begin
        assume (cfg_i[b].orbits >= ServoOrbitsW'(1));
        assume (cfg_i[b].orbits <= ServoOrbitsW'(MaxServoOrbits));
      end
    end
  end

  // Ownership before this cycle's stamp. An unsynchronized copy pass gives the table back
  // between stamps, at its pass end.
  logic owned_q;
  logic giveback;

  assign giveback = stamp_i && owned_q && !view.owned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) owned_q <= 1'b0;
    else owned_q <= view.owned && !(pass_end && unsynced_busy);
  end

  // Synchronized copy pass running, and finished without a give-back yet
  logic copy_pass_q;
  logic copied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_pass_q <= 1'b0;
      copied_q <= 1'b0;
    end else begin
      if (pass_end || pass_stop) copy_pass_q <= 1'b0;
      else if (pass_start && !unsynced_busy) copy_pass_q <= pass_copy;

      if (giveback || pass_start || pass_stop) copied_q <= 1'b0;
      else if (pass_end && copy_pass_q) copied_q <= 1'b1;
    end
  end

  // Offset bank of each stamp outside ownership, due at rx_servo_o three cycles later
  logic [2:0] check_q;
  logic [2:0] check_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= '0;
      check_bank_q <= '0;
    end else begin
      check_q <= {check_q[1:0], stamp_i && !(owned_q && view.owned)};
      check_bank_q <= {check_bank_q[1:0], stamp_bank_i};
    end
  end

  // Offset bank moves
  logic bank_q;
  logic owned_prev_q;
  logic swap_prev_q;
  logic giveback_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= 1'b0;
      owned_prev_q <= 1'b0;
      swap_prev_q <= 1'b0;
      giveback_prev_q <= 1'b0;
    end else begin
      bank_q <= bank;
      owned_prev_q <= owned_q;
      swap_prev_q <= step_done && stamp_first_i;
      giveback_prev_q <= giveback && stamp_first_i;
    end
  end

  // Helper invariants on the controller's registers
  servo_ctrl_t ctrl;
  logic pass_over;

  assign ctrl = u_dut.ctrl_q;
  assign pass_over = ctrl.state == StatePass && ctrl.launch == LaunchW'(ServoPassEnd);

  always_comb begin
    if (rst_ni) begin
      assert (owned_q == ctrl.owned);
      assert ((ctrl.state == StateIdle) == !ctrl.owned);
      if (ctrl.frozen) assert (ctrl.owned);
      assert (u_dut.swap_ready_q == (!ctrl.copy && (pass_over ||
          (ctrl.state == StateWait && ctrl.swap_due))));
      assert (u_dut.giveback_ready_q == (ctrl.copy && (pass_over || ctrl.state == StateWait)));
      if (ctrl.copy)
        assert (ctrl.state == StatePre || ctrl.state == StatePass || ctrl.state == StateWait);
      assert (copy_pass_q == (ctrl.copy && ctrl.state == StatePass));
      assert (copied_q == (ctrl.copy && ctrl.state == StateWait));
      if (ctrl.state == StateAbandon || ctrl.state == StateFree) assert (!synced_i);
      assert ((recent_first_q & ~recent_q) == '0);
      if (ctrl.state == StateFree) assert (recent_q == '0);
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      // Swaps
      if (step_done) assert (stamp_first_i && owned_q && view.owned);
      if (step_done) assert (!view.frozen);

      // Offset bank outside ownership
      if (check_q[2]) assert (rx_servo.obank == check_bank_q[2]);
      if (bank != bank_q)
        assert (swap_prev_q || giveback_prev_q ||
            (!(owned_prev_q && owned_q) && bank == stamp_bank_q));

      // Give-back
      if (giveback) assert (stamp_first_i && (copied_q || (pass_end && copy_pass_q)));
      if (copied_q && stamp_first_i) assert (giveback);

      // View and busy flags
      if (view.pass_busy) assert (view.owned);
      assert (view.locked == (owned_q || view.owned));
      if (unsynced_busy) assert (!synced_i);
    end
  end

endmodule
