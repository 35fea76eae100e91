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
    output servo_count_req_t                count_req_o,
    input  servo_count_t                    count_i,

    output servo_flags_t flags_o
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

  // Sequencer
  logic run_q;
  logic copy_q;
  logic odd_q;
  channel_t channel_q;
  logic [StrobeW-1:0] strobes_q;
  logic clearing_q;
  channel_t clear_channel_q;
  logic take;

  assign take = run_q && strobe_i && !stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      copy_q <= 1'b0;
      odd_q <= 1'b0;
      channel_q <= '0;
      strobes_q <= '0;
      clearing_q <= 1'b0;
      clear_channel_q <= '0;
    end else begin
      if (stop_i) begin
        run_q <= 1'b0;
      end else if (start_i) begin
        run_q <= 1'b1;
        copy_q <= copy_i;
        odd_q <= 1'b0;
        channel_q <= '0;
        strobes_q <= '0;
      end else if (take) begin
        odd_q <= !odd_q;
        strobes_q <= strobes_q + 1'b1;
        if (odd_q) begin
          channel_q <= channel_q + 1'b1;
          if (channel_q == '1) run_q <= 1'b0;
        end
      end

      if (stop_i) begin
        clearing_q <= 1'b0;
      end else if (clear_i) begin
        clearing_q <= 1'b1;
        clear_channel_q <= '0;
      end else if (clearing_q) begin
        clear_channel_q <= clear_channel_q + 1'b1;
        if (clear_channel_q == '1) clearing_q <= 1'b0;
      end
    end
  end

  // Requests, presented in the RAM cycle after the strobe
  offset_t new_q;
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
      offset_en_q  <= take;
      offset_we_q  <= take && odd_q;
      count_read_q <= (take && !odd_q) || clearing_q;
    end
  end

  always_ff @(posedge clk_i) begin
    offset_bank_q <= odd_q ? !bank_i : bank_i;
    offset_channel_q <= channel_q;
    offset_wdata_q <= new_q;
    count_channel_q <= clearing_q ? clear_channel_q : channel_q;
    count_clear_q <= clearing_q;
  end

  assign offset_req_o = '{
          en: offset_en_q,
          we: offset_we_q,
          bank: offset_bank_q,
          channel: offset_channel_q,
          wdata: offset_wdata_q
      };
  assign count_req_o = '{read: count_read_q, clear: count_clear_q, channel: count_channel_q};

  // Decision pipeline. The offset word arrives in stage 0, the cycle after the RAM cycle, and
  // the count word in stage 1.
  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_q <= '0;
    else stage_q <= {stage_q[Stages-2:0], offset_en_q && !offset_we_q};
  end

  // Offset and counts
  offset_t offset_q;
  logic [SumW-1:0] total_q;
  logic [ServoCountW-1:0] diff_q;
  logic late_q;
  logic early_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[0]) offset_q <= offset_t'(offset_rdata_i);
    total_q <= SumW'(count_i.low) + SumW'(count_i.high);
    diff_q  <= count_i.high > count_i.low ? count_i.high - count_i.low : count_i.low - count_i.high;
    late_q  <= count_i.high > count_i.low;
    early_q <= count_i.low > count_i.high;
  end

  // Dead-band product and the SERVO_MIN test
  logic [ProductW-1:0] product_q;
  logic [ServoCountW-1:0] diff_p_q;
  logic late_p_q;
  logic early_p_q;
  logic low_p_q;

  always_ff @(posedge clk_i) begin
    product_q <= ProductW'(cfg_i.dead) * ProductW'(total_q);
    diff_p_q  <= diff_q;
    late_p_q  <= late_q;
    early_p_q <= early_q;
    low_p_q   <= total_q < cfg_i.min_count;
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

  servo_flags_t flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else begin
      flags_q.up <= stage_q[5] && up_s_q;
      flags_q.down <= stage_q[5] && down_s_q;
      flags_q.low <= stage_q[5] && !copy_q && low_s_q;
      flags_q.clamped <= stage_q[5] && overflow;
    end
  end

  assign flags_o = flags_q;

  // Handshake history
  logic strobe_q;
  logic clearing_prev_q;
  logic last_read_q;
  channel_t last_channel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= 1'b0;
      clearing_prev_q <= 1'b0;
      last_read_q <= 1'b0;
      last_channel_q <= '0;
    end else begin
      strobe_q <= strobe_i;
      clearing_prev_q <= clearing_q;
      if (offset_req_o.en) begin
        last_read_q <= !offset_req_o.we;
        last_channel_q <= offset_req_o.channel;
      end
    end
  end

  `TSK_ASSERT(a_en_strobe, offset_req_o.en |-> strobe_q)
  `TSK_ASSERT(
      a_write_after_read,
      offset_req_o.en && offset_req_o.we |-> last_read_q && last_channel_q == offset_req_o.channel)
  `TSK_ASSERT(a_read_other, offset_req_o.en && offset_req_o.we |-> offset_req_o.bank != bank_i)
  `TSK_ASSERT(a_count_read,
              count_req_o.read |-> (offset_req_o.en && !offset_req_o.we) || clearing_prev_q)
  `TSK_ASSERT(a_count_channel,
              count_req_o.read && offset_req_o.en |-> count_req_o.channel == offset_req_o.channel)
  `TSK_ASSERT(a_pass_covers, end_i |-> strobes_q == StrobeW'(ServoPassSlots) && !run_q)
  `TSK_ASSERT_NEVER(a_clear_in_pass, clearing_q && run_q)
  `TSK_ASSERT_NEVER(a_start_in_pass, start_i && run_q)
  `TSK_ASSERT_KNOWN(a_known, {offset_req_o.en, offset_req_o.we, count_req_o.read, flags_o})

  `TSK_COVER(c_up, flags_o.up)
  `TSK_COVER(c_down, flags_o.down)
  `TSK_COVER(c_dead_band, stage_q[5] && dead_s_q && !copy_q)
  `TSK_COVER(c_below_min, flags_o.low)
  `TSK_COVER(c_clamp_high, flags_o.clamped && flags_o.up)
  `TSK_COVER(c_clamp_low, flags_o.clamped && flags_o.down)

endmodule
