// Servo counts of one histogram slice
//
// A cell of a marked crossing that passes the servo filter adds one to the early (L) or late
// (H) half of its channel's word. The increment pipeline forwards the two increments ahead of
// a cell into its word, so a channel can take a cell every cycle. A word with either half at
// 4,095 is frozen. The servo reads a word and writes zero over it in the same cycle, and does
// so only while no increment is in flight.
module tsk_mon_servo_count
  import tsk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input corr_cell_t    cell_i,
    input logic          cell_mark_i,
    input servo_filter_t filter_i,

    input  servo_count_req_t count_i,
    output servo_count_t     count_o
);

  `include "tsk_assert.svh"

  localparam int unsigned WordW = 2 * ServoCountW;
  localparam int unsigned TimeW = TCorrW + 1;

  typedef logic [ServoChannelW-1:0] channel_t;

  // The filter only changes between steps and reaches every slice from the servo, so each
  // slice takes its own registered copy and the compares below start at a flop.
  servo_filter_t filter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) filter_q <= '0;
    else filter_q <= filter_i;
  end

  // Cell filter
  logic signed [TimeW-1:0] cell_time;
  logic signed [TimeW-1:0] win;
  logic signed [TimeW-1:0] above_low_edge;
  logic in_window;
  logic energy_ok;
  logic cell_counts;
  channel_t cell_channel;

  logic unused_cell;
  assign unused_cell = ^{cell_i.bank, cell_i.seq_par, cell_i.upset};

  assign cell_time = TimeW'(cell_i.tcorr);
  assign win = $signed(TimeW'(filter_q.win));
  assign above_low_edge = cell_time + win;
  assign in_window = !above_low_edge[TimeW-1] && cell_time < win;
  assign energy_ok = cell_i.energy >= filter_q.emin;
  assign cell_counts = cell_i.valid && cell_mark_i && !cell_i.sat && energy_ok && in_window;
  assign cell_channel = {cell_i.lane_odd, cell_i.tower, cell_i.depth};

  // Increments
  logic inc_read;
  channel_t inc_read_channel;
  logic inc_write;
  channel_t inc_write_channel;
  servo_count_t inc_write_data;
  logic inc_busy;
  channel_t unused_word_channel;
  servo_count_t ram_rdata;

  tsk_mon_increment #(
      .KeyW  (ServoChannelW),
      .Fields(2),
      .FieldW(ServoCountW),
      .Freeze(1'b1)
  ) u_increment (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inc_i       (cell_counts),
      .inc_key_i   (cell_channel),
      .inc_field_i (!cell_i.tcorr[TCorrW-1]),
      .read_o      (inc_read),
      .read_key_o  (inc_read_channel),
      .word_key_o  (unused_word_channel),
      .word_i      (ram_rdata),
      .word_zero_i (1'b0),
      .write_o     (inc_write),
      .write_key_o (inc_write_channel),
      .write_data_o(inc_write_data),
      .busy_o      (inc_busy)
  );

  // Count RAM, shared with the servo's read and clear
  tsk_ram_1r1w #(
      .Words(ServoChannels),
      .Width(WordW)
  ) u_counts (
      .clk_i  (clk_i),
      .we_i   (inc_write || count_i.read),
      .waddr_i(count_i.read ? count_i.channel : inc_write_channel),
      .wdata_i(count_i.read ? '0 : inc_write_data),
      .re_i   (inc_read || count_i.read),
      .raddr_i(count_i.read ? count_i.channel : inc_read_channel),
      .rdata_o(ram_rdata)
  );

  // Servo read word, registered for the trip back
  logic read_q;
  servo_count_t count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_q <= 1'b0;
    else read_q <= count_i.read;
  end

  always_ff @(posedge clk_i) begin
    if (read_q) count_q <= ram_rdata;
  end

  assign count_o = count_q;

  // Port sharing and filter. Verilator takes the disable condition of an assertion for a
  // synchronous use of the reset, so that warning is off for the checks.
  // verilator lint_off SYNCASYNCNET
  `TSK_ASSERT_INIT(a_frozen_at_ones, ServoCountMax == 2 ** ServoCountW - 1)
  `TSK_ASSERT(a_read_idle, count_i.read |-> !inc_busy)
  `TSK_ASSERT_KNOWN(a_read_known, count_i.read)
  `TSK_ASSERT(a_read_channel_known, count_i.read |-> !$isunknown(count_i.channel))
  `TSK_ASSERT(a_filter_stable, cell_i.valid && cell_mark_i |-> filter_i == filter_q)
  // verilator lint_on SYNCASYNCNET

endmodule
