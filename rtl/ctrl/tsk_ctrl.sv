// Control unit: APB4 slave, crossing timer, configuration banks and LUT access
//
// The timer launches one crossing every 11 cycles once a bc0 has synchronized it, stamps each
// launch with its context and flips the active bank at a committed orbit boundary. The
// calibration servo adds the offset bank and its own two bits to each context and may hold
// writes after a give-back. Software writes the shadow bank, and writes that would touch a bank
// still read by crossings in flight are held until their frames are out. LUT, monitor and spy
// windows are forwarded as single requests on the LUT bus. The unit also counts and locates the
// upsets that the other units report, runs the memory initialization, and holds every register
// of its own that lives longer than a crossing in three copies.
module tsk_ctrl
  import tsk_pkg::*;
  import tsk_ctrl_pkg::*;
#(
    parameter int unsigned OutLatency = 240
) (
    input logic clk_i,
    // Assertions disable on the asynchronous reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [19:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,
    output logic        irq_o,

    input logic bc0_i,

    output logic launch_o,
    output ctx_t ctx_o,
    output logic sync_launch_o,
    input halo_src_t halo_src_i,
    output cfg_t [1:0] cfg_o,
    output shape_cfg_t [1:0] shape_cfg_o,
    output logic [RecoverW-1:0] recover_count_o,

    output lut_req_t lut_req_o,
    input  lut_rsp_t lut_rsp_i,

    input lane_mask_t lane_sticky_i,
    input logic       lane_bad_i,

    output logic snap_release_o,
    output logic spy_arm_o,
    output logic spy_play_o,
    output logic spy_write_o,
    input  logic spy_capturing_i,
    input  logic spy_playing_i,
    input  logic spy_done_i,

    // Calibration servo
    output logic servo_stamp_o,
    output logic servo_stamp_first_o,
    output logic servo_stamp_sync_o,
    output logic servo_stamp_bank_o,
    output logic servo_synced_o,
    output logic servo_resync_o,
    output logic servo_drained_o,
    output logic servo_en_o,
    output logic servo_en_set_o,
    output servo_cfg_t [1:0] servo_cfg_o,
    input logic servo_giveback_change_i,
    input logic servo_unsynced_busy_i,
    input servo_view_t servo_view_i,
    input logic servo_step_done_i,

    // Upset protection
    output logic upset_en_o,
    output mem_init_t mem_init_o,
    input upset_report_t [UpsetSources-1:0] upset_i,
    input logic [TmrUnits-1:0] tmr_err_i
);

  `include "tsk_assert.svh"

  // Timer, snapshot and register state
  timer_view_t timer_view;
  logic accept_bank;
  snap_view_t snap_view;
  reg_write_t reg_write;
  reg_sel_t read_sel;
  logic [EdgeW-1:0] read_edge;
  logic [31:0] read_data;
  logic [31:0] cfg_read_data;
  logic hold_next;
  logic hold_start;
  logic apb_error;
  logic commit;
  logic resync;
  logic snap_request;
  logic snap_release;
  logic snap_take;
  logic snap_ready;
  logic boundary;
  logic sync_launch;
  logic [31:0] orbit;
  logic bc0_err;
  logic [XingW-1:0] orbit_len;

  // Upset protection
  logic init_busy;
  logic bc0_block;
  logic upset_found;
  logic [UpsetStatW-1:0] upset_corr;
  logic [UpsetStatW-1:0] upset_uncorr;
  logic [31:0] upset_loc;
  logic [UpsetStatW-1:0] upset_vote;
  logic clear_corr;
  logic clear_uncorr;
  logic clear_loc;
  logic clear_vote;

  // Copies that differ, per module
  typedef enum int unsigned {
    OwnApb,
    OwnTimer,
    OwnSnap,
    OwnCfg,
    OwnRegs,
    OwnUnits
  } own_e;

  logic [OwnUnits-1:0] own_err;

  // APB slave and LUT master
  tsk_ctrl_apb u_apb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .synced_i          (timer_view.synced),
      .resync_i          (timer_view.resync),
      .bank_i            (timer_view.bank),
      .accept_bank_i     (accept_bank),
      .hold_i            (timer_view.hold),
      .hold_next_i       (hold_next),
      .hold_start_i      (hold_start),
      .snap_held_i       (snap_view.held),
      .spy_busy_i        (spy_capturing_i || spy_playing_i),
      .servo_owned_i     (servo_view_i.locked),
      .servo_pass_busy_i (servo_view_i.pass_busy),
      .servo_obank_i     (servo_view_i.obank),
      .servo_view_owned_i(servo_view_i.owned),
      .init_busy_i       (init_busy),
      .read_sel_o        (read_sel),
      .read_edge_o       (read_edge),
      .read_data_i       (read_data),
      .write_o           (reg_write),
      .error_o           (apb_error),
      .lut_req_o         (lut_req_o),
      .lut_rsp_i         (lut_rsp_i),
      .tmr_err_o         (own_err[OwnApb])
  );

  // Crossing timer
  tsk_ctrl_timer #(
      .OutLatency(OutLatency)
  ) u_timer (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .bc0_i                  (bc0_i && !bc0_block),
      .orbit_len_i            (orbit_len),
      .commit_i               (commit),
      .resync_i               (resync),
      .snap_take_i            (snap_take),
      .servo_stamp_o          (servo_stamp_o),
      .servo_stamp_first_o    (servo_stamp_first_o),
      .servo_stamp_sync_o     (servo_stamp_sync_o),
      .servo_stamp_bank_o     (servo_stamp_bank_o),
      .servo_synced_o         (servo_synced_o),
      .servo_resync_o         (servo_resync_o),
      .servo_drained_o        (servo_drained_o),
      .servo_giveback_change_i(servo_giveback_change_i),
      .servo_unsynced_busy_i  (servo_unsynced_busy_i),
      .launch_o               (launch_o),
      .ctx_o                  (ctx_o),
      .boundary_o             (boundary),
      .sync_launch_o          (sync_launch),
      .orbit_o                (orbit),
      .bc0_err_o              (bc0_err),
      .view_o                 (timer_view),
      .accept_bank_o          (accept_bank),
      .hold_next_o            (hold_next),
      .hold_start_o           (hold_start),
      .tmr_err_o              (own_err[OwnTimer])
  );

  assign sync_launch_o = sync_launch;

  // Snapshot
  tsk_ctrl_snap #(
      .OutLatency(OutLatency)
  ) u_snap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .boundary_i   (boundary),
      .sync_launch_i(sync_launch),
      .orbit_i      (orbit),
      .request_i    (snap_request),
      .release_i    (snap_release),
      .take_o       (snap_take),
      .ready_o      (snap_ready),
      .release_o    (snap_release_o),
      .view_o       (snap_view),
      .tmr_err_o    (own_err[OwnSnap])
  );

  // Configuration banks
  tsk_ctrl_cfg u_cfg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (reg_write),
      .cfg_o      (cfg_o),
      .servo_cfg_o(servo_cfg_o),
      .shape_cfg_o(shape_cfg_o),
      .read_sel_i (read_sel),
      .read_edge_i(read_edge),
      .read_bank_i(!timer_view.bank),
      .read_data_o(cfg_read_data),
      .tmr_err_o  (own_err[OwnCfg])
  );

  // Other registers
  tsk_ctrl_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .write_i          (reg_write),
      .apb_error_i      (apb_error),
      .commit_o         (commit),
      .resync_o         (resync),
      .snap_request_o   (snap_request),
      .snap_release_o   (snap_release),
      .orbit_len_o      (orbit_len),
      .recover_count_o  (recover_count_o),
      .irq_o            (irq_o),
      .timer_i          (timer_view),
      .bc0_err_i        (bc0_err),
      .sync_launch_i    (sync_launch),
      .halo_src_i       (halo_src_i),
      .snap_i           (snap_view),
      .snap_ready_i     (snap_ready),
      .lane_sticky_i    (lane_sticky_i),
      .lane_bad_i       (lane_bad_i),
      .spy_arm_o        (spy_arm_o),
      .spy_play_o       (spy_play_o),
      .spy_write_o      (spy_write_o),
      .spy_capturing_i  (spy_capturing_i),
      .spy_playing_i    (spy_playing_i),
      .spy_done_i       (spy_done_i),
      .servo_en_o       (servo_en_o),
      .servo_en_set_o   (servo_en_set_o),
      .servo_view_i     (servo_view_i),
      .servo_step_done_i(servo_step_done_i),
      .upset_en_o       (upset_en_o),
      .mem_init_o       (mem_init_o),
      .init_busy_o      (init_busy),
      .bc0_block_o      (bc0_block),
      .upset_found_i    (upset_found),
      .upset_corr_i     (upset_corr),
      .upset_uncorr_i   (upset_uncorr),
      .upset_loc_i      (upset_loc),
      .upset_vote_i     (upset_vote),
      .clear_corr_o     (clear_corr),
      .clear_uncorr_o   (clear_uncorr),
      .clear_loc_o      (clear_loc),
      .clear_vote_o     (clear_vote),
      .tmr_err_o        (own_err[OwnRegs]),
      .read_sel_i       (read_sel),
      .cfg_read_data_i  (cfg_read_data),
      .read_data_o      (read_data)
  );

  // Upset counts, location and vote count
  tsk_ctrl_upset u_upset (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .upset_i       (upset_i),
      .tmr_err_i     (tmr_err_i),
      .own_err_i     (|own_err),
      .clear_corr_i  (clear_corr),
      .clear_uncorr_i(clear_uncorr),
      .clear_loc_i   (clear_loc),
      .clear_vote_i  (clear_vote),
      .found_o       (upset_found),
      .corr_o        (upset_corr),
      .uncorr_o      (upset_uncorr),
      .loc_o         (upset_loc),
      .vote_o        (upset_vote)
  );

  `TSK_ASSERT(a_init_unsynced, mem_init_o.valid |-> !timer_view.synced && !launch_o)
  `TSK_ASSERT_NEVER(a_init_no_lut, mem_init_o.valid && lut_req_o.valid)
  `TSK_ASSERT(a_init_no_sync, mem_init_o.valid |=> !sync_launch)

  // A pass runs only on an owned table, so the offset read checks can rest on both bits
  `TSK_ASSERT(a_pass_owned, servo_view_i.pass_busy |-> servo_view_i.owned)

endmodule
