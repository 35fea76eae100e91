// Servo counts of one histogram slice
//
// A cell of a marked crossing that passes the servo filter adds one to the early (L) or late
// (H) half of its channel's word. The increment is a read, a registered word and a write, and
// the two increments ahead of a cell are forwarded into its word, so a channel can take a cell
// every cycle. A word with either half at 4,095 is frozen. The servo reads a word and writes
// zero over it in the same cycle, and does so only while no increment is in flight.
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
  typedef logic [ServoCountW-1:0] half_t;

  function automatic logic frozen(input servo_count_t word);
    return word.low == half_t'(ServoCountMax) || word.high == half_t'(ServoCountMax);
  endfunction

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
  assign unused_cell = ^{cell_i.bank, cell_i.seq_par};

  assign cell_time = TimeW'(cell_i.tcorr);
  assign win = $signed(TimeW'(filter_q.win));
  assign above_low_edge = cell_time + win;
  assign in_window = !above_low_edge[TimeW-1] && cell_time < win;
  assign energy_ok = cell_i.energy >= filter_q.emin;
  assign cell_counts = cell_i.valid && cell_mark_i && !cell_i.sat && energy_ok && in_window;
  assign cell_channel = {cell_i.lane_odd, cell_i.tower, cell_i.depth};

  // Increment pipeline: read, read word, write
  logic r1_valid_q;
  logic r1_high_q;
  channel_t r1_channel_q;
  logic r2_valid_q;
  logic r2_high_q;
  channel_t r2_channel_q;
  logic r3_valid_q;
  logic r3_high_q;
  channel_t r3_channel_q;
  servo_count_t r3_word_q;
  logic r3_fwd1_q;
  logic r3_fwd2_q;
  logic w1_valid_q;
  channel_t w1_channel_q;
  servo_count_t w1_data_q;
  logic w2_valid_q;
  channel_t w2_channel_q;
  servo_count_t w2_data_q;
  servo_count_t r3_old;
  servo_count_t r3_new;
  servo_count_t ram_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
      w1_valid_q <= 1'b0;
      w2_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= cell_counts;
      r2_valid_q <= r1_valid_q;
      r3_valid_q <= r2_valid_q;
      w1_valid_q <= r3_valid_q;
      w2_valid_q <= w1_valid_q;
    end
  end

  // The read at r1 misses the writes of the two cells ahead, which are w1 and w2 by r3
  always_ff @(posedge clk_i) begin
    r1_high_q <= !cell_i.tcorr[TCorrW-1];
    r1_channel_q <= cell_channel;
    r2_high_q <= r1_high_q;
    r2_channel_q <= r1_channel_q;
    r3_high_q <= r2_high_q;
    r3_channel_q <= r2_channel_q;
    r3_word_q <= ram_rdata;
    r3_fwd1_q <= r3_valid_q && r3_channel_q == r2_channel_q;
    r3_fwd2_q <= w1_valid_q && w1_channel_q == r2_channel_q;
    w1_channel_q <= r3_channel_q;
    w1_data_q <= r3_new;
    w2_channel_q <= w1_channel_q;
    w2_data_q <= w1_data_q;
  end

  always_comb begin
    if (r3_fwd1_q) r3_old = w1_data_q;
    else if (r3_fwd2_q) r3_old = w2_data_q;
    else r3_old = r3_word_q;
    r3_new = r3_old;
    if (!frozen(r3_old)) begin
      if (r3_high_q) r3_new.high = r3_old.high + half_t'(1);
      else r3_new.low = r3_old.low + half_t'(1);
    end
  end

  // Count RAM, shared with the servo's read and clear
  tsk_ram_1r1w #(
      .Words(ServoChannels),
      .Width(WordW)
  ) u_counts (
      .clk_i  (clk_i),
      .we_i   (r3_valid_q || count_i.read),
      .waddr_i(count_i.read ? count_i.channel : r3_channel_q),
      .wdata_i(count_i.read ? '0 : r3_new),
      .re_i   (r1_valid_q || count_i.read),
      .raddr_i(count_i.read ? count_i.channel : r1_channel_q),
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

  // Forwarding, freeze and port sharing. Verilator takes the disable condition of an assertion
  // for a synchronous use of the reset, so that warning is off for the checks.
  // verilator lint_off SYNCASYNCNET
  logic w1_match;
  logic w2_match;
  logic [WordW-1:0] r3_step;

  assign r3_step  = r3_high_q ? WordW'(1 << ServoCountW) : WordW'(1);
  assign w1_match = w1_valid_q && w1_channel_q == r3_channel_q;
  assign w2_match = w2_valid_q && w2_channel_q == r3_channel_q;

  `TSK_ASSERT(a_inc_chain1, r3_valid_q && w1_match |-> r3_old == w1_data_q)
  `TSK_ASSERT(a_inc_chain2, r3_valid_q && w2_match && !w1_match |-> r3_old == w2_data_q)
  `TSK_ASSERT(a_inc_step, r3_valid_q && !frozen(r3_old) |-> r3_new == r3_old + r3_step)
  `TSK_ASSERT(a_frozen_kept, r3_valid_q && frozen(r3_old) |-> r3_new == r3_old)
  `TSK_ASSERT(a_read_idle, count_i.read |-> !(r1_valid_q || r2_valid_q || r3_valid_q))
  `TSK_ASSERT_KNOWN(a_read_known, count_i.read)
  `TSK_ASSERT(a_read_channel_known, count_i.read |-> !$isunknown(count_i.channel))
  `TSK_ASSERT(a_filter_stable, cell_i.valid && cell_mark_i |-> filter_i == filter_q)
  `TSK_COVER(c_forward1, r3_valid_q && r3_fwd1_q)
  `TSK_COVER(c_forward2, r3_valid_q && r3_fwd2_q && !r3_fwd1_q)
  `TSK_COVER(c_frozen, r3_valid_q && frozen(r3_old))
  // verilator lint_on SYNCASYNCNET

endmodule
