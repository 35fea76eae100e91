// One control unit against a cycle model of the specification
//
// Cycle numbers here are APB cycles, which are also the block's port cycles. The bench drives
// bc0 as it appears at the block's port and registers it once, as the top does, so a launch of
// port cycle T shows on launch_o in T + 1.
module tb_ctrl_bench
  import tsk_pkg::*;
  import tb_ctrl_ref_pkg::*;
#(
    parameter int unsigned OutLatency = 60,
    parameter int unsigned Seed = 1,
    parameter bit LongRun = 1'b0
) (
    output int unsigned passed_o,
    output int unsigned failed_o,
    output bit done_o
);

  localparam int Never = -1_000_000;
  localparam int FrameDone = OutLatency + 11;
  localparam int MaxAckDelay = 12;
  // The specification gives no latency from a report at the port to the counts, so a count read
  // is checked only when no report came in this many cycles before its first access cycle
  localparam int ReportSettle = 8;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // The cycle that began at the latest rising edge, free of races with `cycle`
  function automatic int now();
    return int'(($time + 5) / 10);
  endfunction

  // Inputs are set between clock edges and applied together at the next rising edge
  typedef struct packed {
    logic rst_n;
    logic psel;
    logic penable;
    logic pwrite;
    logic [19:0] paddr;
    logic [31:0] pwdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;
    lane_mask_t lane_sticky;
    logic lane_bad;
    logic spy_capturing;
    logic spy_playing;
    logic spy_done;
    halo_src_t halo_src;
    servo_view_t servo_view;
    logic servo_step_done;
    upset_report_t [UpsetSources-1:0] upset;
    logic [TmrUnits-1:0] tmr_err;
  } drive_t;

  drive_t drv = '0;
  drive_t in = '0;

  always @(posedge clk) in <= drv;

  // DUT
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [19:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic bc0_port = 1'b0;
  logic bc0_q;
  logic launch;
  logic sync_launch;
  halo_src_t halo_src;
  ctx_t ctx;
  cfg_t [1:0] cfg;
  shape_cfg_t [1:0] shape_cfg;
  logic [RecoverW-1:0] recover_count;
  lut_req_t lut_req;
  lut_rsp_t lut_rsp = '0;
  lane_mask_t lane_sticky;
  logic lane_bad;
  logic snap_release;
  logic spy_arm;
  logic spy_play;
  logic spy_write;
  logic spy_capturing;
  logic spy_playing;
  logic spy_done;
  logic servo_stamp;
  logic servo_stamp_first;
  logic servo_stamp_sync;
  logic servo_stamp_bank;
  logic servo_synced;
  logic servo_resync;
  logic servo_drained;
  logic servo_en;
  logic servo_en_set;
  servo_cfg_t [1:0] servo_cfg;
  logic servo_giveback_change;
  logic servo_unsynced_busy;
  servo_view_t servo_view;
  logic servo_step_done;
  logic upset_en;
  mem_init_t mem_init;
  upset_report_t [UpsetSources-1:0] upset;
  logic [TmrUnits-1:0] tmr_err;

  assign upset = in.upset;
  assign tmr_err = in.tmr_err;
  assign rst_n = in.rst_n;
  assign psel = in.psel;
  assign penable = in.penable;
  assign pwrite = in.pwrite;
  assign paddr = in.paddr;
  assign pwdata = in.pwdata;
  assign pstrb = in.pstrb;
  assign pprot = in.pprot;
  assign lane_sticky = in.lane_sticky;
  assign lane_bad = in.lane_bad;
  assign spy_capturing = in.spy_capturing;
  assign spy_playing = in.spy_playing;
  assign spy_done = in.spy_done;
  assign halo_src = in.halo_src;
  // The stand-in servo locks the offset table exactly while it owns it
  always_comb begin
    servo_view = in.servo_view;
    servo_view.locked = in.servo_view.owned;
  end
  assign servo_step_done = in.servo_step_done;

  // Servo stand-in. A give-back that changes the offset bank is signalled with the stamp of the
  // cycle that a test names, and the unsynchronized copy pass runs over a window of cycles.
  int giveback_cycle = Never;
  int busy_from = Never;
  int busy_until = Never;

  function automatic bit busy_at(input int at);
    return at >= busy_from && at < busy_until;
  endfunction

  assign servo_giveback_change = servo_stamp && cycle == giveback_cycle;
  assign servo_unsynced_busy   = busy_at(cycle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bc0_q <= 1'b0;
    else bc0_q <= bc0_port;
  end

  tsk_ctrl #(
      .OutLatency(OutLatency)
  ) u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .psel_i                 (psel),
      .penable_i              (penable),
      .pwrite_i               (pwrite),
      .paddr_i                (paddr),
      .pwdata_i               (pwdata),
      .pstrb_i                (pstrb),
      .pprot_i                (pprot),
      .prdata_o               (prdata),
      .pready_o               (pready),
      .pslverr_o              (pslverr),
      .irq_o                  (irq),
      .bc0_i                  (bc0_q),
      .launch_o               (launch),
      .ctx_o                  (ctx),
      .sync_launch_o          (sync_launch),
      .halo_src_i             (halo_src),
      .cfg_o                  (cfg),
      .shape_cfg_o            (shape_cfg),
      .recover_count_o        (recover_count),
      .lut_req_o              (lut_req),
      .lut_rsp_i              (lut_rsp),
      .lane_sticky_i          (lane_sticky),
      .lane_bad_i             (lane_bad),
      .snap_release_o         (snap_release),
      .spy_arm_o              (spy_arm),
      .spy_play_o             (spy_play),
      .spy_write_o            (spy_write),
      .spy_capturing_i        (spy_capturing),
      .spy_playing_i          (spy_playing),
      .spy_done_i             (spy_done),
      .servo_stamp_o          (servo_stamp),
      .servo_stamp_first_o    (servo_stamp_first),
      .servo_stamp_sync_o     (servo_stamp_sync),
      .servo_stamp_bank_o     (servo_stamp_bank),
      .servo_synced_o         (servo_synced),
      .servo_resync_o         (servo_resync),
      .servo_drained_o        (servo_drained),
      .servo_en_o             (servo_en),
      .servo_en_set_o         (servo_en_set),
      .servo_cfg_o            (servo_cfg),
      .servo_giveback_change_i(servo_giveback_change),
      .servo_unsynced_busy_i  (servo_unsynced_busy),
      .servo_view_i           (servo_view),
      .servo_step_done_i      (servo_step_done),
      .upset_en_o             (upset_en),
      .mem_init_o             (mem_init),
      .upset_i                (upset),
      .tmr_err_i              (tmr_err)
  );

  // Results
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void fail(input string what);
    failed++;
    $display("ERROR: OutLatency %0d, cycle %0d: %s", OutLatency, now(), what);
  endfunction

  function automatic void check(input bit condition, input string what);
    if (condition) passed++;
    else fail(what);
  endfunction

  assign passed_o = passed;
  assign failed_o = failed;

  // ---------------------------------------------------------------------------------------
  // Reference model, all in port cycles
  // ---------------------------------------------------------------------------------------

  typedef enum int {
    SnapIdle,
    SnapArmed,
    SnapFreezing,
    SnapHeld
  } snap_e;

  bit m_synced;
  int m_last_launch;
  int m_last_zero;
  int m_xing;
  int unsigned m_orbit;
  bit m_launched;
  int unsigned m_seq;
  bit m_bank;
  bit m_commit;
  bit m_resync;
  int m_orbit_len;
  int m_orbit_len_active;
  int m_hold_from;
  int m_hold_until;
  bit [ErrBits-1:0] m_err;
  bit [ErrBits-1:0] m_irq_en;
  int m_recover;
  bit m_spy_arm;
  bit m_spy_play;
  bit m_last_run_play;
  snap_e m_snap;
  int m_snap_held_at;
  int unsigned m_snap_orbit;
  int unsigned m_snap_skipped;
  int unsigned m_cfg[2][NumParams];
  bit m_servo_en;
  bit m_upset_en;
  int unsigned m_corr;
  int unsigned m_uncorr;
  int unsigned m_loc;
  int unsigned m_vote;
  int m_init_write;
  int m_report_last;

  // ERR bits from a bc0 of port cycle T show from T + 2, as the top registers bc0 once
  bit [ErrBits-1:0] m_err_late[int];

  // Expectations for the next cycle
  bit exp_launch;
  bit exp_sync;
  ctx_t exp_ctx;
  bit exp_release;
  bit exp_en_set;
  bit exp_spy_write;
  bit resync_done_prev;

  // Event counts, for the coverage summary
  int unsigned n_launch;
  int unsigned n_sync;
  int unsigned n_swap;
  int unsigned n_held_writes;
  int unsigned n_snap_take;
  int unsigned n_bc0_err;
  int unsigned n_stamps;
  int unsigned n_givebacks;
  int unsigned n_servo_refused;
  int unsigned n_owned_reads;
  int unsigned n_spy_writes;

  function automatic void model_reset();
    m_synced = 1'b0;
    m_last_launch = Never;
    m_last_zero = Never;
    m_xing = 0;
    m_orbit = 0;
    m_launched = 1'b0;
    m_seq = 0;
    m_bank = 1'b0;
    m_commit = 1'b0;
    m_resync = 1'b0;
    m_orbit_len = ResetOrbitLen;
    m_orbit_len_active = ResetOrbitLen;
    m_hold_from = Never;
    m_hold_until = Never;
    m_err = '0;
    m_irq_en = '0;
    m_recover = ResetRecoverCount;
    m_spy_arm = 1'b0;
    m_spy_play = 1'b0;
    m_last_run_play = 1'b0;
    m_snap = SnapIdle;
    m_snap_held_at = Never;
    m_snap_orbit = 0;
    m_snap_skipped = 0;
    m_servo_en = 1'b0;
    m_upset_en = 1'b0;
    m_corr = 0;
    m_uncorr = 0;
    m_loc = 0;
    m_vote = 0;
    m_init_write = Never;
    m_report_last = Never;
    for (int bank = 0; bank < 2; bank++) begin
      for (int param = 0; param < NumParams; param++) m_cfg[bank][param] = param_reset(param);
    end
    m_err_late.delete();
    exp_launch  = 1'b0;
    exp_sync    = 1'b0;
    exp_release = 1'b0;
    exp_en_set = 1'b0;
    exp_spy_write = 1'b0;
    resync_done_prev = 1'b0;
  endfunction

  // MEM_INIT runs in the 8,192 cycles after the cycle in which its write completes
  function automatic bit init_running(input int at);
    return at > m_init_write && at <= m_init_write + MemInitCycles;
  endfunction

  // A bc0 in the cycle of the MEM_INIT write would synchronize the block while it runs, so the
  // testbench expects it ignored together with those of the run
  function automatic bit init_blocks_bc0(input int at);
    return at >= m_init_write && at <= m_init_write + MemInitCycles;
  endfunction

  // The timer takes its bc0 one cycle after the port, and neither cycle may see a copy pass
  function automatic bit sync_ready(input int at);
    return !m_synced && at >= m_last_launch + FrameDone && at >= m_last_zero + SyncGap &&
        !busy_at(at) && !busy_at(at + 1) && !init_blocks_bc0(at);
  endfunction

  function automatic int unsigned saturate(input int unsigned count, input int unsigned step);
    longint unsigned total;
    total = longint'(count) + longint'(step);
    return total > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : int'(total);
  endfunction

  // Reports of one cycle at the port, after any clearing write of the same cycle
  function automatic void count_reports();
    int unsigned corrected;
    int unsigned uncorrectable;
    bit found;
    int unsigned key;
    corrected = 0;
    uncorrectable = 0;
    found = 1'b0;
    key = 0;
    for (int unit = 0; unit < UpsetSources; unit++) begin
      int unsigned unit_key;
      corrected += 32'(upset[unit].corrected);
      uncorrectable += 32'(upset[unit].uncorrectable);
      unit_key = {9'd0, 4'(upset[unit].memory), upset[unit].copy, upset[unit].addr};
      if (upset[unit].found && (!found || unit_key < key)) begin
        found = 1'b1;
        key   = unit_key;
      end
    end
    m_corr   = saturate(m_corr, corrected);
    m_uncorr = saturate(m_uncorr, uncorrectable);
    if (found && m_loc[31] == 1'b0) m_loc = 32'h8000_0000 | key;
    if (|tmr_err) m_vote = saturate(m_vote, 1);
    if (upset != '0 || tmr_err != '0) m_report_last = now();
  endfunction

  // A give-back that changes the offset bank at the steady crossing-0 launch of `at`
  function automatic bit giveback_at(input int at);
    return at == giveback_cycle && m_synced && at == m_last_launch + 11 &&
        m_xing + 1 == m_orbit_len_active;
  endfunction

  function automatic bit snap_pending();
    return m_snap == SnapArmed || m_snap == SnapFreezing;
  endfunction

  // Port cycle of the next crossing-0 launch after `after`, while synchronized
  function automatic int next_zero(input int after);
    int zero;
    zero = m_last_launch + 11 * (m_orbit_len_active - m_xing);
    while (zero <= after) zero += 11 * m_orbit_len_active;
    return zero;
  endfunction

  function automatic int unsigned read_value(input ref_map_t target, input int at);
    int unsigned phase;
    phase = m_synced ? (at - m_last_launch) % 11 : 15;
    case (target.name)
      RegId: return IdValue;
      RegVersion: return VersionValue;
      RegCtrl: return {29'd0, init_running(at), m_resync, m_commit};
      RegStatus: begin
        return {
          8'd0,
          halo_src,
          6'd0,
          init_running(at),
          spy_playing,
          spy_capturing,
          m_snap == SnapHeld,
          snap_pending(),
          at >= m_hold_from && at < m_hold_until,
          m_resync,
          m_bank,
          m_commit,
          m_synced
        };
      end
      RegErr: return 32'(m_err);
      RegIrqEn: return 32'(m_irq_en);
      RegOrbitLen: return m_orbit_len;
      RegRecover: return m_recover;
      RegCrossing: return (phase << 16) | m_xing;
      RegOrbit: return m_orbit;
      RegSticky0: return lane_sticky[31:0];
      RegSticky1: return 32'(lane_sticky[35:32]);
      RegOrbitLenActive: return m_orbit_len_active;
      RegServoCtrl: return 32'(m_servo_en);
      RegServoStatus: begin
        return {
          20'd0,
          servo_view.orbit,
          1'b0,
          3'(servo_view.phase),
          servo_view.release_run,
          servo_view.frozen,
          servo_view.obank,
          servo_view.owned
        };
      end
      RegServoSteps: return servo_view.steps;
      RegServoMoves: return {3'd0, servo_view.down, 3'd0, servo_view.up};
      RegServoSkips: return {3'd0, servo_view.clamped, 3'd0, servo_view.low};
      RegUpsetCtrl: return 32'(m_upset_en);
      RegUpsetCorr: return m_corr;
      RegUpsetUncorr: return m_uncorr;
      RegUpsetLoc: return m_loc;
      RegUpsetVote: return m_vote;
      RegBanked: return m_cfg[!m_bank][target.param];
      RegMonCtrl: return 32'(snap_pending());
      RegSnapOrbit: return m_snap_orbit;
      RegSnapSkipped: return m_snap_skipped;
      RegSpyCtrl: return {30'd0, m_spy_play, m_spy_arm};
      default: return 0;
    endcase
  endfunction

  function automatic bit value_refused(input ref_map_t target, input logic [31:0] data);
    if (target.name == RegOrbitLen) return int'(data[11:0]) < OrbitLenMin;
    if (target.name == RegRecover) return data[11:0] == 0;
    if (target.name == RegBanked && target.param == ParamFracMin)
      return int'(data[8:0]) > FracMinMax;
    if (target.name == RegBanked && target.param == ParamNarrowFrac)
      return int'(data[8:0]) > NarrowFracMax;
    if (target.name == RegSpyCtrl) return data[1:0] == 2'b11;
    if (target.name == RegBanked && target.param == ParamServoOrbits)
      return data[4:0] == 0 || int'(data[4:0]) > ServoOrbitsMax;
    if (target.name == RegBanked && target.param == ParamServoWin) return data[11:0] == 0;
    if (target.name == RegBanked && target.param == ParamServoStep) return data[7:0] == 0;
    return 1'b0;
  endfunction

  function automatic cfg_t model_cfg(input int bank);
    cfg_t c;
    c.window = win_e'(m_cfg[bank][0]);
    c.seed_thr = m_cfg[bank][1][9:0];
    c.pu_en = m_cfg[bank][2][0];
    c.t0 = m_cfg[bank][3][15:0];
    c.e_min = m_cfg[bank][4][11:0];
    c.t_max = m_cfg[bank][5][12:0];
    c.frac_min = m_cfg[bank][6][8:0];
    c.hist_shift = m_cfg[bank][7][2:0];
    c.vtx_time_en = m_cfg[bank][ParamVtxTimeEn][0];
    c.vtx_t_offset = m_cfg[bank][ParamVtxTOffset][15:0];
    c.oot_en = m_cfg[bank][ParamOotEn][0];
    c.oot_thr = m_cfg[bank][ParamOotThr][16:0];
    c.oot_frac = m_cfg[bank][ParamOotFrac][9:0];
    for (int i = 0; i < 15; i++) begin
      c.z_edge[i]  = m_cfg[bank][ParamZEdge0+i][11:0];
      c.et_edge[i] = m_cfg[bank][ParamEtEdge0+i][16:0];
    end
    return c;
  endfunction

  function automatic servo_cfg_t model_servo_cfg(input int bank);
    servo_cfg_t c;
    c.orbits = m_cfg[bank][ParamServoOrbits][4:0];
    c.win = m_cfg[bank][ParamServoWin][11:0];
    c.emin = m_cfg[bank][ParamServoEMin][11:0];
    c.step = m_cfg[bank][ParamServoStep][7:0];
    c.dead = m_cfg[bank][ParamServoDead][7:0];
    c.min_count = m_cfg[bank][ParamServoMin][12:0];
    return c;
  endfunction

  function automatic shape_cfg_t model_shape_cfg(input int bank);
    shape_cfg_t c;
    c.tau_core = m_cfg[bank][ParamTauCore][1:0];
    c.narrow_frac = m_cfg[bank][ParamNarrowFrac][8:0];
    c.tau_et_min = m_cfg[bank][ParamTauEtMin][14:0];
    return c;
  endfunction

  // One APB access as the model expects it
  typedef struct {
    bit active;
    int setup;
    bit write;
    int unsigned addr;
    int unsigned data;
    logic [3:0] strb;
    ref_map_t map;
    bit held;
    int hold_end;
    bit decided;
    int first;
    bit error;
    int release_at;
    int unsigned rdata;
    bit rdata_free;
    int bank_sel;
    bit issued;
    int issue_cycle;
    bit acked;
    int ack_cycle;
    int unsigned ack_rdata;
    bit ack_err;
  } access_t;

  access_t acc;

  // Completed accesses, for the directed checks of the sequence
  typedef struct {
    int setup;
    int done;
    bit error;
    int unsigned rdata;
  } result_t;

  result_t last_result;
  result_t model_result;

  // Setup phase: a write takes its bank and whether it is held from here
  function automatic void accept(input int at);
    acc = '{default: 0};
    acc.active = 1'b1;
    acc.setup = at;
    acc.write = pwrite;
    acc.addr = 32'(paddr);
    acc.data = pwdata;
    acc.strb = pstrb;
    acc.map = map(32'(paddr));
    acc.hold_end = m_hold_until;
    if (giveback_at(at) && m_last_launch + FrameDone > acc.hold_end) begin
      acc.hold_end = m_last_launch + FrameDone;
    end
    acc.held = pwrite && acc.map.banked && at + 1 < acc.hold_end;
    if (!acc.map.banked) acc.bank_sel = -1;
    else if (pwrite && !m_synced) acc.bank_sel = int'(BankSelBoth);
    else acc.bank_sel = m_bank ? int'(BankSel0) : int'(BankSel1);
  endfunction

  // First access cycle: every check and the value of a read are taken here. A register or
  // refused write completes in this cycle and a read in the next, while a LUT request leaves in
  // the next cycle, or when the hold ends.
  function automatic void decide(input int at);
    bit misaligned;
    bit offset;
    bit servo_refused;
    acc.decided = 1'b1;
    acc.first = at;
    misaligned = acc.addr[1:0] != 2'b00;
    acc.error = misaligned || acc.map.kind == KindNone || (acc.write &&
        (acc.strb != 4'hF || acc.map.read_only || value_refused(acc.map, acc.data))) ||
        (acc.map.snapshot && m_snap != SnapHeld) || (acc.map.spy && (spy_capturing || spy_playing));

    // MEM_INIT refused, and the LUT bus closed while it runs
    if (acc.write && acc.map.name == RegCtrl && acc.data[CtrlMemInit] &&
        (m_synced || m_resync || servo_view.owned || init_running(
            at
        ))) begin
      acc.error = 1'b1;
    end
    if (acc.map.kind == KindLut && init_running(at)) acc.error = 1'b1;

    // The offset table while the servo owns it
    offset = acc.map.kind == KindLut && acc.map.lut_id == LutOffset;
    servo_refused = offset && servo_view.owned && (acc.write || servo_view.pass_busy);
    if (servo_refused && !acc.error) n_servo_refused++;
    acc.error = acc.error || servo_refused;
    acc.held  = acc.held && !acc.error;
    if (acc.held) begin
      acc.release_at = acc.hold_end;
      n_held_writes++;
    end else begin
      acc.release_at = acc.write && acc.map.kind == KindReg ? at : at + 1;
    end
    take_read(at);
    acc.rdata_free = !acc.write && !acc.error && at - m_report_last < ReportSettle &&
        acc.map.name inside {RegUpsetCorr, RegUpsetUncorr, RegUpsetLoc, RegUpsetVote};
    if (!acc.write && offset && servo_view.owned && !acc.error) n_owned_reads++;
  endfunction

  // Value and bank of a read in its first access cycle
  function automatic void take_read(input int at);
    if (acc.write) return;
    acc.rdata = acc.error ? 0 : read_value(acc.map, at);
    if (acc.map.kind == KindLut && acc.map.lut_id == LutOffset && servo_view.owned) begin
      acc.bank_sel = servo_view.obank ? int'(BankSel1) : int'(BankSel0);
    end else if (acc.map.banked) begin
      acc.bank_sel = m_bank ? int'(BankSel0) : int'(BankSel1);
    end
  endfunction

  // STATUS.HOLD rises in the cycle after the launch or write that starts the hold
  function automatic void extend_hold(input int at, input int end_cycle);
    if (m_hold_until <= at) m_hold_from = at + 1;
    if (end_cycle > m_hold_until) m_hold_until = end_cycle;
  endfunction

  // LUT request and acknowledge of the current access
  function automatic void check_lut(input int at);
    if (lut_req.valid) begin
      check(acc.active && acc.map.kind == KindLut && !acc.error,
            "LUT request without a LUT access");
      if (acc.active && acc.map.kind == KindLut && !acc.issued) begin
        if (at == acc.release_at) passed++;
        else fail($sformatf("LUT request at %0d, expected at %0d", at, acc.release_at));
        if (lut_req.write == acc.write && lut_req.id == acc.map.lut_id &&
                  int'(lut_req.index) == acc.map.index)
          passed++;
        else
          fail($sformatf(
               "LUT request %p, expected id %s index %0d write %0d",
               lut_req,
               acc.map.lut_id.name(),
               acc.map.index,
               acc.write
               ));
        if (acc.write) check(lut_req.wdata == acc.data, "LUT write data");
        if (acc.bank_sel >= 0) begin
          if (int'(lut_req.bank) == acc.bank_sel) passed++;
          else fail($sformatf("LUT bank %0d, expected %0d", lut_req.bank, acc.bank_sel));
        end
        acc.issued = 1'b1;
        acc.issue_cycle = at;
      end
    end else if (acc.active && acc.map.kind == KindLut && !acc.error && !acc.issued) begin
      check(at < acc.release_at, "LUT request missing");
    end
    if (lut_rsp.ack && acc.active) begin
      acc.acked = 1'b1;
      acc.ack_cycle = at;
      acc.ack_rdata = lut_rsp.rdata;
      acc.ack_err = lut_rsp.err;
    end
  endfunction

  // Expected completion cycle of the current access, or Never while it depends on the bus
  function automatic int done_at();
    if (!acc.decided) return Never;
    if (acc.error) return acc.write ? acc.first : acc.first + 1;
    if (acc.map.kind == KindReg) return acc.release_at;
    if (acc.acked) return acc.ack_cycle + 1;
    if (acc.issued) return acc.issue_cycle + LutTimeout;
    return Never;
  endfunction

  // Launch of port cycle `now`, with the release of a snapshot in the same cycle already done
  function automatic void launch_step(input int at);
    bit go;
    bit sync;
    int xing;
    go   = 1'b0;
    sync = 1'b0;
    xing = 0;
    if (m_synced && at == m_last_launch + 11) begin
      go   = 1'b1;
      xing = m_xing + 1 == m_orbit_len_active ? 0 : m_xing + 1;
    end else if (bc0_port && sync_ready(at)) begin
      go   = 1'b1;
      sync = 1'b1;
    end

    if (bc0_port && m_synced && !(go && xing == 0)) begin
      m_err_late[at+1][0] = 1'b1;
      n_bc0_err++;
    end

    exp_launch = go;
    exp_sync   = sync;
    if (!go) return;
    exp_ctx = '0;
    exp_ctx.xing = xing[11:0];
    exp_ctx.seq = m_seq[15:0];
    exp_ctx.seq_mod3 = 2'(m_seq % 3);
    exp_ctx.first = xing == 0;
    m_seq++;
    n_launch++;

    if (giveback_at(at)) begin
      extend_hold(at, m_last_launch + FrameDone);
      n_givebacks++;
    end

    if (xing == 0) begin
      // Snapshot of the orbit that just ended
      if (m_snap == SnapHeld) begin
        if (m_snap_skipped != 32'hFFFF_FFFF) m_snap_skipped++;
      end else if (m_snap == SnapArmed) begin
        m_snap = SnapFreezing;
        m_snap_held_at = at + FrameDone;
        m_snap_orbit = m_orbit;
        m_snap_skipped = 0;
        exp_ctx.snap = 1'b1;
        n_snap_take++;
      end

      m_orbit = m_launched ? m_orbit + 1 : 0;
      m_launched = 1'b1;
      if (m_commit) begin
        m_bank   = !m_bank;
        m_commit = 1'b0;
        extend_hold(at, m_last_launch + FrameDone);
        n_swap++;
      end
      m_last_zero = at;
      if (sync) begin
        m_synced = 1'b1;
        m_resync = 1'b0;
        m_orbit_len_active = m_orbit_len;
        m_err_late[at+1][3] = 1'b1;
        n_sync++;
      end
    end
    exp_ctx.bank = m_bank;
    m_xing = xing;
    m_last_launch = at;
  endfunction

  // Register writes at their completion, after the launch of the same cycle
  function automatic void write_step();
    int unsigned data;
    data = acc.data;
    case (acc.map.name)
      RegCtrl: begin
        if (data[0]) m_commit = 1'b1;
        if (data[1]) begin
          m_synced = 1'b0;
          m_resync = 1'b1;
          extend_hold(cycle, m_last_launch + FrameDone);
        end
      end
      RegErr: m_err &= ~data[ErrBits-1:0];
      RegIrqEn: m_irq_en = data[ErrBits-1:0];
      RegServoCtrl: begin
        m_servo_en = data[0];
        exp_en_set = data[0];
      end
      RegUpsetCtrl: m_upset_en = data[0];
      RegUpsetCorr: m_corr = 0;
      RegUpsetUncorr: m_uncorr = 0;
      RegUpsetLoc: m_loc = 0;
      RegUpsetVote: m_vote = 0;
      RegOrbitLen: m_orbit_len = int'(data[11:0]);
      RegRecover: m_recover = int'(data[11:0]);
      RegBanked: begin
        for (int bank = 0; bank < 2; bank++) begin
          if (acc.bank_sel == int'(BankSelBoth) || acc.bank_sel == bank) begin
            m_cfg[bank][acc.map.param] = data & param_mask(acc.map.param);
          end
        end
      end
      RegMonCtrl: if (data[0] && m_snap == SnapIdle) m_snap = SnapArmed;
      RegSpyCtrl: begin
        {m_spy_play, m_spy_arm} = data[1:0];
        exp_spy_write = 1'b1;
        n_spy_writes++;
      end
      default: ;
    endcase
  endfunction

  always @(negedge clk or negedge rst_n) begin
    bit completing;
    bit write_done;
    bit [ErrBits-1:0] err_set;
    bit sync_now;
    bit steady_now;
    bit resync_done;
    bit resync_window;
    ctx_t sync_ctx;

    if (!rst_n) begin
      model_reset();
      acc = '{default: 0};
    end else begin
      // Launch and outputs owed from the last cycle
      if (launch === exp_launch) passed++;
      else fail($sformatf("launch_o %b, expected %b", launch, exp_launch));
      if (sync_launch === exp_sync) passed++;
      else fail($sformatf("sync_launch_o %b, expected %b", sync_launch, exp_sync));
      if (exp_launch && launch) begin
        if (ctx == exp_ctx) passed++;
        else fail($sformatf("ctx_o %p, expected %p", ctx, exp_ctx));
      end
      check(snap_release === exp_release, "snap_release_o");
      exp_release = 1'b0;

      // Servo outputs of the state before this cycle's events
      sync_now = exp_sync;
      sync_ctx = exp_ctx;
      check(servo_en === m_servo_en && servo_en_set === exp_en_set, $sformatf(
            "servo_en_o %b and servo_en_set_o %b, expected %b and %b",
            servo_en,
            servo_en_set,
            m_servo_en,
            exp_en_set
            ));
      exp_en_set = 1'b0;
      check(servo_cfg[0] == model_servo_cfg(0) && servo_cfg[1] == model_servo_cfg(1),
            "servo_cfg_o differs from the banks");
      if (servo_synced === (m_synced && !sync_now)) passed++;
      else fail($sformatf("servo_synced_o %b, expected %b", servo_synced, m_synced && !sync_now));
      if (servo_drained === (sync_now || cycle >= m_last_launch + FrameDone)) passed++;
      else fail($sformatf("servo_drained_o %b, last launch %0d", servo_drained, m_last_launch));
      resync_window = m_synced || m_resync;

      check(cfg[0] == model_cfg(0) && cfg[1] == model_cfg(1), "cfg_o differs from the banks");
      check(shape_cfg[0] == model_shape_cfg(0) && shape_cfg[1] == model_shape_cfg(1),
            "shape_cfg_o differs from the banks");
      check(irq === |(m_err & m_irq_en), "irq_o");
      check(recover_count == RecoverW'(m_recover), "recover_count_o");
      check(upset_en === m_upset_en, "upset_en_o");
      if (mem_init.valid === init_running(
              cycle
          ) && (!init_running(
              cycle
          ) || int'(mem_init.addr) == cycle - m_init_write - 1))
        passed++;
      else fail($sformatf("mem_init_o %p, MEM_INIT written at %0d", mem_init, m_init_write));
      check(spy_arm === m_spy_arm && spy_play === m_spy_play, "spy_arm_o or spy_play_o");
      if (spy_write === exp_spy_write) passed++;
      else fail($sformatf("spy_write_o %b, expected %b", spy_write, exp_spy_write));
      exp_spy_write = 1'b0;

      // Setup phase, or an access phase left over from a reset
      if (psel && !acc.active) accept(cycle);
      else if (acc.active && !acc.decided) decide(cycle);

      if (acc.decided && !acc.error && acc.map.kind == KindLut) check_lut(cycle);
      else check(!lut_req.valid, "LUT request without a LUT access");

      // Completion
      completing = 1'b0;
      write_done = 1'b0;
      if (pready) begin
        check(acc.active && psel && penable, "pready_o outside an access phase");
        if (acc.active) begin
          if (cycle == done_at()) passed++;
          else
            fail($sformatf(
                 "access to %h set up at %0d done at %0d, expected %0d",
                 acc.addr,
                 acc.setup,
                 cycle,
                 done_at()
                 ));
          if (acc.map.kind == KindLut && !acc.error) begin
            check(pslverr === (!acc.acked || acc.ack_err), "pslverr_o of a LUT access");
            check(prdata == (acc.write || !acc.acked || acc.ack_err ? 0 : acc.ack_rdata),
                  "prdata_o of a LUT read");
          end else begin
            if (pslverr === acc.error) passed++;
            else fail($sformatf("pslverr_o %b for %h, expected %b", pslverr, acc.addr, acc.error));
            if (prdata == acc.rdata || acc.rdata_free) passed++;
            else fail($sformatf("prdata_o %h for %h, expected %h", prdata, acc.addr, acc.rdata));
          end
          model_result = '{acc.setup, cycle, pslverr, prdata};
          completing   = 1'b1;
          write_done   = acc.write && !pslverr && acc.map.kind == KindReg;
        end
      end else if (acc.active && done_at() != Never) begin
        if (cycle < done_at()) passed++;
        else fail($sformatf("access to %h not done at %0d", acc.addr, done_at()));
      end

      // Events of this cycle: release first, then the launch, then the write. A MEM_INIT written
      // in this cycle already keeps its bc0 from the timer.
      if (write_done && acc.map.name == RegCtrl && acc.data[CtrlMemInit]) m_init_write = cycle;
      if (write_done && acc.map.name == RegMonCtrl && acc.data[1] && m_snap == SnapHeld) begin
        m_snap = SnapIdle;
        exp_release = 1'b1;
      end
      launch_step(cycle);

      // A read sees a steady launch in its first access cycle. The timer takes a bc0 one cycle
      // after its port cycle, so a synchronizing launch shows from the next cycle on.
      if (acc.active && acc.decided && acc.first == cycle && exp_launch && !exp_sync) begin
        take_read(cycle);
      end

      // Stamp of a steady launch in its own cycle, of a synchronizing one a cycle after its bc0
      steady_now = exp_launch && !exp_sync;
      if (steady_now || sync_now) n_stamps++;
      if (servo_stamp === (steady_now || sync_now) && servo_stamp_sync === sync_now) passed++;
      else
        fail($sformatf(
             "servo stamp %b sync %b, expected %b and %b",
             servo_stamp,
             servo_stamp_sync,
             steady_now || sync_now,
             sync_now
             ));
      if (steady_now) begin
        check(servo_stamp_first === exp_ctx.first && servo_stamp_bank === exp_ctx.bank,
              "servo_stamp_first_o or servo_stamp_bank_o of a steady launch");
      end
      if (sync_now) begin
        check(servo_stamp_first === 1'b1 && servo_stamp_bank === sync_ctx.bank,
              "servo_stamp_first_o or servo_stamp_bank_o of a synchronizing launch");
      end

      // A RESYNC pulse while synchronized or waiting, and again with a synchronizing launch
      // whose bc0 met the write
      resync_done = write_done && acc.map.name == RegCtrl && acc.data[1];
      if (servo_resync === ((resync_done && resync_window) || (sync_now && resync_done_prev)))
        passed++;
      else fail($sformatf("servo_resync_o %b", servo_resync));
      resync_done_prev = resync_done;

      // The done pulse ends the run that STATUS showed last, and only that run's command drops
      if (spy_done && m_last_run_play) m_spy_play = 1'b0;
      else if (spy_done) m_spy_arm = 1'b0;
      if (spy_playing) m_last_run_play = 1'b1;
      else if (spy_capturing) m_last_run_play = 1'b0;
      if (write_done) write_step();
      count_reports();

      err_set = '0;
      err_set[1] = lane_bad;
      err_set[4] = completing && pslverr;
      err_set[5] = spy_done;
      err_set[6] = servo_step_done;
      for (int unit = 0; unit < UpsetSources; unit++) err_set[ErrUpset] |= upset[unit].found;
      if (m_err_late.exists(cycle)) begin
        err_set |= m_err_late[cycle];
        m_err_late.delete(cycle);
      end
      if (m_snap == SnapFreezing && cycle + 1 >= m_snap_held_at) begin
        m_snap = SnapHeld;
        err_set[2] = 1'b1;
      end
      m_err |= err_set;

      if (completing) acc.active = 1'b0;
    end
  end

  // Outputs in reset, and a log of launches for the directed checks
  typedef struct {
    int   cycle;
    ctx_t ctx;
  } launch_log_t;

  launch_log_t launch_log[$];
  int unsigned release_pulses = 0;
  int unsigned spy_write_pulses = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      check(!pready && !launch && !lut_req.valid && !snap_release && !mem_init.valid && !upset_en,
            "outputs active in reset");
      check(!spy_write, "spy_write_o in reset");
    end else begin
      if (launch) launch_log.push_back('{cycle, ctx});
      if (snap_release) release_pulses++;
      if (spy_write) spy_write_pulses++;
    end
  end

  // ---------------------------------------------------------------------------------------
  // LUT responder, a stand-in for every unit on the bus
  // ---------------------------------------------------------------------------------------

  typedef struct {
    int cycle;
    lut_req_t req;
  } lut_log_t;

  lut_log_t lut_log[$];
  int unsigned lut_mem[longint];
  bit rsp_silent = 1'b0;
  bit rsp_refuse = 1'b0;
  int rsp_max_delay = MaxAckDelay;
  int rsp_min_delay = 0;
  bit rsp_pending = 1'b0;
  bit rsp_acked = 1'b0;
  int rsp_countdown = 0;
  lut_req_t rsp_seen;

  function automatic longint lut_key(lut_id_e id, int bank, int index);
    return (longint'(id) << 32) | (longint'(bank) << 24) | longint'(index);
  endfunction

  function automatic int unsigned lut_default(lut_id_e id, int bank, int index);
    return (32'(id) * 32'h9E37_79B9) ^ (32'(index) * 32'h85EB_CA6B) ^ (bank != 0 ? 32'h00C0_FFEE : 0);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lut_rsp <= '0;
      rsp_pending = 1'b0;
      rsp_acked   = 1'b0;
    end else begin
      lut_rsp <= '0;
      if (!lut_req.valid) begin
        rsp_acked   = 1'b0;
        rsp_pending = 1'b0;
      end
      if (lut_req.valid && rsp_pending) begin
        check(lut_req == rsp_seen, "LUT request changed before its acknowledge");
      end
      if (lut_req.valid && !rsp_acked && !rsp_pending) begin
        rsp_pending = 1'b1;
        rsp_seen = lut_req;
        rsp_countdown = $urandom_range(rsp_max_delay, rsp_min_delay);
      end
      if (rsp_pending && !rsp_silent) begin
        if (rsp_countdown == 0) begin
          lut_rsp_t rsp;
          int bank;
          rsp = '0;
          rsp.ack = 1'b1;
          bank = lut_req.bank == BankSel1 ? 1 : 0;
          if (rsp_refuse || spy_refused(lut_req.id, int'(lut_req.index))) begin
            rsp.err = 1'b1;
          end else if (lut_req.write) begin
            for (int b = 0; b < 2; b++) begin
              if (lut_req.bank == BankSelBoth || int'(lut_req.bank) == b || !is_config_lut(
                      lut_req.id
                  )) begin
                lut_mem[lut_key(lut_req.id, b, int'(lut_req.index))] = lut_req.wdata &
                    lut_mask(lut_req.id, int'(lut_req.index));
              end
            end
          end else if (lut_mem.exists(lut_key(lut_req.id, bank, int'(lut_req.index)))) begin
            rsp.rdata = lut_mem[lut_key(lut_req.id, bank, int'(lut_req.index))];
          end else begin
            rsp.rdata = lut_default(lut_req.id, bank, int'(lut_req.index)) &
                lut_mask(lut_req.id, int'(lut_req.index));
          end
          lut_rsp <= rsp;
          lut_log.push_back('{cycle + 1, lut_req});
          rsp_pending = 1'b0;
          rsp_acked   = 1'b1;
        end else begin
          rsp_countdown--;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // bc0 source: a periodic orbit marker and single pulses, as seen at the block's port
  // ---------------------------------------------------------------------------------------

  bit bc0_periodic = 1'b0;
  int bc0_next = Never;
  int bc0_period = 11 * ResetOrbitLen;
  int bc0_pulses[$];

  always @(posedge clk) begin
    bit pulse;
    pulse = 1'b0;
    if (bc0_periodic && cycle + 1 == bc0_next) begin
      pulse = 1'b1;
      bc0_next += bc0_period;
    end
    foreach (bc0_pulses[i]) if (bc0_pulses[i] == cycle + 1) pulse = 1'b1;
    bc0_port <= pulse;
  end

  // ---------------------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------------------

  bit apb_through_reset = 1'b0;

  // The sequence runs on falling edges. An access started there has its setup phase in the
  // next cycle, and the task returns at the falling edge of its completion cycle, so another
  // access can follow with no idle cycle. A reset while it waits ends it with aborted set,
  // unless the master is to ride it out.
  task automatic apb(input bit write, input logic [19:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit error,
                     output bit aborted);
    last_result.setup = now() + 1;
    drv.psel = 1'b1;
    drv.penable = 1'b0;
    drv.pwrite = write;
    drv.paddr = addr;
    drv.pwdata = data;
    drv.pstrb = write ? strb : 4'h0;
    drv.pprot = 3'($urandom_range(7, 0));
    @(negedge clk);
    drv.penable = 1'b1;
    aborted = 1'b0;
    forever begin
      @(negedge clk);
      if (!rst_n && !apb_through_reset) aborted = 1'b1;
      if (pready || aborted) break;
    end
    rdata = prdata;
    error = pslverr;
    last_result.done = now();
    last_result.error = pslverr;
    last_result.rdata = prdata;
    drv.psel = 1'b0;
    drv.penable = 1'b0;
  endtask

  task automatic write_reg(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    bit aborted;
    apb(1'b1, addr, data, 4'hF, rdata, error, aborted);
  endtask

  task automatic read_reg(input logic [19:0] addr, output logic [31:0] data);
    bit error;
    bit aborted;
    apb(1'b0, addr, 32'h0, 4'h0, data, error, aborted);
  endtask

  // Directed checks on top of the model, with values taken from the specification
  task automatic expect_read(input logic [19:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    bit error;
    bit aborted;
    apb(1'b0, addr, 32'h0, 4'h0, data, error, aborted);
    if (!error && data == expected) passed++;
    else fail($sformatf("%s: read %h from %h, expected %h", what, data, addr, expected));
  endtask

  task automatic expect_error(input bit write, input logic [19:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input string what);
    logic [31:0] rdata;
    bit error;
    bit aborted;
    apb(write, addr, data, strb, rdata, error, aborted);
    if (error && rdata == 0) passed++;
    else fail($sformatf("%s: no PSLVERR at %h", what, addr));
  endtask

  task automatic clear_err();
    write_reg(20'h00010, 32'hFF);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Returns at the falling edge before `when`, so that the next access is set up there
  task automatic setup_at(input int when);
    check(now() <= when - 1, $sformatf("setup at %0d already passed", when));
    while (now() < when - 1) @(negedge clk);
  endtask

  task automatic wait_until(input int when);
    while (now() < when) @(negedge clk);
  endtask

  // Starts the orbit marker so that its next pulse is at `first`
  task automatic start_bc0(input int first, input int orbit_len);
    bc0_period = 11 * orbit_len;
    bc0_next = first;
    bc0_periodic = 1'b1;
  endtask

  `include "tb_ctrl_tests.svh"

endmodule
