// Monitor: per-orbit counters, time histograms, servo counts, input spy and playback
//
// The flag events from the output and the error events from the receiver each keep a live
// set of counters. At the first crossing of an orbit a stream starts its counts again, and
// when that crossing carries the snapshot mark it first copies the finished orbit into its
// snapshot set, so every count lands in the orbit of its own crossing. The histograms, with
// the servo's channel counts beside them, and the spy are submodules. LUT reads of the
// snapshot counters and histograms are answered here.
module tsk_monitor
  import tsk_pkg::*;
#(
    parameter int unsigned SpyDepth   = SpyDepthDefault,
    parameter int unsigned OutLatency = 240,
    // Lanes with error counters and histogram slices, fewer only in the reduced-size layout build
    parameter int unsigned BuiltLanes = NumLanes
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

    input logic launch_i,
    input ctx_t launch_ctx_i,

    input logic               vtx_done_i,
    input logic               vtx_taken_i,
    input logic      [ZW-1:0] vtx_taken_z_i,
    input logic               vtx_taken_t_valid_i,
    input vtx_time_t          vtx_taken_t_i,

    input  health_t health_i,
    input  logic    health_save_i,
    output logic    health_load_o,
    output health_t health_o,

    input corr_cell_t [NumSlices-1:0] corr_i,
    input logic       [NumSlices-1:0] corr_mark_i,
    input logic                       corr_start_i,
    input ctx_t                       corr_ctx_i,

    input cfg_t [1:0] cfg_i,

    input  servo_filter_t                    servo_filter_i,
    input  servo_count_req_t [NumSlices-1:0] servo_count_i,
    output servo_count_t     [NumSlices-1:0] servo_count_o,

    input logic                     err_valid_i,
    input ctx_t                     err_ctx_i,
    input lane_err_t [NumLanes-1:0] err_i,

    input logic        flag_valid_i,
    input flag_event_t flag_i,
    input ctx_t        flag_ctx_i,

    input logic snap_release_i,

    input  logic spy_arm_i,
    input  logic spy_play_i,
    input  logic spy_write_i,
    output logic spy_capturing_o,
    output logic spy_playing_o,
    output logic spy_done_o,

    input  lut_req_t lut_req_i,
    output lut_rsp_t lut_rsp_o,

    input  logic                          upset_en_i,
    input  mem_init_t                     mem_init_i,
    output upset_report_t                 upset_o,
    output logic          [NumSlices-1:0] servo_count_bad_o
);

  `include "tsk_assert.svh"

  localparam int unsigned CountW = 16;
  localparam int unsigned FlagCounts = 11;
  localparam int unsigned FlagSelW = $clog2(FlagCounts);
  localparam int unsigned FirstFlagIndex = 3;
  localparam int unsigned FirstLaneIndex = 64;
  localparam int unsigned KindsPerLane = 8;
  localparam int unsigned BinW = $clog2(HistBins);
  localparam int unsigned HistEntries = NumRows * HistBins;

  `TSK_ASSERT_ELAB(a_latency, OutLatency <= MaxOutLatency)
  `TSK_ASSERT_ELAB(a_built_lanes, BuiltLanes >= 2 && BuiltLanes <= NumLanes && BuiltLanes % 2 == 0)

  typedef logic [CountW-1:0] count_t;

  // Index order of SNAP_CROSSINGS to SNAP_UPSET
  typedef enum logic [FlagSelW-1:0] {
    CntCrossings,
    CntPrompt,
    CntDelayed,
    CntEarly,
    CntErrXing,
    CntVtxTime,
    CntVetoed,
    CntNarrow,
    CntTau,
    CntNarrowDelayed,
    CntUpset
  } flag_count_e;

  // Flag event counters
  count_t [FlagCounts-1:0] flag_live_q;
  count_t [FlagCounts-1:0] flag_snap_q;
  count_t [FlagCounts-1:0] flag_base;

  assign flag_base = flag_ctx_i.first ? '0 : flag_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_live_q <= '0;
      flag_snap_q <= '0;
    end else if (flag_valid_i) begin
      if (flag_ctx_i.first && flag_ctx_i.snap) flag_snap_q <= flag_live_q;
      flag_live_q[CntCrossings] <= flag_base[CntCrossings] + count_t'(1);
      flag_live_q[CntPrompt] <= flag_base[CntPrompt] + count_t'(flag_i.n_prompt);
      flag_live_q[CntDelayed] <= flag_base[CntDelayed] + count_t'(flag_i.n_delayed);
      flag_live_q[CntEarly] <= flag_base[CntEarly] + count_t'(flag_i.n_early);
      flag_live_q[CntErrXing] <= flag_base[CntErrXing] + count_t'(flag_i.err_flag);
      flag_live_q[CntVtxTime] <= flag_base[CntVtxTime] + count_t'(flag_i.time_from_vtx);
      flag_live_q[CntVetoed] <= flag_base[CntVetoed] + count_t'(flag_i.n_vetoed);
      flag_live_q[CntNarrow] <= flag_base[CntNarrow] + count_t'(flag_i.n_narrow);
      flag_live_q[CntTau] <= flag_base[CntTau] + count_t'(flag_i.n_tau);
      flag_live_q[CntNarrowDelayed] <=
          flag_base[CntNarrowDelayed] + count_t'(flag_i.n_narrow_delayed);
      flag_live_q[CntUpset] <= flag_base[CntUpset] + count_t'(flag_i.upset);
    end
  end

  // Lane error counters, saturating. Those of lanes left out stay at zero.
  count_t [NumLanes-1:0][NumErrKinds-1:0] err_live_q;
  count_t [NumLanes-1:0][NumErrKinds-1:0] err_snap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_live_q <= '0;
      err_snap_q <= '0;
    end else if (err_valid_i) begin
      if (err_ctx_i.first && err_ctx_i.snap) err_snap_q <= err_live_q;
      for (int l = 0; l < BuiltLanes; l++) begin
        for (int k = 0; k < NumErrKinds; k++) begin
          count_t base;
          base = err_ctx_i.first ? '0 : err_live_q[l][k];
          err_live_q[l][k] <= (err_i[l][k] && base != '1) ? base + count_t'(1) : base;
        end
      end
    end
  end

  // Histograms
  logic hist_read;
  logic hist_done;
  logic hist_err;
  logic [HistCountW-1:0] hist_data;

  tsk_mon_hist #(
      .BuiltSlices(BuiltLanes / 2)
  ) u_hist (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .corr_i           (corr_i),
      .corr_mark_i      (corr_mark_i),
      .corr_start_i     (corr_start_i),
      .corr_first_i     (corr_ctx_i.first),
      .corr_snap_i      (corr_ctx_i.snap),
      .cfg_i            (cfg_i),
      .snap_release_i   (snap_release_i),
      .read_i           (hist_read),
      .read_ring_i      (lut_req_i.index[BinW+:RowW]),
      .read_bin_i       (lut_req_i.index[BinW-1:0]),
      .read_done_o      (hist_done),
      .read_err_o       (hist_err),
      .read_data_o      (hist_data),
      .servo_filter_i   (servo_filter_i),
      .servo_count_i    (servo_count_i),
      .servo_count_o    (servo_count_o),
      .servo_count_bad_o(servo_count_bad_o),
      .upset_en_i       (upset_en_i),
      .mem_init_i       (mem_init_i),
      .upset_o          (upset_o)
  );

  // Spy and playback
  lut_rsp_t lut_rsp_spy;

  tsk_mon_spy #(
      .SpyDepth(SpyDepth)
  ) u_spy (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lane_valid_i       (lane_valid_i),
      .lane_sof_i         (lane_sof_i),
      .lane_data_i        (lane_data_i),
      .vtx_valid_i        (vtx_valid_i),
      .vtx_crossing_i     (vtx_crossing_i),
      .vtx_z_i            (vtx_z_i),
      .vtx_t_valid_i      (vtx_t_valid_i),
      .vtx_t_i            (vtx_t_i),
      .lane_valid_o       (lane_valid_o),
      .lane_sof_o         (lane_sof_o),
      .lane_data_o        (lane_data_o),
      .lane_reset_o       (lane_reset_o),
      .vtx_valid_o        (vtx_valid_o),
      .vtx_crossing_o     (vtx_crossing_o),
      .vtx_z_o            (vtx_z_o),
      .vtx_t_valid_o      (vtx_t_valid_o),
      .vtx_t_o            (vtx_t_o),
      .launch_i           (launch_i),
      .launch_xing_i      (launch_ctx_i.xing),
      .vtx_done_i         (vtx_done_i),
      .vtx_taken_i        (vtx_taken_i),
      .vtx_taken_z_i      (vtx_taken_z_i),
      .vtx_taken_t_valid_i(vtx_taken_t_valid_i),
      .vtx_taken_t_i      (vtx_taken_t_i),
      .health_i           (health_i),
      .health_save_i      (health_save_i),
      .health_load_o      (health_load_o),
      .health_o           (health_o),
      .spy_arm_i          (spy_arm_i),
      .spy_play_i         (spy_play_i),
      .spy_write_i        (spy_write_i),
      .spy_capturing_o    (spy_capturing_o),
      .spy_playing_o      (spy_playing_o),
      .spy_done_o         (spy_done_o),
      .lut_req_i          (lut_req_i),
      .lut_rsp_o          (lut_rsp_spy)
  );

  // LUT reads of the snapshot counters and histograms
  typedef enum logic [2:0] {
    MonIdle,
    MonLane,
    MonCount,
    MonHist,
    MonHold
  } lut_state_e;

  lut_state_e lut_state_q;
  logic lut_mine;
  logic lut_hist;
  logic lut_flag_index;
  logic lut_lane_index;
  logic lut_mapped;
  logic [LaneW-1:0] lut_lane;
  logic [2:0] lut_kind;
  logic [FlagSelW-1:0] lut_flag_sel;
  logic lut_flag_q;
  logic [FlagSelW-1:0] lut_flag_sel_q;
  logic [LaneW-1:0] lut_lane_q;
  logic [2:0] lut_kind_q;
  lut_rsp_t lut_rsp_q;
  count_t [NumErrKinds-1:0] lut_lane_counts;
  count_t [NumErrKinds-1:0] lut_lane_counts_q;
  count_t lut_flag_count;
  count_t lut_flag_count_q;
  count_t lut_count;

  assign lut_mine = lut_req_i.valid && (lut_req_i.id == LutMon || lut_req_i.id == LutHist);
  assign lut_hist = lut_req_i.id == LutHist;
  assign lut_lane = LaneW'((lut_req_i.index - LutIndexW'(FirstLaneIndex)) >> 3);
  assign lut_kind = lut_req_i.index[2:0];
  assign lut_flag_sel = FlagSelW'(lut_req_i.index - LutIndexW'(FirstFlagIndex));
  assign lut_flag_index = lut_req_i.index >= LutIndexW'(FirstFlagIndex) &&
      lut_req_i.index < LutIndexW'(FirstFlagIndex + FlagCounts);
  assign lut_lane_index = lut_req_i.index >= LutIndexW'(FirstLaneIndex) &&
      lut_req_i.index < LutIndexW'(FirstLaneIndex + KindsPerLane * NumLanes) &&
      32'(lut_kind) < NumErrKinds;
  assign lut_mapped = !lut_req_i.write &&
      (lut_hist ? 32'(lut_req_i.index) < HistEntries : (lut_flag_index || lut_lane_index));
  assign hist_read = lut_state_q == MonIdle && lut_mine && lut_mapped && lut_hist;

  // Index ranges are not powers of two, so the selects are written out. The 216 lane counters
  // are selected over two cycles, first the lane and then the kind, to keep the mux short.
  always_comb begin
    lut_flag_count = '0;
    for (int c = 0; c < FlagCounts; c++) begin
      if (lut_flag_sel_q == FlagSelW'(c)) lut_flag_count = flag_snap_q[c];
    end
    lut_lane_counts = '0;
    for (int l = 0; l < NumLanes; l++) begin
      if (lut_lane_q == LaneW'(l)) lut_lane_counts = err_snap_q[l];
    end
  end

  always_ff @(posedge clk_i) begin
    if (lut_state_q == MonLane) begin
      lut_flag_count_q  <= lut_flag_count;
      lut_lane_counts_q <= lut_lane_counts;
    end
  end

  always_comb begin
    lut_count = lut_flag_count_q;
    if (!lut_flag_q) begin
      lut_count = '0;
      for (int k = 0; k < NumErrKinds; k++) begin
        if (lut_kind_q == 3'(k)) lut_count = lut_lane_counts_q[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lut_state_q <= MonIdle;
      lut_rsp_q <= '0;
      lut_flag_q <= 1'b0;
      lut_flag_sel_q <= '0;
      lut_lane_q <= '0;
      lut_kind_q <= '0;
    end else begin
      lut_rsp_q <= '0;
      case (lut_state_q)
        MonIdle: begin
          if (lut_mine && !lut_mapped) begin
            lut_state_q   <= MonHold;
            lut_rsp_q.ack <= 1'b1;
            lut_rsp_q.err <= 1'b1;
          end else if (lut_mine && lut_hist) begin
            lut_state_q <= MonHist;
          end else if (lut_mine) begin
            lut_state_q <= MonLane;
            lut_flag_q <= lut_flag_index;
            lut_flag_sel_q <= lut_flag_sel;
            lut_lane_q <= lut_lane;
            lut_kind_q <= lut_kind;
          end
        end
        MonLane: begin
          lut_state_q <= MonCount;
        end
        MonCount: begin
          lut_state_q <= MonHold;
          lut_rsp_q.ack <= 1'b1;
          lut_rsp_q.rdata <= 32'(lut_count);
        end
        MonHist: begin
          if (hist_done) begin
            lut_state_q <= MonHold;
            lut_rsp_q.ack <= 1'b1;
            lut_rsp_q.err <= hist_err;
            lut_rsp_q.rdata <= 32'(hist_data);
          end
        end
        default: begin
          if (!lut_req_i.valid) lut_state_q <= MonIdle;
        end
      endcase
    end
  end

  assign lut_rsp_o = lut_rsp_q | lut_rsp_spy;

  // The receiver fills only these fields of the launch context the spy needs
  logic unused_inputs;
  assign unused_inputs = ^{
    launch_ctx_i.seq,
    launch_ctx_i.seq_mod3,
    launch_ctx_i.bank,
    launch_ctx_i.first,
    launch_ctx_i.snap,
    launch_ctx_i.lane_mask,
    launch_ctx_i.err,
    launch_ctx_i.vtx_valid,
    launch_ctx_i.zbin,
    launch_ctx_i.time_from_vtx,
    launch_ctx_i.prev_used,
    corr_ctx_i.xing,
    corr_ctx_i.seq,
    corr_ctx_i.seq_mod3,
    corr_ctx_i.bank,
    corr_ctx_i.lane_mask,
    corr_ctx_i.err,
    corr_ctx_i.vtx_valid,
    corr_ctx_i.zbin,
    corr_ctx_i.time_from_vtx,
    corr_ctx_i.prev_used,
    err_ctx_i.xing,
    err_ctx_i.seq,
    err_ctx_i.seq_mod3,
    err_ctx_i.bank,
    err_ctx_i.lane_mask,
    err_ctx_i.err,
    err_ctx_i.vtx_valid,
    err_ctx_i.zbin,
    err_ctx_i.time_from_vtx,
    err_ctx_i.prev_used,
    flag_ctx_i.xing,
    flag_ctx_i.seq,
    flag_ctx_i.seq_mod3,
    flag_ctx_i.bank,
    flag_ctx_i.lane_mask,
    flag_ctx_i.err,
    flag_ctx_i.vtx_valid,
    flag_ctx_i.zbin,
    flag_ctx_i.time_from_vtx,
    flag_ctx_i.prev_used
  };

  // Snapshot copies stay frozen while held. Verilator takes the disable condition of an
  // assertion for a synchronous use of the reset, so that warning is off for the checks.
  // verilator lint_off SYNCASYNCNET
  logic flag_held_q;
  logic err_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_held_q <= 1'b0;
      err_held_q  <= 1'b0;
    end else begin
      if (flag_valid_i && flag_ctx_i.first && flag_ctx_i.snap) flag_held_q <= 1'b1;
      else if (snap_release_i) flag_held_q <= 1'b0;
      if (err_valid_i && err_ctx_i.first && err_ctx_i.snap) err_held_q <= 1'b1;
      else if (snap_release_i) err_held_q <= 1'b0;
    end
  end

  `TSK_ASSERT(a_flag_snap_free,
              flag_valid_i && flag_ctx_i.first && flag_ctx_i.snap |-> !flag_held_q)
  `TSK_ASSERT(a_err_snap_free, err_valid_i && err_ctx_i.first && err_ctx_i.snap |-> !err_held_q)
  `TSK_ASSERT(a_flag_snap_frozen, flag_held_q |=> $stable(flag_snap_q))
  `TSK_ASSERT_NEVER(a_ack_clash, lut_rsp_q.ack && lut_rsp_spy.ack)
  `TSK_ASSERT(a_ack_pulse, lut_rsp_q.ack |=> !lut_rsp_q.ack)

  // A crossing's flag counts cover at most its reported jets, the shape counts nest inside
  // the narrow count, and the vetoed count moves only by the count of each crossing
  logic [JetCountW+1:0] flag_jets;
  logic flag_first;
  logic flag_later;
  count_t vetoed_live;
  count_t vetoed_added;
  logic flag_shapes_nested;

  assign flag_jets = (JetCountW + 2)'(flag_i.n_prompt) + (JetCountW + 2)'(flag_i.n_delayed) +
      (JetCountW + 2)'(flag_i.n_early) + (JetCountW + 2)'(flag_i.n_vetoed);
  assign flag_first = flag_valid_i && flag_ctx_i.first;
  assign flag_later = flag_valid_i && !flag_ctx_i.first;
  assign vetoed_live = flag_live_q[CntVetoed];
  assign vetoed_added = count_t'(flag_i.n_vetoed);
  assign flag_shapes_nested = flag_i.n_tau <= flag_i.n_narrow &&
      flag_i.n_narrow_delayed <= flag_i.n_narrow && flag_i.n_narrow_delayed <= flag_i.n_delayed;

  `TSK_ASSERT(a_flag_jets, flag_valid_i |-> flag_jets <= (JetCountW + 2)'(NumJets))
  `TSK_ASSERT(a_flag_narrow, flag_valid_i |-> 32'(flag_i.n_narrow) <= NumJets)
  `TSK_ASSERT(a_flag_shapes, flag_valid_i |-> flag_shapes_nested)
  `TSK_ASSERT(a_vetoed_idle, !flag_valid_i |=> $stable(vetoed_live))
  `TSK_ASSERT(a_vetoed_step, flag_later |=> vetoed_live == $past(vetoed_live + vetoed_added))
  `TSK_ASSERT(a_vetoed_restart, flag_first |=> vetoed_live == $past(vetoed_added))
  // verilator lint_on SYNCASYNCNET

endmodule
