// Input spy for layout, with its first lanes at the ports and every input registered
//
// The spy hands the lanes, the vertex and its playback choice to the receiver without a
// register, so alone under the port budgets of the unit constraints those paths would get
// 230 ps from input to output. In the top they start at registers, which we add here for
// every input, so hold repair delays one short path per input bit. Every lane keeps its
// memories, which the LUT bus still reaches, but only the built lanes capture and play back
// through ports, to keep that repair within bounds.
module tsk_mon_spy_layout
  import tsk_pkg::*;
#(
    parameter int unsigned SpyDepth   = SpyDepthDefault,
    parameter int unsigned BuiltLanes = 2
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

    input logic               launch_i,
    input xing_t              launch_xing_i,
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

    input  logic spy_arm_i,
    input  logic spy_play_i,
    input  logic spy_write_i,
    output logic spy_capturing_o,
    output logic spy_playing_o,
    output logic spy_done_o,

    input  lut_req_t lut_req_i,
    output lut_rsp_t lut_rsp_o
);

  `include "tsk_assert.svh"

  `TSK_ASSERT_ELAB(a_built_lanes, BuiltLanes >= 1 && BuiltLanes < NumLanes)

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
  xing_t launch_xing_q;
  logic vtx_done_q;
  logic vtx_taken_q;
  logic [ZW-1:0] vtx_taken_z_q;
  logic vtx_taken_t_valid_q;
  vtx_time_t vtx_taken_t_q;
  logic [BuiltLanes-1:0] health_sticky_q;
  logic [BuiltLanes-1:0][RecoverW-1:0] health_count_q;
  logic health_save_q;
  logic spy_arm_q;
  logic spy_play_q;
  logic spy_write_q;
  lut_req_t lut_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
      lane_sof_q <= '0;
      vtx_valid_q <= 1'b0;
      vtx_t_valid_q <= 1'b0;
      launch_q <= 1'b0;
      vtx_done_q <= 1'b0;
      health_save_q <= 1'b0;
      spy_arm_q <= 1'b0;
      spy_play_q <= 1'b0;
      spy_write_q <= 1'b0;
      lut_req_q <= '0;
    end else begin
      lane_valid_q <= lane_valid_i;
      lane_sof_q <= lane_sof_i;
      vtx_valid_q <= vtx_valid_i;
      vtx_t_valid_q <= vtx_t_valid_i;
      launch_q <= launch_i;
      vtx_done_q <= vtx_done_i;
      health_save_q <= health_save_i;
      spy_arm_q <= spy_arm_i;
      spy_play_q <= spy_play_i;
      spy_write_q <= spy_write_i;
      lut_req_q <= lut_req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_data_q <= lane_data_i;
    vtx_crossing_q <= vtx_crossing_i;
    vtx_z_q <= vtx_z_i;
    vtx_t_q <= vtx_t_i;
    launch_xing_q <= launch_xing_i;
    vtx_taken_q <= vtx_taken_i;
    vtx_taken_z_q <= vtx_taken_z_i;
    vtx_taken_t_valid_q <= vtx_taken_t_valid_i;
    vtx_taken_t_q <= vtx_taken_t_i;
    health_sticky_q <= health_sticky_i;
    health_count_q <= health_count_i;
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

  always_comb begin
    lane_valid = '0;
    lane_sof = '0;
    lane_data = '0;
    health = '0;
    lane_valid[BuiltLanes-1:0] = lane_valid_q;
    lane_sof[BuiltLanes-1:0] = lane_sof_q;
    lane_data[BuiltLanes-1:0] = lane_data_q;
    health.sticky[BuiltLanes-1:0] = health_sticky_q;
    health.count[BuiltLanes-1:0] = health_count_q;
  end

  tsk_mon_spy #(
      .SpyDepth(SpyDepth)
  ) u_spy (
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
      .launch_xing_i      (launch_xing_q),
      .vtx_done_i         (vtx_done_q),
      .vtx_taken_i        (vtx_taken_q),
      .vtx_taken_z_i      (vtx_taken_z_q),
      .vtx_taken_t_valid_i(vtx_taken_t_valid_q),
      .vtx_taken_t_i      (vtx_taken_t_q),
      .health_i           (health),
      .health_save_i      (health_save_q),
      .health_load_o      (health_load_o),
      .health_o           (health_out),
      .spy_arm_i          (spy_arm_q),
      .spy_play_i         (spy_play_q),
      .spy_write_i        (spy_write_q),
      .spy_capturing_o    (spy_capturing_o),
      .spy_playing_o      (spy_playing_o),
      .spy_done_o         (spy_done_o),
      .lut_req_i          (lut_req_q),
      .lut_rsp_o          (lut_rsp_o)
  );

  assign lane_valid_o = lane_valid_out[BuiltLanes-1:0];
  assign lane_sof_o = lane_sof_out[BuiltLanes-1:0];
  assign lane_data_o = lane_data_out[BuiltLanes-1:0];
  assign health_sticky_o = health_out.sticky[BuiltLanes-1:0];
  assign health_count_o = health_out.count[BuiltLanes-1:0];

  logic unused_outputs;
  assign unused_outputs = ^{
    lane_valid_out[NumLanes-1:BuiltLanes],
    lane_sof_out[NumLanes-1:BuiltLanes],
    lane_data_out[NumLanes-1:BuiltLanes],
    health_out.sticky[NumLanes-1:BuiltLanes],
    health_out.count[NumLanes-1:BuiltLanes]
  };

endmodule
