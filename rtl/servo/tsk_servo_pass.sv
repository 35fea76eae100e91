// Calibration servo pass over the 256 channels of one slice
//
// Strobes alternate between a read and a write of one channel. The even strobe reads the
// channel's offset from the active bank and reads and clears its counts, and the odd strobe,
// 11 cycles later, writes the decided offset into the other bank. The decision is pipelined
// behind the count word with the dead-band product in a stage of its own. A clear run reads
// and clears the 256 count words in consecutive cycles without touching the offsets.
module tsk_servo_pass
  import tsk_pkg::*;
  import tsk_servo_pkg::*;
(
    input logic clk_i,
    // Lint takes the assertions' disable iff for a synchronous use of the reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic       start_i,
    input logic       stop_i,
    input logic       end_i,
    input logic       copy_i,
    input logic       clear_i,
    input logic       strobe_i,
    input logic       bank_i,
    input servo_cfg_t cfg_i,

    output servo_offset_req_t               offset_req_o,
    input  logic              [OffsetW-1:0] offset_rdata_i,
    input  logic                            offset_bad_i,
    output servo_count_req_t                count_req_o,
    input  servo_count_t                    count_i,
    input  logic                            count_bad_i,

    output servo_flags_t flags_o,
    output logic         tmr_err_o
);

  `include "tsk_assert.svh"

  localparam int unsigned SumW = ServoCountW + 1;
  localparam int unsigned ProductW = ServoDeadW + SumW;
  localparam int unsigned OffsetSumW = OffsetW + 1;
  localparam int unsigned Stages = 6;

  typedef logic [ServoChannelW-1:0] channel_t;
  typedef logic signed [OffsetW-1:0] offset_t;

  localparam offset_t OffsetMin = {1'b1, {(OffsetW - 1) {1'b0}}};
  localparam offset_t OffsetMax = {1'b0, {(OffsetW - 1) {1'b1}}};

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.orbits, cfg_i.win, cfg_i.emin};

  // Sequencer, in three copies
  servo_seq_t seq_q, seq_d;
  logic copy_q;
  logic advance;
  logic take;

  assign advance = seq_q.run && strobe_i;
  assign take    = advance && !stop_i;
  assign copy_q  = seq_q.copy;

  always_comb begin
    seq_d = seq_q;

    if (start_i) begin
      seq_d.run = 1'b1;
      seq_d.copy = copy_i;
      seq_d.odd = 1'b0;
      seq_d.channel = '0;
    end else if (advance) begin
      seq_d.odd = !seq_q.odd;
      if (seq_q.odd) begin
        seq_d.channel = seq_q.channel + 1'b1;
        if (seq_q.channel == '1) seq_d.run = 1'b0;
      end
    end

    if (clear_i) begin
      seq_d.clearing = 1'b1;
      seq_d.clear_channel = '0;
    end else if (seq_q.clearing) begin
      seq_d.clear_channel = seq_q.clear_channel + 1'b1;
      if (seq_q.clear_channel == '1) seq_d.clearing = 1'b0;
    end

    // A stop comes from a resync in a stamp cycle, late, so it only ends both runs. The
    // counters it leaves behind are never used, because a start or a clear sets them again.
    if (stop_i) begin
      seq_d.run = 1'b0;
      seq_d.clearing = 1'b0;
    end
  end

  tsk_tmr_reg #(
      .Width($bits(servo_seq_t))
  ) u_seq (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (1'b1),
      .d_i   (seq_d),
      .q_o   (seq_q),
      .err_o (tmr_err_o)
  );

  // Requests, presented in the RAM cycle after the strobe. The write of a channel whose
  // active offset was uncorrectable is dropped, so its word in the other bank stays as it is.
  offset_t new_q;
  logic offset_bad_q;
  logic offset_en_q;
  logic offset_we_q;
  logic offset_bank_q;
  channel_t offset_channel_q;
  offset_t offset_wdata_q;
  logic count_read_q;
  logic count_clear_q;
  channel_t count_channel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_en_q  <= 1'b0;
      offset_we_q  <= 1'b0;
      count_read_q <= 1'b0;
    end else begin
      offset_en_q  <= take && !(seq_q.odd && offset_bad_q);
      offset_we_q  <= take && seq_q.odd && !offset_bad_q;
      count_read_q <= (take && !seq_q.odd) || seq_q.clearing;
    end
  end

  always_ff @(posedge clk_i) begin
    offset_bank_q <= seq_q.odd ? !bank_i : bank_i;
    offset_channel_q <= seq_q.channel;
    offset_wdata_q <= new_q;
    count_channel_q <= seq_q.clearing ? seq_q.clear_channel : seq_q.channel;
    count_clear_q <= seq_q.clearing;
  end

  assign offset_req_o = '{
          en: offset_en_q,
          we: offset_we_q,
          bank: offset_bank_q,
          channel: offset_channel_q,
          wdata: offset_wdata_q
      };
  assign count_req_o = '{read: count_read_q, clear: count_clear_q, channel: count_channel_q};

  // Decision pipeline. The offset word arrives in stage 0, two cycles after the RAM cycle,
  // and the count word in stage 1.
  logic read_wait_q;
  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= 1'b0;
      stage_q <= '0;
    end else begin
      read_wait_q <= offset_en_q && !offset_we_q;
      stage_q <= {stage_q[Stages-2:0], read_wait_q};
    end
  end

  // Offset and counts
  offset_t offset_q;
  logic [SumW-1:0] total_q;
  logic [ServoCountW-1:0] diff_q;
  logic late_q;
  logic early_q;
  logic count_bad_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      offset_q <= offset_t'(offset_rdata_i);
      offset_bad_q <= offset_bad_i;
    end
    total_q <= SumW'(count_i.low) + SumW'(count_i.high);
    diff_q <= count_i.high > count_i.low ? count_i.high - count_i.low : count_i.low - count_i.high;
    late_q <= count_i.high > count_i.low;
    early_q <= count_i.low > count_i.high;
    count_bad_q <= count_bad_i;
  end

  // Dead-band product and the SERVO_MIN test. An uncorrectable count word is taken as zero,
  // N = D = 0, which is applied after the product to keep the flag off its path.
  logic [ProductW-1:0] product_q;
  logic [ServoCountW-1:0] diff_p_q;
  logic late_p_q;
  logic early_p_q;
  logic low_p_q;

  always_ff @(posedge clk_i) begin
    product_q <= ProductW'(cfg_i.dead) * ProductW'(total_q);
    diff_p_q  <= diff_q;
    late_p_q  <= late_q && !count_bad_q;
    early_p_q <= early_q && !count_bad_q;
    low_p_q   <= (count_bad_q ? '0 : total_q) < cfg_i.min_count;
  end

  // Move
  logic beyond;
  logic up_q;
  logic down_q;
  logic low_q;
  logic dead_q;

  assign beyond = {1'b0, diff_p_q, 8'b0} > product_q;

  always_ff @(posedge clk_i) begin
    up_q   <= !copy_q && !low_p_q && late_p_q && beyond;
    down_q <= !copy_q && !low_p_q && early_p_q && beyond;
    low_q  <= low_p_q;
    dead_q <= !low_p_q && (late_p_q || early_p_q) && !beyond;
  end

  // Offset plus move, then the clamp
  logic signed [OffsetSumW-1:0] step;
  logic signed [OffsetSumW-1:0] sum_q;
  logic up_s_q;
  logic down_s_q;
  logic low_s_q;
  logic dead_s_q;

  assign step = OffsetSumW'(cfg_i.step);

  always_ff @(posedge clk_i) begin
    if (up_q) sum_q <= OffsetSumW'(offset_q) + step;
    else if (down_q) sum_q <= OffsetSumW'(offset_q) - step;
    else sum_q <= OffsetSumW'(offset_q);
    up_s_q   <= up_q;
    down_s_q <= down_q;
    low_s_q  <= low_q;
    dead_s_q <= dead_q;
  end

  logic overflow;

  assign overflow = sum_q[OffsetSumW-1] != sum_q[OffsetSumW-2];

  always_ff @(posedge clk_i) begin
    if (stage_q[5]) begin
      if (!overflow) new_q <= sum_q[OffsetW-1:0];
      else if (sum_q[OffsetSumW-1]) new_q <= OffsetMin;
      else new_q <= OffsetMax;
    end
  end

  // A channel whose active offset was uncorrectable moves nothing, and only its low flag
  // counts
  servo_flags_t flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else begin
      flags_q.up <= stage_q[5] && !offset_bad_q && up_s_q;
      flags_q.down <= stage_q[5] && !offset_bad_q && down_s_q;
      flags_q.low <= stage_q[5] && !copy_q && low_s_q;
      flags_q.clamped <= stage_q[5] && !offset_bad_q && overflow;
    end
  end

  assign flags_o = flags_q;

  // Handshake history
  logic strobe_q;
  logic [StrobeW-1:0] strobes_q;
  logic clearing_prev_q;
  logic last_read_q;
  channel_t last_channel_q;
  logic [1:0] offset_read_q;
  logic [2:0] count_read_hist_q;
  logic last_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= 1'b0;
      strobes_q <= '0;
      clearing_prev_q <= 1'b0;
      last_read_q <= 1'b0;
      last_channel_q <= '0;
      offset_read_q <= '0;
      count_read_hist_q <= '0;
      last_bad_q <= 1'b0;
    end else begin
      strobe_q <= strobe_i;
      if (start_i && !stop_i) strobes_q <= '0;
      else if (take) strobes_q <= strobes_q + 1'b1;
      clearing_prev_q <= seq_q.clearing;
      if (offset_req_o.en) begin
        last_read_q <= !offset_req_o.we;
        last_channel_q <= offset_req_o.channel;
      end
      offset_read_q <= {offset_read_q[0], offset_req_o.en && !offset_req_o.we};
      count_read_hist_q <= {count_read_hist_q[1:0], count_req_o.read};
      if (offset_read_q[1]) last_bad_q <= offset_bad_i;
    end
  end

  `TSK_ASSERT(a_en_strobe, offset_req_o.en |-> strobe_q)
  `TSK_ASSERT(
      a_write_after_read,
      offset_req_o.en && offset_req_o.we |-> last_read_q && last_channel_q == offset_req_o.channel)
  `TSK_ASSERT(a_read_other, offset_req_o.en && offset_req_o.we |-> offset_req_o.bank != bank_i)
  `TSK_ASSERT(a_count_read,
              count_req_o.read |-> (offset_req_o.en && !offset_req_o.we) || clearing_prev_q)
  `TSK_ASSERT(a_count_clear_mark,
              count_req_o.read |-> count_req_o.clear == !(offset_req_o.en && !offset_req_o.we))
  `TSK_ASSERT(a_count_channel,
              count_req_o.read && offset_req_o.en |-> count_req_o.channel == offset_req_o.channel)
  `TSK_ASSERT(a_pass_covers, end_i |-> strobes_q == StrobeW'(ServoPassSlots) && !seq_q.run)
  `TSK_ASSERT_NEVER(a_clear_in_pass, seq_q.clearing && seq_q.run)
  `TSK_ASSERT_NEVER(a_start_in_pass, start_i && seq_q.run)
  `TSK_ASSERT_KNOWN(a_known, {offset_req_o.en, offset_req_o.we, count_req_o.read, flags_o})

  // The flags come only with the data of a read, offsets two cycles and counts three cycles
  // after the request
  `TSK_ASSERT(a_offset_bad_read, offset_bad_i |-> offset_read_q[1])
  `TSK_ASSERT(a_count_bad_read, count_bad_i |-> count_read_hist_q[2])
  `TSK_ASSERT(a_offset_bad_known, offset_read_q[1] |-> !$isunknown(offset_bad_i))
  `TSK_ASSERT(a_count_bad_known, count_read_hist_q[2] |-> !$isunknown(count_bad_i))

  // Results of an uncorrectable word
  `TSK_ASSERT(a_no_write_bad, offset_req_o.en && offset_req_o.we |-> !last_bad_q)
  `TSK_ASSERT(a_bad_offset_flags,
              stage_q[0] && offset_bad_i |-> ##6 !flags_o.up && !flags_o.down && !flags_o.clamped)
  `TSK_ASSERT(a_bad_count_still,
              stage_q[1] && count_bad_i |-> ##5 !flags_o.up && !flags_o.down && new_q == offset_q)
  `TSK_ASSERT(a_bad_count_low,
              stage_q[1] && count_bad_i |-> ##5 flags_o.low == (!copy_q && cfg_i.min_count != '0))

  `TSK_COVER(c_up, flags_o.up)
  `TSK_COVER(c_down, flags_o.down)
  `TSK_COVER(c_dead_band, stage_q[5] && dead_s_q && !copy_q)
  `TSK_COVER(c_below_min, flags_o.low)
  `TSK_COVER(c_clamp_high, flags_o.clamped && flags_o.up)
  `TSK_COVER(c_clamp_low, flags_o.clamped && flags_o.down)
  `TSK_COVER(c_bad_offset, stage_q[0] && offset_bad_i)
  `TSK_COVER(c_bad_count, stage_q[1] && count_bad_i)

endmodule
