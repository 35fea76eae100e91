// Input spy and playback
//
// A capture writes every lane's data word into its own RAM and its start of frame and valid
// bits into a flag RAM shared by 12 lanes, one word per cycle from the launch of crossing 0,
// and keeps the vertex taken for each of the first SpyDepth crossings and the lane health
// saved before the readout of crossing 0. A playback sends the same words to the receiver from
// the launch of a crossing 0, with the vertices at the launches and the saved health loaded
// before the first readout. Only the switch into a playback closes the receiver's open frames.
// A playback that PLAY still asks for at its end is followed by a hold, in which the lanes stay
// idle until the next SPY_CTRL write, so the receiver charges the idle crossings as missing.
// After a playback every lane stays idle until its next header, through a capture as well, and
// a capture records the lanes as the receiver gets them.
// Word 0 of every lane and vertex entry 0 are mirrored in flops, because the launch that starts a
// playback is seen only in its own cycle. ARM and PLAY come in as levels, and every SPY_CTRL
// write as a pulse beside them.
module tsk_mon_spy
  import tsk_pkg::*;
#(
    parameter int unsigned SpyDepth = SpyDepthDefault
) (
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

    output logic      [NumLanes-1:0]       lane_valid_o,
    output logic      [NumLanes-1:0]       lane_sof_o,
    output logic      [NumLanes-1:0][31:0] lane_data_o,
    output logic                           lane_reset_o,
    output logic                           vtx_valid_o,
    output logic      [   XingW-1:0]       vtx_crossing_o,
    output logic      [      ZW-1:0]       vtx_z_o,
    output logic                           vtx_t_valid_o,
    output vtx_time_t                      vtx_t_o,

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
    output lut_rsp_t lut_rsp_o
);

  `include "tsk_assert.svh"

  localparam int unsigned SpyWords = WordsPerFrame * SpyDepth + 8;
  localparam int unsigned AddrW = $clog2(SpyWords);
  localparam int unsigned WordW = 34;
  localparam int unsigned VtxTakenBit = ZW;
  localparam int unsigned VtxTimeLsb = ZW + 1;
  localparam int unsigned VtxTimeValidBit = VtxTimeLsb + VtxTimeW;
  localparam int unsigned VtxW = VtxTimeValidBit + 1;
  localparam int unsigned VtxAddrW = (SpyDepth > 1) ? $clog2(SpyDepth) : 1;
  localparam int unsigned CountW = AddrW + 1;
  localparam int unsigned VtxFirst = 10;
  localparam int unsigned VtxWait = 16;
  localparam int unsigned CaptureEnd = SpyWords + VtxWait - 1;
  localparam int unsigned LutLaneShift = 10;
  localparam int unsigned FlagLanes = 12;
  localparam int unsigned FlagGroups = NumLanes / FlagLanes;
  localparam int unsigned FlagW = 2 * FlagLanes;

  `TSK_ASSERT_ELAB(a_depth_fits, SpyWords <= SpyLaneStride)

  typedef logic [WordW-1:0] word_t;
  typedef logic [AddrW-1:0] addr_t;
  typedef logic [CountW-1:0] count_t;

  typedef enum logic [1:0] {
    SpyIdle,
    SpyCapture,
    SpyPlay,
    SpyHold
  } spy_state_e;

  typedef enum logic [1:0] {
    LutIdle,
    LutData,
    LutHold
  } lut_state_e;

  spy_state_e state_q;
  count_t count_q;
  logic capture_start;
  logic play_start;
  logic running;
  logic free;

  // A SPY_CTRL write ends a hold, and the command it writes may start in the same cycle
  assign running = state_q == SpyCapture || state_q == SpyPlay;
  assign free = state_q == SpyIdle || (state_q == SpyHold && spy_write_i);
  assign capture_start = free && launch_i && launch_xing_i == '0 && spy_arm_i && !spy_play_i;
  assign play_start = free && launch_i && launch_xing_i == '0 && spy_play_i && !spy_arm_i;

  // LUT access decode
  lut_state_e lut_state_q;
  logic lut_mine;
  logic lut_vtx;
  logic lut_in_range;
  logic lut_port;
  logic [LaneW-1:0] lut_lane;
  addr_t lut_addr;
  logic [VtxAddrW-1:0] lut_vtx_addr;

  assign lut_mine = lut_req_i.valid && (lut_req_i.id == LutSpy || lut_req_i.id == LutSpyVtx);
  assign lut_vtx = lut_req_i.id == LutSpyVtx;
  assign lut_lane = lut_req_i.index[LutLaneShift+:LaneW];
  assign lut_addr = lut_req_i.index[1+:AddrW];
  assign lut_vtx_addr = lut_req_i.index[VtxAddrW-1:0];
  assign lut_in_range = lut_vtx ? 32'(lut_req_i.index) < SpyDepth :
      (32'(lut_lane) < NumLanes && 32'(lut_req_i.index[LutLaneShift-1:1]) < SpyWords);

  // The memories take an access in the first cycle and, for a write, the merged word in the
  // second. A capture or playback that starts in between wins the port and the write is
  // refused.
  logic lut_first;
  logic lut_second;

  assign lut_first = lut_state_q == LutIdle && lut_mine && !running && lut_in_range &&
      !capture_start && !play_start;
  assign lut_second = lut_state_q == LutData && lut_req_i.write && !running && !capture_start &&
      !play_start;
  assign lut_port = lut_first || lut_second;

  // Capture and playback sequence
  logic vtx_open_q;
  logic [VtxAddrW:0] vtx_count_q;
  logic health_saved_q;
  logic health_loaded_q;
  health_t health_q;
  logic done_q;
  logic [3:0] phase_q;
  xing_t play_xing_q;
  logic capture_last;
  logic play_last;

  assign capture_last = count_q == count_t'(CaptureEnd) ||
      (count_q >= count_t'(SpyWords - 1) && vtx_count_q == (VtxAddrW + 1)'(SpyDepth));
  assign play_last = count_q == count_t'(SpyWords - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SpyIdle;
      count_q <= '0;
      vtx_open_q <= 1'b0;
      vtx_count_q <= '0;
      health_saved_q <= 1'b0;
      health_loaded_q <= 1'b0;
      done_q <= 1'b0;
      phase_q <= '0;
      play_xing_q <= '0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        SpyIdle, SpyHold: begin
          if (spy_write_i) state_q <= SpyIdle;
          if (capture_start) begin
            state_q <= SpyCapture;
            count_q <= count_t'(1);
            vtx_count_q <= '0;
            vtx_open_q <= 1'b0;
            health_saved_q <= health_save_i;
          end else if (play_start) begin
            state_q <= SpyPlay;
            count_q <= count_t'(1);
            phase_q <= 4'd1;
            play_xing_q <= '0;
            health_loaded_q <= 1'b0;
          end
        end
        SpyCapture: begin
          count_q <= count_q + count_t'(1);
          if (count_q == count_t'(VtxFirst - 1)) vtx_open_q <= 1'b1;
          if (vtx_open_q && vtx_done_i && vtx_count_q != (VtxAddrW + 1)'(SpyDepth)) begin
            vtx_count_q <= vtx_count_q + 1'b1;
          end
          if (capture_last) begin
            state_q <= SpyIdle;
            vtx_open_q <= 1'b0;
            done_q <= 1'b1;
          end
        end
        SpyPlay: begin
          count_q <= count_q + count_t'(1);
          if (phase_q == 4'd10) begin
            phase_q <= '0;
            play_xing_q <= play_xing_q + xing_t'(1);
          end else begin
            phase_q <= phase_q + 4'd1;
          end
          if (play_last) begin
            state_q <= spy_play_i ? SpyHold : SpyIdle;
            done_q  <= 1'b1;
          end
        end
      endcase

      if (state_q == SpyCapture && health_save_i && !health_saved_q) health_saved_q <= 1'b1;
      if (health_load_o) health_loaded_q <= 1'b1;
    end
  end

  // Saved health, taken at the first save mark of the capture
  logic health_take;

  assign health_take = (capture_start || (state_q == SpyCapture && !health_saved_q)) &&
      health_save_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) health_q <= '0;
    else if (health_take) health_q <= health_i;
  end

  assign health_o = health_q;
  assign health_load_o = (play_start || state_q == SpyPlay) && health_save_i && !health_loaded_q;

  // Lanes back to live input from the next start of frame after a playback
  logic [NumLanes-1:0] live_q;
  logic [NumLanes-1:0] live_now;
  logic [NumLanes-1:0] live_valid;
  logic [NumLanes-1:0] live_sof;
  logic [NumLanes-1:0][31:0] live_data;

  assign live_now   = live_q | (lane_valid_i & lane_sof_i);
  assign live_valid = lane_valid_i & live_now;
  assign live_sof   = lane_sof_i & live_now;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) live_data[l] = live_now[l] ? lane_data_i[l] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= '1;
    else if (play_start) live_q <= '0;
    else if (free || state_q == SpyCapture) live_q <= live_now;
  end

  // Lane memories. The flags are not kept with the data words, because a 34-bit wrapper
  // instance does not pass the linter.
  logic capture_write;
  logic play_read;
  logic preload_read;
  logic preload_q;
  addr_t seq_addr;
  word_t [NumLanes-1:0] lane_rdata;
  word_t [NumLanes-1:0] word0_q;

  assign capture_write = capture_start || (state_q == SpyCapture && count_q < count_t'(SpyWords));
  assign play_read = play_start || (state_q == SpyPlay && !play_last);
  assign seq_addr = capture_start ? '0 : (play_start ? addr_t'(1) :
      (state_q == SpyPlay ? addr_t'(count_q + count_t'(1)) : addr_t'(count_q)));

  logic [NumLanes-1:0][31:0] data_rdata;
  logic [FlagGroups-1:0][FlagW-1:0] flag_rdata;
  logic [NumLanes-1:0] data_we;
  logic [NumLanes-1:0][31:0] data_wdata;
  logic [FlagGroups-1:0] flag_we;
  logic [FlagGroups-1:0][FlagW-1:0] flag_wdata;
  logic mem_req;
  addr_t mem_addr;

  assign mem_req  = capture_write || play_read || preload_read;
  assign mem_addr = (capture_write || play_read) ? seq_addr : (lut_port ? lut_addr : '0);

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    logic lut_here;

    assign lut_here = lut_port && !lut_vtx && !lut_req_i.index[0] && lut_lane == LaneW'(l);
    assign lane_rdata[l] = {
      flag_rdata[l/FlagLanes][2*(l%FlagLanes)+1],
      flag_rdata[l/FlagLanes][2*(l%FlagLanes)],
      data_rdata[l]
    };
    assign data_we[l] = capture_write || (lut_here && lut_second);
    assign data_wdata[l] = capture_write ? live_data[l] : lut_req_i.wdata;

    tsk_ram_sp #(
        .Words(SpyWords),
        .Width(32)
    ) u_data (
        .clk_i  (clk_i),
        .req_i  (mem_req || lut_here),
        .we_i   (data_we[l]),
        .addr_i (mem_addr),
        .wdata_i(data_wdata[l]),
        .rdata_o(data_rdata[l])
    );
  end

  for (genvar g = 0; g < FlagGroups; g++) begin : g_flags
    logic lut_here;
    logic [FlagW-1:0] captured;
    logic [FlagW-1:0] merged;

    assign lut_here = lut_port && !lut_vtx && lut_req_i.index[0] && 32'(lut_lane) / FlagLanes == g;

    always_comb begin
      merged = flag_rdata[g];
      for (int k = 0; k < FlagLanes; k++) begin
        captured[2*k+:2] = {live_sof[FlagLanes*g+k], live_valid[FlagLanes*g+k]};
        if (32'(lut_lane) == FlagLanes * g + k) merged[2*k+:2] = lut_req_i.wdata[1:0];
      end
    end

    assign flag_we[g] = capture_write || (lut_here && lut_second);
    assign flag_wdata[g] = capture_write ? captured : merged;

    tsk_ram_sp #(
        .Words(SpyWords),
        .Width(FlagW)
    ) u_flags (
        .clk_i  (clk_i),
        .req_i  (mem_req || lut_here),
        .we_i   (flag_we[g]),
        .addr_i (mem_addr),
        .wdata_i(flag_wdata[g]),
        .rdata_o(flag_rdata[g])
    );
  end

  // Word 0 mirror. Every write to word 0 also writes the mirror, so a playback can start in
  // the cycle after any write. The preload reads word 0 back once after each reset, because at
  // power-up the flops and the memories hold unrelated words. It is done two cycles after the
  // reset, before a PLAY written after the reset can reach us.
  logic word0_valid_q;
  logic mem_word0;

  assign preload_read = !word0_valid_q && !preload_q && state_q == SpyIdle && !lut_port &&
      !capture_start && !play_start;
  assign mem_word0 = mem_addr == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preload_q <= 1'b0;
      word0_valid_q <= 1'b0;
    end else begin
      preload_q <= preload_read;
      if (preload_q) word0_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumLanes; l++) begin
      if (data_we[l] && mem_word0) word0_q[l][31:0] <= data_wdata[l];
      else if (preload_q) word0_q[l][31:0] <= data_rdata[l];

      if (flag_we[l/FlagLanes] && mem_word0) begin
        word0_q[l][WordW-1-:2] <= flag_wdata[l/FlagLanes][2*(l%FlagLanes)+:2];
      end else if (preload_q) begin
        word0_q[l][WordW-1-:2] <= flag_rdata[l/FlagLanes][2*(l%FlagLanes)+:2];
      end
    end
  end

  // Vertex memory
  logic vtx_capture;
  logic vtx_play_read;
  logic vtx_lut;
  logic vtx_req;
  logic vtx_we;
  logic [VtxAddrW-1:0] vtx_addr;
  logic [VtxW-1:0] vtx_wdata;
  logic [VtxW-1:0] vtx_rdata;
  logic [VtxW-1:0] vtx0_q;
  logic vtx_read_next;

  assign vtx_capture = state_q == SpyCapture && vtx_open_q && vtx_done_i &&
      vtx_count_q != (VtxAddrW + 1)'(SpyDepth);
  assign vtx_read_next = state_q == SpyPlay && phase_q == 4'd10 && 32'(play_xing_q) + 1 < SpyDepth;
  assign vtx_play_read = vtx_read_next;
  assign vtx_lut = lut_port && lut_vtx;
  assign vtx_req = vtx_capture || vtx_play_read || preload_read || vtx_lut;
  assign vtx_we = vtx_capture || (vtx_lut && lut_second);

  always_comb begin
    vtx_addr  = '0;
    vtx_wdata = lut_req_i.wdata[VtxW-1:0];
    if (vtx_capture) begin
      vtx_addr  = vtx_count_q[VtxAddrW-1:0];
      vtx_wdata = {vtx_taken_t_valid_i, vtx_taken_t_i, vtx_taken_i, vtx_taken_z_i};
    end else if (vtx_play_read) begin
      vtx_addr = VtxAddrW'(play_xing_q + xing_t'(1));
    end else if (vtx_lut) begin
      vtx_addr = lut_vtx_addr;
    end
  end

  tsk_ram_sp #(
      .Words(SpyDepth),
      .Width(VtxW)
  ) u_vtx (
      .clk_i  (clk_i),
      .req_i  (vtx_req),
      .we_i   (vtx_we),
      .addr_i (vtx_addr),
      .wdata_i(vtx_wdata),
      .rdata_o(vtx_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (vtx_we && vtx_addr == '0) vtx0_q <= vtx_wdata;
    else if (preload_q) vtx0_q <= vtx_rdata;
  end

  // Receiver inputs
  logic hold;

  assign hold = state_q == SpyHold && !spy_write_i;

  logic play_vtx;
  logic [VtxW-1:0] play_vtx_word;

  assign play_vtx = play_start || (state_q == SpyPlay && phase_q == '0);
  assign play_vtx_word = play_start ? vtx0_q : vtx_rdata;

  word_t [NumLanes-1:0] play_word;

  assign play_word = play_start ? word0_q : lane_rdata;

  always_comb begin
    lane_valid_o = live_valid;
    lane_sof_o = live_sof;
    lane_data_o = live_data;
    lane_reset_o = play_start;
    vtx_valid_o = vtx_valid_i;
    vtx_crossing_o = vtx_crossing_i;
    vtx_z_o = vtx_z_i;
    vtx_t_valid_o = vtx_t_valid_i;
    vtx_t_o = vtx_t_i;
    if (play_start || state_q == SpyPlay) begin
      for (int l = 0; l < NumLanes; l++) begin
        lane_sof_o[l]   = play_word[l][WordW-1];
        lane_valid_o[l] = play_word[l][WordW-2];
        lane_data_o[l]  = play_word[l][31:0];
      end
      vtx_valid_o = 1'b0;
      vtx_crossing_o = play_start ? '0 : play_xing_q;
      vtx_z_o = '0;
      vtx_t_valid_o = 1'b0;
      vtx_t_o = '0;
      if (play_vtx && (play_start || 32'(play_xing_q) < SpyDepth)) begin
        vtx_valid_o = play_vtx_word[VtxTakenBit];
        vtx_z_o = play_vtx_word[ZW-1:0];
        vtx_t_valid_o = play_vtx_word[VtxTimeValidBit];
        vtx_t_o = play_vtx_word[VtxTimeLsb+:VtxTimeW];
      end
    end else if (hold) begin
      lane_valid_o = '0;
      lane_sof_o   = '0;
      lane_data_o  = '0;
    end
  end

  assign spy_capturing_o = state_q == SpyCapture;
  assign spy_playing_o = state_q == SpyPlay;
  assign spy_done_o = done_q;

  // Saved sticky bits, lanes 31 to 0 at index 0 and 35 to 32 at index 1
  logic lut_health;
  logic lut_health_mapped;
  logic [31:0] lut_health_data;

  assign lut_health = lut_req_i.valid && lut_req_i.id == LutSpyHealth;
  assign lut_health_mapped = !lut_req_i.write && lut_req_i.index < LutIndexW'(2);
  assign lut_health_data = lut_req_i.index[0] ? 32'(health_q.sticky[NumLanes-1:32]) :
      health_q.sticky[31:0];

  // LUT bus
  logic unused_lut_bank;
  assign unused_lut_bank = ^lut_req_i.bank;

  lut_rsp_t lut_rsp_q;
  logic lut_data_flags_q;
  logic lut_vtx_q;
  logic [LaneW-1:0] lut_lane_q;
  word_t lut_word;

  always_comb begin
    lut_word = '0;
    for (int l = 0; l < NumLanes; l++) if (lut_lane_q == LaneW'(l)) lut_word = lane_rdata[l];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lut_state_q <= LutIdle;
      lut_rsp_q <= '0;
      lut_data_flags_q <= 1'b0;
      lut_vtx_q <= 1'b0;
      lut_lane_q <= '0;
    end else begin
      lut_rsp_q <= '0;
      case (lut_state_q)
        LutIdle: begin
          if (lut_first) begin
            lut_state_q <= LutData;
            lut_data_flags_q <= lut_req_i.index[0];
            lut_vtx_q <= lut_vtx;
            lut_lane_q <= lut_lane;
          end else if (lut_mine) begin
            lut_state_q   <= LutHold;
            lut_rsp_q.ack <= 1'b1;
            lut_rsp_q.err <= 1'b1;
          end else if (lut_health) begin
            lut_state_q <= LutHold;
            lut_rsp_q.ack <= 1'b1;
            lut_rsp_q.err <= !lut_health_mapped;
            lut_rsp_q.rdata <= lut_health_mapped ? lut_health_data : '0;
          end
        end
        LutData: begin
          lut_state_q   <= LutHold;
          lut_rsp_q.ack <= 1'b1;
          if (lut_req_i.write) begin
            lut_rsp_q.err <= !lut_second;
          end else if (lut_vtx_q) begin
            lut_rsp_q.rdata <= 32'(vtx_rdata);
          end else if (lut_data_flags_q) begin
            lut_rsp_q.rdata <= {30'b0, lut_word[WordW-1-:2]};
          end else begin
            lut_rsp_q.rdata <= lut_word[31:0];
          end
        end
        default: begin
          if (!lut_req_i.valid) lut_state_q <= LutIdle;
        end
      endcase
    end
  end

  assign lut_rsp_o = lut_rsp_q;

  // Modes and ports. Verilator takes the disable condition of an assertion for a synchronous
  // use of the reset, so that warning is off for the checks.
  // verilator lint_off SYNCASYNCNET
  `TSK_ASSERT_NEVER(a_arm_and_play, spy_arm_i && spy_play_i)
  `TSK_ASSERT(a_preload_ready, play_start |-> word0_valid_q)
  `TSK_ASSERT_NEVER(a_port_clash, lut_port && (capture_write || play_read))
  `TSK_ASSERT(a_play_launch, state_q == SpyPlay && launch_i |-> phase_q == '0)
  `TSK_ASSERT(a_vtx_time_zero, vtx_capture && !vtx_taken_t_valid_i |-> vtx_taken_t_i == '0)
  `TSK_ASSERT(a_vtx_time_taken, vtx_capture && !vtx_taken_i |-> !vtx_taken_t_valid_i)
  `TSK_ASSERT(a_ack_pulse, lut_rsp_q.ack |=> !lut_rsp_q.ack)

`ifndef SYNTHESIS
  // Mirror against entry 0 as a LUT read finds it
  logic lut_read0;
  logic mirror_same;

  assign lut_read0 = lut_state_q == LutData && !lut_req_i.write && word0_valid_q &&
      (lut_vtx_q ? lut_vtx_addr == '0 : lut_addr == '0);
  assign mirror_same = lut_vtx_q ? vtx_rdata == vtx0_q : (lut_data_flags_q ?
      lut_word[WordW-1-:2] == word0_q[lut_lane_q][WordW-1-:2] :
      lut_word[31:0] == word0_q[lut_lane_q][31:0]);

  `TSK_ASSERT(a_word0_mirror, lut_read0 && !$isunknown(mirror_same) |-> mirror_same)

  // A capture records what the receiver is sent
  logic [NumLanes-1:0][1:0] sent_flags;
  logic [NumLanes-1:0][1:0] written_flags;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      sent_flags[l] = {lane_sof_o[l], lane_valid_o[l]};
      written_flags[l] = flag_wdata[l/FlagLanes][2*(l%FlagLanes)+:2];
    end
  end

  `TSK_ASSERT(a_capture_as_sent,
              capture_write |-> data_wdata == lane_data_o && written_flags == sent_flags)
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
