// Monitor counters, snapshots, histograms, servo counts, upset protection and spy against
// references from the specification
module tb_monitor;
  import tsk_pkg::*;

  localparam int unsigned Seed = 3;
  localparam int unsigned SpyDepth = 32;
  localparam int unsigned SpyWords = 11 * SpyDepth + 8;
  localparam int unsigned OrbitLen = 40;
  localparam int unsigned ErrDelay = 20;
  localparam int unsigned CorrDelay = 30;
  localparam int unsigned FlagDelay = 230;
  localparam int unsigned VtxDelay = 11;
  localparam int unsigned SaveDelay = 12;
  localparam int unsigned MaxOrbits = 256;
  localparam int unsigned CellBits = $bits(corr_cell_t);
  localparam int unsigned Snapshots = 6;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned LutTimeout = 32;
  localparam int unsigned SpyVtxW = 26;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [NumLanes-1:0] lane_valid = '0;
  logic [NumLanes-1:0] lane_sof = '0;
  logic [NumLanes-1:0][31:0] lane_data = '0;
  logic vtx_valid = 1'b0;
  logic [XingW-1:0] vtx_crossing = '0;
  logic [ZW-1:0] vtx_z = '0;
  logic vtx_t_valid = 1'b0;
  vtx_time_t vtx_t = '0;
  logic [NumLanes-1:0] rx_valid;
  logic [NumLanes-1:0] rx_sof;
  logic [NumLanes-1:0][31:0] rx_data;
  logic rx_lane_reset;
  logic rx_vtx_valid;
  logic [XingW-1:0] rx_vtx_crossing;
  logic [ZW-1:0] rx_vtx_z;
  logic rx_vtx_t_valid;
  vtx_time_t rx_vtx_t;
  logic launch = 1'b0;
  ctx_t launch_ctx = '0;
  logic vtx_done = 1'b0;
  logic vtx_taken = 1'b0;
  logic [ZW-1:0] vtx_taken_z = '0;
  logic vtx_taken_t_valid = 1'b0;
  vtx_time_t vtx_taken_t = '0;
  health_t health = '0;
  logic health_save = 1'b0;
  logic health_load;
  health_t health_restore;
  corr_cell_t [NumSlices-1:0] corr = '0;
  logic [NumSlices-1:0] corr_mark = '0;
  logic corr_start = 1'b0;
  ctx_t corr_ctx = '0;
  cfg_t [1:0] cfg = '0;
  logic err_valid = 1'b0;
  ctx_t err_ctx = '0;
  lane_err_t [NumLanes-1:0] err = '0;
  logic flag_valid = 1'b0;
  flag_event_t flag = '0;
  ctx_t flag_ctx = '0;
  logic snap_release = 1'b0;
  logic spy_arm = 1'b0;
  logic spy_play = 1'b0;
  logic spy_write = 1'b0;
  logic spy_capturing;
  logic spy_playing;
  logic spy_done;
  lut_req_t lut_req = '0;
  lut_rsp_t lut_rsp;
  servo_filter_t servo_filter = '0;
  servo_count_req_t [NumSlices-1:0] servo_count = '0;
  servo_count_t [NumSlices-1:0] servo_count_out;
  logic [NumSlices-1:0] servo_count_bad;
  logic upset_en = 1'b0;
  mem_init_t mem_init = '0;
  upset_report_t upset;

  tsk_monitor #(
      .SpyDepth  (SpyDepth),
      .OutLatency(240)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .lane_valid_i       (lane_valid),
      .lane_sof_i         (lane_sof),
      .lane_data_i        (lane_data),
      .vtx_valid_i        (vtx_valid),
      .vtx_crossing_i     (vtx_crossing),
      .vtx_z_i            (vtx_z),
      .vtx_t_valid_i      (vtx_t_valid),
      .vtx_t_i            (vtx_t),
      .lane_valid_o       (rx_valid),
      .lane_sof_o         (rx_sof),
      .lane_data_o        (rx_data),
      .lane_reset_o       (rx_lane_reset),
      .vtx_valid_o        (rx_vtx_valid),
      .vtx_crossing_o     (rx_vtx_crossing),
      .vtx_z_o            (rx_vtx_z),
      .vtx_t_valid_o      (rx_vtx_t_valid),
      .vtx_t_o            (rx_vtx_t),
      .launch_i           (launch),
      .launch_ctx_i       (launch_ctx),
      .vtx_done_i         (vtx_done),
      .vtx_taken_i        (vtx_taken),
      .vtx_taken_z_i      (vtx_taken_z),
      .vtx_taken_t_valid_i(vtx_taken_t_valid),
      .vtx_taken_t_i      (vtx_taken_t),
      .health_i           (health),
      .health_save_i      (health_save),
      .health_load_o      (health_load),
      .health_o           (health_restore),
      .corr_i             (corr),
      .corr_mark_i        (corr_mark),
      .corr_start_i       (corr_start),
      .corr_ctx_i         (corr_ctx),
      .cfg_i              (cfg),
      .servo_filter_i     (servo_filter),
      .servo_count_i      (servo_count),
      .servo_count_o      (servo_count_out),
      .err_valid_i        (err_valid),
      .err_ctx_i          (err_ctx),
      .err_i              (err),
      .flag_valid_i       (flag_valid),
      .flag_i             (flag),
      .flag_ctx_i         (flag_ctx),
      .snap_release_i     (snap_release),
      .spy_arm_i          (spy_arm),
      .spy_play_i         (spy_play),
      .spy_write_i        (spy_write),
      .spy_capturing_o    (spy_capturing),
      .spy_playing_o      (spy_playing),
      .spy_done_o         (spy_done),
      .lut_req_i          (lut_req),
      .lut_rsp_o          (lut_rsp),
      .upset_en_i         (upset_en),
      .mem_init_i         (mem_init),
      .upset_o            (upset),
      .servo_count_bad_o  (servo_count_bad)
  );

  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  initial begin
    #(10 * WatchdogCycles);
    $display("tb_monitor: watchdog expired at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_monitor: watchdog");
  end

  // Histogram memories hold old contents after reset
  for (genvar s = 0; s < NumSlices; s++) begin : g_fill_slice
    for (genvar b = 0; b < 3; b++) begin : g_fill_bank
      for (genvar d = 0; d < 4; d++) begin : g_fill_tile
        initial begin
          for (int i = 0; i < 64; i++) begin
            u_dut.u_hist.g_slice[s].u_slice.g_bank[b].u_bank.g_macro.g_depth[d].g_width[0]
                .u_macro.mem[i] = {
              $urandom(), $urandom()
            };
          end
        end
      end
    end
  end

  // So do the servo count RAMs, until the first read of every word clears it
  for (genvar s = 0; s < NumSlices; s++) begin : g_fill_counts
    for (genvar d = 0; d < 4; d++) begin : g_fill_tile
      initial begin
        for (int i = 0; i < 64; i++) begin
          u_dut.u_hist.g_slice[s].u_slice.u_servo_count.u_counts.g_macro.g_depth[d].g_width[0]
              .u_macro.mem[i] = {
            $urandom(), $urandom()
          };
        end
      end
    end
  end

  // Per-orbit reference counts
  typedef struct {
    int unsigned crossings;
    int unsigned prompt;
    int unsigned delayed;
    int unsigned early;
    int unsigned err_xing;
    int unsigned vtx_time;
    int unsigned vetoed;
    int unsigned narrow;
    int unsigned tau;
    int unsigned narrow_delayed;
    int unsigned upset;
    int unsigned lane_err[NumLanes][NumErrKinds];
    int unsigned hist[NumRows][HistBins];
  } orbit_t;

  orbit_t orbits[MaxOrbits];

  // Crossing streams, each item due at its cycle
  typedef struct {
    longint unsigned due;
    ctx_t ctx;
    flag_event_t flag;
  } flag_item_t;

  typedef struct {
    longint unsigned due;
    ctx_t ctx;
    lane_err_t [NumLanes-1:0] err;
  } err_item_t;

  typedef struct {
    longint unsigned due;
    bit start;
    ctx_t ctx;
    corr_cell_t [NumSlices-1:0] cells;
    logic [NumSlices-1:0] marks;
  } corr_item_t;

  flag_item_t flag_items[$];
  err_item_t  err_items [$];
  corr_item_t corr_items[$];

  function automatic int hist_bin(input tcorr_t t, input logic [HistShiftW-1:0] shift);
    int v;
    v = (int'(t) >>> shift) + 32;
    if (v < 0) v = 0;
    if (v > 63) v = 63;
    return v;
  endfunction

  // Servo marking. Marked crossings carry cells shaped for the filter edges or, in the freeze
  // phase, cells that drive one half of a few channels to 4,095.
  typedef enum int {
    ServoEdges,
    ServoFreeze
  } servo_cells_e;

  // Cases the servo cells must have reached
  typedef enum int {
    SeenLowEdge,
    SeenBelowLowEdge,
    SeenHighEdge,
    SeenBelowHighEdge,
    SeenMinusOne,
    SeenZero,
    SeenEnergyBelow,
    SeenEnergyAt,
    SeenSaturated,
    SeenUnmarked,
    SeenBackToBack,
    SeenFrozenLow,
    SeenFrozenHigh,
    SeenCases
  } servo_seen_e;

  bit servo_marking;
  servo_cells_e servo_cells;
  int unsigned servo_marked_crossings;
  longint unsigned servo_marked_until;
  int unsigned servo_low[NumSlices][ServoChannels];
  int unsigned servo_high[NumSlices][ServoChannels];
  int unsigned servo_seen[SeenCases];
  longint unsigned servo_last_cycle[NumSlices];
  int servo_last_channel[NumSlices];

  // Counts of the specification's rule, applied as each cell reaches the monitor
  task automatic servo_count_ref(input int s, input bit mark, input corr_cell_t entry);
    int t;
    int win;
    int emin;
    int channel;
    bit in_window;
    bit energy_ok;
    bit counts;
    bit frozen;

    if (!entry.valid) return;
    t = int'(entry.tcorr);
    win = int'(servo_filter.win);
    emin = int'(servo_filter.emin);
    channel = 128 * int'(entry.lane_odd) + 8 * int'(entry.tower) + int'(entry.depth);
    in_window = t >= -win && t < win;
    energy_ok = int'(entry.energy) >= emin;
    counts = mark && !entry.sat && energy_ok && in_window;
    if (!mark) begin
      if (!entry.sat && energy_ok && in_window) servo_seen[SeenUnmarked]++;
      return;
    end

    if (!entry.sat && energy_ok && t == -win - 1) servo_seen[SeenBelowLowEdge]++;
    if (!entry.sat && energy_ok && t == win) servo_seen[SeenHighEdge]++;
    if (!entry.sat && in_window && int'(entry.energy) == emin - 1) servo_seen[SeenEnergyBelow]++;
    if (entry.sat && energy_ok && in_window) servo_seen[SeenSaturated]++;
    if (!counts) return;

    if (t == -win) servo_seen[SeenLowEdge]++;
    if (t == win - 1) servo_seen[SeenBelowHighEdge]++;
    if (t == -1) servo_seen[SeenMinusOne]++;
    if (t == 0) servo_seen[SeenZero]++;
    if (int'(entry.energy) == emin) servo_seen[SeenEnergyAt]++;
    if (servo_last_cycle[s] + 1 == cycle && servo_last_channel[s] == channel) begin
      servo_seen[SeenBackToBack]++;
    end
    servo_last_cycle[s] = cycle;
    servo_last_channel[s] = channel;

    frozen = servo_low[s][channel] == ServoCountMax || servo_high[s][channel] == ServoCountMax;
    if (frozen && t < 0) servo_seen[SeenFrozenLow]++;
    else if (frozen) servo_seen[SeenFrozenHigh]++;
    else if (t < 0) servo_low[s][channel]++;
    else servo_high[s][channel]++;
  endtask

  // Crossing generator, which also acts as the control unit for launches and snapshots
  int orbit;
  int unsigned seq;
  int unsigned xing;
  bit snap_request;
  bit release_request;
  bit snap_pending;
  bit snap_held;
  int snap_orbit;
  longint unsigned snap_ready_cycle;
  longint unsigned last_launch;
  bit stop_launches;
  int unsigned hot_crossings;
  longint unsigned launch_cycle_of[$];
  longint unsigned zero_launches[$];

  // A marked cell: edges of the window and of the energy cut, and some channels hit on
  // consecutive cycles
  function automatic corr_cell_t servo_cell(
      input corr_cell_t entry, input int s, input int k, input int unsigned focus,
      input logic [1:0][3:0] focus_tower, input logic [1:0][2:0] focus_depth);
    int win;
    int emin;
    int pick;
    int energy_case;
    int time_case;

    win  = int'(servo_filter.win);
    emin = int'(servo_filter.emin);
    if (servo_cells == ServoFreeze) begin
      bit early;
      entry.valid = k < int'(CellSlots);
      entry.sat = 1'b0;
      entry.tower = 4'(s);
      entry.depth = 3'(s / 2);
      entry.energy = 12'(emin + $urandom_range(4095 - emin));
      early = (s % 2 == 0) == ($urandom_range(9) != 0);
      entry.tcorr = early ? tcorr_t'(-$urandom_range(win, 1)) : tcorr_t'($urandom_range(win - 1));
      return entry;
    end

    pick = $urandom_range(1);
    if (focus == 0) begin
      entry.tower = focus_tower[0];
      entry.depth = focus_depth[0];
    end else if (focus == 1) begin
      entry.tower = focus_tower[pick];
      entry.depth = focus_depth[pick];
    end
    energy_case = $urandom_range(6);
    case (energy_case)
      0: if (emin > 0) entry.energy = 12'(emin - 1);
      1: entry.energy = 12'(emin);
      2: entry.energy = 12'd4095;
      3, 4: entry.energy = 12'(emin + $urandom_range(4095 - emin));
      default: ;
    endcase
    time_case = $urandom_range(10);
    case (time_case)
      0: entry.tcorr = tcorr_t'(-win);
      1: entry.tcorr = tcorr_t'(-win - 1);
      2: entry.tcorr = tcorr_t'(win - 1);
      3: entry.tcorr = tcorr_t'(win);
      4: entry.tcorr = tcorr_t'(-1);
      5: entry.tcorr = tcorr_t'(0);
      6, 7, 8: entry.tcorr = tcorr_t'($urandom_range(2 * win - 1) - win);
      default: ;
    endcase
    entry.sat = $urandom_range(7) == 0;
    return entry;
  endfunction

  // Shape counts come from a generator of their own, so the other stimulus is drawn as before
  int shape_seed = Seed;

  function automatic int unsigned shape_draw(input int unsigned max);
    return int'($dist_uniform(shape_seed, 0, int'(max)));
  endfunction

  task automatic make_crossing();
    ctx_t ctx;
    flag_item_t f;
    err_item_t e;
    bit hot;
    int hot_ring;
    logic [12:0] hot_time;
    bit mark;
    int unsigned focus[NumSlices];
    logic [1:0][3:0] focus_tower[NumSlices];
    logic [1:0][2:0] focus_depth[NumSlices];

    if (xing == 0) begin
      orbit++;
      orbits[orbit] = '{default: 0};
    end
    ctx = '0;
    ctx.xing = XingW'(xing);
    ctx.seq = SeqW'(seq);
    ctx.seq_mod3 = 2'(seq % 3);
    ctx.bank = 1'((orbit / 3) % 2);
    ctx.first = xing == 0;
    if (ctx.first && snap_request && !snap_held && !snap_pending) begin
      ctx.snap = 1'b1;
      snap_request = 1'b0;
      snap_pending = 1'b1;
      snap_orbit = orbit - 1;
      snap_ready_cycle = cycle + longint'(FlagDelay) + 2;
    end
    launch = 1'b1;
    launch_ctx = ctx;
    last_launch = cycle;
    launch_cycle_of.push_back(cycle);
    if (xing == 0) zero_launches.push_back(cycle);

    // The receiver completes the context
    ctx.lane_mask = NumLanes'({$urandom(), $urandom()}) & NumLanes'({$urandom(), $urandom()});

    // Flag event
    f.due = cycle + longint'(FlagDelay);
    f.ctx = ctx;
    f.flag.err_flag = 1'($urandom());
    f.flag.time_from_vtx = 1'($urandom());
    f.flag.n_prompt = JetCountW'($urandom_range(12));
    f.flag.n_delayed = JetCountW'($urandom_range(12 - int'(f.flag.n_prompt)));
    f.flag.n_early =
        JetCountW'($urandom_range(12 - int'(f.flag.n_prompt) - int'(f.flag.n_delayed)));
    f.flag.n_vetoed = JetCountW'(
        $urandom_range(12 - int'(f.flag.n_prompt) - int'(f.flag.n_delayed) - int'(f.flag.n_early)));
    f.flag.n_narrow = JetCountW'(shape_draw(12));
    f.flag.n_tau = JetCountW'(shape_draw(32'(f.flag.n_narrow)));
    f.flag.n_narrow_delayed = JetCountW'(shape_draw(f.flag.n_narrow < f.flag.n_delayed ?
                                                    32'(f.flag.n_narrow) : 32'(f.flag.n_delayed)));
    f.flag.upset = shape_draw(3) == 0;
    flag_items.push_back(f);
    orbits[orbit].crossings++;
    orbits[orbit].prompt += 32'(f.flag.n_prompt);
    orbits[orbit].delayed += 32'(f.flag.n_delayed);
    orbits[orbit].early += 32'(f.flag.n_early);
    orbits[orbit].err_xing += 32'(f.flag.err_flag);
    orbits[orbit].vtx_time += 32'(f.flag.time_from_vtx);
    orbits[orbit].vetoed += 32'(f.flag.n_vetoed);
    orbits[orbit].narrow += 32'(f.flag.n_narrow);
    orbits[orbit].tau += 32'(f.flag.n_tau);
    orbits[orbit].narrow_delayed += 32'(f.flag.n_narrow_delayed);
    orbits[orbit].upset += 32'(f.flag.upset);

    // Error event
    e.due = cycle + longint'(ErrDelay);
    e.ctx = ctx;
    for (int l = 0; l < int'(NumLanes); l++) begin
      e.err[l] = ($urandom_range(3) == 0) ? lane_err_t'($urandom()) : '0;
      for (int k = 0; k < int'(NumErrKinds); k++) orbits[orbit].lane_err[l][k] += e.err[l][k];
    end
    err_items.push_back(e);

    // Cell slots; some crossings put every cell of a slice in one bin on consecutive cycles
    hot = seq % 5 == 2;
    if (hot) hot_crossings++;
    hot_ring = $urandom_range(3);
    hot_time = 13'($urandom_range(200) - 100);

    // Hot crossings stay unmarked, so they keep every cell in one bin
    mark = servo_marking && !hot && (servo_cells == ServoFreeze || $urandom_range(3) != 0);
    if (mark) servo_marked_crossings++;
    for (int s = 0; s < int'(NumSlices); s++) begin
      focus[s] = $urandom_range(2);
      focus_tower[s] = {4'($urandom()), 4'($urandom())};
      focus_depth[s] = {3'($urandom()), 3'($urandom())};
    end
    for (int k = 0; k < int'(CellSlots) + 1; k++) begin
      corr_item_t c;
      c.due   = cycle + longint'(CorrDelay) + longint'(k);
      c.start = k == 0;
      c.ctx   = ctx;
      c.marks = mark ? '1 : '0;
      for (int s = 0; s < int'(NumSlices); s++) begin
        corr_cell_t entry;
        entry = corr_cell_t'(CellBits'({$urandom(), $urandom()}));
        entry.valid = (k < int'(CellSlots)) && (hot || $urandom_range(9) < 7);
        entry.lane_odd = k >= int'(CellsPerFrame);
        entry.bank = ctx.bank;
        case ($urandom_range(
            3
        ))
          0: entry.tcorr = tcorr_t'($urandom_range(100) - 50);
          1: entry.tcorr = ($urandom_range(1) == 1) ? tcorr_t'(-4096) : tcorr_t'(4095);
          default: entry.tcorr = tcorr_t'($urandom());
        endcase
        if (hot) begin
          entry.sat   = 1'b0;
          entry.tower = {2'(hot_ring), 2'($urandom())};
          entry.tcorr = hot_time;
        end else begin
          entry.sat = $urandom_range(9) == 0;
        end
        if (mark) entry = servo_cell(entry, s, k, focus[s], focus_tower[s], focus_depth[s]);
        if (mark && entry.valid) servo_marked_until = c.due + 5;
        if (entry.valid && !entry.sat) begin
          int lane;
          int ring;
          lane = 2 * s + int'(entry.lane_odd);
          ring = 4 * (lane / 6) + int'(entry.tower) / 4;
          orbits[orbit].hist[ring][hist_bin(entry.tcorr, cfg[ctx.bank].hist_shift)]++;
        end
        c.cells[s] = entry;
      end
      corr_items.push_back(c);
    end

    xing = (xing + 1) % OrbitLen;
    seq++;
  endtask

  // Spy traffic and receiver marks. In framed mode every lane sends a word in every cycle and a
  // header at frame_first and every WordsPerFrame cycles after it.
  bit vtx_marks;
  bit framed;
  longint unsigned frame_first[NumLanes];
  health_t health_seen[$];
  longint unsigned save_cycles[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      // nothing to drive before reset ends
    end else begin
      launch = 1'b0;
      launch_ctx = 'x;
      flag_valid = 1'b0;
      err_valid = 1'b0;
      corr_start = 1'b0;
      corr = '0;
      corr_mark = '0;
      vtx_done = 1'b0;
      health_save = 1'b0;
      snap_release = release_request;
      release_request = 1'b0;

      if (!stop_launches && cycle >= last_launch + 11) make_crossing();

      if (flag_items.size() != 0 && flag_items[0].due == cycle) begin
        flag_item_t f;
        f = flag_items.pop_front();
        flag_valid = 1'b1;
        flag = f.flag;
        flag_ctx = f.ctx;
      end
      if (err_items.size() != 0 && err_items[0].due == cycle) begin
        err_item_t e;
        e = err_items.pop_front();
        err_valid = 1'b1;
        err = e.err;
        err_ctx = e.ctx;
      end
      if (corr_items.size() != 0 && corr_items[0].due == cycle) begin
        corr_item_t c;
        c = corr_items.pop_front();
        corr_start = c.start;
        corr_ctx = c.ctx;
        corr = c.cells;
        corr_mark = c.marks;
        for (int s = 0; s < int'(NumSlices); s++) servo_count_ref(s, c.marks[s], c.cells[s]);
      end

      // Vertex decisions come 11 cycles after each launch, the health mark before readout
      foreach (launch_cycle_of[i]) begin
        if (launch_cycle_of[i] + longint'(VtxDelay) == cycle) begin
          vtx_done = 1'b1;
          vtx_taken = 1'($urandom());
          vtx_taken_z = vtx_taken ? ZW'($urandom()) : '0;
          vtx_taken_t_valid = vtx_taken && $urandom_range(2) != 0;
          vtx_taken_t = vtx_taken_t_valid ? vtx_time_t'($urandom()) : '0;
        end
      end
      foreach (zero_launches[i])
      if (zero_launches[i] + longint'(SaveDelay) == cycle) health_save = 1'b1;
      while (launch_cycle_of.size() != 0 && launch_cycle_of[0] + 20 < cycle) begin
        void'(launch_cycle_of.pop_front());
      end
      while (zero_launches.size() != 0 && zero_launches[0] + 20 < cycle) begin
        void'(zero_launches.pop_front());
      end
      health = health_t'({15{$urandom()}});

      // Random live lane words, headers now and then, or frames
      for (int l = 0; l < int'(NumLanes); l++) begin
        lane_valid[l] = $urandom_range(9) != 0;
        lane_sof[l]   = $urandom_range(10) == 0;
        lane_data[l]  = $urandom();
        if (framed) begin
          lane_valid[l] = 1'b1;
          lane_sof[l]   = cycle >= frame_first[l] &&
              (cycle - frame_first[l]) % longint'(WordsPerFrame) == 0;
        end
      end
      vtx_valid = 1'($urandom());
      vtx_crossing = XingW'($urandom());
      vtx_z = ZW'($urandom());
      vtx_t_valid = 1'($urandom());
      vtx_t = vtx_time_t'($urandom());
    end
  end

  // LUT bus
  task automatic lut_access(input logic write, input lut_id_e id, input int unsigned index,
                            input logic [31:0] wdata, output logic [31:0] rdata, output logic err);
    int unsigned waited;
    @(negedge clk);
    #1;
    lut_req.valid = 1'b1;
    lut_req.write = write;
    lut_req.id = id;
    lut_req.bank = BankSel0;
    lut_req.index = LutIndexW'(index);
    lut_req.wdata = wdata;
    waited = 0;
    do begin
      @(posedge clk);
      #1;
      waited++;
    end while (!lut_rsp.ack && waited < 200);
    check(lut_rsp.ack && waited <= LutTimeout, $sformatf(
          "%s access %0d acked after %0d cycles", id.name(), index, waited));
    rdata = lut_rsp.rdata;
    err   = lut_rsp.err;
    @(posedge clk);
    #1;
    lut_req = '0;
    @(posedge clk);
    #1;
    check(!lut_rsp.ack, "second ack for one LUT access");
  endtask

  task automatic read_expect(input lut_id_e id, input int unsigned index,
                             input logic [31:0] expected, input string what);
    logic [31:0] rdata;
    logic err;
    lut_access(1'b0, id, index, '0, rdata, err);
    check(!err && rdata == expected, $sformatf(
          "%s: read %0d (err %b), expected %0d", what, rdata, err, expected));
  endtask

  // Every snapshot register and histogram word of one orbit
  // Quick checks the counters and a few bins, so that the snapshot is released within its orbit
  typedef enum int {
    Quick,
    Sampled,
    Full
  } depth_e;

  int unsigned vetoed_orbits;
  int unsigned shape_orbits;

  task automatic check_counters(input int o, input orbit_t ref_orbit);
    if (ref_orbit.vetoed != 0) vetoed_orbits++;
    if (ref_orbit.tau != 0 && ref_orbit.narrow_delayed != 0) shape_orbits++;
    read_expect(LutMon, 3, ref_orbit.crossings, $sformatf("orbit %0d crossings", o));
    read_expect(LutMon, 4, ref_orbit.prompt, $sformatf("orbit %0d prompt", o));
    read_expect(LutMon, 5, ref_orbit.delayed, $sformatf("orbit %0d delayed", o));
    read_expect(LutMon, 6, ref_orbit.early, $sformatf("orbit %0d early", o));
    read_expect(LutMon, 7, ref_orbit.err_xing, $sformatf("orbit %0d error crossings", o));
    read_expect(LutMon, 8, ref_orbit.vtx_time, $sformatf("orbit %0d vertex-time crossings", o));
    read_expect(LutMon, 9, ref_orbit.vetoed, $sformatf("orbit %0d vetoed jets", o));
    read_expect(LutMon, 10, ref_orbit.narrow, $sformatf("orbit %0d narrow jets", o));
    read_expect(LutMon, 11, ref_orbit.tau, $sformatf("orbit %0d tau jets", o));
    read_expect(LutMon, 12, ref_orbit.narrow_delayed, $sformatf(
                "orbit %0d narrow and delayed jets", o));
    read_expect(LutMon, 13, ref_orbit.upset, $sformatf("orbit %0d crossings with the upset bit", o
                ));
  endtask

  task automatic check_snapshot(input int o, input orbit_t ref_orbit, input depth_e depth);
    logic [31:0] rdata;
    logic err;

    if (depth == Quick) begin
      check_counters(o, ref_orbit);
      for (int k = 0; k < 8; k++) begin
        int r;
        int b;
        r = $urandom_range(NumRows - 1);
        b = $urandom_range(HistBins - 1);
        read_expect(LutHist, 64 * r + b, ref_orbit.hist[r][b], $sformatf(
                    "orbit %0d ring %0d bin %0d", o, r, b));
      end
      return;
    end

    check_counters(o, ref_orbit);
    for (int l = 0; l < int'(NumLanes); l++) begin
      for (int k = 0; k < int'(NumErrKinds); k++) begin
        read_expect(LutMon, 64 + 8 * l + k, ref_orbit.lane_err[l][k], $sformatf(
                    "orbit %0d lane %0d kind %0d", o, l, k));
      end
    end
    for (int r = 0; r < int'(NumRows); r++) begin
      for (int b = 0; b < int'(HistBins); b++) begin
        if (depth == Full || $urandom_range(9) == 0 || ref_orbit.hist[r][b] > 20) begin
          read_expect(LutHist, 64 * r + b, ref_orbit.hist[r][b], $sformatf(
                      "orbit %0d ring %0d bin %0d", o, r, b));
        end
      end
    end

    // Orbits have ended meanwhile, and the snapshot must not have moved
    check_counters(o, ref_orbit);
    read_expect(LutMon, 64 + 8 * 35 + 5, ref_orbit.lane_err[35][5], $sformatf(
                "orbit %0d lane 35 kind 5 at the end", o));

    // Unmapped entries and writes are refused
    lut_access(1'b0, LutMon, 14, '0, rdata, err);
    check(err, "read of an unmapped monitor entry not refused");
    lut_access(1'b0, LutMon, 64 + 8 * 3 + 6, '0, rdata, err);
    check(err, "read of error kind 6 not refused");
    lut_access(1'b1, LutMon, 3, '0, rdata, err);
    check(err, "write of a snapshot counter not refused");
  endtask

  // Saved sticky bits as SPY_STICKY0 and SPY_STICKY1 show them
  task automatic check_spy_sticky(input lane_mask_t sticky, input string what);
    logic [31:0] rdata;
    logic err;

    read_expect(LutSpyHealth, 0, sticky[31:0], $sformatf("%s, lanes 31 to 0", what));
    read_expect(LutSpyHealth, 1, 32'(sticky[NumLanes-1:32]), $sformatf("%s, lanes 35 to 32", what));
    lut_access(1'b1, LutSpyHealth, 0, '1, rdata, err);
    check(err, "write of the saved sticky bits not refused");
    lut_access(1'b1, LutSpyHealth, 1, '1, rdata, err);
    check(err, "write of the saved sticky bits not refused");
    lut_access(1'b0, LutSpyHealth, 2, '0, rdata, err);
    check(err && rdata == '0, "read of saved health index 2 not refused");
    read_expect(LutSpyHealth, 0, sticky[31:0], $sformatf("%s after a refused write", what));
  endtask

  // Spy reference
  logic [33:0] spy_words[NumLanes][SpyWords];
  logic [SpyVtxW-1:0] spy_vtx[SpyDepth];
  health_t spy_health;
  longint unsigned capture_start;
  int unsigned play_checked;
  int unsigned lane_resets;

  always @(posedge clk) if (rst_n && rx_lane_reset) lane_resets++;
  int unsigned vtx_replayed;
  int unsigned vtx_time_captured;
  int unsigned vtx_time_replayed;

  // A SPY_CTRL write as control passes it on: the new ARM and PLAY, with a pulse for one cycle
  // beside them. It must be called between clock edges, never at one.
  task automatic spy_ctrl_write(input logic arm, input logic play);
    spy_arm   = arm;
    spy_play  = play;
    spy_write = 1'b1;
    fork
      begin
        @(posedge clk);
        #1 spy_write = 1'b0;
      end
    join_none
  endtask

  // The same from a cycle outside crossing 0, so that a run starts at the next crossing 0
  task automatic spy_ctrl_write_away(input logic arm, input logic play);
    @(negedge clk);
    while (xing == 0) @(negedge clk);
    spy_ctrl_write(arm, play);
  endtask

  // Spy run, hold and lanes by the specification, checked in every cycle. A capture or a
  // playback takes SpyWords cycles from the crossing-0 launch that starts it. A playback that
  // PLAY still asks for in its last cycle leaves every lane idle until the next SPY_CTRL write,
  // and in the cycle of that write a run may start again. Outside the playback and the hold a
  // lane passes its live input from its first header after a playback on, and a capture records
  // the lanes as they are passed.
  typedef enum int {
    RefIdle,
    RefCapture,
    RefPlay,
    RefHold
  } ref_spy_e;

  ref_spy_e ref_spy;
  int unsigned ref_cycle;
  bit ref_done;
  bit [NumLanes-1:0] ref_live;
  int unsigned hold_cycles;
  int unsigned hold_writes;
  int unsigned write_headers;

  task automatic spy_reference();
    bit zero_launch;
    bit free;
    bit capturing;
    bit capture_go;
    bit play_go;
    bit ok;
    bit [NumLanes-1:0] headers;
    bit [NumLanes-1:0] live;

    zero_launch = launch && launch_ctx.xing == '0;
    free = ref_spy == RefIdle || (ref_spy == RefHold && spy_write);
    capturing = ref_spy == RefCapture;
    capture_go = free && zero_launch && spy_arm && !spy_play;
    play_go = free && zero_launch && spy_play && !spy_arm;
    headers = lane_valid & lane_sof;
    live = ref_live | headers;

    check(
        rx_lane_reset == play_go,
        play_go ? "no lane reset where a playback starts" : "lane reset where no playback starts");
    ok = spy_capturing == (ref_spy == RefCapture) && spy_playing == (ref_spy == RefPlay);
    check(ok && spy_done == ref_done, ok && spy_done == ref_done ? "" : $sformatf(
          "spy reports capturing %b, playing %b and done %b in %s, cycle %0d of a run",
          spy_capturing,
          spy_playing,
          spy_done,
          ref_spy.name(),
          ref_cycle
          ));

    // Lanes in the hold, and outside a playback
    if (ref_spy == RefHold && !spy_write) begin
      hold_cycles++;
      check(rx_valid == '0 && rx_sof == '0 && rx_data == '0, "lanes not idle in the hold");
    end else if ((free && !play_go) || capturing) begin
      ok = rx_valid == (lane_valid & live) && rx_sof == (lane_sof & live);
      for (int l = 0; l < int'(NumLanes); l++) begin
        if (rx_data[l] != (live[l] ? lane_data[l] : '0)) ok = 1'b0;
      end
      check(ok, ok ? "" : $sformatf(
            "lanes valid %h and start of frame %h outside a playback, expected %h and %h",
            rx_valid,
            rx_sof,
            lane_valid & live,
            lane_sof & live
            ));
    end
    if (capture_go || capturing) begin
      for (int l = 0; l < int'(NumLanes); l++) begin
        spy_words[l][capture_go ? 0 : ref_cycle] = live[l] ?
            {lane_sof[l], lane_valid[l], lane_data[l]} : '0;
      end
    end
    if (ref_spy == RefHold && spy_write) begin
      hold_writes++;
      write_headers += $countones(headers);
    end

    // Next cycle
    ref_done = 1'b0;
    if (capture_go || play_go) begin
      ref_spy   = capture_go ? RefCapture : RefPlay;
      ref_cycle = 1;
    end else if (free) begin
      ref_spy = RefIdle;
    end else if (ref_spy != RefHold) begin
      if (ref_cycle == SpyWords - 1) begin
        ref_done = 1'b1;
        ref_spy  = ref_spy == RefPlay && spy_play ? RefHold : RefIdle;
      end
      ref_cycle++;
    end
    if (play_go) ref_live = '0;
    else if (free || capturing) ref_live = live;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_spy  = RefIdle;
      ref_done = 1'b0;
      ref_live = '1;
    end else begin
      spy_reference();
    end
  end

  // Capture from the next crossing 0, with ARM written here unless armed is set. Every cycle is
  // sampled at the clock edge that ends it, and the reference checks and records the lanes.
  // With writes set, SPY_CTRL is written during the capture with ARM and later with 0, and
  // neither write may change the capture.
  task automatic spy_capture(input bit writes = 1'b0, input bit armed = 1'b0);
    int n_vtx;
    bit health_taken;

    if (!armed) begin
      spy_ctrl_write_away(1'b1, 1'b0);
    end
    do @(posedge clk); while (!(launch && launch_ctx.xing == '0));
    n_vtx = -1;
    health_taken = 1'b0;
    fork
      begin
        logic [31:0] rdata2;
        logic err2;
        repeat (30) @(negedge clk);
        lut_access(1'b0, LutSpyVtx, 1, '0, rdata2, err2);
        check(err2, "spy access during a capture not refused");
      end
    join_none
    if (writes) begin
      fork
        begin
          repeat (40) @(negedge clk);
          spy_ctrl_write(1'b1, 1'b0);
          repeat (100) @(negedge clk);
          spy_ctrl_write(1'b0, 1'b0);
        end
      join_none
    end
    for (int i = 0; i < int'(SpyWords) + 20; i++) begin
      check(
          rx_vtx_valid == vtx_valid && rx_vtx_crossing == vtx_crossing && rx_vtx_z == vtx_z &&
                rx_vtx_t_valid == vtx_t_valid && rx_vtx_t == vtx_t,
          "vertex port does not pass through during a capture");
      if (vtx_done && i >= 10 && n_vtx < int'(SpyDepth) - 1) begin
        n_vtx++;
        spy_vtx[n_vtx] = '0;
        spy_vtx[n_vtx][11:0] = vtx_taken_z;
        spy_vtx[n_vtx][12] = vtx_taken;
        spy_vtx[n_vtx][24:13] = vtx_taken_t;
        spy_vtx[n_vtx][25] = vtx_taken_t_valid;
        if (vtx_taken_t_valid) vtx_time_captured++;
      end
      if (health_save && !health_taken) begin
        spy_health   = health;
        health_taken = 1'b1;
      end
      if (i == 2) check(spy_capturing, "capture not reported");
      @(posedge clk);
    end
    check(n_vtx == int'(SpyDepth) - 1 && health_taken, "capture saw too few vertices");
    check(vtx_time_captured != 0, "capture saw no vertex with a valid time");
    #1 spy_arm = 1'b0;
    check_spy_sticky(spy_health.sticky, "saved sticky bits after the capture");
  endtask

  // Playback from the next launch of crossing 0, with PLAY already high or rising by then. It
  // returns at the clock edge that ends the first cycle after the playback. A write_at above 0
  // writes SPY_CTRL with write_arm and write_play in that cycle of the playback, counted from 0
  // at the launch.
  int unsigned playbacks;

  task automatic spy_play_check(input int write_at = 0, input logic write_arm = 1'b0,
                                input logic write_play = 1'b0);
    bit health_taken;

    do @(posedge clk); while (!(launch && launch_ctx.xing == '0));
    playbacks++;
    health_taken = 1'b0;
    fork
      begin
        logic [31:0] rdata2;
        logic err2;
        repeat (40) @(negedge clk);
        lut_access(1'b0, LutSpy, 10, '0, rdata2, err2);
        check(err2, "spy access during playback not refused");
      end
    join_none
    if (write_at > 0) begin
      fork
        begin
          repeat (write_at) @(negedge clk);
          spy_ctrl_write(write_arm, write_play);
        end
      join_none
    end
    for (int i = 0; i < int'(SpyWords); i++) begin
      for (int l = 0; l < int'(NumLanes); l++) begin
        bit same;
        same = rx_valid[l] == spy_words[l][i][32] && rx_sof[l] == spy_words[l][i][33] &&
            rx_data[l] == spy_words[l][i][31:0];
        check(same, $sformatf("playback lane %0d word %0d", l, i));
        play_checked++;
      end
      check(rx_lane_reset == (i == 0), $sformatf("lane reset at playback word %0d", i));
      if (i % 11 == 0 && i / 11 < int'(SpyDepth)) begin
        check(
            rx_vtx_valid == spy_vtx[i/11][12] && rx_vtx_crossing == XingW'(i / 11) &&
                  (!rx_vtx_valid || (rx_vtx_z == spy_vtx[i/11][11:0] &&
                  rx_vtx_t_valid == spy_vtx[i/11][25] && rx_vtx_t == spy_vtx[i/11][24:13])),
            $sformatf("playback vertex of crossing %0d", i / 11));
        vtx_replayed++;
        if (rx_vtx_valid && rx_vtx_t_valid) vtx_time_replayed++;
      end else begin
        check(!rx_vtx_valid && !rx_vtx_t_valid, "vertex outside a playback launch");
      end
      if (health_save && !health_taken) begin
        check(health_load && health_restore == spy_health, "saved health not loaded");
        health_taken = 1'b1;
      end else begin
        check(!health_load, "health loaded twice or without the save mark");
      end
      if (i == 3) check(spy_playing, "playback not reported");
      @(posedge clk);
    end
    check(health_taken, "no health load during playback");
    check(vtx_time_replayed != 0, "playback sent no vertex with a valid time");
  endtask

  // Idle lanes in the hold, with no lane reset, so the receiver charges the idle crossings as
  // missing. The vertex port is live. It starts and ends at a clock edge.
  task automatic spy_hold_check(input int unsigned cycles);
    repeat (cycles) begin
      check(rx_valid == '0 && rx_sof == '0 && rx_data == '0, "lanes not idle after playback");
      check(!rx_lane_reset, "lane reset in the hold after a playback");
      check(
          rx_vtx_valid == vtx_valid && rx_vtx_crossing == vtx_crossing && rx_vtx_z == vtx_z &&
                rx_vtx_t_valid == vtx_t_valid && rx_vtx_t == vtx_t,
          "vertex port not live after playback");
      @(posedge clk);
    end
  endtask

  // Each lane live from its next header on, a header in the current cycle included. It starts
  // and ends at a clock edge.
  task automatic spy_resume_check();
    bit [NumLanes-1:0] resumed;

    resumed = '0;
    repeat (200) begin
      for (int l = 0; l < int'(NumLanes); l++) begin
        if (lane_valid[l] && lane_sof[l]) resumed[l] = 1'b1;
        if (resumed[l]) begin
          check(rx_valid[l] == lane_valid[l] && rx_data[l] == lane_data[l], $sformatf(
                "lane %0d not live after its header", l));
        end else begin
          check(!rx_valid[l], $sformatf("lane %0d live before its header", l));
        end
      end
      @(posedge clk);
    end
  endtask

  // The usual end of a hold. Control clears PLAY a few cycles after the done pulse, and the
  // lanes must stay idle until software writes SPY_CTRL with 0.
  task automatic spy_release();
    spy_hold_check(4);
    #1 spy_play = 1'b0;
    @(posedge clk);
    spy_hold_check(3 * CyclesPerCrossing);
    @(negedge clk);
    spy_ctrl_write(1'b0, 1'b0);
    @(posedge clk);
    spy_resume_check();
  endtask

  task automatic spy_test();
    logic [31:0] rdata;
    logic err;

    spy_capture();

    // Spy memory over the LUT bus
    for (int k = 0; k < 300; k++) begin
      int l;
      int i;
      bit flags;
      l = $urandom_range(NumLanes - 1);
      i = $urandom_range(SpyWords - 1);
      flags = 1'($urandom());
      if (k % 3 == 2) begin
        logic [31:0] value;
        value = $urandom();
        lut_access(1'b1, LutSpy, 2 * (512 * l + i) + int'(flags), value, rdata, err);
        check(!err, "spy write refused");
        if (flags) spy_words[l][i][33:32] = value[1:0];
        else spy_words[l][i][31:0] = value;
      end else begin
        read_expect(LutSpy, 2 * (512 * l + i) + int'(flags),
                    flags ? {30'b0, spy_words[l][i][33:32]} : spy_words[l][i][31:0], $sformatf(
                    "spy lane %0d word %0d %s", l, i, flags ? "flags" : "data"));
      end
    end
    for (int n = 0; n < int'(SpyDepth); n++) begin
      if (n % 4 == 3) begin
        logic [31:0] value;
        value = $urandom();
        lut_access(1'b1, LutSpyVtx, n, value, rdata, err);
        check(!err, "spy vertex write refused");
        spy_vtx[n] = value[SpyVtxW-1:0];
      end
      read_expect(LutSpyVtx, n, 32'(spy_vtx[n]), $sformatf("spy vertex %0d", n));
    end
    lut_access(1'b0, LutSpy, 2 * (512 * 36), '0, rdata, err);
    check(err, "spy read of lane 36 not refused");
    lut_access(1'b0, LutSpy, 2 * int'(SpyWords), '0, rdata, err);
    check(err, "spy read past the last word not refused");

    // Playback from the next crossing 0. PLAY stays high through the hold after it and through
    // the next crossing-0 launch, which must start nothing.
    spy_ctrl_write_away(1'b0, 1'b1);
    spy_play_check();
    spy_hold_check(4 * CyclesPerCrossing);
    check_spy_sticky(spy_health.sticky, "saved sticky bits after the playback");
    @(posedge clk);
    while (!(launch && launch_ctx.xing == '0)) spy_hold_check(1);
    spy_hold_check(CyclesPerCrossing);

    // PLAY written again in the hold, while it still reads high: the hold ends at the write, and
    // the capture is played again from the next crossing-0 launch
    before_zero_launch(5);
    spy_ctrl_write(1'b0, 1'b1);
    spy_play_check();
    spy_release();
  endtask

  // Returns at the falling edge before the clock edge that ends cycle T0 - lead, where T0 is the
  // next launch of crossing 0 and lead is 0 to 10
  task automatic before_zero_launch(input int lead);
    do @(posedge clk); while (!(launch && launch_ctx.xing == XingW'(OrbitLen - 1)));
    repeat (int'(CyclesPerCrossing) - lead) @(negedge clk);
  endtask

  // A spy memory write that reaches the memory in cycle T0 - ahead, with PLAY already high. The
  // access drives its request from the next falling edge, and the memory takes the write in
  // the cycle after the request.
  task automatic spy_write_before_play(input lut_id_e id, input int unsigned index,
                                       input logic [31:0] value, input int ahead);
    logic [31:0] rdata;
    logic err;

    before_zero_launch(10);
    spy_ctrl_write(1'b0, 1'b1);
    repeat (8 - ahead) @(negedge clk);
    fork
      begin
        lut_access(1'b1, id, index, value, rdata, err);
        check(!err, $sformatf("spy write %0d cycles before the playback refused", ahead));
      end
    join_none
    spy_play_check();
    spy_release();
  endtask

  // Playbacks that start at any cycle after PLAY rises or after a write of entry 0
  task automatic spy_start_test();
    int lane;

    // After a reset the flops hold whatever power-up left in them
    rst_n = 1'b0;
    @(negedge clk);
    u_dut.u_spy.word0_q = '1;
    u_dut.u_spy.vtx0_q  = '1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    spy_health = '0;
    xing = 0;
    stop_launches = 1'b0;
    before_zero_launch(1);
    spy_ctrl_write(1'b0, 1'b1);
    spy_play_check();
    spy_release();

    // PLAY one cycle before the launch, and in it, each time after a capture
    spy_capture();
    before_zero_launch(1);
    spy_ctrl_write(1'b0, 1'b1);
    spy_play_check();
    spy_release();
    spy_capture();
    before_zero_launch(0);
    spy_ctrl_write(1'b0, 1'b1);
    spy_play_check();
    spy_release();

    // Entry 0 written while PLAY waits, one or two cycles before the launch
    lane = $urandom_range(NumLanes - 1);
    spy_words[lane][0][31:0] = $urandom();
    spy_write_before_play(LutSpy, 2 * 512 * lane, spy_words[lane][0][31:0], 1);
    lane = $urandom_range(NumLanes - 1);
    spy_words[lane][0][33:32] = ~spy_words[lane][0][33:32];
    spy_write_before_play(LutSpy, 2 * 512 * lane + 1, 32'(spy_words[lane][0][33:32]), 2);
    spy_vtx[0] = {1'b1, 12'($urandom()), 1'b1, 12'($urandom())};
    spy_write_before_play(LutSpyVtx, 0, 32'(spy_vtx[0]), 1);
    spy_vtx[0] = {1'b0, 12'd0, 1'b1, 12'($urandom())};
    spy_write_before_play(LutSpyVtx, 0, 32'(spy_vtx[0]), 2);

    // Entry 0 reads back as written and played
    for (int l = 0; l < int'(NumLanes); l++) begin
      read_expect(LutSpy, 2 * 512 * l, spy_words[l][0][31:0], $sformatf("lane %0d word 0", l));
      read_expect(LutSpy, 2 * 512 * l + 1, 32'(spy_words[l][0][33:32]), $sformatf(
                  "lane %0d word 0 flags", l));
    end
    read_expect(LutSpyVtx, 0, 32'(spy_vtx[0]), "spy vertex 0");
  endtask

  // A playback that ends in the hold, with PLAY then cleared as control clears it
  task automatic play_into_hold();
    spy_ctrl_write_away(1'b0, 1'b1);
    spy_play_check();
    spy_hold_check(4);
    #1 spy_play = 1'b0;
  endtask

  // Ends of the hold after a playback, and SPY_CTRL writes that must change nothing
  task automatic spy_hold_test();
    // PLAY cleared by control in the hold, then written in the cycle of a crossing-0 launch:
    // the playback starts at that launch. SPY_CTRL is written with 0 in its last cycle, so no
    // hold follows it.
    play_into_hold();
    before_zero_launch(0);
    spy_ctrl_write(1'b0, 1'b1);
    spy_play_check(SpyWords - 1, 1'b0, 1'b0);
    spy_resume_check();

    // PLAY written with 0 early in a playback leaves no hold either
    @(negedge clk);
    spy_ctrl_write(1'b0, 1'b1);
    spy_play_check(100, 1'b0, 1'b0);
    spy_resume_check();

    // ARM written in the hold, early in an orbit so that every lane has taken a header before
    // the capture starts at the next crossing-0 launch. SPY_CTRL is written with ARM and then
    // with 0 during the capture, which still runs to its end and is played back whole.
    @(negedge clk);
    spy_ctrl_write(1'b0, 1'b1);
    spy_play_check();
    spy_hold_check(4);
    #1 spy_play = 1'b0;
    @(posedge clk);
    while (!(launch && launch_ctx.xing == '0)) spy_hold_check(1);
    repeat (3 * CyclesPerCrossing) @(posedge clk);
    spy_capture(1'b1);
    spy_ctrl_write_away(1'b0, 1'b1);
    spy_play_check();
    spy_release();

    // Writes of 0 while idle, one of them in the cycle of a crossing-0 launch, start nothing
    before_zero_launch(0);
    spy_ctrl_write(1'b0, 1'b0);
    repeat (5 * CyclesPerCrossing) @(negedge clk);
    spy_ctrl_write(1'b0, 1'b0);
    repeat (2 * OrbitLen * CyclesPerCrossing) @(negedge clk);
  endtask

  // Framed lanes meet a capture at every phase of their frames. The last three lanes send no
  // header for longer, the last of them none before the capture has ended.
  function automatic int unsigned frame_skew(input int l);
    case (l)
      NumLanes - 3: return 30;
      NumLanes - 2: return 60;
      NumLanes - 1: return SpyWords + 40;
      default: return l % WordsPerFrame;
    endcase
  endfunction

  task automatic frame_lanes(input longint unsigned t0);
    for (int l = 0; l < int'(NumLanes); l++) begin
      frame_first[l] = t0 + longint'(frame_skew(l));
      if (frame_skew(l) < WordsPerFrame) frame_first[l] -= 10 * longint'(WordsPerFrame);
    end
    framed = 1'b1;
  endtask

  // Framed lanes from cycle w, the first in which a lane can go live again after a playback,
  // to three frames after the capture from t0. A lane is idle before its first header from w
  // on and passes from that header on, and the capture must record it so.
  logic [33:0] framed_words[NumLanes][SpyWords];
  longint unsigned live_from[NumLanes];

  task automatic spy_frames_check(input longint unsigned w, input longint unsigned t0);
    int unsigned waiting;
    bit ok;

    waiting = 0;
    for (int l = 0; l < int'(NumLanes); l++) begin
      live_from[l] = frame_first[l];
      while (live_from[l] < w) live_from[l] += longint'(WordsPerFrame);
      if (live_from[l] > t0) waiting++;
    end
    check(waiting != 0 && waiting != NumLanes, $sformatf(
          "%0d of %0d lanes wait for a header as the capture starts", waiting, NumLanes));

    do @(posedge clk); while (cycle < w);
    while (cycle < t0 + longint'(SpyWords) + 3 * longint'(WordsPerFrame)) begin
      for (int l = 0; l < int'(NumLanes); l++) begin
        logic [33:0] sent;
        sent = cycle >= live_from[l] ? {lane_sof[l], lane_valid[l], lane_data[l]} : '0;
        if (cycle <= live_from[l]) begin
          ok = (lane_valid[l] && lane_sof[l]) == (cycle == live_from[l]);
          check(ok, ok ? "" : $sformatf("lane %0d frames off their schedule", l));
        end
        ok = {rx_sof[l], rx_valid[l], rx_data[l]} == sent;
        check(ok, ok ? "" : $sformatf(
              "lane %0d valid %b, start of frame %b at capture cycle %0d, header at %0d",
              l,
              rx_valid[l],
              rx_sof[l],
              longint'(cycle) - longint'(t0),
              longint'(live_from[l]) - longint'(t0)
              ));
        if (cycle >= t0 && cycle < t0 + longint'(SpyWords)) framed_words[l][int'(cycle-t0)] = sent;
      end
      @(posedge clk);
    end
  endtask

  // Memory words of the capture over the LUT bus: every word before a lane's header, the
  // header and the two words after it
  task automatic spy_frames_readback(input longint unsigned t0);
    for (int l = 0; l < int'(NumLanes); l++) begin
      longint unsigned last;
      last = live_from[l] > t0 ? live_from[l] - t0 + 2 : 2;
      if (last >= longint'(SpyWords)) last = longint'(SpyWords) - 1;
      for (int i = 0; i <= int'(last); i++) begin
        read_expect(LutSpy, 2 * (512 * l + i), framed_words[l][i][31:0], $sformatf(
                    "lane %0d word %0d of a capture after a playback", l, i));
        read_expect(LutSpy, 2 * (512 * l + i) + 1, 32'(framed_words[l][i][33:32]), $sformatf(
                    "lane %0d flags %0d of a capture after a playback", l, i));
      end
    end
  endtask

  // Captures that start while lanes still wait for their first header after a playback
  task automatic spy_capture_after_play_test();
    longint unsigned t0;

    // ARM written during a playback, with PLAY 0, so no hold follows. The orbit restarts after
    // crossing 32, so the capture starts at a launch three cycles after the playback.
    spy_ctrl_write_away(1'b0, 1'b1);
    fork
      begin
        spy_play_check(100, 1'b1, 1'b0);
        spy_capture(1'b0, 1'b1);
      end
      begin
        longint unsigned play_start;
        do @(posedge clk); while (!(launch && launch_ctx.xing == '0));
        play_start = cycle;
        do @(posedge clk); while (!(launch && launch_ctx.xing == XingW'(SpyDepth)));
        t0 = cycle + longint'(CyclesPerCrossing);
        frame_lanes(t0);
        @(negedge clk);
        xing = 0;
        spy_frames_check(play_start + longint'(SpyWords), t0);
      end
    join
    spy_frames_readback(t0);

    // ARM written in the hold after a playback, in the cycle of a crossing-0 launch and three
    // cycles before one. Each playback plays the capture before it.
    for (int lead = 0; lead <= 3; lead += 3) begin
      play_into_hold();
      do @(posedge clk); while (!(launch && launch_ctx.xing == XingW'(OrbitLen - 1)));
      t0 = cycle + longint'(CyclesPerCrossing);
      frame_lanes(t0);
      repeat (int'(CyclesPerCrossing) - lead) @(negedge clk);
      spy_ctrl_write(1'b1, 1'b0);
      fork
        spy_capture(1'b0, 1'b1);
        spy_frames_check(t0 - longint'(lead), t0);
      join
      spy_frames_readback(t0);
    end

    spy_ctrl_write_away(1'b0, 1'b1);
    spy_play_check();
    spy_release();
    framed = 1'b0;
  endtask

  // Servo reads and clears every word of every slice on consecutive cycles, each slice in an
  // order of its own, as soon as the last marked cell has been written
  task automatic servo_read_all(input bit compare, input string what);
    int unsigned first[NumSlices];

    while (cycle < servo_marked_until) @(negedge clk);
    foreach (first[s]) first[s] = $urandom_range(ServoChannels - 1);
    for (int i = 0; i < int'(ServoChannels) + 3; i++) begin
      if (i >= 3) begin
        for (int s = 0; s < int'(NumSlices); s++) begin
          int channel;
          servo_count_t expected;
          channel = (i - 3 + int'(first[s])) % int'(ServoChannels);
          expected.low = 12'(servo_low[s][channel]);
          expected.high = 12'(servo_high[s][channel]);
          if (compare) begin
            check(servo_count_out[s] == expected && !servo_count_bad[s], $sformatf(
                  "%s: slice %0d channel %0d read %h (bad %b), expected %h",
                  what,
                  s,
                  channel,
                  servo_count_out[s],
                  servo_count_bad[s],
                  expected
                  ));
          end
          servo_low[s][channel]  = 0;
          servo_high[s][channel] = 0;
        end
      end
      for (int s = 0; s < int'(NumSlices); s++) begin
        servo_count[s].read = i < int'(ServoChannels);
        servo_count[s].clear = 1'b0;
        servo_count[s].channel = ServoChannelW'(i + int'(first[s]));
      end
      @(negedge clk);
    end
  endtask

  task automatic servo_mark_crossings(input int unsigned crossings);
    int unsigned target;
    target = servo_marked_crossings + crossings;
    servo_marking = 1'b1;
    while (servo_marked_crossings < target) @(negedge clk);
    servo_marking = 1'b0;
  endtask

  bit servo_done;

  task automatic servo_test();
    servo_filter_t filters[$];
    int unsigned frozen_words;

    // The first pass clears old contents, so the second must read zero everywhere
    servo_filter = '{win: 12'd40, emin: 12'd100};
    servo_read_all(1'b0, "clearing pass");
    servo_read_all(1'b1, "after the clearing pass");

    // Filter edges, with the window at its extremes
    filters = '{
        '{win: 12'd40, emin: 12'd100},
        '{win: 12'd1, emin: 12'd0},
        '{win: 12'd4095, emin: 12'd4095},
        '{win: 12'($urandom_range(4095, 1)), emin: 12'($urandom())}
    };
    foreach (filters[f]) begin
      servo_filter = filters[f];
      servo_cells  = ServoEdges;
      servo_mark_crossings(60);
      servo_read_all(1'b1, $sformatf(
                     "window %0d, energy from %0d", servo_filter.win, servo_filter.emin));
    end

    // One half of two channels per slice reaches 4,095 and stays there
    servo_filter = '{win: 12'd64, emin: 12'd20};
    servo_cells  = ServoFreeze;
    servo_mark_crossings(1000);
    while (cycle < servo_marked_until) @(negedge clk);
    frozen_words = 0;
    for (int s = 0; s < int'(NumSlices); s++) begin
      for (int odd = 0; odd < 2; odd++) begin
        int channel;
        channel = 128 * odd + 8 * (s % 16) + (s / 2) % 8;
        if ((s % 2 == 0 ? servo_low[s][channel] : servo_high[s][channel]) == ServoCountMax) begin
          frozen_words++;
        end
      end
    end
    check(frozen_words == 2 * NumSlices, $sformatf(
          "%0d of %0d words frozen in the reference", frozen_words, 2 * NumSlices));
    servo_read_all(1'b1, "frozen words");

    foreach (servo_seen[c]) begin
      servo_seen_e seen;
      seen = servo_seen_e'(c);
      check(servo_seen[c] != 0, $sformatf("servo cells never reached case %s", seen.name()));
    end
    $display("tb_monitor: servo counts checked, %0d cells at a frozen word",
             servo_seen[SeenFrozenLow] + servo_seen[SeenFrozenHigh]);
    servo_done = 1'b1;
  endtask

  // Code of the specification: data bit i has the i-th column from 3 up that is not a power of
  // two, the five check bits sit above the field and the parity bit on top
  function automatic int spec_column(input int i);
    int value;
    int seen;
    value = 2;
    seen  = -1;
    while (seen < i) begin
      value++;
      if ((value & (value - 1)) != 0) seen++;
    end
    return value;
  endfunction

  function automatic logic [29:0] spec_code(input logic [23:0] data);
    logic [4:0] c;
    c = '0;
    for (int i = 0; i < 24; i++) if (data[i]) c ^= 5'(spec_column(i));
    return {^{c, data}, c, data};
  endfunction

  // 0 clean, 1 corrected, 2 uncorrectable, with the field as used
  function automatic int spec_decode(input logic [29:0] code, output logic [23:0] data);
    logic [4:0] s;
    bit odd;
    s = code[28:24];
    for (int i = 0; i < 24; i++) if (code[i]) s ^= 5'(spec_column(i));
    odd  = ^code;
    data = code[23:0];
    if (s == 0 && !odd) return 0;
    if (odd && (s & (s - 1)) == 0) return 1;
    for (int i = 0; i < 24; i++) begin
      if (odd && int'(s) == spec_column(i)) begin
        data[i] = ~data[i];
        return 1;
      end
    end
    return 2;
  endfunction

  // Reports, added up as they come
  typedef struct {
    upset_mem_e memory;
    int copy;
    int addr;
  } location_t;

  function automatic location_t loc(input upset_mem_e memory, input int copy, input int addr);
    location_t l;
    l.memory = memory;
    l.copy   = copy;
    l.addr   = addr;
    return l;
  endfunction

  int unsigned rep_corrected;
  int unsigned rep_uncorrectable;
  location_t rep_found[$];
  int unsigned upset_en_low;

  always @(negedge clk) begin
    if (rst_n) begin
      rep_corrected += 32'(upset.corrected);
      rep_uncorrectable += 32'(upset.uncorrectable);
      if (upset.found) rep_found.push_back(loc(upset.memory, int'(upset.copy), int'(upset.addr)));
      if (upset_en_low > 4) check(upset == '0, "report while upsets are not enabled");
      upset_en_low = upset_en ? 0 : upset_en_low + 1;
    end
  end

  // Backdoor to the RAM models: a copy of every word on request, bit flips at the next falling
  // edge, and a corrupter that flips one bit of a word whenever that word is clean
  typedef struct {
    bit valid;
    bit servo;
    int slice;
    int ram;
    int word;
    logic [29:0] mask;
  } flip_t;

  bit backdoor_peek;
  flip_t flip_req;
  flip_t corrupt;
  logic [29:0] hist_view[NumSlices][3][256];
  logic [29:0] count_view[NumSlices][256];

  function automatic bit flip_hits(input flip_t f, input bit servo, input int s, input int b,
                                   input int d);
    return f.valid && f.servo == servo && f.slice == s && f.ram == b && f.word / 64 == d;
  endfunction

  for (genvar s = 0; s < NumSlices; s++) begin : g_backdoor_slice
    for (genvar d = 0; d < 4; d++) begin : g_tile
      for (genvar b = 0; b < 3; b++) begin : g_bank
        always @(negedge clk) begin
          logic [23:0] unused_data;
          if (backdoor_peek) begin
            for (int i = 0; i < 64; i++) begin
              hist_view[s][b][64*d+i] = u_dut.u_hist.g_slice[s].u_slice.g_bank[b].u_bank.g_macro
                  .g_depth[d].g_width[0].u_macro.mem[i][29:0];
            end
          end
          if (flip_hits(flip_req, 1'b0, s, b, d)) begin
            u_dut.u_hist.g_slice[s].u_slice.g_bank[b].u_bank.g_macro.g_depth[d].g_width[0].u_macro
                .mem[flip_req.word%64][29:0] ^= flip_req.mask;
          end
          if (flip_hits(
                  corrupt, 1'b0, s, b, d
              ) && spec_decode(
                  u_dut.u_hist.g_slice[s].u_slice.g_bank[b].u_bank.g_macro.g_depth[d].g_width[0]
                      .u_macro.mem[corrupt.word%64][29:0],
                  unused_data
              ) == 0) begin
            u_dut.u_hist.g_slice[s].u_slice.g_bank[b].u_bank.g_macro.g_depth[d].g_width[0].u_macro
                .mem[corrupt.word%64][29:0] ^= corrupt.mask;
          end
        end
      end

      always @(negedge clk) begin
        if (backdoor_peek) begin
          for (int i = 0; i < 64; i++) begin
            count_view[s][64*d+i] = u_dut.u_hist.g_slice[s].u_slice.u_servo_count.u_counts.g_macro
                .g_depth[d].g_width[0].u_macro.mem[i][29:0];
          end
        end
        if (flip_hits(flip_req, 1'b1, s, 0, d)) begin
          u_dut.u_hist.g_slice[s].u_slice.u_servo_count.u_counts.g_macro.g_depth[d].g_width[0]
              .u_macro.mem[flip_req.word%64][29:0] ^= flip_req.mask;
        end
      end
    end
  end

  task automatic peek();
    @(posedge clk);
    backdoor_peek = 1'b1;
    @(negedge clk);
    #1;
    backdoor_peek = 1'b0;
  endtask

  task automatic flip(input bit servo, input int s, input int ram, input int word,
                      input logic [29:0] mask);
    @(posedge clk);
    flip_req.servo = servo;
    flip_req.slice = s;
    flip_req.ram   = ram;
    flip_req.word  = word;
    flip_req.mask  = mask;
    flip_req.valid = 1'b1;
    @(negedge clk);
    #1;
    flip_req.valid = 1'b0;
  endtask

  // Directed cells: bank 0 shifts by 0, so bin b takes the time b - 32
  function automatic corr_cell_t hist_cell(input int word);
    corr_cell_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.tower = {2'(word / 64), 2'b01};
    entry.energy = 12'd500;
    entry.tcorr = tcorr_t'(word % 64 - 32);
    return entry;
  endfunction

  function automatic corr_cell_t servo_cell_at(input int channel, input int t);
    corr_cell_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.lane_odd = 1'(channel / 128);
    entry.tower = 4'((channel / 8) % 16);
    entry.depth = 3'(channel % 8);
    entry.energy = 12'd500;
    entry.tcorr = tcorr_t'(t);
    return entry;
  endfunction

  // One cell per listed cycle into one slice, then time for the last to be written
  task automatic send_cells(input int s, input corr_cell_t cells[$], input int at[$],
                            input bit mark);
    longint unsigned base;
    @(negedge clk);
    base = cycle + 2;
    foreach (cells[k]) begin
      corr_item_t c;
      c.due = base + longint'(at[k]);
      c.start = 1'b0;
      c.ctx = '0;
      c.cells = '0;
      c.cells[s] = cells[k];
      c.marks = '0;
      c.marks[s] = mark;
      corr_items.push_back(c);
    end
    while (corr_items.size() != 0) @(negedge clk);
    repeat (12) @(negedge clk);
  endtask

  // The first cell slot of a crossing 0, which turns the bank roles
  task automatic rotate(input bit snap);
    corr_item_t c;
    @(negedge clk);
    c.due = cycle + 2;
    c.start = 1'b1;
    c.ctx = '0;
    c.ctx.first = 1'b1;
    c.ctx.snap = snap;
    c.cells = '0;
    c.marks = '0;
    corr_items.push_back(c);
    while (corr_items.size() != 0) @(negedge clk);
    repeat (300) @(negedge clk);
  endtask

  task automatic servo_read(input int s, input int channel, input bit clear,
                            output servo_count_t data, output logic bad);
    @(negedge clk);
    servo_count[s] = '{read: 1'b1, clear: clear, channel: ServoChannelW'(channel)};
    @(negedge clk);
    servo_count[s] = '0;
    repeat (2) @(negedge clk);
    data = servo_count_out[s];
    bad  = servo_count_bad[s];
    @(negedge clk);
    check(!servo_count_bad[s], "servo count flag longer than one cycle");
  endtask

  task automatic expect_reports(input int unsigned corrected, input int unsigned uncorrectable,
                                input location_t found[$], input string what);
    repeat (6) @(negedge clk);
    check(rep_corrected == corrected && rep_uncorrectable == uncorrectable, $sformatf(
          "%s: %0d corrected and %0d uncorrectable reported, expected %0d and %0d",
          what,
          rep_corrected,
          rep_uncorrectable,
          corrected,
          uncorrectable
          ));
    check(rep_found.size() == found.size(), $sformatf(
          "%s: %0d words found, expected %0d", what, rep_found.size(), found.size()));
    foreach (found[i]) begin
      if (i < rep_found.size()) begin
        check(
            rep_found[i].memory == found[i].memory && rep_found[i].copy == found[i].copy &&
                rep_found[i].addr == found[i].addr,
            $sformatf(
            "%s: found table %0d copy %0d address %0d, expected %0d %0d %0d",
            what,
            rep_found[i].memory,
            rep_found[i].copy,
            rep_found[i].addr,
            found[i].memory,
            found[i].copy,
            found[i].addr
            ));
      end
    end
    rep_corrected = 0;
    rep_uncorrectable = 0;
    rep_found.delete();
  endtask

  task automatic expect_word(input bit servo, input int s, input int ram, input int word,
                             input logic [23:0] value, input string what);
    logic [29:0] stored;
    peek();
    stored = servo ? count_view[s][word] : hist_view[s][ram][word];
    check(stored == spec_code(value), $sformatf(
          "%s: stored %h, expected the code word %h of %0d", what, stored, spec_code(value), value
          ));
  endtask

  // Slices, words and channels of the upset cases
  localparam int HistSlice = 4;
  localparam int NextSlice = 5;
  localparam int ServoSlice = 9;
  localparam int First = 64 * 1 + 10;
  localparam int Window = 64 * 2 + 40;
  localparam int Other = 64 * 2 + 41;
  localparam int Channel = 128 + 8 * 5 + 3;
  localparam int Clearing = 17;

  // Single and double upsets in histogram and servo count words, the forwarding window,
  // snapshot reads and memory initialization, with the block otherwise idle
  task automatic upset_test();
    logic [29:0] previous[3];
    int ram;
    int changed;
    location_t none[$];
    location_t found[$];
    corr_cell_t cells[$];
    int at[$];
    servo_count_t count;
    logic bad;
    logic [31:0] rdata;
    logic err;
    int ring;

    stop_launches = 1'b1;
    while (corr_items.size() != 0 || flag_items.size() != 0 || err_items.size() != 0) begin
      @(negedge clk);
    end
    repeat (300) @(negedge clk);
    upset_en = 1'b1;
    servo_filter = '{win: 12'd100, emin: 12'd0};
    repeat (8) @(negedge clk);
    expect_reports(0, 0, none, "idle");

    // A fresh live bank, and the RAM that holds it found by the first increment
    rotate(1'b0);
    peek();
    for (int b = 0; b < 3; b++) previous[b] = hist_view[HistSlice][b][First];
    cells = {hist_cell(First)};
    at = {0};
    send_cells(HistSlice, cells, at, 1'b0);
    peek();
    ram = -1;
    changed = 0;
    for (int b = 0; b < 3; b++) begin
      if (hist_view[HistSlice][b][First] != previous[b]) begin
        changed++;
        ram = b;
      end
    end
    check(changed == 1 && ram >= 0, $sformatf("%0d histogram RAMs changed by one cell", changed));
    if (ram < 0) ram = 0;
    expect_word(1'b0, HistSlice, ram, First, 1, "histogram word after one cell");
    expect_reports(0, 0, none, "clean increment");

    // Single upset in a data bit and in the parity bit: corrected and counted on
    flip(1'b0, HistSlice, ram, First, 30'h10);
    cells = {hist_cell(First)};
    at = {0};
    send_cells(HistSlice, cells, at, 1'b0);
    expect_word(1'b0, HistSlice, ram, First, 2, "histogram word after a corrected increment");
    expect_reports(1, 0, none, "single upset in a histogram word");
    flip(1'b0, HistSlice, ram, First, 30'h2000_0000);
    cells = {hist_cell(First)};
    at = {0};
    send_cells(HistSlice, cells, at, 1'b0);
    expect_word(1'b0, HistSlice, ram, First, 3, "histogram word after a parity upset");
    expect_reports(1, 0, none, "parity upset in a histogram word");

    // Double upset: the word restarts from zero before the increment
    flip(1'b0, HistSlice, ram, First, 30'h201);
    cells = {hist_cell(First)};
    at = {0};
    send_cells(HistSlice, cells, at, 1'b0);
    expect_word(1'b0, HistSlice, ram, First, 1, "histogram word restarted");
    found = {loc(MemHist, HistSlice, 256 * ram + First)};
    expect_reports(0, 1, found, "double upset in a histogram word");

    // The restart applies without UPSET_EN too, and is not reported
    upset_en = 1'b0;
    repeat (2) @(negedge clk);
    flip(1'b0, HistSlice, ram, First, 30'h0300_0000);
    cells = {hist_cell(First), hist_cell(First)};
    at = {0, 5};
    send_cells(HistSlice, cells, at, 1'b0);
    expect_word(1'b0, HistSlice, ram, First, 2, "histogram word restarted without UPSET_EN");
    expect_reports(0, 0, none, "double upset without UPSET_EN");
    upset_en = 1'b1;
    repeat (2) @(negedge clk);

    // Forwarding window. Every read of the word that the RAM serves sees one bad bit, and a
    // cell whose word a cell of the three cycles before it incremented uses no RAM word. Of
    // the cells at 0, 3, 7, 8 and 12 only those at 0, 7 and 12 use one. A cell of another
    // word sits in between.
    corrupt.valid = 1'b1;
    corrupt.servo = 1'b0;
    corrupt.slice = HistSlice;
    corrupt.ram = ram;
    corrupt.word = Window;
    corrupt.mask = 30'h4;
    cells = {
      hist_cell(Window),
      hist_cell(Other),
      hist_cell(Window),
      hist_cell(Window),
      hist_cell(Window),
      hist_cell(Window)
    };
    at = {0, 1, 3, 7, 8, 12};
    send_cells(HistSlice, cells, at, 1'b0);
    corrupt.valid = 1'b0;
    expect_reports(3, 0, none, "forwarding window");
    peek();
    begin
      logic [23:0] value;
      int verdict;
      verdict = spec_decode(hist_view[HistSlice][ram][Window], value);
      check(verdict == 1 && value == 5, $sformatf(
            "forwarded word holds %0d (verdict %0d), expected 5 with one bad bit", value, verdict));
    end
    flip(1'b0, HistSlice, ram, Window, 30'h4);
    expect_word(1'b0, HistSlice, ram, Window, 5, "forwarded word");
    expect_word(1'b0, HistSlice, ram, Other, 1, "word of the cell in between");

    // Cells in every cycle on one word never read it, so even a bad word is counted on
    flip(1'b0, HistSlice, ram, Window, 30'h0c0);
    cells = {hist_cell(Window), hist_cell(Window), hist_cell(Window), hist_cell(Window)};
    at = {0, 1, 2, 3};
    send_cells(HistSlice, cells, at, 1'b0);
    expect_word(1'b0, HistSlice, ram, Window, 4, "restart and three forwarded cells");
    found = {loc(MemHist, HistSlice, 256 * ram + Window)};
    expect_reports(0, 1, found, "forwarded cells after a restart");

    // Servo count word: cleared by a clearing read, then counted
    servo_read(ServoSlice, Channel, 1'b1, count, bad);
    cells = {servo_cell_at(Channel, 5), servo_cell_at(Channel, 7), servo_cell_at(Channel, 0)};
    at = {0, 1, 6};
    send_cells(ServoSlice, cells, at, 1'b1);
    expect_word(1'b1, ServoSlice, 0, Channel, {12'd3, 12'd0}, "servo count word");
    expect_reports(0, 0, none, "clean servo counts");

    flip(1'b1, ServoSlice, 0, Channel, 30'h4000);
    cells = {servo_cell_at(Channel, -3)};
    at = {0};
    send_cells(ServoSlice, cells, at, 1'b1);
    expect_word(1'b1, ServoSlice, 0, Channel, {12'd3, 12'd1}, "servo count after a correction");
    expect_reports(1, 0, none, "single upset in a servo count word");

    flip(1'b1, ServoSlice, 0, Channel, 30'h0800_0000);
    servo_read(ServoSlice, Channel, 1'b0, count, bad);
    check(count == '{high: 12'd3, low: 12'd1} && !bad, $sformatf(
          "pass read of a corrected word gave %h (bad %b)", count, bad));
    expect_word(1'b1, ServoSlice, 0, Channel, 0, "servo count after the pass read");
    expect_reports(1, 0, none, "pass read of a corrected word");

    cells = {servo_cell_at(Channel, 1), servo_cell_at(Channel, 2)};
    at = {0, 4};
    send_cells(ServoSlice, cells, at, 1'b1);
    flip(1'b1, ServoSlice, 0, Channel, 30'h0000_5000);
    cells = {servo_cell_at(Channel, -1)};
    at = {0};
    send_cells(ServoSlice, cells, at, 1'b1);
    expect_word(1'b1, ServoSlice, 0, Channel, {12'd0, 12'd1}, "servo count restarted");
    found = {loc(MemServoCount, ServoSlice, Channel)};
    expect_reports(0, 1, found, "double upset in a servo count word");

    flip(1'b1, ServoSlice, 0, Channel, 30'h0000_0003);
    servo_read(ServoSlice, Channel, 1'b0, count, bad);
    check(count == '0 && bad, $sformatf(
          "pass read of an uncorrectable word gave %h (bad %b)", count, bad));
    expect_reports(0, 1, found, "pass read of an uncorrectable word");

    flip(1'b1, ServoSlice, 0, Clearing, 30'h0000_0021);
    servo_read(ServoSlice, Clearing, 1'b1, count, bad);
    check(count == '0 && bad, $sformatf(
          "clearing read of an uncorrectable word gave %h (bad %b)", count, bad));
    expect_reports(0, 0, none, "clearing read of an uncorrectable word");
    expect_word(1'b1, ServoSlice, 0, Clearing, 0, "servo count after the clearing read");

    // Held snapshot: the three words of a ring are decoded and added
    rotate(1'b1);
    ring = 4 * (HistSlice / 3) + First / 64;
    read_expect(LutHist, 64 * ring + First % 64, 2, "snapshot word");
    expect_reports(0, 0, none, "clean snapshot read");
    flip(1'b0, HistSlice, ram, First, 30'h0040_0000);
    flip(1'b0, NextSlice, ram, First, 30'h1);
    read_expect(LutHist, 64 * ring + First % 64, 2, "snapshot word with two corrected words");
    expect_reports(2, 0, none, "snapshot read of corrected words");
    flip(1'b0, NextSlice, ram, Window, 30'h3);
    lut_access(1'b0, LutHist, 64 * (4 * (NextSlice / 3) + Window / 64) + Window % 64, '0, rdata,
               err);
    check(err && rdata == '0, $sformatf(
          "snapshot read of an uncorrectable word gave %0d (err %b)", rdata, err));
    found = {loc(MemHist, NextSlice, 256 * ram + Window)};
    expect_reports(0, 1, found, "snapshot read of an uncorrectable word");
    release_request = 1'b1;
    repeat (2) @(negedge clk);

    // Memory initialization: zero code words everywhere, whatever was there
    flip(1'b1, ServoSlice, 0, 200, 30'h3fff_ffff);
    flip(1'b0, 17, 2, 255, 30'h1234_5678);
    @(negedge clk);
    for (int k = 0; k < int'(MemInitWords); k++) begin
      mem_init = '{valid: 1'b1, addr: MemInitAddrW'(k)};
      @(negedge clk);
    end
    mem_init = '0;
    repeat (4) @(negedge clk);
    peek();
    begin
      int bad_words;
      bad_words = 0;
      for (int s = 0; s < int'(NumSlices); s++) begin
        for (int w = 0; w < 256; w++) begin
          for (int b = 0; b < 3; b++) if (hist_view[s][b][w] != '0) bad_words++;
          if (count_view[s][w] != '0) bad_words++;
        end
      end
      check(bad_words == 0, $sformatf("%0d words not zero after memory initialization", bad_words));
    end
    expect_reports(0, 0, none, "memory initialization");

    upset_en = 1'b0;
    $display("tb_monitor: upset cases checked at cycle %0d", cycle);
  endtask

  initial begin
    void'($urandom(Seed));
    cfg[0].hist_shift = 3'd0;
    cfg[1].hist_shift = 3'd3;
    orbit = -1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    fork
      servo_test();
    join_none

    // The first launch already takes a snapshot, of an orbit with nothing in it, and the next
    // one holds the first orbit, counted in a bank that had old contents
    snap_request = 1'b1;
    orbits[0] = '{default: 0};
    check_spy_sticky('0, "saved sticky bits after reset");
    for (int k = 0; k < int'(Snapshots); k++) begin
      @(negedge clk);
      while (!snap_pending) @(negedge clk);
      while (cycle < snap_ready_cycle) @(negedge clk);
      snap_pending = 1'b0;
      snap_held = 1'b1;
      if (snap_orbit < 0) begin
        orbit_t empty;
        empty = '{default: 0};
        check_snapshot(snap_orbit, empty, Quick);
      end else begin
        check_snapshot(snap_orbit, orbits[snap_orbit], k < 3 ? Full : Sampled);
      end
      $display("tb_monitor: snapshot of orbit %0d checked at cycle %0d", snap_orbit, cycle);

      // Release, and once a resync pause the launches for longer than an orbit
      release_request = 1'b1;
      @(negedge clk);
      snap_held = 1'b0;
      if (k == 2) begin
        stop_launches = 1'b1;
        repeat (700) @(negedge clk);
        xing = 0;
        stop_launches = 1'b0;
      end
      if (k != 0) repeat ($urandom_range(50, 900)) @(negedge clk);
      snap_request = 1'b1;
    end
    snap_request = 1'b0;
    check(hot_crossings != 0, "no crossing with every cell in one bin");
    check(vetoed_orbits != 0, "no snapshot held a vetoed jet");
    check(shape_orbits != 0, "no snapshot held a tau jet and a narrow delayed jet");

    spy_test();
    $display("tb_monitor: %0d playback words and %0d vertices replayed", play_checked,
             vtx_replayed);
    check(lane_resets == playbacks, $sformatf(
          "%0d lane resets for %0d playbacks", lane_resets, playbacks));

    while (!servo_done) @(negedge clk);
    upset_test();

    spy_start_test();
    spy_hold_test();
    spy_capture_after_play_test();
    check(lane_resets == playbacks, $sformatf(
          "%0d lane resets for %0d playbacks", lane_resets, playbacks));
    check(hold_cycles != 0 && hold_writes != 0, "no hold ended by a write");
    check(write_headers != 0, "no header in the cycle of a write that ended a hold");
    $display("tb_monitor: %0d hold cycles, %0d holds ended by a write", hold_cycles, hold_writes);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_monitor: %0d checks failed", failed);
    $finish;
  end

endmodule
