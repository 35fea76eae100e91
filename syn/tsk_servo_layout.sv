// Calibration servo for layout, with every input registered
//
// The software view applies this cycle's stamp, so alone under the unit constraints its path
// from the timer's stamp inputs to view_o gets the 230 ps that a port-to-port path has. With
// the three-copy registers of release 1.6 that path ended 8.7 ps short at WC. In the top it
// runs from control's timer registers back to control's registers and is timed whole by the
// whole-design synthesis, so here every input starts at a register.
module tsk_servo_layout
  import tsk_pkg::*;
  import tsk_servo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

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

    input  logic                                           slot_i,
    output servo_offset_req_t [NumSlices-1:0]              offset_req_o,
    input  logic              [NumSlices-1:0][OffsetW-1:0] offset_rdata_i,
    input  logic              [NumSlices-1:0]              offset_bad_i,

    output servo_filter_t                    filter_o,
    output servo_count_req_t [NumSlices-1:0] count_req_o,
    input  servo_count_t     [NumSlices-1:0] count_i,
    input  logic             [NumSlices-1:0] count_bad_i,

    output logic tmr_err_o
);

  `include "tsk_assert.svh"

  // Input registers
  logic stamp_q;
  logic stamp_first_q;
  logic stamp_sync_q;
  logic stamp_bank_q;
  logic synced_q;
  logic resync_q;
  logic drained_q;
  logic en_q;
  logic en_set_q;
  servo_cfg_t [1:0] cfg_q;
  logic spy_capturing_q;
  logic spy_playing_q;
  logic slot_q;
  logic [NumSlices-1:0][OffsetW-1:0] offset_rdata_q;
  logic [NumSlices-1:0] offset_bad_q;
  servo_count_t [NumSlices-1:0] count_q;
  logic [NumSlices-1:0] count_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q         <= 1'b0;
      stamp_first_q   <= 1'b0;
      stamp_sync_q    <= 1'b0;
      stamp_bank_q    <= 1'b0;
      synced_q        <= 1'b0;
      resync_q        <= 1'b0;
      drained_q       <= 1'b0;
      en_q            <= 1'b0;
      en_set_q        <= 1'b0;
      cfg_q           <= '0;
      spy_capturing_q <= 1'b0;
      spy_playing_q   <= 1'b0;
      slot_q          <= 1'b0;
      offset_rdata_q  <= '0;
      offset_bad_q    <= '0;
      count_q         <= '0;
      count_bad_q     <= '0;
    end else begin
      stamp_q         <= stamp_i;
      stamp_first_q   <= stamp_first_i;
      stamp_sync_q    <= stamp_sync_i;
      stamp_bank_q    <= stamp_bank_i;
      synced_q        <= synced_i;
      resync_q        <= resync_i;
      drained_q       <= drained_i;
      en_q            <= en_i;
      en_set_q        <= en_set_i;
      cfg_q           <= cfg_i;
      spy_capturing_q <= spy_capturing_i;
      spy_playing_q   <= spy_playing_i;
      slot_q          <= slot_i;
      offset_rdata_q  <= offset_rdata_i;
      offset_bad_q    <= offset_bad_i;
      count_q         <= count_i;
      count_bad_q     <= count_bad_i;
    end
  end

  tsk_servo u_servo (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .stamp_i          (stamp_q),
      .stamp_first_i    (stamp_first_q),
      .stamp_sync_i     (stamp_sync_q),
      .stamp_bank_i     (stamp_bank_q),
      .synced_i         (synced_q),
      .resync_i         (resync_q),
      .drained_i        (drained_q),
      .en_i             (en_q),
      .en_set_i         (en_set_q),
      .cfg_i            (cfg_q),
      .spy_capturing_i  (spy_capturing_q),
      .spy_playing_i    (spy_playing_q),
      .rx_servo_o       (rx_servo_o),
      .giveback_change_o(giveback_change_o),
      .unsynced_busy_o  (unsynced_busy_o),
      .view_o           (view_o),
      .step_done_o      (step_done_o),
      .slot_i           (slot_q),
      .offset_req_o     (offset_req_o),
      .offset_rdata_i   (offset_rdata_q),
      .offset_bad_i     (offset_bad_q),
      .filter_o         (filter_o),
      .count_req_o      (count_req_o),
      .count_i          (count_q),
      .count_bad_i      (count_bad_q),
      .tmr_err_o        (tmr_err_o)
  );

endmodule
