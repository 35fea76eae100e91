// Calibration servo: the controller, one pass engine per slice and the step counts
module tsk_servo
  import tsk_pkg::*;
  import tsk_servo_pkg::*;
(
    input logic clk_i,
    // Lint takes the assertions' disable iff for a synchronous use of the reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Timer and control registers
    input  logic              stamp_i,
    input  logic              stamp_first_i,
    input  logic              stamp_sync_i,
    input  logic              stamp_bank_i,
    input  logic              synced_i,
    input  logic              resync_i,
    input  logic              drained_i,
    input  logic              en_i,
    input  logic              en_set_i,
    input  servo_cfg_t  [1:0] cfg_i,
    input  logic              spy_capturing_i,
    input  logic              spy_playing_i,
    output servo_ctx_t        rx_servo_o,
    output logic              giveback_change_o,
    output logic              unsynced_busy_o,
    output servo_view_t       view_o,
    output logic              step_done_o,

    // Offset RAMs of time correction
    input  logic                                           slot_i,
    output servo_offset_req_t [NumSlices-1:0]              offset_req_o,
    input  logic              [NumSlices-1:0][OffsetW-1:0] offset_rdata_i,
    input  logic              [NumSlices-1:0]              offset_bad_i,

    // Count RAMs of the monitor
    output servo_filter_t                    filter_o,
    output servo_count_req_t [NumSlices-1:0] count_req_o,
    input  servo_count_t     [NumSlices-1:0] count_i,
    input  logic             [NumSlices-1:0] count_bad_i,

    // Upset protection
    output logic tmr_err_o
);

  `include "tsk_assert.svh"

  localparam int unsigned FlagSumW = $clog2(NumSlices + 1);

  logic pass_start;
  logic pass_stop;
  logic pass_end;
  logic pass_copy;
  logic clear_start;
  logic free_strobe;
  logic bank;
  servo_cfg_t step_cfg;
  logic tally_clear;
  servo_tally_t tally_q;
  logic ctrl_err;

  tsk_servo_ctrl u_ctrl (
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
      .tally_i          (tally_q),
      .rx_servo_o       (rx_servo_o),
      .giveback_change_o(giveback_change_o),
      .unsynced_busy_o  (unsynced_busy_o),
      .view_o           (view_o),
      .step_done_o      (step_done_o),
      .pass_start_o     (pass_start),
      .pass_stop_o      (pass_stop),
      .pass_end_o       (pass_end),
      .pass_copy_o      (pass_copy),
      .clear_start_o    (clear_start),
      .free_strobe_o    (free_strobe),
      .bank_o           (bank),
      .cfg_o            (step_cfg),
      .tally_clear_o    (tally_clear),
      .tmr_err_o        (ctrl_err)
  );

  // Count filter
  assign filter_o = '{win: step_cfg.win, emin: step_cfg.emin};

  // The engines start a cycle after the controller, which keeps the stamp off their
  // sequencers. Their first strobe comes at least four cycles after the start, and a stop in
  // the cycle of the start cancels it.
  logic start_q;
  logic start_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      start_copy_q <= 1'b0;
    end else begin
      start_q <= pass_start && !pass_stop;
      start_copy_q <= pass_copy;
    end
  end

  // Pass engines
  logic strobe;
  servo_flags_t [NumSlices-1:0] flags;
  logic [NumSlices-1:0] pass_err;

  assign strobe = slot_i || free_strobe;

  for (genvar s = 0; s < NumSlices; s++) begin : g_pass
    tsk_servo_pass u_pass (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .start_i       (start_q),
        .stop_i        (pass_stop),
        .end_i         (pass_end),
        .copy_i        (start_copy_q),
        .clear_i       (clear_start),
        .strobe_i      (strobe),
        .bank_i        (bank),
        .cfg_i         (step_cfg),
        .offset_req_o  (offset_req_o[s]),
        .offset_rdata_i(offset_rdata_i[s]),
        .offset_bad_i  (offset_bad_i[s]),
        .count_req_o   (count_req_o[s]),
        .count_i       (count_i[s]),
        .count_bad_i   (count_bad_i[s]),
        .flags_o       (flags[s]),
        .tmr_err_o     (pass_err[s])
    );
  end

  // Step counts. The flag sums are registered before the add, and the counts of the step
  // are kept in three copies until the swap publishes them.
  logic [FlagSumW-1:0] up_sum, down_sum, low_sum, clamped_sum;
  logic [FlagSumW-1:0] up_sum_q, down_sum_q, low_sum_q, clamped_sum_q;
  servo_tally_t tally_d;
  logic tally_err;

  always_comb begin
    up_sum = '0;
    down_sum = '0;
    low_sum = '0;
    clamped_sum = '0;
    for (int s = 0; s < NumSlices; s++) begin
      up_sum += FlagSumW'(flags[s].up);
      down_sum += FlagSumW'(flags[s].down);
      low_sum += FlagSumW'(flags[s].low);
      clamped_sum += FlagSumW'(flags[s].clamped);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_sum_q <= '0;
      down_sum_q <= '0;
      low_sum_q <= '0;
      clamped_sum_q <= '0;
    end else begin
      up_sum_q <= up_sum;
      down_sum_q <= down_sum;
      low_sum_q <= low_sum;
      clamped_sum_q <= clamped_sum;
    end
  end

  always_comb begin
    if (tally_clear) begin
      tally_d = '0;
    end else begin
      tally_d.up = tally_q.up + ServoStatW'(up_sum_q);
      tally_d.down = tally_q.down + ServoStatW'(down_sum_q);
      tally_d.low = tally_q.low + ServoStatW'(low_sum_q);
      tally_d.clamped = tally_q.clamped + ServoStatW'(clamped_sum_q);
    end
  end

  tsk_tmr_reg #(
      .Width($bits(servo_tally_t))
  ) u_tally (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (1'b1),
      .d_i   (tally_d),
      .q_o   (tally_q),
      .err_o (tally_err)
  );

  // Vote errors of every three-copy register
  logic tmr_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tmr_err_q <= 1'b0;
    else tmr_err_q <= ctrl_err || tally_err || |pass_err;
  end

  assign tmr_err_o = tmr_err_q;

  // No pass write lands in the bank that the launched crossings read
  for (genvar s = 0; s < NumSlices; s++) begin : g_check
    `TSK_ASSERT_NEVER(
        a_write_live_bank,
        offset_req_o[s].en && offset_req_o[s].we && offset_req_o[s].bank == view_o.obank)
  end

  `TSK_ASSERT_KNOWN(a_tmr_err_known, tmr_err_o)
  `TSK_ASSERT_NEVER(a_tally_flags_at_clear, tally_clear && (up_sum_q != '0 || low_sum_q != '0))

endmodule
