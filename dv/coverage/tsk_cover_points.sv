// Cover points of the test plan, bound into the RTL for the coverage builds

`define TSK_COVER_POINT(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// Receiver
module tsk_cover_rx
  import tsk_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    header_i,
    input logic                    launch_i,
    input logic                    active_i,
    input logic       [PhaseW-1:0] phase_i,
    input lane_mask_t              sticky_i,
    input logic                    eval_i,
    input logic                    health_load_i,
    input logic                    err_valid_i,
    input ctx_t                    err_ctx_i,
    input logic                    vtx_taken_i
);

  `TSK_COVER_POINT(c_skew_0, launch_i && header_i)
  `TSK_COVER_POINT(c_skew_8, !launch_i && active_i && phase_i == PhaseW'(MaxSkew) && header_i)

  // A sticky lane cleared by its recovery count, not by a health load
  lane_mask_t before_eval_q;

  always_ff @(posedge clk_i) before_eval_q <= eval_i && !health_load_i ? sticky_i : '0;

  `TSK_COVER_POINT(c_lane_recovered, (before_eval_q & ~sticky_i) != '0)

  `TSK_COVER_POINT(c_lane_missing, err_valid_i && err_ctx_i.err[ErrMissing])
  `TSK_COVER_POINT(c_vertex_taken, vtx_taken_i)

endmodule

bind tsk_rx tsk_cover_rx u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .header_i     ((lane_valid_i & lane_sof_i) != '0),
    .launch_i     (launch_i),
    .active_i     (active_q),
    .phase_i      (phase_q),
    .sticky_i     (sticky_q),
    .eval_i       (eval),
    .health_load_i(health_load_i),
    .err_valid_i  (err_valid_o),
    .err_ctx_i    (err_ctx_o),
    .vtx_taken_i  (vtx_taken_o)
);

// Halo exchange. The sources follow the strap in force by the rule of the specification, so
// these modules need nothing from the exchange's own package, which the other units' builds
// do not compile.
module tsk_cover_xchg
  import tsk_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic      [NumLanes-1:0] header_i,
    input halo_src_t                strap_i,
    input logic                     vote_i
);

  // One-hot source of a corner: diagonal, φ side, η side, link
  function automatic logic [3:0] corner_source(input logic diagonal, input logic phi,
                                               input logic eta);
    if (diagonal) return 4'b0001;
    if (phi) return 4'b0010;
    if (eta) return 4'b0100;
    return 4'b1000;
  endfunction

  logic [3:0] lane0;
  logic [3:0] lane5;
  logic [3:0] lane30;
  logic [3:0] lane35;

  assign lane0  = header_i[0] ? corner_source(strap_i[4], strap_i[0], strap_i[2]) : '0;
  assign lane5  = header_i[5] ? corner_source(strap_i[5], strap_i[1], strap_i[2]) : '0;
  assign lane30 = header_i[30] ? corner_source(strap_i[6], strap_i[0], strap_i[3]) : '0;
  assign lane35 = header_i[35] ? corner_source(strap_i[7], strap_i[1], strap_i[3]) : '0;

  // A header on each corner from each of its sources
  `TSK_COVER_POINT(c_lane0_diagonal, lane0[0])
  `TSK_COVER_POINT(c_lane0_phi, lane0[1])
  `TSK_COVER_POINT(c_lane0_eta, lane0[2])
  `TSK_COVER_POINT(c_lane0_link, lane0[3])
  `TSK_COVER_POINT(c_lane5_diagonal, lane5[0])
  `TSK_COVER_POINT(c_lane5_phi, lane5[1])
  `TSK_COVER_POINT(c_lane5_eta, lane5[2])
  `TSK_COVER_POINT(c_lane5_link, lane5[3])
  `TSK_COVER_POINT(c_lane30_diagonal, lane30[0])
  `TSK_COVER_POINT(c_lane30_phi, lane30[1])
  `TSK_COVER_POINT(c_lane30_eta, lane30[2])
  `TSK_COVER_POINT(c_lane30_link, lane30[3])
  `TSK_COVER_POINT(c_lane35_diagonal, lane35[0])
  `TSK_COVER_POINT(c_lane35_phi, lane35[1])
  `TSK_COVER_POINT(c_lane35_eta, lane35[2])
  `TSK_COVER_POINT(c_lane35_link, lane35[3])

  // Copies of the strap apart
  `TSK_COVER_POINT(c_vote_xchg, vote_i)

endmodule

bind tsk_xchg tsk_cover_xchg u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .header_i(lane_valid_o & lane_sof_o),
    .strap_i (src_q),
    .vote_i  (src_err)
);

// Receiver and halo exchange together
module tsk_cover_top
  import tsk_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic      [NumLanes-1:0] header_i,
    input halo_src_t                strap_i,
    input logic                     launch_i,
    input logic                     active_i,
    input logic      [  PhaseW-1:0] phase_i
);

  // Strap bits that move a lane onto an in-stream
  function automatic halo_src_t lane_directions(input int unsigned lane);
    halo_src_t directions;
    directions = '0;
    directions[0] = lane % 6 == 0;
    directions[1] = lane % 6 == 5;
    directions[2] = lane < 6;
    directions[3] = lane >= 30;
    directions[4] = lane == 0;
    directions[5] = lane == 5;
    directions[6] = lane == 30;
    directions[7] = lane == 35;
    return directions;
  endfunction

  logic [NumLanes-1:0] on_stream;
  logic last_phase;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      on_stream[lane] = (strap_i & lane_directions(lane)) != '0;
    end
  end

  assign last_phase = !launch_i && active_i && phase_i == PhaseW'(MaxSkew);

  // A header from an in-stream in the last phase of its window
  `TSK_COVER_POINT(c_skew_8_exchange, last_phase && (header_i & on_stream) != '0)

endmodule

bind tsk_top tsk_cover_top u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_n),
    .header_i(rx_valid & rx_sof),
    .strap_i (u_xchg.src_q),
    .launch_i(u_rx.launch_i),
    .active_i(u_rx.active_q),
    .phase_i (u_rx.phase_q)
);

// Time correction
module tsk_cover_tcorr (
    input logic clk_i,
    input logic rst_ni,
    input logic sat_high_i,
    input logic sat_low_i,
    input logic cell_corrected_i,
    input logic cell_uncorrectable_i,
    input logic servo_corrected_i,
    input logic servo_uncorrectable_i,
    input logic apb_corrected_i,
    input logic apb_uncorrectable_i
);

  `TSK_COVER_POINT(c_time_sat_high, sat_high_i)
  `TSK_COVER_POINT(c_time_sat_low, sat_low_i)

  // Offset, walk and path words used by a cell, a pass and the APB
  `TSK_COVER_POINT(c_cell_corrected, cell_corrected_i)
  `TSK_COVER_POINT(c_cell_uncorrectable, cell_uncorrectable_i)
  `TSK_COVER_POINT(c_servo_offset_corrected, servo_corrected_i)
  `TSK_COVER_POINT(c_servo_offset_uncorrectable, servo_uncorrectable_i)
  `TSK_COVER_POINT(c_apb_corrected, apb_corrected_i)
  `TSK_COVER_POINT(c_apb_uncorrectable, apb_uncorrectable_i)

endmodule

bind tsk_tcorr_slice tsk_cover_tcorr u_cover (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .sat_high_i           (valid4_q && time_sum > TMax),
    .sat_low_i            (valid4_q && time_sum < TMin),
    .cell_corrected_i     (used3 && single3 != '0),
    .cell_uncorrectable_i (bad3),
    .servo_corrected_i    (servo_read3_q && single3[0]),
    .servo_uncorrectable_i(servo_read3_q && double3[0]),
    .apb_corrected_i      ((lut_read3_q & single3) != '0),
    .apb_uncorrectable_i  ((lut_read3_q & double3) != '0)
);

// Weighting
module tsk_cover_weight (
    input logic clk_i,
    input logic rst_ni,
    input logic corrected_i,
    input logic uncorrectable_i
);

  `TSK_COVER_POINT(c_weight_corrected, corrected_i)
  `TSK_COVER_POINT(c_weight_uncorrectable, uncorrectable_i)

endmodule

bind tsk_weight_slice tsk_cover_weight u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .corrected_i    (used3_q && single3),
    .uncorrectable_i(bad3)
);

// Jet finder
module tsk_cover_jetfind
  import tsk_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           valid_i,
    input logic     [2:0] group_i,
    input et_rows_t       rows_i,
    input ctx_t           ctx_i,
    input win_e           window_i
);

  logic start;

  assign start = valid_i && group_i == '0;

  `TSK_COVER_POINT(c_window_3, start && window_i == Win3)
  `TSK_COVER_POINT(c_window_5, start && window_i == Win5)
  `TSK_COVER_POINT(c_window_7, start && window_i == Win7)
  `TSK_COVER_POINT(c_window_9, start && window_i == Win9)

  // Lanes with a non-zero tower in the crossing so far, and in the one before at its start
  lane_mask_t beat_energy;
  lane_mask_t energy_q;
  lane_mask_t energy_d;
  seq_t       seq_q;
  logic       seen_q;

  always_comb begin
    beat_energy = '0;
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int col = 0; col < NumCols; col++) begin
        int unsigned lane;
        lane = tower_lane(int'(group_i) * RowsPerGroup + row, col);
        if (rows_i[row][col] != '0) beat_energy[lane] = 1'b1;
      end
    end
    beat_energy &= ~ctx_i.lane_mask;
    energy_d = start ? beat_energy : energy_q | beat_energy;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_q <= '0;
      seq_q    <= '0;
      seen_q   <= 1'b0;
    end else if (valid_i) begin
      energy_q <= energy_d;
      if (start) begin
        seq_q  <= ctx_i.seq;
        seen_q <= 1'b1;
      end
    end
  end

  // A crossing other than 0 right after the one before, with a lane masked now that had a
  // tower with energy then, whose towers the previous map must leave out
  logic counting;

  assign counting = start && seen_q && ctx_i.xing != '0 && ctx_i.seq == seq_q + 1'b1;

  `TSK_COVER_POINT(c_prev_lane_masked_now, counting && (ctx_i.lane_mask & energy_q) != '0)

endmodule

bind tsk_jetfind tsk_cover_jetfind u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (et_valid_i),
    .group_i (et_group_i),
    .rows_i  (et_rows_i),
    .ctx_i   (et_ctx_i),
    .window_i(cfg_i[et_ctx_i.bank].window)
);

// Sorter
module tsk_cover_sort
  import tsk_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  rank_valid_i,
    input logic [SeedCountW-1:0] seed_count_i
);

  `TSK_COVER_POINT(c_seeds_none, rank_valid_i && seed_count_i == '0)
  `TSK_COVER_POINT(c_seeds_twelve, rank_valid_i && seed_count_i == SeedCountW'(NumJets))
  `TSK_COVER_POINT(c_seeds_over_twelve, rank_valid_i && seed_count_i > SeedCountW'(NumJets))

endmodule

bind tsk_sort tsk_cover_sort u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rank_valid_i(rank_valid_o),
    .seed_count_i(seed_count_o)
);

// Classifier
module tsk_cover_classify
  import tsk_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               valid_i,
    input fjet_t      [JetsPerCycle-1:0]      jets_i,
    input logic                               summary_valid_i,
    input ctx_t                               ctx_i,
    input cfg_t                               cfg_i,
    input shape_cfg_t                         shape_cfg_i,
    input logic                               tau_fail_narrow_i,
    input logic                               tau_fail_core_i,
    input logic                               tau_fail_iso_i,
    input logic                               lookup_valid_i,
    input fjet_t      [JetsPerCycle-1:0]      lookup_jets_i,
    input logic       [JetsPerCycle-1:0]      lookup_iso_i,
    input logic       [JetsPerCycle-1:0][2:0] corrected_i,
    input logic       [JetsPerCycle-1:0][2:0] uncorrectable_i
);

  localparam int unsigned ProductW = OotFracW + JetEtW;

  // 256·E_prev below OOT_FRAC·ET
  function automatic logic frac_fails(input fjet_t jet, input cfg_t cfg);
    logic [ProductW-1:0] scaled;
    logic [ProductW-1:0] product;
    scaled  = ProductW'(jet.e_prev) << 8;
    product = ProductW'(cfg.oot_frac) * ProductW'(jet.et);
    return scaled < product;
  endfunction

  logic untimed;
  logic delayed;
  logic early;
  logic vetoed;
  logic kept_by_thr;
  logic kept_by_frac;
  logic e_prev_wide;
  logic veto_on;
  logic narrow;
  logic not_narrow;
  logic tau;
  logic iso_saturated;
  logic narrow_delayed;
  logic any_valid;
  logic core_whole;

  assign core_whole = 32'(core_half(shape_cfg_i.tau_core, cfg_i.window)) == win_half(cfg_i.window);

  assign veto_on = cfg_i.oot_en && ctx_i.prev_used;

  always_comb begin
    untimed        = 1'b0;
    delayed        = 1'b0;
    early          = 1'b0;
    vetoed         = 1'b0;
    kept_by_thr    = 1'b0;
    kept_by_frac   = 1'b0;
    e_prev_wide    = 1'b0;
    narrow         = 1'b0;
    not_narrow     = 1'b0;
    tau            = 1'b0;
    iso_saturated  = 1'b0;
    narrow_delayed = 1'b0;
    any_valid      = 1'b0;
    for (int k = 0; k < JetsPerCycle; k++) begin
      any_valid |= jets_i[k].valid;
      narrow |= jets_i[k].narrow;
      not_narrow |= jets_i[k].valid && !jets_i[k].narrow;
      tau |= jets_i[k].tau;
      iso_saturated |= jets_i[k].valid && jets_i[k].e_iso == '1;
      narrow_delayed |= jets_i[k].narrow && jets_i[k].delayed;
      untimed |= jets_i[k].valid && !jets_i[k].timed;
      delayed |= jets_i[k].delayed;
      early |= jets_i[k].early;
      vetoed |= jets_i[k].vetoed;
      e_prev_wide |= jets_i[k].valid && jets_i[k].e_prev > JetEtW'(16'hFFFF);
      if (jets_i[k].delayed && veto_on) begin
        if (jets_i[k].e_prev < cfg_i.oot_thr) kept_by_thr = 1'b1;
        else if (frac_fails(jets_i[k], cfg_i)) kept_by_frac = 1'b1;
      end
    end
  end

  `TSK_COVER_POINT(c_jet_untimed, valid_i && untimed)
  `TSK_COVER_POINT(c_jet_delayed, valid_i && delayed)
  `TSK_COVER_POINT(c_jet_early, valid_i && early)
  `TSK_COVER_POINT(c_jet_vetoed, valid_i && vetoed)

  // A delayed jet on a crossing whose veto is on, kept by each of the two cuts
  `TSK_COVER_POINT(c_oot_kept_by_thr, valid_i && kept_by_thr)
  `TSK_COVER_POINT(c_oot_kept_by_frac, valid_i && kept_by_frac)

  `TSK_COVER_POINT(c_e_prev_over_16_bits, valid_i && e_prev_wide)

  // OOT_EN set on a crossing whose previous map does not count
  `TSK_COVER_POINT(c_oot_prev_unused, summary_valid_i && cfg_i.oot_en && !ctx_i.prev_used)

  // Shape flags
  `TSK_COVER_POINT(c_jet_narrow, valid_i && narrow)
  `TSK_COVER_POINT(c_jet_not_narrow, valid_i && not_narrow)
  `TSK_COVER_POINT(c_jet_tau, valid_i && tau)
  `TSK_COVER_POINT(c_jet_narrow_delayed, valid_i && narrow_delayed)
  `TSK_COVER_POINT(c_e_iso_saturated, valid_i && iso_saturated)

  // A jet that misses tau on one of its three terms alone
  `TSK_COVER_POINT(c_tau_fail_narrow, tau_fail_narrow_i)
  `TSK_COVER_POINT(c_tau_fail_core, tau_fail_core_i)
  `TSK_COVER_POINT(c_tau_fail_iso, tau_fail_iso_i)

  // A core as wide as the window
  `TSK_COVER_POINT(c_core_whole_window, valid_i && any_valid && core_whole)

  // Decoded words of a lookup, by table (THR_DELAYED, THR_EARLY, TAU_ISO). A timed jet uses
  // both thresholds, and a narrow jet whose core passes uses its isolation word.
  logic thr_corrected;
  logic thr_uncorrectable;
  logic iso_corrected;
  logic iso_uncorrectable;

  always_comb begin
    thr_corrected = 1'b0;
    thr_uncorrectable = 1'b0;
    iso_corrected = 1'b0;
    iso_uncorrectable = 1'b0;
    for (int k = 0; k < JetsPerCycle; k++) begin
      if (lookup_jets_i[k].timed) begin
        thr_corrected |= corrected_i[k][0] || corrected_i[k][1];
        thr_uncorrectable |= uncorrectable_i[k][0] || uncorrectable_i[k][1];
      end
      if (lookup_iso_i[k]) begin
        iso_corrected |= corrected_i[k][2];
        iso_uncorrectable |= uncorrectable_i[k][2];
      end
    end
  end

  `TSK_COVER_POINT(c_thr_corrected, lookup_valid_i && thr_corrected)
  `TSK_COVER_POINT(c_thr_uncorrectable, lookup_valid_i && thr_uncorrectable)
  `TSK_COVER_POINT(c_tau_iso_corrected, lookup_valid_i && iso_corrected)
  `TSK_COVER_POINT(c_tau_iso_uncorrectable, lookup_valid_i && iso_uncorrectable)

endmodule

bind tsk_classify tsk_cover_classify u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .valid_i          (fjet_valid_o),
    .jets_i           (fjet_o),
    .summary_valid_i  (summary_valid_o),
    .ctx_i            (fjet_ctx_o),
    .cfg_i            (cfg_i[fjet_ctx_o.bank]),
    .shape_cfg_i      (shape_cfg_i[fjet_ctx_o.bank]),
    .tau_fail_narrow_i(s3_valid_q && (~s3_narrow_q & s3_core_ok_q & s3_iso_ok) != '0),
    .tau_fail_core_i  (s3_valid_q && (s3_narrow_q & ~s3_core_ok_q & s3_iso_ok) != '0),
    .tau_fail_iso_i   (s3_valid_q && (s3_narrow_q & s3_core_ok_q & ~s3_iso_ok) != '0),
    .lookup_valid_i   (s3_valid_q),
    .lookup_jets_i    (s3_jet_q),
    .lookup_iso_i     (s3_narrow_q & s3_core_ok_q),
    .corrected_i      (corrected_q),
    .uncorrectable_i  (uncorrectable_q)
);

// Crossing timer
module tsk_cover_timer (
    input logic clk_i,
    input logic rst_ni,
    input logic swap_i,
    input logic resync_i,
    input logic sync_launch_i
);

  `TSK_COVER_POINT(c_swap_at_boundary, swap_i)

  // A resync that ends with a new synchronizing bc0
  `TSK_COVER_POINT(c_resync, resync_i && sync_launch_i)

endmodule

bind tsk_ctrl_timer tsk_cover_timer u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .swap_i       (flip_steady),
    .resync_i     (resync_q),
    .sync_launch_i(sync_launch)
);

// APB slave
module tsk_cover_apb (
    input logic clk_i,
    input logic rst_ni,
    input logic held_i,
    input logic hold_next_i,
    input logic init_refused_i
);

  `TSK_COVER_POINT(c_apb_write_held, held_i && !hold_next_i)
  `TSK_COVER_POINT(c_mem_init_refused, init_refused_i)

endmodule

bind tsk_ctrl_apb tsk_cover_apb u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .held_i        (state == StHold),
    .hold_next_i   (hold_next_i),
    .init_refused_i(setup_q && access_q.write && read_sel_o[RegCtrl] && init_refused)
);

// Snapshot
module tsk_cover_snap (
    input logic clk_i,
    input logic rst_ni,
    input logic boundary_i,
    input logic held_i
);

  `TSK_COVER_POINT(c_snapshot_held_over_orbit, boundary_i && held_i)

endmodule

bind tsk_ctrl_snap tsk_cover_snap u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .boundary_i(boundary_i),
    .held_i    (held_now)
);

// Time histograms
module tsk_cover_hist (
    input logic clk_i,
    input logic rst_ni,
    input logic inc_i,
    input logic forward1_i,
    input logic forward2_i,
    input logic forward3_i
);

  `TSK_COVER_POINT(c_hist_forward_1, inc_i && forward1_i)
  `TSK_COVER_POINT(c_hist_forward_2, inc_i && forward2_i && !forward1_i)
  `TSK_COVER_POINT(c_hist_forward_3, inc_i && forward3_i && !forward1_i && !forward2_i)

endmodule

bind tsk_mon_hist_slice tsk_cover_hist u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .inc_i     (u_increment.r4_valid_q),
    .forward1_i(u_increment.r4_fwd1_q),
    .forward2_i(u_increment.r4_fwd2_q),
    .forward3_i(u_increment.r4_fwd3_q)
);

// Count words read by an increment
module tsk_cover_increment (
    input logic clk_i,
    input logic rst_ni,
    input logic corrected_i,
    input logic uncorrectable_i
);

  `TSK_COVER_POINT(c_count_corrected, corrected_i)
  `TSK_COVER_POINT(c_count_uncorrectable, uncorrectable_i)

endmodule

bind tsk_mon_increment tsk_cover_increment u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .corrected_i    (write_used_o && r4_single_q),
    .uncorrectable_i(write_used_o && r4_double_q)
);

// Spy
module tsk_cover_spy (
    input logic clk_i,
    input logic rst_ni,
    input logic play_end_i,
    input logic play_i,
    input logic hold_end_i,
    input logic start_i
);

  `TSK_COVER_POINT(c_playback, play_end_i)
  `TSK_COVER_POINT(c_playback_no_hold, play_end_i && !play_i)
  `TSK_COVER_POINT(c_hold_end_start, hold_end_i && start_i)

endmodule

bind tsk_mon_spy tsk_cover_spy u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .play_end_i(state_q == SpyPlay && play_last),
    .play_i    (spy_play_i),
    .hold_end_i(state_q == SpyHold && spy_write_i),
    .start_i   (capture_start || play_start)
);

// Servo counts
module tsk_cover_servo_count (
    input logic clk_i,
    input logic rst_ni,
    input logic frozen_i,
    input logic read_i,
    input logic corrected_i,
    input logic uncorrectable_i
);

  `TSK_COVER_POINT(c_servo_frozen_word, frozen_i)

  // Count words read by a pass or copy pass
  `TSK_COVER_POINT(c_servo_count_corrected, read_i && corrected_i)
  `TSK_COVER_POINT(c_servo_count_uncorrectable, read_i && uncorrectable_i)

endmodule

bind tsk_mon_servo_count tsk_cover_servo_count u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .frozen_i       (u_increment.r4_valid_q && u_increment.r4_frozen),
    .read_i         (read_used),
    .corrected_i    (decoded_single),
    .uncorrectable_i(decoded_double)
);

// Servo decisions of one slice
// The flags come as single bits, so the builds of the other units need not compile the
// servo's package
module tsk_cover_servo_pass (
    input logic clk_i,
    input logic rst_ni,
    input logic up_i,
    input logic down_i,
    input logic low_i,
    input logic clamped_i,
    input logic dead_band_i
);

  `TSK_COVER_POINT(c_servo_up, up_i)
  `TSK_COVER_POINT(c_servo_down, down_i)
  `TSK_COVER_POINT(c_servo_dead_band, dead_band_i)
  `TSK_COVER_POINT(c_servo_below_min, low_i)
  `TSK_COVER_POINT(c_servo_clamp, clamped_i)

endmodule

bind tsk_servo_pass tsk_cover_servo_pass u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .up_i       (flags_o.up),
    .down_i     (flags_o.down),
    .low_i      (flags_o.low),
    .clamped_i  (flags_o.clamped),
    .dead_band_i(stage_q[5] && dead_s_q && !copy_q)
);

// Servo ownership
module tsk_cover_servo_ctrl (
    input logic clk_i,
    input logic rst_ni,
    input logic giveback_change_i,
    input logic frozen_i,
    input logic frozen_next_i,
    input logic owned_next_i,
    input logic free_start_i
);

  `TSK_COVER_POINT(c_servo_giveback_change, giveback_change_i)
  `TSK_COVER_POINT(c_servo_freeze, frozen_next_i && !frozen_i)
  `TSK_COVER_POINT(c_servo_freeze_end, !frozen_next_i && frozen_i && owned_next_i)
  `TSK_COVER_POINT(c_servo_release_unsynced, free_start_i)

endmodule

bind tsk_servo_ctrl tsk_cover_servo_ctrl u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .giveback_change_i(giveback_change_o),
    .frozen_i         (ctrl_q.frozen),
    .frozen_next_i    (ctrl_d.frozen),
    .owned_next_i     (ctrl_d.owned),
    .free_start_i     (free_start)
);

// Scrubbers. The same points are bound into the copies of time correction and weighting and
// into the classifier, whose scrubber is its own.
module tsk_cover_scrub (
    input logic clk_i,
    input logic rst_ni,
    input logic write_back_i,
    input logic cancelled_i
);

  `TSK_COVER_POINT(c_scrub_write_back, write_back_i)
  `TSK_COVER_POINT(c_scrub_cancelled, cancelled_i)

endmodule

bind tsk_scrub_copy tsk_cover_scrub u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .write_back_i(scrub_write_i),
    .cancelled_i (held && hit)
);

bind tsk_classify tsk_cover_scrub u_cover_scrub (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .write_back_i(scrub_write),
    .cancelled_i (!scrub_flush && (wb_valid_q & scrub_hit) != '0)
);

// A scrub step whose table the LUT bus takes
module tsk_cover_scrub_step (
    input logic clk_i,
    input logic rst_ni,
    input logic step_i,
    input logic lut_i
);

  `TSK_COVER_POINT(c_scrub_step_lost, step_i && lut_i)

endmodule

bind tsk_tcorr tsk_cover_scrub_step u_cover_scrub (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .step_i(scrub_step && upset_en_q && !scrub_restart),
    .lut_i (|{lut_offset_en, lut_walk_en, lut_path_en})
);

bind tsk_weight tsk_cover_scrub_step u_cover_scrub (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .step_i(scrub_step && upset_en_q && !scrub_restart),
    .lut_i (|lut_en)
);

bind tsk_classify tsk_cover_scrub_step u_cover_step (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .step_i(step_want && !s2_valid_q && !scrub_flush),
    .lut_i (lut_access)
);

// Memory initialization
module tsk_cover_mem_init (
    input logic clk_i,
    input logic rst_ni,
    input logic last_i
);

  `TSK_COVER_POINT(c_mem_init_done, last_i)

endmodule

bind tsk_ctrl_regs tsk_cover_mem_init u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .last_i(init_q.running && (&init_q.addr))
);

// Upset reports
module tsk_cover_upset (
    input logic clk_i,
    input logic rst_ni,
    input logic loc_taken_i,
    input logic saturated_i
);

  `TSK_COVER_POINT(c_upset_loc_taken, loc_taken_i)
  `TSK_COVER_POINT(c_upset_count_saturated, saturated_i)

endmodule

bind tsk_ctrl_upset tsk_cover_upset u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .loc_taken_i(!clear_loc_i && !loc_q.found && pick_q.found),
    .saturated_i((&corr_q) || (&uncorr_q) || (&vote_q))
);

// Copies of a three-copy register apart, in control, the output unit and the servo
module tsk_cover_vote_ctrl (
    input logic clk_i,
    input logic rst_ni,
    input logic vote_i
);

  `TSK_COVER_POINT(c_vote_ctrl, vote_i)

endmodule

bind tsk_ctrl tsk_cover_vote_ctrl u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .vote_i(own_err != '0)
);

module tsk_cover_out (
    input logic clk_i,
    input logic rst_ni,
    input logic vote_i,
    input logic upset_i
);

  `TSK_COVER_POINT(c_vote_out, vote_i)

  // Header bit 14 of a frame
  `TSK_COVER_POINT(c_frame_upset, upset_i)

endmodule

bind tsk_out tsk_cover_out u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .vote_i (keep_err || queue_err),
    .upset_i(out_valid_o[0] && out_sof_o[0] && out_data_o[0][14])
);

module tsk_cover_vote_servo (
    input logic clk_i,
    input logic rst_ni,
    input logic vote_i
);

  `TSK_COVER_POINT(c_vote_servo, vote_i)

endmodule

bind tsk_servo tsk_cover_vote_servo u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .vote_i(ctrl_err || tally_err || (|pass_err))
);

`undef TSK_COVER_POINT
