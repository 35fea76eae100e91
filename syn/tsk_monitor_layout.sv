// Reduced-size monitor for layout, with its first lanes built and at the ports, and every
// input registered
//
// The spy inside hands the lanes, the vertex and its playback choice to the receiver without
// a register, so alone under the port budgets of the unit constraints those paths would get
// 230 ps from input to output. In the top they start at registers, which we add here for
// every input. Some inputs also enable a thousand counter bits, and with the register the
// hold repair delays one short path per input bit instead. The monitor keeps the error
// counters and histogram slices of the built lanes, and its spy keeps the memories of every
// lane but captures and plays back only the built ones.
module tsk_monitor_layout
  import tsk_pkg::*;
#(
    parameter  int unsigned SpyDepth    = SpyDepthDefault,
    parameter  int unsigned BuiltLanes  = 2,
    localparam int unsigned BuiltSlices = BuiltLanes / 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      [BuiltLanes-1:0]       lane_valid_i,
    input logic      [BuiltLanes-1:0]       lane_sof_i,
    input logic      [BuiltLanes-1:0][31:0] lane_data_i,
    input logic                             vtx_valid_i,
    input logic      [     XingW-1:0]       vtx_crossing_i,
    input logic      [        ZW-1:0]       vtx_z_i,
    input logic                             vtx_t_valid_i,
    input vtx_time_t                        vtx_t_i,

    output logic      [BuiltLanes-1:0]       lane_valid_o,
    output logic      [BuiltLanes-1:0]       lane_sof_o,
    output logic      [BuiltLanes-1:0][31:0] lane_data_o,
    output logic                             lane_reset_o,
    output logic                             vtx_valid_o,
    output logic      [     XingW-1:0]       vtx_crossing_o,
    output logic      [        ZW-1:0]       vtx_z_o,
    output logic                             vtx_t_valid_o,
    output vtx_time_t                        vtx_t_o,

    input logic launch_i,
    input ctx_t launch_ctx_i,

    input logic               vtx_done_i,
    input logic               vtx_taken_i,
    input logic      [ZW-1:0] vtx_taken_z_i,
    input logic               vtx_taken_t_valid_i,
    input vtx_time_t          vtx_taken_t_i,

    input  logic [BuiltLanes-1:0]               health_sticky_i,
    input  logic [BuiltLanes-1:0][RecoverW-1:0] health_count_i,
    input  logic                                health_save_i,
    output logic                                health_load_o,
    output logic [BuiltLanes-1:0]               health_sticky_o,
    output logic [BuiltLanes-1:0][RecoverW-1:0] health_count_o,

    input corr_cell_t [BuiltSlices-1:0] corr_i,
    input logic       [BuiltSlices-1:0] corr_mark_i,
    input logic                         corr_start_i,
    input ctx_t                         corr_ctx_i,

    input cfg_t [1:0] cfg_i,

    input  servo_filter_t                      servo_filter_i,
    input  servo_count_req_t [BuiltSlices-1:0] servo_count_i,
    output servo_count_t     [BuiltSlices-1:0] servo_count_o,

    input logic                       err_valid_i,
    input ctx_t                       err_ctx_i,
    input lane_err_t [BuiltLanes-1:0] err_i,

    input logic        flag_valid_i,
    input flag_event_t flag_i,
    input ctx_t        flag_ctx_i,

    input logic snap_release_i,

    input  logic spy_arm_i,
    input  logic spy_play_i,
    input  logic spy_write_i,
    output logic spy_capturing_o,
    output logic spy_playing_o,
    output logic spy_done_o,

    input  lut_req_t lut_req_i,
    output lut_rsp_t lut_rsp_o,

    input  logic                            upset_en_i,
    input  mem_init_t                       mem_init_i,
    output upset_report_t                   upset_o,
    output logic          [BuiltSlices-1:0] servo_count_bad_o
);

  `include "tsk_assert.svh"

  `TSK_ASSERT_ELAB(a_built_lanes, BuiltLanes >= 2 && BuiltLanes < NumLanes && BuiltLanes % 2 == 0)

  // Port registers
  logic [BuiltLanes-1:0] lane_valid_q;
  logic [BuiltLanes-1:0] lane_sof_q;
  logic [BuiltLanes-1:0][31:0] lane_data_q;
  logic vtx_valid_q;
  logic [XingW-1:0] vtx_crossing_q;
  logic [ZW-1:0] vtx_z_q;
  logic vtx_t_valid_q;
  vtx_time_t vtx_t_q;
  logic launch_q;
  ctx_t launch_ctx_q;
  logic vtx_done_q;
  logic vtx_taken_q;
  logic [ZW-1:0] vtx_taken_z_q;
  logic vtx_taken_t_valid_q;
  vtx_time_t vtx_taken_t_q;
  logic [BuiltLanes-1:0] health_sticky_q;
  logic [BuiltLanes-1:0][RecoverW-1:0] health_count_q;
  logic health_save_q;
  corr_cell_t [BuiltSlices-1:0] corr_q;
  logic [BuiltSlices-1:0] corr_mark_q;
  logic corr_start_q;
  ctx_t corr_ctx_q;
  cfg_t [1:0] cfg_q;
  servo_filter_t servo_filter_q;
  servo_count_req_t [BuiltSlices-1:0] servo_count_q;
  logic err_valid_q;
  ctx_t err_ctx_q;
  lane_err_t [BuiltLanes-1:0] err_q;
  logic flag_valid_q;
  flag_event_t flag_q;
  ctx_t flag_ctx_q;
  logic snap_release_q;
  logic spy_arm_q;
  logic spy_play_q;
  logic spy_write_q;
  lut_req_t lut_req_q;
  logic upset_en_q;
  mem_init_t mem_init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
      lane_sof_q <= '0;
      vtx_valid_q <= 1'b0;
      vtx_t_valid_q <= 1'b0;
      launch_q <= 1'b0;
      vtx_done_q <= 1'b0;
      health_save_q <= 1'b0;
      corr_start_q <= 1'b0;
      err_valid_q <= 1'b0;
      flag_valid_q <= 1'b0;
      snap_release_q <= 1'b0;
      spy_arm_q <= 1'b0;
      spy_play_q <= 1'b0;
      spy_write_q <= 1'b0;
      lut_req_q <= '0;
      corr_mark_q <= '0;
      servo_count_q <= '0;
      upset_en_q <= 1'b0;
      mem_init_q <= '0;
    end else begin
      lane_valid_q <= lane_valid_i;
      lane_sof_q <= lane_sof_i;
      vtx_valid_q <= vtx_valid_i;
      vtx_t_valid_q <= vtx_t_valid_i;
      launch_q <= launch_i;
      vtx_done_q <= vtx_done_i;
      health_save_q <= health_save_i;
      corr_start_q <= corr_start_i;
      err_valid_q <= err_valid_i;
      flag_valid_q <= flag_valid_i;
      snap_release_q <= snap_release_i;
      spy_arm_q <= spy_arm_i;
      spy_play_q <= spy_play_i;
      spy_write_q <= spy_write_i;
      lut_req_q <= lut_req_i;
      corr_mark_q <= corr_mark_i;
      servo_count_q <= servo_count_i;
      upset_en_q <= upset_en_i;
      mem_init_q <= mem_init_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_data_q <= lane_data_i;
    vtx_crossing_q <= vtx_crossing_i;
    vtx_z_q <= vtx_z_i;
    vtx_t_q <= vtx_t_i;
    launch_ctx_q <= launch_ctx_i;
    vtx_taken_q <= vtx_taken_i;
    vtx_taken_z_q <= vtx_taken_z_i;
    vtx_taken_t_valid_q <= vtx_taken_t_valid_i;
    vtx_taken_t_q <= vtx_taken_t_i;
    health_sticky_q <= health_sticky_i;
    health_count_q <= health_count_i;
    corr_q <= corr_i;
    corr_ctx_q <= corr_ctx_i;
    cfg_q <= cfg_i;
    servo_filter_q <= servo_filter_i;
    err_ctx_q <= err_ctx_i;
    err_q <= err_i;
    flag_q <= flag_i;
    flag_ctx_q <= flag_ctx_i;
  end

  // Unit ports at full width, the lanes left out idle
  logic [NumLanes-1:0] lane_valid;
  logic [NumLanes-1:0] lane_sof;
  logic [NumLanes-1:0][31:0] lane_data;
  logic [NumLanes-1:0] lane_valid_out;
  logic [NumLanes-1:0] lane_sof_out;
  logic [NumLanes-1:0][31:0] lane_data_out;
  health_t health;
  health_t health_out;
  corr_cell_t [NumSlices-1:0] corr;
  logic [NumSlices-1:0] corr_mark;
  servo_count_req_t [NumSlices-1:0] servo_count;
  servo_count_t [NumSlices-1:0] servo_count_out;
  logic [NumSlices-1:0] servo_count_bad_out;
  lane_err_t [NumLanes-1:0] err;

  always_comb begin
    lane_valid = '0;
    lane_sof = '0;
    lane_data = '0;
    health = '0;
    corr = '0;
    corr_mark = '0;
    servo_count = '0;
    err = '0;
    lane_valid[BuiltLanes-1:0] = lane_valid_q;
    lane_sof[BuiltLanes-1:0] = lane_sof_q;
    lane_data[BuiltLanes-1:0] = lane_data_q;
    health.sticky[BuiltLanes-1:0] = health_sticky_q;
    health.count[BuiltLanes-1:0] = health_count_q;
    corr[BuiltSlices-1:0] = corr_q;
    corr_mark[BuiltSlices-1:0] = corr_mark_q;
    servo_count[BuiltSlices-1:0] = servo_count_q;
    err[BuiltLanes-1:0] = err_q;
  end

  tsk_monitor #(
      .SpyDepth  (SpyDepth),
      .BuiltLanes(BuiltLanes)
  ) u_monitor (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lane_valid_i       (lane_valid),
      .lane_sof_i         (lane_sof),
      .lane_data_i        (lane_data),
      .vtx_valid_i        (vtx_valid_q),
      .vtx_crossing_i     (vtx_crossing_q),
      .vtx_z_i            (vtx_z_q),
      .vtx_t_valid_i      (vtx_t_valid_q),
      .vtx_t_i            (vtx_t_q),
      .lane_valid_o       (lane_valid_out),
      .lane_sof_o         (lane_sof_out),
      .lane_data_o        (lane_data_out),
      .lane_reset_o       (lane_reset_o),
      .vtx_valid_o        (vtx_valid_o),
      .vtx_crossing_o     (vtx_crossing_o),
      .vtx_z_o            (vtx_z_o),
      .vtx_t_valid_o      (vtx_t_valid_o),
      .vtx_t_o            (vtx_t_o),
      .launch_i           (launch_q),
      .launch_ctx_i       (launch_ctx_q),
      .vtx_done_i         (vtx_done_q),
      .vtx_taken_i        (vtx_taken_q),
      .vtx_taken_z_i      (vtx_taken_z_q),
      .vtx_taken_t_valid_i(vtx_taken_t_valid_q),
      .vtx_taken_t_i      (vtx_taken_t_q),
      .health_i           (health),
      .health_save_i      (health_save_q),
      .health_load_o      (health_load_o),
      .health_o           (health_out),
      .corr_i             (corr),
      .corr_mark_i        (corr_mark),
      .corr_start_i       (corr_start_q),
      .corr_ctx_i         (corr_ctx_q),
      .cfg_i              (cfg_q),
      .servo_filter_i     (servo_filter_q),
      .servo_count_i      (servo_count),
      .servo_count_o      (servo_count_out),
      .err_valid_i        (err_valid_q),
      .err_ctx_i          (err_ctx_q),
      .err_i              (err),
      .flag_valid_i       (flag_valid_q),
      .flag_i             (flag_q),
      .flag_ctx_i         (flag_ctx_q),
      .snap_release_i     (snap_release_q),
      .spy_arm_i          (spy_arm_q),
      .spy_play_i         (spy_play_q),
      .spy_write_i        (spy_write_q),
      .spy_capturing_o    (spy_capturing_o),
      .spy_playing_o      (spy_playing_o),
      .spy_done_o         (spy_done_o),
      .lut_req_i          (lut_req_q),
      .lut_rsp_o          (lut_rsp_o),
      .upset_en_i         (upset_en_q),
      .mem_init_i         (mem_init_q),
      .upset_o            (upset_o),
      .servo_count_bad_o  (servo_count_bad_out)
  );

  assign lane_valid_o = lane_valid_out[BuiltLanes-1:0];
  assign lane_sof_o = lane_sof_out[BuiltLanes-1:0];
  assign lane_data_o = lane_data_out[BuiltLanes-1:0];
  assign health_sticky_o = health_out.sticky[BuiltLanes-1:0];
  assign health_count_o = health_out.count[BuiltLanes-1:0];
  assign servo_count_o = servo_count_out[BuiltSlices-1:0];
  assign servo_count_bad_o = servo_count_bad_out[BuiltSlices-1:0];

  logic unused_outputs;
  assign unused_outputs = ^{
    lane_valid_out[NumLanes-1:BuiltLanes],
    lane_sof_out[NumLanes-1:BuiltLanes],
    lane_data_out[NumLanes-1:BuiltLanes],
    health_out.sticky[NumLanes-1:BuiltLanes],
    health_out.count[NumLanes-1:BuiltLanes],
    servo_count_out[NumSlices-1:BuiltSlices],
    servo_count_bad_out[NumSlices-1:BuiltSlices]
  };

endmodule
