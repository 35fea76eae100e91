// Reduced-size receiver for layout, with the first lanes built and only their ports
//
// The receiver's own ports are far too many for the die of a reduced build, so we keep the
// built lanes, the slices and ET columns they feed, and the vertex edges and event-time fields
// of the configuration. The lanes left out hold no health, and the other configuration fields
// are not used here.
module tsk_rx_layout
  import tsk_pkg::*;
#(
    parameter  int unsigned BuiltLanes = 2,
    localparam int unsigned LiveSlices = (BuiltLanes + 1) / 2,
    localparam int unsigned LiveCols   = 4 * BuiltLanes
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [BuiltLanes-1:0]       lane_valid_i,
    input logic [BuiltLanes-1:0]       lane_sof_i,
    input logic [BuiltLanes-1:0][31:0] lane_data_i,
    input logic                        lane_reset_i,

    input logic                  vtx_valid_i,
    input logic      [XingW-1:0] vtx_crossing_i,
    input logic      [   ZW-1:0] vtx_z_i,
    input logic                  vtx_t_valid_i,
    input vtx_time_t             vtx_t_i,

    input logic                                             launch_i,
    input ctx_t                                             ctx_i,
    input servo_ctx_t                                       servo_ctx_i,
    input logic       [         1:0][NumZEdges-1:0][ZW-1:0] z_edge_i,
    input logic       [         1:0]                        vtx_time_en_i,
    input logic       [         1:0][      T0W-1:0]         vtx_t_offset_i,
    input logic       [         1:0][      T0W-1:0]         t0_i,
    input logic       [RecoverW-1:0]                        recover_count_i,

    output logic [BuiltLanes-1:0]               health_sticky_o,
    output logic [BuiltLanes-1:0][RecoverW-1:0] health_count_o,
    output logic                                health_save_o,
    input  logic                                health_load_i,
    input  logic [BuiltLanes-1:0]               health_sticky_i,
    input  logic [BuiltLanes-1:0][RecoverW-1:0] health_count_i,

    output logic [BuiltLanes-1:0] lane_sticky_o,
    output logic                  lane_bad_o,

    output logic               vtx_done_o,
    output logic               vtx_taken_o,
    output logic      [ZW-1:0] vtx_taken_z_o,
    output logic               vtx_taken_t_valid_o,
    output vtx_time_t          vtx_taken_t_o,

    output slice_cell_t [LiveSlices-1:0] cell_o,
    output logic                         cell_start_o,
    output ctx_t                         cell_ctx_o,
    output servo_ctx_t                   cell_servo_o,
    output event_time_t                  event_time_o,

    output logic                                                et_valid_o,
    output logic [             2:0]                             et_group_o,
    output logic [RowsPerGroup-1:0][LiveCols-1:0][TowerEtW-1:0] et_rows_o,

    output logic                       err_valid_o,
    output lane_err_t [BuiltLanes-1:0] err_o
);

  `include "tsk_assert.svh"

  `TSK_ASSERT_ELAB(a_one_lane_row, BuiltLanes >= 1 && BuiltLanes <= LaneBlockCols)

  // Unit ports at full width
  logic [NumLanes-1:0] lane_valid;
  logic [NumLanes-1:0] lane_sof;
  logic [NumLanes-1:0][31:0] lane_data;
  cfg_t [1:0] cfg;
  health_t health;
  health_t health_load;
  lane_mask_t lane_sticky;
  slice_cell_t [NumSlices-1:0] cells;
  et_rows_t et_rows;
  ctx_t et_ctx;
  ctx_t err_ctx;
  lane_err_t [NumLanes-1:0] err;

  always_comb begin
    lane_valid = '0;
    lane_sof = '0;
    lane_data = '0;
    lane_valid[BuiltLanes-1:0] = lane_valid_i;
    lane_sof[BuiltLanes-1:0] = lane_sof_i;
    lane_data[BuiltLanes-1:0] = lane_data_i;

    cfg = '0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      cfg[bank].z_edge = z_edge_i[bank];
      cfg[bank].vtx_time_en = vtx_time_en_i[bank];
      cfg[bank].vtx_t_offset = vtx_t_offset_i[bank];
      cfg[bank].t0 = t0_i[bank];
    end

    health_load = '0;
    health_load.sticky[BuiltLanes-1:0] = health_sticky_i;
    health_load.count[BuiltLanes-1:0] = health_count_i;
  end

  tsk_rx #(
      .BuiltLanes(BuiltLanes)
  ) u_rx (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lane_valid_i       (lane_valid),
      .lane_sof_i         (lane_sof),
      .lane_data_i        (lane_data),
      .lane_reset_i       (lane_reset_i),
      .vtx_valid_i        (vtx_valid_i),
      .vtx_crossing_i     (vtx_crossing_i),
      .vtx_z_i            (vtx_z_i),
      .vtx_t_valid_i      (vtx_t_valid_i),
      .vtx_t_i            (vtx_t_i),
      .launch_i           (launch_i),
      .ctx_i              (ctx_i),
      .servo_ctx_i        (servo_ctx_i),
      .cfg_i              (cfg),
      .recover_count_i    (recover_count_i),
      .health_o           (health),
      .health_save_o      (health_save_o),
      .health_load_i      (health_load_i),
      .health_i           (health_load),
      .lane_sticky_o      (lane_sticky),
      .lane_bad_o         (lane_bad_o),
      .vtx_done_o         (vtx_done_o),
      .vtx_taken_o        (vtx_taken_o),
      .vtx_taken_z_o      (vtx_taken_z_o),
      .vtx_taken_t_valid_o(vtx_taken_t_valid_o),
      .vtx_taken_t_o      (vtx_taken_t_o),
      .cell_o             (cells),
      .cell_start_o       (cell_start_o),
      .cell_ctx_o         (cell_ctx_o),
      .cell_servo_o       (cell_servo_o),
      .event_time_o       (event_time_o),
      .et_valid_o         (et_valid_o),
      .et_group_o         (et_group_o),
      .et_rows_o          (et_rows),
      .et_ctx_o           (et_ctx),
      .err_valid_o        (err_valid_o),
      .err_ctx_o          (err_ctx),
      .err_o              (err)
  );

  assign health_sticky_o = health.sticky[BuiltLanes-1:0];
  assign health_count_o = health.count[BuiltLanes-1:0];
  assign lane_sticky_o = lane_sticky[BuiltLanes-1:0];
  assign cell_o = cells[LiveSlices-1:0];
  assign err_o = err[BuiltLanes-1:0];

  for (genvar row = 0; row < RowsPerGroup; row++) begin : g_row
    assign et_rows_o[row] = et_rows[row][LiveCols-1:0];
  end

  // Outputs of the lanes left out, and the copies of cell_ctx_o
  logic unused_outputs;

  always_comb begin
    unused_outputs = ^{health.sticky[NumLanes-1:BuiltLanes], health.count[NumLanes-1:BuiltLanes],
                       lane_sticky[NumLanes-1:BuiltLanes], cells[NumSlices-1:LiveSlices],
                       err[NumLanes-1:BuiltLanes], et_ctx, err_ctx};
    for (int unsigned row = 0; row < RowsPerGroup; row++) begin
      unused_outputs ^= ^et_rows[row][NumCols-1:LiveCols];
    end
  end

endmodule
