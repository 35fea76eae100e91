// Time correction for layout, with every input registered
//
// The LUT agent takes the cell valid bits of its inputs into its slice mask register. Alone
// under the unit constraints an input may change 100 ps after the edge, while the clock
// reaches the slice registers some 480 ps later, so hold repair put long buffer chains on
// those inputs and the same paths then missed setup. In the top they start at the receiver's
// registers, which we add here.
module tsk_tcorr_layout
  import tsk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input slice_cell_t [NumSlices-1:0] cell_i,
    input logic                        cell_start_i,
    input ctx_t                        cell_ctx_i,
    input servo_ctx_t                  cell_servo_i,
    input event_time_t                 event_time_i,

    input cfg_t [1:0] cfg_i,

    input  lut_req_t lut_req_i,
    output lut_rsp_t lut_rsp_o,

    output logic                                           servo_slot_o,
    input  servo_offset_req_t [NumSlices-1:0]              servo_req_i,
    output logic              [NumSlices-1:0][OffsetW-1:0] servo_rdata_o,

    output corr_cell_t [NumSlices-1:0] corr_o,
    output logic       [NumSlices-1:0] corr_mark_o,
    output logic                       corr_start_o,
    output ctx_t                       corr_ctx_o,

    input  logic                          upset_en_i,
    input  mem_init_t                     mem_init_i,
    output upset_report_t                 upset_o,
    output logic                          tmr_err_o,
    output logic          [NumSlices-1:0] servo_bad_o
);

  `include "tsk_assert.svh"

  // Input registers
  slice_cell_t [NumSlices-1:0] cell_q;
  logic cell_start_q;
  ctx_t cell_ctx_q;
  servo_ctx_t cell_servo_q;
  event_time_t event_time_q;
  cfg_t [1:0] cfg_q;
  lut_req_t lut_req_q;
  servo_offset_req_t [NumSlices-1:0] servo_req_q;
  logic upset_en_q;
  mem_init_t mem_init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_q       <= '0;
      cell_start_q <= 1'b0;
      cell_ctx_q   <= '0;
      cell_servo_q <= '0;
      event_time_q <= '0;
      cfg_q        <= '0;
      lut_req_q    <= '0;
      servo_req_q  <= '0;
      upset_en_q   <= 1'b0;
      mem_init_q   <= '0;
    end else begin
      cell_q       <= cell_i;
      cell_start_q <= cell_start_i;
      cell_ctx_q   <= cell_ctx_i;
      cell_servo_q <= cell_servo_i;
      event_time_q <= event_time_i;
      cfg_q        <= cfg_i;
      lut_req_q    <= lut_req_i;
      servo_req_q  <= servo_req_i;
      upset_en_q   <= upset_en_i;
      mem_init_q   <= mem_init_i;
    end
  end

  tsk_tcorr u_tcorr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cell_i       (cell_q),
      .cell_start_i (cell_start_q),
      .cell_ctx_i   (cell_ctx_q),
      .cell_servo_i (cell_servo_q),
      .event_time_i (event_time_q),
      .cfg_i        (cfg_q),
      .lut_req_i    (lut_req_q),
      .lut_rsp_o    (lut_rsp_o),
      .servo_slot_o (servo_slot_o),
      .servo_req_i  (servo_req_q),
      .servo_rdata_o(servo_rdata_o),
      .corr_o       (corr_o),
      .corr_mark_o  (corr_mark_o),
      .corr_start_o (corr_start_o),
      .corr_ctx_o   (corr_ctx_o),
      .upset_en_i   (upset_en_q),
      .mem_init_i   (mem_init_q),
      .upset_o      (upset_o),
      .tmr_err_o    (tmr_err_o),
      .servo_bad_o  (servo_bad_o)
  );

endmodule
