// Receiver, jet finder and sorter, as the top connects them
//
// The previous-crossing bit of the candidates' context is read by the sorter alone, and only
// with the first candidate beat. The receiver is kept because it is the only source of the
// jet finder's beats and always starts a crossing at group 0. Jet timing reads only the
// sequence count of that context, so the count is a port and every other output as well.
module tsk_mutant_jetfind_prev
  import tsk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumLanes-1:0]       lane_valid_i,
    input logic [NumLanes-1:0]       lane_sof_i,
    input logic [NumLanes-1:0][31:0] lane_data_i,
    input logic                      lane_reset_i,

    input logic                  vtx_valid_i,
    input logic      [XingW-1:0] vtx_crossing_i,
    input logic      [   ZW-1:0] vtx_z_i,
    input logic                  vtx_t_valid_i,
    input vtx_time_t             vtx_t_i,

    input logic                launch_i,
    input ctx_t                ctx_i,
    input cfg_t [         1:0] cfg_i,
    input logic [RecoverW-1:0] recover_count_i,

    output health_t health_o,
    output logic    health_save_o,
    input  logic    health_load_i,
    input  health_t health_i,

    output lane_mask_t lane_sticky_o,
    output logic       lane_bad_o,

    output logic               vtx_done_o,
    output logic               vtx_taken_o,
    output logic      [ZW-1:0] vtx_taken_z_o,
    output logic               vtx_taken_t_valid_o,
    output vtx_time_t          vtx_taken_t_o,

    output slice_cell_t [NumSlices-1:0] cell_o,
    output logic                        cell_start_o,
    output ctx_t                        cell_ctx_o,
    output event_time_t                 event_time_o,

    output logic                     err_valid_o,
    output ctx_t                     err_ctx_o,
    output lane_err_t [NumLanes-1:0] err_o,

    output logic                      cand_valid_o,
    output logic  [              2:0] cand_group_o,
    output cand_t [SlotsPerGroup-1:0] cand_o,
    output seq_t                      cand_seq_o,

    output logic                   rank_valid_o,
    output rank_t [   NumJets-1:0] rank_o,
    output logic  [SeedCountW-1:0] seed_count_o,
    output ctx_t                   rank_ctx_o
);

  // Receiver
  logic et_valid;
  logic [2:0] et_group;
  et_rows_t et_rows;
  ctx_t et_ctx;

  tsk_rx u_rx (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lane_valid_i       (lane_valid_i),
      .lane_sof_i         (lane_sof_i),
      .lane_data_i        (lane_data_i),
      .lane_reset_i       (lane_reset_i),
      .vtx_valid_i        (vtx_valid_i),
      .vtx_crossing_i     (vtx_crossing_i),
      .vtx_z_i            (vtx_z_i),
      .vtx_t_valid_i      (vtx_t_valid_i),
      .vtx_t_i            (vtx_t_i),
      .launch_i           (launch_i),
      .ctx_i              (ctx_i),
      .cfg_i              (cfg_i),
      .recover_count_i    (recover_count_i),
      .health_o           (health_o),
      .health_save_o      (health_save_o),
      .health_load_i      (health_load_i),
      .health_i           (health_i),
      .lane_sticky_o      (lane_sticky_o),
      .lane_bad_o         (lane_bad_o),
      .vtx_done_o         (vtx_done_o),
      .vtx_taken_o        (vtx_taken_o),
      .vtx_taken_z_o      (vtx_taken_z_o),
      .vtx_taken_t_valid_o(vtx_taken_t_valid_o),
      .vtx_taken_t_o      (vtx_taken_t_o),
      .cell_o             (cell_o),
      .cell_start_o       (cell_start_o),
      .cell_ctx_o         (cell_ctx_o),
      .event_time_o       (event_time_o),
      .et_valid_o         (et_valid),
      .et_group_o         (et_group),
      .et_rows_o          (et_rows),
      .et_ctx_o           (et_ctx),
      .err_valid_o        (err_valid_o),
      .err_ctx_o          (err_ctx_o),
      .err_o              (err_o)
  );

  // Jet finder
  ctx_t cand_ctx;

  tsk_jetfind u_jetfind (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .et_valid_i  (et_valid),
      .et_group_i  (et_group),
      .et_rows_i   (et_rows),
      .et_ctx_i    (et_ctx),
      .cfg_i       (cfg_i),
      .cand_valid_o(cand_valid_o),
      .cand_group_o(cand_group_o),
      .cand_o      (cand_o),
      .cand_ctx_o  (cand_ctx)
  );

  assign cand_seq_o = cand_ctx.seq;

  // Sorter
  tsk_sort u_sort (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cand_valid_i(cand_valid_o),
      .cand_group_i(cand_group_o),
      .cand_i      (cand_o),
      .cand_ctx_i  (cand_ctx),
      .rank_valid_o(rank_valid_o),
      .rank_o      (rank_o),
      .seed_count_o(seed_count_o),
      .rank_ctx_o  (rank_ctx_o)
  );

endmodule
