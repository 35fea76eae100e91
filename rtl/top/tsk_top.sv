// Torsk-L1T region processor
//
// Every input is registered once and every output lane once. The exchange unit delays the
// links, the vertex and the launch by two more cycles for the receiver and the spy, so they
// see a header of link port cycle T_N + s at their launch + s, and the output unit starts a
// frame OUT_LATENCY - 2 cycles after the timer's launch. The control unit owns the crossing
// timer and both configuration banks. Every stream between units carries its crossing
// context, so no unit has a timer of its own. The calibration servo takes each launch from the
// timer and hands its offset bank and marks to the receiver beside the context.
module tsk_top
  import tsk_pkg::*;
#(
    parameter int unsigned OUT_LATENCY = 240,
    parameter int unsigned SPY_DEPTH   = SpyDepthDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input logic bc0_i,

    input logic [NumLanes-1:0]       lane_valid_i,
    input logic [NumLanes-1:0]       lane_sof_i,
    input logic [NumLanes-1:0][31:0] lane_data_i,

    input logic                  vtx_valid_i,
    input logic      [XingW-1:0] vtx_crossing_i,
    input logic      [   ZW-1:0] vtx_z_i,
    input logic                  vtx_t_valid_i,
    input vtx_time_t             vtx_t_i,

    input halo_src_t halo_src_i,

    output logic [NumXchgStreams-1:0]       xchg_valid_o,
    output logic [NumXchgStreams-1:0]       xchg_sof_o,
    output logic [NumXchgStreams-1:0][31:0] xchg_data_o,

    input logic [NumXchgStreams-1:0]       xchg_valid_i,
    input logic [NumXchgStreams-1:0]       xchg_sof_i,
    input logic [NumXchgStreams-1:0][31:0] xchg_data_i,

    output logic [OutLanes-1:0]       out_valid_o,
    output logic [OutLanes-1:0]       out_sof_o,
    output logic [OutLanes-1:0][31:0] out_data_o,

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

    output logic irq_o
);

  `include "tsk_assert.svh"

  localparam int unsigned OutOffset = OUT_LATENCY - InputRegStages - OutputRegStages;

  `TSK_ASSERT_ELAB(a_latency_max, OUT_LATENCY <= MaxOutLatency)
  `TSK_ASSERT_ELAB(a_latency_min, OUT_LATENCY >= PipelineDepth)

  logic rst_n;

  // Reset release
  tsk_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Orbit marker
  logic bc0_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) bc0_q <= 1'b0;
    else bc0_q <= bc0_i;
  end

  // Control
  logic launch;
  ctx_t launch_ctx;
  logic sync_launch;
  halo_src_t halo_src;
  cfg_t [1:0] cfg;
  shape_cfg_t [1:0] shape_cfg;
  logic [RecoverW-1:0] recover_count;
  lut_req_t lut_req;
  lut_rsp_t lut_rsp;
  lut_rsp_t lut_rsp_tcorr;
  lut_rsp_t lut_rsp_weight;
  lut_rsp_t lut_rsp_classify;
  lut_rsp_t lut_rsp_monitor;
  logic snap_release;
  logic spy_arm;
  logic spy_play;
  logic spy_write;
  logic spy_capturing;
  logic spy_playing;
  logic spy_done;
  lane_mask_t lane_sticky;
  logic lane_bad;
  logic servo_stamp;
  logic servo_stamp_first;
  logic servo_stamp_sync;
  logic servo_stamp_bank;
  logic servo_synced;
  logic servo_resync;
  logic servo_drained;
  logic servo_en;
  logic servo_en_set;
  servo_cfg_t [1:0] servo_cfg;
  logic servo_giveback_change;
  logic servo_unsynced_busy;
  servo_view_t servo_view;
  logic servo_step_done;

  assign lut_rsp = lut_rsp_tcorr | lut_rsp_weight | lut_rsp_classify | lut_rsp_monitor;

  // Upset protection
  logic upset_en;
  mem_init_t mem_init;
  upset_report_t [UpsetSources-1:0] upset_report;
  logic [TmrUnits-1:0] tmr_err;

  tsk_ctrl #(
      .OutLatency(OUT_LATENCY)
  ) u_ctrl (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .psel_i                 (psel_i),
      .penable_i              (penable_i),
      .pwrite_i               (pwrite_i),
      .paddr_i                (paddr_i),
      .pwdata_i               (pwdata_i),
      .pstrb_i                (pstrb_i),
      .pprot_i                (pprot_i),
      .prdata_o               (prdata_o),
      .pready_o               (pready_o),
      .pslverr_o              (pslverr_o),
      .irq_o                  (irq_o),
      .bc0_i                  (bc0_q),
      .launch_o               (launch),
      .ctx_o                  (launch_ctx),
      .sync_launch_o          (sync_launch),
      .halo_src_i             (halo_src),
      .cfg_o                  (cfg),
      .shape_cfg_o            (shape_cfg),
      .recover_count_o        (recover_count),
      .lut_req_o              (lut_req),
      .lut_rsp_i              (lut_rsp),
      .lane_sticky_i          (lane_sticky),
      .lane_bad_i             (lane_bad),
      .snap_release_o         (snap_release),
      .spy_arm_o              (spy_arm),
      .spy_play_o             (spy_play),
      .spy_write_o            (spy_write),
      .spy_capturing_i        (spy_capturing),
      .spy_playing_i          (spy_playing),
      .spy_done_i             (spy_done),
      .servo_stamp_o          (servo_stamp),
      .servo_stamp_first_o    (servo_stamp_first),
      .servo_stamp_sync_o     (servo_stamp_sync),
      .servo_stamp_bank_o     (servo_stamp_bank),
      .servo_synced_o         (servo_synced),
      .servo_resync_o         (servo_resync),
      .servo_drained_o        (servo_drained),
      .servo_en_o             (servo_en),
      .servo_en_set_o         (servo_en_set),
      .servo_cfg_o            (servo_cfg),
      .servo_giveback_change_i(servo_giveback_change),
      .servo_unsynced_busy_i  (servo_unsynced_busy),
      .servo_view_i           (servo_view),
      .servo_step_done_i      (servo_step_done),
      .upset_en_o             (upset_en),
      .mem_init_o             (mem_init),
      .upset_i                (upset_report),
      .tmr_err_i              (tmr_err)
  );

  // Halo exchange and input stage
  logic [NumLanes-1:0] lane_valid;
  logic [NumLanes-1:0] lane_sof;
  logic [NumLanes-1:0][31:0] lane_data;
  logic vtx_valid;
  logic [XingW-1:0] vtx_crossing;
  logic [ZW-1:0] vtx_z;
  logic vtx_t_valid;
  vtx_time_t vtx_t;
  logic rx_launch;
  ctx_t rx_launch_ctx;
  logic rx_spy_arm;
  logic rx_spy_play;
  logic rx_spy_write;

  tsk_xchg u_xchg (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .lane_valid_i  (lane_valid_i),
      .lane_sof_i    (lane_sof_i),
      .lane_data_i   (lane_data_i),
      .vtx_valid_i   (vtx_valid_i),
      .vtx_crossing_i(vtx_crossing_i),
      .vtx_z_i       (vtx_z_i),
      .vtx_t_valid_i (vtx_t_valid_i),
      .vtx_t_i       (vtx_t_i),
      .halo_src_i    (halo_src_i),
      .xchg_valid_i  (xchg_valid_i),
      .xchg_sof_i    (xchg_sof_i),
      .xchg_data_i   (xchg_data_i),
      .xchg_valid_o  (xchg_valid_o),
      .xchg_sof_o    (xchg_sof_o),
      .xchg_data_o   (xchg_data_o),
      .launch_i      (launch),
      .ctx_i         (launch_ctx),
      .sync_launch_i (sync_launch),
      .rx_launch_o   (rx_launch),
      .rx_ctx_o      (rx_launch_ctx),
      .spy_arm_i     (spy_arm),
      .spy_play_i    (spy_play),
      .spy_write_i   (spy_write),
      .rx_spy_arm_o  (rx_spy_arm),
      .rx_spy_play_o (rx_spy_play),
      .rx_spy_write_o(rx_spy_write),
      .lane_valid_o  (lane_valid),
      .lane_sof_o    (lane_sof),
      .lane_data_o   (lane_data),
      .vtx_valid_o   (vtx_valid),
      .vtx_crossing_o(vtx_crossing),
      .vtx_z_o       (vtx_z),
      .vtx_t_valid_o (vtx_t_valid),
      .vtx_t_o       (vtx_t),
      .halo_src_o    (halo_src),
      .tmr_err_o     (tmr_err[TmrXchg])
  );

  // Input spy and playback sit in front of the receiver
  logic [NumLanes-1:0] rx_valid;
  logic [NumLanes-1:0] rx_sof;
  logic [NumLanes-1:0][31:0] rx_data;
  logic rx_vtx_valid;
  logic [XingW-1:0] rx_vtx_crossing;
  logic [ZW-1:0] rx_vtx_z;
  logic rx_vtx_t_valid;
  vtx_time_t rx_vtx_t;
  logic rx_lane_reset;
  health_t health;
  logic health_save;
  logic health_load;
  health_t health_restore;

  // Receiver
  servo_ctx_t rx_servo;
  slice_cell_t [NumSlices-1:0] rx_cell;
  logic rx_cell_start;
  ctx_t rx_cell_ctx;
  servo_ctx_t rx_cell_servo;
  logic et_valid;
  logic [2:0] et_group;
  et_rows_t et_rows;
  ctx_t et_ctx;
  logic err_event_valid;
  ctx_t err_event_ctx;
  lane_err_t [NumLanes-1:0] err_event;
  logic vtx_done;
  logic vtx_taken;
  logic [ZW-1:0] vtx_taken_z;
  logic vtx_taken_t_valid;
  vtx_time_t vtx_taken_t;
  event_time_t rx_event_time;

  tsk_rx u_rx (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .lane_valid_i       (rx_valid),
      .lane_sof_i         (rx_sof),
      .lane_data_i        (rx_data),
      .lane_reset_i       (rx_lane_reset),
      .vtx_valid_i        (rx_vtx_valid),
      .vtx_crossing_i     (rx_vtx_crossing),
      .vtx_z_i            (rx_vtx_z),
      .vtx_t_valid_i      (rx_vtx_t_valid),
      .vtx_t_i            (rx_vtx_t),
      .launch_i           (rx_launch),
      .ctx_i              (rx_launch_ctx),
      .servo_ctx_i        (rx_servo),
      .cfg_i              (cfg),
      .recover_count_i    (recover_count),
      .health_o           (health),
      .health_save_o      (health_save),
      .health_load_i      (health_load),
      .health_i           (health_restore),
      .lane_sticky_o      (lane_sticky),
      .lane_bad_o         (lane_bad),
      .vtx_done_o         (vtx_done),
      .vtx_taken_o        (vtx_taken),
      .vtx_taken_z_o      (vtx_taken_z),
      .vtx_taken_t_valid_o(vtx_taken_t_valid),
      .vtx_taken_t_o      (vtx_taken_t),
      .cell_o             (rx_cell),
      .cell_start_o       (rx_cell_start),
      .cell_ctx_o         (rx_cell_ctx),
      .cell_servo_o       (rx_cell_servo),
      .event_time_o       (rx_event_time),
      .et_valid_o         (et_valid),
      .et_group_o         (et_group),
      .et_rows_o          (et_rows),
      .et_ctx_o           (et_ctx),
      .err_valid_o        (err_event_valid),
      .err_ctx_o          (err_event_ctx),
      .err_o              (err_event)
  );

  // Time correction
  logic servo_slot;
  servo_offset_req_t [NumSlices-1:0] servo_offset_req;
  logic [NumSlices-1:0][OffsetW-1:0] servo_offset_rdata;
  logic [NumSlices-1:0] servo_offset_bad;
  corr_cell_t [NumSlices-1:0] corr_cell;
  logic [NumSlices-1:0] corr_mark;
  logic corr_start;
  ctx_t corr_ctx;

  tsk_tcorr u_tcorr (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cell_i       (rx_cell),
      .cell_start_i (rx_cell_start),
      .cell_ctx_i   (rx_cell_ctx),
      .cell_servo_i (rx_cell_servo),
      .event_time_i (rx_event_time),
      .cfg_i        (cfg),
      .lut_req_i    (lut_req),
      .lut_rsp_o    (lut_rsp_tcorr),
      .servo_slot_o (servo_slot),
      .servo_req_i  (servo_offset_req),
      .servo_rdata_o(servo_offset_rdata),
      .servo_bad_o  (servo_offset_bad),
      .upset_en_i   (upset_en),
      .mem_init_i   (mem_init),
      .upset_o      (upset_report[UpsetSrcTcorr]),
      .tmr_err_o    (tmr_err[TmrTcorr]),
      .corr_o       (corr_cell),
      .corr_mark_o  (corr_mark),
      .corr_start_o (corr_start),
      .corr_ctx_o   (corr_ctx)
  );

  // Weighting
  wcell_t [NumSlices-1:0] wcell;
  logic wcell_start;
  ctx_t wcell_ctx;
  xing_upset_t xing_upset;

  tsk_weight u_weight (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .corr_i       (corr_cell),
      .corr_start_i (corr_start),
      .corr_ctx_i   (corr_ctx),
      .cfg_i        (cfg),
      .lut_req_i    (lut_req),
      .lut_rsp_o    (lut_rsp_weight),
      .upset_en_i   (upset_en),
      .mem_init_i   (mem_init),
      .upset_o      (upset_report[UpsetSrcWeight]),
      .tmr_err_o    (tmr_err[TmrWeight]),
      .xing_upset_o (xing_upset),
      .wcell_o      (wcell),
      .wcell_start_o(wcell_start),
      .wcell_ctx_o  (wcell_ctx)
  );

  // Tower accumulator
  logic mom_valid;
  logic [2:0] mom_group;
  mom_rows_t mom_rows;
  ctx_t mom_ctx;

  tsk_acc u_acc (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .wcell_i      (wcell),
      .wcell_start_i(wcell_start),
      .wcell_ctx_i  (wcell_ctx),
      .mom_valid_o  (mom_valid),
      .mom_group_o  (mom_group),
      .mom_rows_o   (mom_rows),
      .mom_ctx_o    (mom_ctx)
  );

  // Jet finder
  logic cand_valid;
  logic [2:0] cand_group;
  cand_t [SlotsPerGroup-1:0] cand;
  ctx_t cand_ctx;

  tsk_jetfind u_jetfind (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .et_valid_i  (et_valid),
      .et_group_i  (et_group),
      .et_rows_i   (et_rows),
      .et_ctx_i    (et_ctx),
      .cfg_i       (cfg),
      .shape_cfg_i (shape_cfg),
      .cand_valid_o(cand_valid),
      .cand_group_o(cand_group),
      .cand_o      (cand),
      .cand_ctx_o  (cand_ctx)
  );

  // Sorter
  logic rank_valid;
  rank_t [NumJets-1:0] rank;
  logic [SeedCountW-1:0] rank_seed_count;
  ctx_t rank_ctx;

  tsk_sort u_sort (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cand_valid_i(cand_valid),
      .cand_group_i(cand_group),
      .cand_i      (cand),
      .cand_ctx_i  (cand_ctx),
      .rank_valid_o(rank_valid),
      .rank_o      (rank),
      .seed_count_o(rank_seed_count),
      .rank_ctx_o  (rank_ctx)
  );

  // Jet timing
  logic tjet_valid;
  logic [2:0] tjet_pair;
  tjet_t [JetsPerCycle-1:0] tjet;
  logic [SeedCountW-1:0] tjet_seed_count;
  ctx_t tjet_ctx;

  tsk_jettime u_jettime (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .mom_valid_i (mom_valid),
      .mom_group_i (mom_group),
      .mom_rows_i  (mom_rows),
      .mom_ctx_i   (mom_ctx),
      .cand_valid_i(cand_valid),
      .cand_group_i(cand_group),
      .cand_i      (cand),
      .cand_ctx_i  (cand_ctx),
      .rank_valid_i(rank_valid),
      .rank_i      (rank),
      .seed_count_i(rank_seed_count),
      .rank_ctx_i  (rank_ctx),
      .cfg_i       (cfg),
      .tjet_valid_o(tjet_valid),
      .tjet_pair_o (tjet_pair),
      .tjet_o      (tjet),
      .seed_count_o(tjet_seed_count),
      .tjet_ctx_o  (tjet_ctx)
  );

  // Classifier
  logic fjet_valid;
  logic [2:0] fjet_pair;
  fjet_t [JetsPerCycle-1:0] fjet;
  logic summary_valid;
  summary_t summary;
  logic [SeedCountW-1:0] fjet_seed_count;
  ctx_t fjet_ctx;

  tsk_classify u_classify (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .tjet_valid_i   (tjet_valid),
      .tjet_pair_i    (tjet_pair),
      .tjet_i         (tjet),
      .seed_count_i   (tjet_seed_count),
      .tjet_ctx_i     (tjet_ctx),
      .cfg_i          (cfg),
      .shape_cfg_i    (shape_cfg),
      .lut_req_i      (lut_req),
      .lut_rsp_o      (lut_rsp_classify),
      .upset_en_i     (upset_en),
      .mem_init_i     (mem_init),
      .upset_o        (upset_report[UpsetSrcClassify]),
      .tmr_err_o      (tmr_err[TmrClassify]),
      .xing_upset_i   (xing_upset),
      .fjet_valid_o   (fjet_valid),
      .fjet_pair_o    (fjet_pair),
      .fjet_o         (fjet),
      .summary_valid_o(summary_valid),
      .summary_o      (summary),
      .seed_count_o   (fjet_seed_count),
      .fjet_ctx_o     (fjet_ctx)
  );

  // Output framer and latency buffer
  logic [OutLanes-1:0] out_valid;
  logic [OutLanes-1:0] out_sof;
  logic [OutLanes-1:0][31:0] out_data;
  logic flag_valid;
  flag_event_t flag_event;
  ctx_t flag_ctx;

  tsk_out #(
      .OutOffset(OutOffset)
  ) u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .launch_i       (launch),
      .launch_ctx_i   (launch_ctx),
      .fjet_valid_i   (fjet_valid),
      .fjet_pair_i    (fjet_pair),
      .fjet_i         (fjet),
      .summary_valid_i(summary_valid),
      .summary_i      (summary),
      .seed_count_i   (fjet_seed_count),
      .fjet_ctx_i     (fjet_ctx),
      .out_valid_o    (out_valid),
      .out_sof_o      (out_sof),
      .out_data_o     (out_data),
      .flag_valid_o   (flag_valid),
      .flag_o         (flag_event),
      .flag_ctx_o     (flag_ctx),
      .tmr_err_o      (tmr_err[TmrOut])
  );

  // Monitor, spy and playback
  servo_filter_t servo_filter;
  servo_count_req_t [NumSlices-1:0] servo_count_req;
  servo_count_t [NumSlices-1:0] servo_count;
  logic [NumSlices-1:0] servo_count_bad;

  tsk_monitor #(
      .SpyDepth  (SPY_DEPTH),
      .OutLatency(OUT_LATENCY)
  ) u_monitor (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .lane_valid_i       (lane_valid),
      .lane_sof_i         (lane_sof),
      .lane_data_i        (lane_data),
      .vtx_valid_i        (vtx_valid),
      .vtx_crossing_i     (vtx_crossing),
      .vtx_z_i            (vtx_z),
      .vtx_t_valid_i      (vtx_t_valid),
      .vtx_t_i            (vtx_t),
      .lane_valid_o       (rx_valid),
      .lane_sof_o         (rx_sof),
      .lane_data_o        (rx_data),
      .lane_reset_o       (rx_lane_reset),
      .vtx_valid_o        (rx_vtx_valid),
      .vtx_crossing_o     (rx_vtx_crossing),
      .vtx_z_o            (rx_vtx_z),
      .vtx_t_valid_o      (rx_vtx_t_valid),
      .vtx_t_o            (rx_vtx_t),
      .launch_i           (rx_launch),
      .launch_ctx_i       (rx_launch_ctx),
      .vtx_done_i         (vtx_done),
      .vtx_taken_i        (vtx_taken),
      .vtx_taken_z_i      (vtx_taken_z),
      .vtx_taken_t_valid_i(vtx_taken_t_valid),
      .vtx_taken_t_i      (vtx_taken_t),
      .health_i           (health),
      .health_save_i      (health_save),
      .health_load_o      (health_load),
      .health_o           (health_restore),
      .corr_i             (corr_cell),
      .corr_mark_i        (corr_mark),
      .corr_start_i       (corr_start),
      .corr_ctx_i         (corr_ctx),
      .cfg_i              (cfg),
      .err_valid_i        (err_event_valid),
      .err_ctx_i          (err_event_ctx),
      .err_i              (err_event),
      .flag_valid_i       (flag_valid),
      .flag_i             (flag_event),
      .flag_ctx_i         (flag_ctx),
      .snap_release_i     (snap_release),
      .spy_arm_i          (rx_spy_arm),
      .spy_play_i         (rx_spy_play),
      .spy_write_i        (rx_spy_write),
      .spy_capturing_o    (spy_capturing),
      .spy_playing_o      (spy_playing),
      .spy_done_o         (spy_done),
      .lut_req_i          (lut_req),
      .lut_rsp_o          (lut_rsp_monitor),
      .servo_filter_i     (servo_filter),
      .servo_count_i      (servo_count_req),
      .servo_count_o      (servo_count),
      .servo_count_bad_o  (servo_count_bad),
      .upset_en_i         (upset_en),
      .mem_init_i         (mem_init),
      .upset_o            (upset_report[UpsetSrcMonitor])
  );

  // Calibration servo
  tsk_servo u_servo (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .stamp_i          (servo_stamp),
      .stamp_first_i    (servo_stamp_first),
      .stamp_sync_i     (servo_stamp_sync),
      .stamp_bank_i     (servo_stamp_bank),
      .synced_i         (servo_synced),
      .resync_i         (servo_resync),
      .drained_i        (servo_drained),
      .en_i             (servo_en),
      .en_set_i         (servo_en_set),
      .cfg_i            (servo_cfg),
      .spy_capturing_i  (spy_capturing),
      .spy_playing_i    (spy_playing),
      .giveback_change_o(servo_giveback_change),
      .unsynced_busy_o  (servo_unsynced_busy),
      .view_o           (servo_view),
      .step_done_o      (servo_step_done),
      .rx_servo_o       (rx_servo),
      .slot_i           (servo_slot),
      .offset_req_o     (servo_offset_req),
      .offset_rdata_i   (servo_offset_rdata),
      .offset_bad_i     (servo_offset_bad),
      .filter_o         (servo_filter),
      .count_req_o      (servo_count_req),
      .count_i          (servo_count),
      .count_bad_i      (servo_count_bad),
      .tmr_err_o        (tmr_err[TmrServo])
  );

  // Output registers
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_o <= '0;
      out_sof_o   <= '0;
      out_data_o  <= '0;
    end else begin
      out_valid_o <= out_valid;
      out_sof_o   <= out_sof;
      out_data_o  <= out_data;
    end
  end

endmodule
