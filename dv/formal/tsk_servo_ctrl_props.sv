// Calibration servo ownership, offset bank and swaps, as proved, for simulation
module tsk_servo_ctrl_props
  import tsk_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        stamp_i,
    input logic        stamp_first_i,
    input logic        stamp_bank_i,
    input logic        synced_i,
    input servo_ctx_t  rx_servo_o,
    input logic        unsynced_busy_o,
    input servo_view_t view_o,
    input logic        step_done_o,
    input logic        pass_start_o,
    input logic        pass_stop_o,
    input logic        pass_end_o,
    input logic        pass_copy_o,
    input logic        bank_o
);

  // Ownership before this cycle's stamp. An unsynchronized copy pass gives the table back
  // between stamps, at its pass end.
  logic owned_q;
  logic giveback;

  assign giveback = stamp_i && owned_q && !view_o.owned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) owned_q <= 1'b0;
    else owned_q <= view_o.owned && !(pass_end_o && unsynced_busy_o);
  end

  // Synchronized copy pass running, and finished without a give-back yet
  logic copy_pass_q;
  logic copied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_pass_q <= 1'b0;
      copied_q <= 1'b0;
    end else begin
      if (pass_end_o || pass_stop_o) copy_pass_q <= 1'b0;
      else if (pass_start_o && !unsynced_busy_o) copy_pass_q <= pass_copy_o;

      if (giveback || pass_start_o || pass_stop_o) copied_q <= 1'b0;
      else if (pass_end_o && copy_pass_q) copied_q <= 1'b1;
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
      check_q <= {check_q[1:0], stamp_i && !(owned_q && view_o.owned)};
      check_bank_q <= {check_bank_q[1:0], stamp_bank_i};
    end
  end

  // Offset bank moves
  logic bank_q;
  logic owned_prev_q;
  logic swap_prev_q;
  logic giveback_prev_q;
  logic stamp_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= 1'b0;
      owned_prev_q <= 1'b0;
      swap_prev_q <= 1'b0;
      giveback_prev_q <= 1'b0;
      stamp_bank_q <= 1'b0;
    end else begin
      bank_q <= bank_o;
      owned_prev_q <= owned_q;
      swap_prev_q <= step_done_o && stamp_first_i;
      giveback_prev_q <= giveback && stamp_first_i;
      stamp_bank_q <= stamp_bank_i;
    end
  end

  // Swaps
  a_swap_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_done_o |-> stamp_first_i && owned_q && view_o.owned)
  else $error("[%m] assertion %s failed", "a_swap_owned");

  a_swap_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_done_o |-> !view_o.frozen)
  else $error("[%m] assertion %s failed", "a_swap_frozen");

  // Offset bank outside ownership
  a_unowned_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_q[2] |-> rx_servo_o.obank == check_bank_q[2])
  else $error("[%m] assertion %s failed", "a_unowned_bank");

  a_bank_move :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_o != bank_q |-> swap_prev_q || giveback_prev_q ||
          (!(owned_prev_q && owned_q) && bank_o == stamp_bank_q))
  else $error("[%m] assertion %s failed", "a_bank_move");

  // Give-back
  a_giveback_copied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      giveback |-> stamp_first_i && (copied_q || (pass_end_o && copy_pass_q)))
  else $error("[%m] assertion %s failed", "a_giveback_copied");

  a_giveback_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copied_q && stamp_first_i |-> giveback)
  else $error("[%m] assertion %s failed", "a_giveback_taken");

  // View and busy flags
  a_pass_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) view_o.pass_busy |-> view_o.owned)
  else $error("[%m] assertion %s failed", "a_pass_owned");

  a_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      view_o.locked == (owned_q || view_o.owned))
  else $error("[%m] assertion %s failed", "a_locked");

  a_busy_unsynced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unsynced_busy_o |-> !synced_i)
  else $error("[%m] assertion %s failed", "a_busy_unsynced");

endmodule

bind tsk_servo_ctrl tsk_servo_ctrl_props u_formal_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .stamp_i        (stamp_i),
    .stamp_first_i  (stamp_first_i),
    .stamp_bank_i   (stamp_bank_i),
    .synced_i       (synced_i),
    .rx_servo_o     (rx_servo_o),
    .unsynced_busy_o(unsynced_busy_o),
    .view_o         (view_o),
    .step_done_o    (step_done_o),
    .pass_start_o   (pass_start_o),
    .pass_stop_o    (pass_stop_o),
    .pass_end_o     (pass_end_o),
    .pass_copy_o    (pass_copy_o),
    .bank_o         (bank_o)
);
