// Spy with the receiver's vertex capture behind it, as the top connects them
//
// The spy's vertex time output drives nothing but the vertex capture of the receiver, so an
// equivalence at these ports covers every use of it. Every other spy output is a port here.
module tsk_mutant_spy_vtx
  import tsk_pkg::*;
  import tsk_rx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      [NumLanes-1:0]       lane_valid_i,
    input logic      [NumLanes-1:0]       lane_sof_i,
    input logic      [NumLanes-1:0][31:0] lane_data_i,
    input logic                           vtx_valid_i,
    input logic      [   XingW-1:0]       vtx_crossing_i,
    input logic      [      ZW-1:0]       vtx_z_i,
    input logic                           vtx_t_valid_i,
    input vtx_time_t                      vtx_t_i,

    output logic [NumLanes-1:0]       lane_valid_o,
    output logic [NumLanes-1:0]       lane_sof_o,
    output logic [NumLanes-1:0][31:0] lane_data_o,
    output logic                      lane_reset_o,
    output logic                      vtx_valid_o,
    output logic [   XingW-1:0]       vtx_crossing_o,
    output logic [      ZW-1:0]       vtx_z_o,
    output logic                      vtx_t_valid_o,

    input logic               launch_i,
    input xing_t              launch_xing_i,
    input logic               vtx_done_i,
    input logic               vtx_taken_i,
    input logic      [ZW-1:0] vtx_taken_z_i,
    input logic               vtx_taken_t_valid_i,
    input vtx_time_t          vtx_taken_t_i,

    input  health_t health_i,
    input  logic    health_save_i,
    output logic    health_load_o,
    output health_t health_o,

    input  logic spy_arm_i,
    input  logic spy_play_i,
    input  logic spy_write_i,
    output logic spy_capturing_o,
    output logic spy_playing_o,
    output logic spy_done_o,

    input  lut_req_t lut_req_i,
    output lut_rsp_t lut_rsp_o,

    input logic                                     capture_launch_i,
    input logic                                     capture_active_i,
    input xing_t                                    capture_xing_i,
    input logic                                     capture_window_end_i,
    input logic                                     capture_bank_i,
    input logic  [SlotW-1:0]                        capture_slot_i,
    input logic  [      1:0][NumZEdges-1:0][ZW-1:0] capture_z_edge_i,

    output logic                  capture_done_o,
    output logic                  capture_taken_o,
    output logic      [   ZW-1:0] capture_taken_z_o,
    output logic                  capture_taken_t_valid_o,
    output vtx_time_t             capture_taken_t_o,
    output logic                  zbin_valid_o,
    output logic      [SlotW-1:0] zbin_slot_o,
    output logic                  zbin_taken_o,
    output zbin_t                 zbin_o
);

  `include "tsk_assert.svh"

  // Spy output to the capture
  vtx_time_t vtx_t;

  tsk_mon_spy u_spy (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lane_valid_i       (lane_valid_i),
      .lane_sof_i         (lane_sof_i),
      .lane_data_i        (lane_data_i),
      .vtx_valid_i        (vtx_valid_i),
      .vtx_crossing_i     (vtx_crossing_i),
      .vtx_z_i            (vtx_z_i),
      .vtx_t_valid_i      (vtx_t_valid_i),
      .vtx_t_i            (vtx_t_i),
      .lane_valid_o       (lane_valid_o),
      .lane_sof_o         (lane_sof_o),
      .lane_data_o        (lane_data_o),
      .lane_reset_o       (lane_reset_o),
      .vtx_valid_o        (vtx_valid_o),
      .vtx_crossing_o     (vtx_crossing_o),
      .vtx_z_o            (vtx_z_o),
      .vtx_t_valid_o      (vtx_t_valid_o),
      .vtx_t_o            (vtx_t),
      .launch_i           (launch_i),
      .launch_xing_i      (launch_xing_i),
      .vtx_done_i         (vtx_done_i),
      .vtx_taken_i        (vtx_taken_i),
      .vtx_taken_z_i      (vtx_taken_z_i),
      .vtx_taken_t_valid_i(vtx_taken_t_valid_i),
      .vtx_taken_t_i      (vtx_taken_t_i),
      .health_i           (health_i),
      .health_save_i      (health_save_i),
      .health_load_o      (health_load_o),
      .health_o           (health_o),
      .spy_arm_i          (spy_arm_i),
      .spy_play_i         (spy_play_i),
      .spy_write_i        (spy_write_i),
      .spy_capturing_o    (spy_capturing_o),
      .spy_playing_o      (spy_playing_o),
      .spy_done_o         (spy_done_o),
      .lut_req_i          (lut_req_i),
      .lut_rsp_o          (lut_rsp_o)
  );

  tsk_rx_vtx u_capture (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .vtx_valid_i        (vtx_valid_o),
      .vtx_crossing_i     (vtx_crossing_o),
      .vtx_z_i            (vtx_z_o),
      .vtx_t_valid_i      (vtx_t_valid_o),
      .vtx_t_i            (vtx_t),
      .launch_i           (capture_launch_i),
      .active_i           (capture_active_i),
      .xing_i             (capture_xing_i),
      .window_end_i       (capture_window_end_i),
      .bank_i             (capture_bank_i),
      .slot_i             (capture_slot_i),
      .z_edge_i           (capture_z_edge_i),
      .vtx_done_o         (capture_done_o),
      .vtx_taken_o        (capture_taken_o),
      .vtx_taken_z_o      (capture_taken_z_o),
      .vtx_taken_t_valid_o(capture_taken_t_valid_o),
      .vtx_taken_t_o      (capture_taken_t_o),
      .zbin_valid_o       (zbin_valid_o),
      .zbin_slot_o        (zbin_slot_o),
      .zbin_taken_o       (zbin_taken_o),
      .zbin_o             (zbin_o)
  );

endmodule
