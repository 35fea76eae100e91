// Servo counts of one histogram slice
//
// A cell of a marked crossing that passes the servo filter adds one to the early (L) or late
// (H) half of its channel's word. The increment pipeline forwards the three increments ahead
// of a cell into its word, so a channel can take a cell every cycle. A word with either half at
// 4,095 is frozen. The servo reads a word and writes the zero code word over it in the same
// cycle, and does so only while no increment is in flight. It gets the decoded word three
// cycles later, with a flag when the word was uncorrectable.
module tsk_mon_servo_count
  import tsk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input corr_cell_t    cell_i,
    input logic          cell_mark_i,
    input servo_filter_t filter_i,

    input  servo_count_req_t count_i,
    output servo_count_t     count_o,
    output logic             count_bad_o,

    input mem_init_t mem_init_i,

    output logic                     used_o,
    output logic [ServoChannelW-1:0] used_channel_o,
    output logic                     used_single_o,
    output logic                     used_double_o
);

  `include "tsk_assert.svh"

  localparam int unsigned CodeW = ServoCountCodeW;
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
  logic [CodeW-1:0] inc_write_code;
  logic inc_used;
  logic inc_busy;
  channel_t unused_word_channel;
  logic [CodeW-1:0] ram_rdata;
  servo_count_t decoded;
  logic decoded_single;
  logic decoded_double;

  tsk_mon_increment #(
      .KeyW  (ServoChannelW),
      .Fields(2),
      .FieldW(ServoCountW),
      .Freeze(1'b1)
  ) u_increment (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .inc_i           (cell_counts),
      .inc_key_i       (cell_channel),
      .inc_field_i     (!cell_i.tcorr[TCorrW-1]),
      .read_o          (inc_read),
      .read_key_o      (inc_read_channel),
      .word_key_o      (unused_word_channel),
      .word_i          (ram_rdata),
      .word_zero_i     (1'b0),
      .decoded_o       (decoded),
      .decoded_single_o(decoded_single),
      .decoded_double_o(decoded_double),
      .write_o         (inc_write),
      .write_key_o     (inc_write_channel),
      .write_code_o    (inc_write_code),
      .write_used_o    (inc_used),
      .busy_o          (inc_busy)
  );

  // Count RAM, shared with the servo's read and clear and with memory initialization, which
  // both write the zero code word
  logic init;
  channel_t init_channel;
  logic ram_we;
  channel_t ram_waddr;
  logic [CodeW-1:0] ram_wdata;

  assign init = mem_init_i.valid && 32'(mem_init_i.addr) < ServoChannels;
  assign init_channel = ServoChannelW'(mem_init_i.addr);

  always_comb begin
    ram_we = inc_write || count_i.read || init;
    ram_waddr = inc_write_channel;
    ram_wdata = inc_write_code;
    if (count_i.read) begin
      ram_waddr = count_i.channel;
      ram_wdata = '0;
    end else if (init) begin
      ram_waddr = init_channel;
      ram_wdata = '0;
    end
  end

  tsk_ram_1r1w #(
      .Words(ServoChannels),
      .Width(CodeW)
  ) u_counts (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (inc_read || count_i.read),
      .raddr_i(count_i.read ? count_i.channel : inc_read_channel),
      .rdata_o(ram_rdata)
  );

  // The servo's read passes through the decode stage of the increments and returns three
  // cycles later. An uncorrectable word reads as zero.
  logic [2:0] read_q;
  logic [2:0] read_clear_q;
  channel_t [2:0] read_channel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      read_clear_q <= '0;
    end else begin
      read_q <= {read_q[1:0], count_i.read};
      read_clear_q <= {read_clear_q[1:0], count_i.clear};
    end
  end

  always_ff @(posedge clk_i) begin
    read_channel_q <= {read_channel_q[1:0], count_i.channel};
  end

  assign count_o = decoded_double ? '0 : decoded;
  assign count_bad_o = read_q[2] && decoded_double;

  // Words used: every increment that read the RAM and every read of a pass or copy pass
  logic read_used;

  assign read_used = read_q[2] && !read_clear_q[2];
  assign used_o = inc_used || read_used;
  assign used_channel_o = inc_used ? inc_write_channel : read_channel_q[2];
  assign used_single_o = decoded_single;
  assign used_double_o = decoded_double;

  // Port sharing and filter. Verilator takes the disable condition of an assertion for a
  // synchronous use of the reset, so that warning is off for the checks.
  // verilator lint_off SYNCASYNCNET
  `TSK_ASSERT_ELAB(a_frozen_at_ones, ServoCountMax == 2 ** ServoCountW - 1)
  `TSK_ASSERT(a_read_idle, count_i.read |-> !inc_busy)
  `TSK_ASSERT(a_init_idle, mem_init_i.valid |-> !inc_busy && !count_i.read && !cell_counts)
  `TSK_ASSERT_KNOWN(a_init_known, mem_init_i.valid)
  `TSK_ASSERT(a_used_once, !(inc_used && read_used))
  `TSK_ASSERT(a_bad_zero, count_bad_o |-> count_o == '0)
  `TSK_ASSERT_KNOWN(a_read_known, count_i.read)
  `TSK_ASSERT(a_read_channel_known, count_i.read |-> !$isunknown(count_i.channel))
  `TSK_ASSERT(a_filter_stable, cell_i.valid && cell_mark_i |-> filter_i == filter_q)
  // verilator lint_on SYNCASYNCNET

endmodule
