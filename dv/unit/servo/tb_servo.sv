// Calibration servo against a reference of the schedule, the ownership rules and the decision
module tb_servo;
  import tsk_pkg::*;
  import tsk_servo_pkg::*;

  localparam int unsigned OrbitLen = 32;
  localparam int unsigned SlotDelay = 33;
  localparam int unsigned FlightCycles = 160;
  localparam int unsigned FreeCycles = 2 * ServoChannels * ServoFreeSpacing;
  localparam int unsigned Channels = ServoChannels;
  localparam int unsigned Patterns = 12;
  localparam longint unsigned WatchdogCycles = 400_000;

  // Channels whose words read as uncorrectable while injection is on
  localparam int unsigned BadOffsetEvery = 11;
  localparam int unsigned BadOffsetAt = 3;
  localparam int unsigned BadCountEvery = 13;
  localparam int unsigned BadCountAt = 5;
  localparam servo_count_t BadCountWord = '{high: 12'd3000, low: 12'd17};

  // Three-copy registers: the 18 pass engines, then the controller and the step counts
  localparam int unsigned UpsetCtrl = NumSlices;
  localparam int unsigned UpsetTally = NumSlices + 1;
  localparam int unsigned UpsetTargets = NumSlices + 2;

  // Reference modes
  localparam int unsigned ModeIdle = 0;
  localparam int unsigned ModeClear = 1;
  localparam int unsigned ModeAccum = 2;
  localparam int unsigned ModePassOrbit = 3;
  localparam int unsigned ModeWait = 4;
  localparam int unsigned ModeAbandon = 5;
  localparam int unsigned ModeFree = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic stamp = 1'b0;
  logic stamp_first = 1'b0;
  logic stamp_sync = 1'b0;
  logic stamp_bank = 1'b0;
  logic synced = 1'b0;
  logic resync = 1'b0;
  logic drained = 1'b1;
  logic en = 1'b0;
  logic en_set = 1'b0;
  servo_cfg_t [1:0] cfg;
  logic spy_capturing = 1'b0;
  logic spy_playing = 1'b0;
  logic slot = 1'b0;
  logic [NumSlices-1:0][OffsetW-1:0] offset_rdata;
  logic [NumSlices-1:0] offset_bad = '0;
  servo_count_t [NumSlices-1:0] count_word;
  logic [NumSlices-1:0] count_bad = '0;

  servo_ctx_t rx_servo;
  logic giveback_change;
  logic unsynced_busy;
  servo_view_t view;
  logic step_done;
  servo_offset_req_t [NumSlices-1:0] offset_req;
  servo_filter_t filter;
  servo_count_req_t [NumSlices-1:0] count_req;
  logic tmr_err;

  tsk_servo u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .stamp_i          (stamp),
      .stamp_first_i    (stamp_first),
      .stamp_sync_i     (stamp_sync),
      .stamp_bank_i     (stamp_bank),
      .synced_i         (synced),
      .resync_i         (resync),
      .drained_i        (drained),
      .en_i             (en),
      .en_set_i         (en_set),
      .cfg_i            (cfg),
      .spy_capturing_i  (spy_capturing),
      .spy_playing_i    (spy_playing),
      .rx_servo_o       (rx_servo),
      .giveback_change_o(giveback_change),
      .unsynced_busy_o  (unsynced_busy),
      .view_o           (view),
      .step_done_o      (step_done),
      .slot_i           (slot),
      .offset_req_o     (offset_req),
      .offset_rdata_i   (offset_rdata),
      .offset_bad_i     (offset_bad),
      .filter_o         (filter),
      .count_req_o      (count_req),
      .count_i          (count_word),
      .count_bad_i      (count_bad),
      .tmr_err_o        (tmr_err)
  );

  int unsigned passed;
  int unsigned failed;
  longint cyc;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 40) $display("error: cycle %0d: %s", cyc, what);
    end
  endtask

  // Offset and count RAMs of the 18 slices
  int offset_mem[NumSlices][2][Channels];
  int low_mem[NumSlices][Channels];
  int high_mem[NumSlices][Channels];

  // Pass under way, as the reference sees it
  bit p_run;
  bit p_copy;
  bit p_free;
  bit p_active;
  int p_step;
  int p_dead;
  int p_min;
  bit p_seen[NumSlices][Channels];
  bit p_skipped[NumSlices][Channels];
  int p_reads[NumSlices];
  int p_writes[NumSlices];
  int p_skips[NumSlices];
  int p_next[NumSlices];
  int p_current[NumSlices];
  bit p_write_due[NumSlices];
  int p_new[NumSlices];
  longint p_last_access[NumSlices];
  bit p_last_skipped[NumSlices];
  longint p_free_start;
  int tally_up, tally_down, tally_low, tally_clamped;
  int seen_equal, seen_below, seen_at_min, seen_clamp_up, seen_clamp_down;
  bit inject_bad;
  int seen_bad_offset[2];
  int seen_bad_count[2];
  int seen_bad_count_min_zero;
  int seen_bad_clear;
  bit slot_last;
  bit fill_due;
  int clear_reads;

  // Decision rule of the specification
  task automatic decide(input int offset, input int low, input int high, input bit copy,
                        output int value, output bit up, output bit down, output bit below,
                        output bit clamped);
    int n, d, move;
    n = low + high;
    d = high - low;
    move = 0;
    below = n < p_min;
    if (n >= p_min && 256 * d > p_dead * n) move = p_step;
    if (n >= p_min && 256 * (-d) > p_dead * n) move = -p_step;
    if (copy) begin
      move  = 0;
      below = 1'b0;
    end
    value   = offset + move;
    clamped = 1'b0;
    if (value > 32767) begin
      value   = 32767;
      clamped = 1'b1;
    end
    if (value < -32768) begin
      value   = -32768;
      clamped = 1'b1;
    end
    up   = move > 0;
    down = move < 0;
    if (!copy) begin
      seen_equal += int'(n >= p_min && d != 0 && 256 * (d < 0 ? -d : d) == p_dead * n);
      seen_below += int'(n == p_min - 1 && d != 0);
      seen_at_min += int'(n == p_min && move != 0);
      seen_clamp_up += int'(clamped && up);
      seen_clamp_down += int'(clamped && down);
    end
  endtask

  // The RAMs answer in the tick of each cycle: an offset word and its flag two cycles after
  // its read, and a count word and its flag three cycles after
  logic [NumSlices-1:0][OffsetW-1:0] rdata_next, rdata_next2;
  logic [NumSlices-1:0] offset_bad_next, offset_bad_next2;
  servo_count_t [NumSlices-1:0] count_next, count_next2, count_next3;
  logic [NumSlices-1:0] count_bad_next, count_bad_next2, count_bad_next3;

  function automatic bit bad_offset_of(input int slice, input int channel);
    return inject_bad && (slice * Channels + channel) % BadOffsetEvery == BadOffsetAt;
  endfunction

  function automatic bit bad_count_of(input int slice, input int channel);
    return inject_bad && (slice * Channels + channel) % BadCountEvery == BadCountAt;
  endfunction

  task automatic ram_cycle();
    offset_rdata = rdata_next2;
    offset_bad = offset_bad_next2;
    rdata_next2 = rdata_next;
    offset_bad_next2 = offset_bad_next;
    offset_bad_next = '0;
    count_word = count_next3;
    count_bad = count_bad_next3;
    count_next3 = count_next2;
    count_bad_next3 = count_bad_next2;
    count_next2 = count_next;
    count_bad_next2 = count_bad_next;
    count_next = '0;
    count_bad_next = '0;
    for (int s = 0; s < NumSlices; s++) begin
      servo_offset_req_t req;
      servo_count_req_t  creq;
      req  = offset_req[s];
      creq = count_req[s];
      if (rst_n && req.en) begin
        check(p_run, $sformatf("slice %0d offset access outside a pass", s));
        if (p_free) begin
          // A write that an uncorrectable offset dropped leaves its strobe unused
          if (p_reads[s] + p_writes[s] > 0)
            check(cyc - p_last_access[s] == ServoFreeSpacing * (p_last_skipped[s] ? 2 : 1),
                  $sformatf(
                  "slice %0d free access %0d cycles after the last", s, cyc - p_last_access[s]));
          check(cyc > p_free_start && cyc < p_free_start + FreeCycles, $sformatf(
                "slice %0d free access outside the copy pass", s));
        end else begin
          check(slot_last, $sformatf("slice %0d offset access not after a slot strobe", s));
        end
        p_last_access[s]  = cyc;
        p_last_skipped[s] = !req.we && bad_offset_of(s, int'(req.channel));
        if (!req.we) begin
          int value, low, high;
          bit up, down, below, clamped, bad_offset, bad_count;
          check(
              req.bank == p_active && int'(req.channel) == p_next[s] && !p_seen[s][req.channel]
                && !p_write_due[s],
              $sformatf(
              "slice %0d read bank %0d channel %0d, expected bank %0d channel %0d",
              s,
              req.bank,
              req.channel,
              p_active,
              p_next[s]
              ));
          check(creq.read && creq.channel == req.channel, $sformatf(
                "slice %0d count read missing with offset read", s));
          p_seen[s][req.channel] = 1'b1;
          p_reads[s]++;
          p_current[s] = int'(req.channel);
          p_next[s]++;

          // An uncorrectable count word is taken as zero, and an uncorrectable active offset
          // leaves the other bank unwritten and moves nothing
          bad_offset = bad_offset_of(s, int'(req.channel));
          bad_count = bad_count_of(s, int'(req.channel));
          low = bad_count ? 0 : low_mem[s][req.channel];
          high = bad_count ? 0 : high_mem[s][req.channel];
          decide(offset_mem[s][req.bank][req.channel], low, high, p_copy, value, up, down, below,
                 clamped);
          if (bad_offset) begin
            up = 1'b0;
            down = 1'b0;
            clamped = 1'b0;
          end
          seen_bad_offset[p_copy] += int'(bad_offset);
          seen_bad_count[p_copy] += int'(bad_count);
          seen_bad_count_min_zero += int'(bad_count && !p_copy && p_min == 0);
          p_new[s] = value;
          p_write_due[s] = !bad_offset;
          if (bad_offset) begin
            p_skipped[s][req.channel] = 1'b1;
            p_skips[s]++;
          end
          if (!p_copy) begin
            tally_up += int'(up);
            tally_down += int'(down);
            tally_low += int'(below);
            tally_clamped += int'(clamped);
          end
          rdata_next[s] = OffsetW'(offset_mem[s][req.bank][req.channel]);
          if (bad_offset) rdata_next[s] = rdata_next[s] ^ 16'h4001;
          offset_bad_next[s] = bad_offset;
          count_bad_next[s]  = bad_count;
        end else begin
          check(
              p_write_due[s] && req.bank == !p_active && int'(req.channel) == p_current[s] &&
                $signed(
              req.wdata) == OffsetW'(p_new[s]), $sformatf(
              "slice %0d write bank %0d channel %0d data %0d, expected %0d %0d %0d",
              s,
              req.bank,
              req.channel,
              $signed(
                  req.wdata
              ),
              !p_active,
              p_current[s],
              p_new[s]
              ));
          offset_mem[s][req.bank][req.channel] = int'($signed(req.wdata));
          p_writes[s]++;
          p_write_due[s] = 1'b0;
        end
      end
      if (rst_n && creq.read) begin
        check(creq.clear == !(req.en && !req.we), $sformatf(
              "slice %0d count read marked clear %0d", s, creq.clear));
        if (!req.en) begin
          clear_reads++;
          count_bad_next[s] = bad_count_of(s, int'(creq.channel));
          seen_bad_clear += int'(count_bad_next[s]);
        end
        count_next[s] = '{
            high: ServoCountW'(high_mem[s][creq.channel]),
            low: ServoCountW'(low_mem[s][creq.channel])
        };
        if (count_bad_next[s]) count_next[s] = BadCountWord;
        low_mem[s][creq.channel]  = 0;
        high_mem[s][creq.channel] = 0;
      end
    end
  endtask

  // Upsets of one copy of a three-copy register, forced between two edges so that they last
  // one cycle
  bit upset_on;
  bit upset_due;
  bit upset_last;
  int upset_target;
  int upset_copy;
  int upset_bit;
  int upset_gap = 40;
  int upsets[UpsetTargets];

  task automatic plan_upset(input int target);
    int width;
    width = target < NumSlices ? $bits(servo_seq_t) :
        target == UpsetCtrl ? $bits(servo_keep_t) : $bits(servo_tally_t);
    upset_due = 1'b1;
    upset_target = target;
    upset_copy = $urandom_range(0, 2);
    upset_bit = $urandom_range(0, width - 1);
    upsets[target]++;
  endtask

  for (genvar s = 0; s < NumSlices; s++) begin : g_upset_pass
    servo_seq_t value;

    always @(negedge clk) begin
      #2;
      if (rst_n && upset_due && upset_target == s) begin
        value = u_dut.g_pass[s].u_pass.u_seq.copy_q[upset_copy] ^ (servo_seq_t'(1) << upset_bit);
        case (upset_copy)
          0: force u_dut.g_pass[s].u_pass.u_seq.copy_q[0] = value;
          1: force u_dut.g_pass[s].u_pass.u_seq.copy_q[1] = value;
          default: force u_dut.g_pass[s].u_pass.u_seq.copy_q[2] = value;
        endcase
        #2;
        case (upset_copy)
          0: release u_dut.g_pass[s].u_pass.u_seq.copy_q[0];
          1: release u_dut.g_pass[s].u_pass.u_seq.copy_q[1];
          default: release u_dut.g_pass[s].u_pass.u_seq.copy_q[2];
        endcase
      end
    end
  end

  servo_keep_t upset_keep;

  always @(negedge clk) begin
    #2;
    if (rst_n && upset_due && upset_target == UpsetCtrl) begin
      upset_keep = u_dut.u_ctrl.u_keep.copy_q[upset_copy] ^ (servo_keep_t'(1) << upset_bit);
      case (upset_copy)
        0: force u_dut.u_ctrl.u_keep.copy_q[0] = upset_keep;
        1: force u_dut.u_ctrl.u_keep.copy_q[1] = upset_keep;
        default: force u_dut.u_ctrl.u_keep.copy_q[2] = upset_keep;
      endcase
      #2;
      case (upset_copy)
        0: release u_dut.u_ctrl.u_keep.copy_q[0];
        1: release u_dut.u_ctrl.u_keep.copy_q[1];
        default: release u_dut.u_ctrl.u_keep.copy_q[2];
      endcase
    end
  end

  servo_tally_t upset_tally;

  always @(negedge clk) begin
    #2;
    if (rst_n && upset_due && upset_target == UpsetTally) begin
      upset_tally = u_dut.u_tally.copy_q[upset_copy] ^ (servo_tally_t'(1) << upset_bit);
      case (upset_copy)
        0: force u_dut.u_tally.copy_q[0] = upset_tally;
        1: force u_dut.u_tally.copy_q[1] = upset_tally;
        default: force u_dut.u_tally.copy_q[2] = upset_tally;
      endcase
      #2;
      case (upset_copy)
        0: release u_dut.u_tally.copy_q[0];
        1: release u_dut.u_tally.copy_q[1];
        default: release u_dut.u_tally.copy_q[2];
      endcase
    end
  end

  // Timer of the block, as the servo sees it
  bit t_synced;
  int t_sub;
  int t_xing;
  longint launch;
  bit cfg_bank;
  bit commit_armed;
  longint last_stamp;
  bit want_sync;
  longint slot_due[$];
  longint rx_due[$];
  servo_ctx_t rx_bits[$];

  // Requests of the scenario for the next cycle
  bit req_en_write;
  bit req_en_value;
  bit req_resync;

  // Inputs that follow from this cycle and change at the next one
  bit en_next;
  bit synced_next;
  bit drained_next = 1'b1;

  // Reference state
  bit r_owned, r_obank, r_frozen, r_release, r_copy, r_pass_ran, r_pass_done;
  int r_mode;
  longint r_pass_base;
  int r_orbit;
  servo_cfg_t r_cfg;
  longint r_steps;
  int r_up, r_down, r_low, r_clamped;
  bit capturing_last, playing_last;
  longint step_launches[$];
  longint swap_launches[$];
  int giveback_changes;
  int giveback_same;

  task automatic fill_counts();
    for (int s = 0; s < NumSlices; s++)
      for (int c = 0; c < Channels; c++) begin
        int min;
        min = int'(r_cfg.min_count);
        case ((s * Channels + c) % Patterns)
          0: begin  // 256·D equal to SERVO_DEAD·N when SERVO_DEAD is 32
            low_mem[s][c]  = 35;
            high_mem[s][c] = 45;
          end
          1: begin
            low_mem[s][c]  = 45;
            high_mem[s][c] = 35;
          end
          2: begin
            low_mem[s][c]  = 0;
            high_mem[s][c] = min > 0 ? min - 1 : 0;
          end
          3: begin
            low_mem[s][c]  = 0;
            high_mem[s][c] = min;
          end
          4: begin
            low_mem[s][c]  = min;
            high_mem[s][c] = 0;
          end
          5: begin
            low_mem[s][c]  = 50;
            high_mem[s][c] = 50;
          end
          6: begin
            low_mem[s][c]  = 0;
            high_mem[s][c] = 0;
          end
          7: begin
            low_mem[s][c]  = 4095;
            high_mem[s][c] = 10;
          end
          8: begin
            low_mem[s][c]  = 0;
            high_mem[s][c] = 4095;
          end
          default: begin
            low_mem[s][c]  = $urandom_range(0, 300);
            high_mem[s][c] = $urandom_range(0, 300);
          end
        endcase
      end
  endtask

  // Offsets with both clamp edges on the channels that move up or down
  task automatic fill_offsets();
    for (int s = 0; s < NumSlices; s++)
      for (int b = 0; b < 2; b++)
        for (int c = 0; c < Channels; c++) begin
          int kind;
          kind = (s * Channels + c) % Patterns;
          offset_mem[s][b][c] = $urandom_range(0, 20000) - 10000;
          if ((c / Patterns) % 2 == 1 && (kind == 3 || kind == 8))
            offset_mem[s][b][c] = s % 2 ? 32767 : 32700;
          if ((c / Patterns) % 2 == 1 && (kind == 4 || kind == 7))
            offset_mem[s][b][c] = s % 2 ? -32768 : -32600;
        end
  endtask

  function automatic bit counts_clear();
    for (int s = 0; s < NumSlices; s++)
    for (int c = 0; c < Channels; c++) if (low_mem[s][c] != 0 || high_mem[s][c] != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic pass_begin(input bit copy, input bit free);
    p_run = 1'b1;
    p_copy = copy;
    p_free = free;
    p_active = r_obank;
    p_step = int'(r_cfg.step);
    p_dead = int'(r_cfg.dead);
    p_min = int'(r_cfg.min_count);
    if (!copy) begin
      tally_up = 0;
      tally_down = 0;
      tally_low = 0;
      tally_clamped = 0;
    end
    for (int s = 0; s < NumSlices; s++) begin
      p_reads[s] = 0;
      p_writes[s] = 0;
      p_skips[s] = 0;
      p_next[s] = 0;
      p_write_due[s] = 1'b0;
      for (int c = 0; c < Channels; c++) begin
        p_seen[s][c] = 1'b0;
        p_skipped[s][c] = 1'b0;
      end
    end
  endtask

  task automatic pass_finish();
    bit whole;
    whole = 1'b1;
    for (int s = 0; s < NumSlices; s++)
      if (p_reads[s] != Channels || p_writes[s] + p_skips[s] != Channels || p_write_due[s])
        whole = 1'b0;
    check(whole, "a pass did not read every channel once and write every good one once");
    if (p_copy) begin
      bit same;
      same = 1'b1;
      for (int s = 0; s < NumSlices; s++)
      for (int c = 0; c < Channels; c++)
      if (!p_skipped[s][c] && offset_mem[s][0][c] != offset_mem[s][1][c]) same = 1'b0;
      check(same, "the copy pass left the two offset banks different");
    end
    check(counts_clear(), "a pass left counts behind");
    p_run = 1'b0;
  endtask

  task automatic start_step();
    r_mode  = ModeAccum;
    r_orbit = 0;
    r_cfg   = cfg[stamp_bank];
    check(counts_clear(), "counts not clear at the start of a step");
    step_launches.push_back(launch);
    fill_due = 1'b1;
  endtask

  task automatic start_pass_orbit(input bit copy);
    r_mode = ModePassOrbit;
    r_copy = copy;
    r_pass_ran = 1'b0;
    r_pass_done = 1'b0;
    r_pass_base = launch;
    if (copy) fill_due = 1'b1;
  endtask

  task automatic give_back();
    giveback_changes += int'(r_obank != stamp_bank);
    giveback_same += int'(r_obank == stamp_bank);
    r_mode = ModeIdle;
    r_owned = 1'b0;
    r_obank = stamp_bank;
    r_frozen = 1'b0;
    r_release = 1'b0;
    r_copy = 1'b0;
  endtask

  // One cycle: drive the timer, apply the stamp to the reference, compare, apply the rest
  always @(negedge clk) begin : cycle_step
    bit released, boundary, exp_mark, exp_pass, exp_swap, exp_giveback_change, exp_busy, exp_frozen;
    bit free_start, owned_before;
    servo_phase_e exp_phase;
    logic [3:0] exp_orbit;
    longint m;

    if (rst_n) begin
      en = en_next;
      synced = synced_next;
      drained = drained_next;
      en_set = 1'b0;
      resync = 1'b0;
      stamp = 1'b0;
      stamp_first = 1'b0;
      stamp_sync = 1'b0;
      if (req_en_write) begin
        en_set = req_en_value;
      end
      if (req_resync) resync = 1'b1;

      if (t_synced && t_sub == 0) begin
        stamp = 1'b1;
        stamp_first = t_xing == 0;
        if (stamp_first && commit_armed) begin
          cfg_bank = !cfg_bank;
          commit_armed = 1'b0;
        end
      end else if (!t_synced && want_sync && drained && !unsynced_busy) begin
        stamp = 1'b1;
        stamp_first = 1'b1;
        stamp_sync = 1'b1;
        if (commit_armed) begin
          cfg_bank = !cfg_bank;
          commit_armed = 1'b0;
        end
      end
      stamp_bank = cfg_bank;
      slot = slot_due.size() > 0 && slot_due[0] == cyc;
      if (slot) void'(slot_due.pop_front());
      #1;
      ram_cycle();

      // Stamp
      owned_before = r_owned;
      released = r_release || !en;
      boundary = stamp && (stamp_first || stamp_sync);
      exp_swap = 1'b0;
      exp_giveback_change = 1'b0;
      if (stamp) begin
        if (!r_owned) r_obank = stamp_bank;
        if (r_mode == ModePassOrbit) begin
          m = launch - r_pass_base;
          if (m == ServoPassFirst) begin
            if (r_copy || !released) begin
              r_pass_ran = 1'b1;
              pass_begin(r_copy, 1'b0);
            end else begin
              r_mode = ModeWait;
              r_pass_done = 1'b0;
            end
          end
          if (r_pass_ran && m == ServoPassEnd) begin
            r_mode = ModeWait;
            r_pass_done = 1'b1;
            pass_finish();
          end
        end
        exp_pass = r_mode == ModePassOrbit && r_pass_ran &&
            launch - r_pass_base <= ServoPassFirst + ServoPassSlots - 1;
        if (boundary) begin
          unique case (r_mode)
            ModeIdle:
            if (en) begin
              r_owned = 1'b1;
              r_mode  = ModeClear;
            end
            ModeClear:
            if (released) start_pass_orbit(1'b1);
            else start_step();
            ModeAccum:
            if (released) start_pass_orbit(1'b1);
            else if (r_orbit == int'(r_cfg.orbits) - 1) start_pass_orbit(1'b0);
            else r_orbit++;
            ModeWait:
            if (r_copy) begin
              exp_giveback_change = r_obank != stamp_bank;
              give_back();
            end else if (r_pass_done && !r_frozen) begin
              exp_swap = 1'b1;
              r_obank  = !r_obank;
              r_steps++;
              r_up = tally_up;
              r_down = tally_down;
              r_low = tally_low;
              r_clamped = tally_clamped;
              if (released) start_pass_orbit(1'b1);
              else start_step();
            end else if (r_pass_done) begin
              if (released) start_pass_orbit(1'b1);
            end else begin
              start_pass_orbit(1'b1);
            end
            ModeAbandon: r_mode = ModeClear;
            default: ;
          endcase
        end
        exp_mark = r_mode == ModeAccum && !released;
        if (stamp_sync) rx_due.push_back(cyc + XchgDelay);
        else rx_due.push_back(cyc + XchgDelay + 1);
        rx_bits.push_back('{obank: r_obank, mark: exp_mark, pass: exp_pass});
        if (exp_pass) slot_due.push_back(cyc + SlotDelay);
      end

      // View with the stamp applied
      released   = r_release || !en;
      free_start = r_mode == ModeAbandon && released && drained && !t_synced;
      unique case (r_mode)
        ModeIdle: exp_phase = ServoIdle;
        ModeClear: exp_phase = released ? ServoWaiting : ServoClearing;
        ModeAccum: exp_phase = released ? ServoWaiting : ServoAccumulating;
        ModePassOrbit:
        exp_phase = r_pass_ran ? ServoPass : (r_copy || released ? ServoWaiting : ServoAccumulating);
        ModeWait: exp_phase = ServoWaiting;
        ModeAbandon: exp_phase = free_start ? ServoPass : ServoAbandoned;
        default: exp_phase = ServoPass;
      endcase
      exp_orbit  = exp_phase == ServoAccumulating ? 4'(r_orbit) : 4'd0;
      exp_busy   = (r_mode == ModeAbandon && released) || r_mode == ModeFree;

      // Offset accesses count as owned from the acquisition's launch through the give-back's
      // The view shows the end of a freeze in the cycle in which the playback ends
      exp_frozen = r_frozen && !(!spy_playing && playing_last);

      check(view.locked == (owned_before || r_owned), $sformatf(
            "view locked %0d, expected %0d", view.locked, owned_before || r_owned));
      check(
          view.owned == r_owned && view.obank == r_obank && view.frozen == exp_frozen &&
                view.release_run == (r_owned && released) && view.phase == exp_phase &&
                view.orbit == exp_orbit && view.pass_busy == (exp_phase == ServoPass),
          $sformatf(
          "view owned %0d obank %0d frozen %0d release %0d phase %0d orbit %0d busy %0d, expected %0d %0d %0d %0d %0d %0d",
          view.owned,
          view.obank,
          view.frozen,
          view.release_run,
          view.phase,
          view.orbit,
          view.pass_busy,
          r_owned,
          r_obank,
          exp_frozen,
          r_owned && released,
          exp_phase,
          exp_orbit
          ));
      check(
          view.steps == 32'(r_steps) && view.up == ServoStatW'(r_up) &&
                view.down == ServoStatW'(r_down) && view.low == ServoStatW'(r_low) &&
                view.clamped == ServoStatW'(r_clamped),
          $sformatf(
          "step counts %0d %0d %0d %0d %0d, expected %0d %0d %0d %0d %0d",
          view.steps,
          view.up,
          view.down,
          view.low,
          view.clamped,
          r_steps,
          r_up,
          r_down,
          r_low,
          r_clamped
          ));
      check(
          step_done == exp_swap && giveback_change == exp_giveback_change &&
                unsynced_busy == exp_busy,
          $sformatf(
          "step done %0d give-back change %0d busy %0d, expected %0d %0d %0d",
          step_done,
          giveback_change,
          unsynced_busy,
          exp_swap,
          exp_giveback_change,
          exp_busy
          ));
      if (step_done) swap_launches.push_back(launch);
      if (!stamp && (r_mode == ModeAccum || r_mode == ModePassOrbit))
        check(filter.win == r_cfg.win && filter.emin == r_cfg.emin, "filter not the step's");

      // A vote error shows in the cycle after an upset, and never without one. Upsets come one
      // at a time, at most one cycle in two.
      check(tmr_err == upset_due, $sformatf("vote error %0d, expected %0d", tmr_err, upset_due));
      upset_last = upset_due;
      upset_due  = 1'b0;
      if (upset_on && !upset_last) begin
        if (boundary) plan_upset(UpsetCtrl);
        else if (slot && $urandom_range(0, 3) == 0) plan_upset($urandom_range(0, NumSlices - 1));
        else if (--upset_gap == 0) begin
          plan_upset($urandom_range(0, UpsetTargets - 1));
          upset_gap = $urandom_range(10, 80);
        end
      end

      if (rx_due.size() > 0 && rx_due[0] == cyc) begin
        servo_ctx_t bits;
        void'(rx_due.pop_front());
        bits = rx_bits.pop_front();
        check(rx_servo == bits, $sformatf("launch bits %b, expected %b", rx_servo, bits));
      end

      // Events after the stamp
      if (resync && r_owned && r_mode != ModeAbandon && r_mode != ModeFree) begin
        r_mode = ModeAbandon;
        r_copy = 1'b0;
        p_run  = 1'b0;
      end
      if (r_owned && !en) r_release = 1'b1;
      if (free_start) begin
        r_mode = ModeFree;
        r_copy = 1'b1;
        p_free_start = cyc;
        fill_due = 1'b1;
        pass_begin(1'b1, 1'b1);
      end else if (r_mode == ModeFree && cyc == p_free_start + FreeCycles - 1) begin
        pass_finish();
        give_back();
      end
      if (spy_capturing && !capturing_last && r_owned) r_frozen = 1'b1;
      if (en_set || (!spy_playing && playing_last)) r_frozen = 1'b0;
      capturing_last = spy_capturing;
      playing_last   = spy_playing;

      if (fill_due) fill_counts();
      fill_due = 1'b0;

      // Timer and requests move on
      if (stamp) begin
        launch++;
        last_stamp = cyc;
        if (stamp_sync) begin
          t_synced = 1'b1;
          t_sub = 0;
          t_xing = 0;
          want_sync = 1'b0;
        end
      end
      if (t_synced) begin
        t_sub = (t_sub + 1) % CyclesPerCrossing;
        if (t_sub == 0) t_xing = (t_xing + 1) % OrbitLen;
      end
      if (resync) t_synced = 1'b0;
      if (req_en_write) en_next = req_en_value;
      req_en_write = 1'b0;
      req_resync = 1'b0;
      slot_last = slot;
      synced_next = t_synced;
      drained_next = !t_synced && cyc + 1 - last_stamp >= FlightCycles;
      cyc++;
      if (cyc > WatchdogCycles) begin
        $display("tb_servo: %0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "tb_servo: watchdog");
      end
    end
  end

  // The scenario changes its inputs just after an edge, never at it
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) tick();
  endtask

  task automatic write_en(input bit value);
    req_en_write = 1'b1;
    req_en_value = value;
    tick();
  endtask

  task automatic request_resync();
    req_resync = 1'b1;
    tick();
  endtask

  task automatic sync_block();
    want_sync = 1'b1;
    while (!t_synced) tick();
  endtask

  // Until the launch of crossing 0 has just been made
  task automatic to_boundary();
    do tick(); while (!(stamp && stamp_first));
  endtask

  task automatic to_mode(input int mode);
    while (r_mode != mode) tick();
  endtask

  task automatic to_pass_launch(input int m);
    while (!(r_mode == ModePassOrbit && r_pass_ran && launch - r_pass_base >= m)) tick();
  endtask

  function automatic servo_cfg_t make_cfg(input int orbits, input int win, input int emin,
                                          input int step, input int dead, input int min);
    return
    '{
        orbits: ServoOrbitsW'(orbits),
        win: ServoWinW'(win),
        emin: ServoEMinW'(emin),
        step: ServoStepW'(step),
        dead: ServoDeadW'(dead),
        min_count: ServoMinW'(min)
    }
    ;
  endfunction

  initial begin
    longint acquired;
    longint first_step, second_step;
    int changes_before;
    longint released_at;
    int swaps_before;

    cfg[0] = make_cfg(1, 64, 0, 255, 32, 20);
    cfg[1] = make_cfg(16, 200, 30, 4, 0, 1);
    r_mode = ModeIdle;
    last_stamp = -longint'(FlightCycles);
    fill_offsets();
    for (int s = 0; s < NumSlices; s++)
    for (int c = 0; c < Channels; c++) begin
      low_mem[s][c]  = 7;
      high_mem[s][c] = 9;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    upset_on = 1'b1;

    // Unowned, the offset bank follows the configuration bank through commits
    sync_block();
    run(OrbitLen * CyclesPerCrossing);
    commit_armed = 1'b1;
    to_boundary();
    run(OrbitLen * CyclesPerCrossing);
    commit_armed = 1'b1;
    to_boundary();
    run(50);

    // Acquisition, a K = 1 step, then a K = 16 step after a commit
    write_en(1'b1);
    to_boundary();
    acquired = launch - 1;
    check(r_owned && view.owned, "acquisition at the boundary after the write");
    to_mode(ModeAccum);
    commit_armed = 1'b1;
    to_boundary();
    while (step_launches.size() < 2) tick();
    commit_armed = 1'b1;
    while (swap_launches.size() < 2) tick();
    first_step  = step_launches[0];
    second_step = step_launches[1];
    check(first_step == acquired + OrbitLen, "first step one orbit after the acquisition");
    check(swap_launches[0] == first_step + OrbitLen * (1 + 17), $sformatf(
          "K = 1 swap at launch %0d, expected %0d", swap_launches[0], first_step + OrbitLen * 18));
    check(second_step == swap_launches[0], "the next step starts at the swap");
    check(swap_launches[1] == second_step + OrbitLen * (16 + 17), $sformatf(
          "K = 16 swap at launch %0d, expected %0d", swap_launches[1], second_step + OrbitLen * 33
          ));
    check(step_launches.size() == 3 && r_cfg.orbits == 1, "K = 1 again after the commit");

    // Uncorrectable offsets and count words from here on, in passes and copy passes
    inject_bad = 1'b1;

    // Freeze by a capture in accumulation, held past the pass, ended by the playback's end
    to_boundary();
    run(2);
    spy_capturing = 1'b1;
    run(360);
    spy_capturing = 1'b0;
    check(r_frozen && view.frozen, "frozen by the capture");
    to_mode(ModeWait);
    to_boundary();
    to_boundary();
    check(r_mode == ModeWait && r_frozen, "the swap waits while frozen");
    spy_playing = 1'b1;
    run(400);
    spy_playing = 1'b0;
    run(2);
    check(!view.frozen, "the freeze ends with the playback");
    to_boundary();
    check(r_mode == ModeAccum, "the waiting swap happens at the next boundary");

    // Freeze ended by an EN = 1 write
    run(30);
    spy_capturing = 1'b1;
    run(40);
    spy_capturing = 1'b0;
    run(20);
    check(view.frozen, "frozen again");
    write_en(1'b1);
    run(2);
    check(!view.frozen, "the freeze ends with EN = 1");

    // Release in accumulation, copy pass and give-back
    to_mode(ModeAccum);
    run(100);
    write_en(1'b0);
    to_mode(ModeIdle);
    changes_before = giveback_changes;
    run(200);
    if (cfg_bank) begin
      commit_armed = 1'b1;
      to_boundary();
    end

    // Acquire again, release in a pass, and give back to the other relation of the banks
    write_en(1'b1);
    to_mode(ModeAccum);
    to_pass_launch(100);
    write_en(1'b0);
    to_mode(ModeWait);
    to_mode(ModePassOrbit);
    check(r_copy && r_steps > 0, "the copy pass follows the swap");
    to_mode(ModeWait);
    if ((changes_before > 0) == (r_obank != cfg_bank)) commit_armed = 1'b1;
    to_mode(ModeIdle);
    check(giveback_changes > 0 && giveback_same > 0, "give-backs with and without a change");
    run(100);
    if (cfg_bank) begin
      commit_armed = 1'b1;
      to_boundary();
    end

    // EN = 1 again while a release is under way: given back first, then taken again
    write_en(1'b1);
    to_mode(ModeAccum);
    run(50);
    write_en(1'b0);
    run(30);
    write_en(1'b1);
    to_mode(ModeIdle);
    to_mode(ModeClear);
    check(r_owned, "taken again after the give-back");

    // Resync in accumulation, with EN = 1
    to_mode(ModeAccum);
    run(500);
    request_resync();
    run(5);
    check(view.phase == ServoAbandoned, "abandoned after the resync");
    sync_block();
    check(r_mode == ModeClear && r_owned, "clearing orbit after the synchronization");

    // Resync in a pass, with EN = 1
    to_pass_launch(200);
    request_resync();
    sync_block();
    to_mode(ModeAccum);

    // Release while unsynchronized, before the last frame is out
    request_resync();
    run(10);
    write_en(1'b0);
    to_mode(ModeFree);
    check(p_free_start == last_stamp + FlightCycles, "copy pass starts when the last frame is out");
    to_mode(ModeIdle);
    run(20);

    // Release while unsynchronized, after the last frame is out
    sync_block();
    write_en(1'b1);
    to_mode(ModeAccum);
    request_resync();
    run(FlightCycles + 40);
    released_at = cyc;
    write_en(1'b0);
    to_mode(ModeFree);
    check(p_free_start == released_at + 1, "copy pass starts in the cycle after the release");
    to_mode(ModeIdle);
    run(20);

    // Reset in a pass keeps the tables and clears the rest
    sync_block();
    write_en(1'b1);
    to_pass_launch(150);
    rst_n = 1'b0;
    upset_due = 1'b0;
    tick();
    check(view == '0 && !unsynced_busy && rx_servo == '0 && !tmr_err,
          "reset clears the servo state");
    rst_n = 1'b1;
    t_synced = 1'b0;
    en_next = 1'b0;
    slot_due.delete();
    rx_due.delete();
    rx_bits.delete();
    r_mode = ModeIdle;
    r_owned = 1'b0;
    r_obank = 1'b0;
    r_frozen = 1'b0;
    r_release = 1'b0;
    r_copy = 1'b0;
    r_steps = 0;
    r_up = 0;
    r_down = 0;
    r_low = 0;
    r_clamped = 0;
    p_run = 1'b0;
    check(!counts_clear(), "counts kept over the reset");
    clear_reads = 0;
    sync_block();
    write_en(1'b1);
    to_mode(ModeAccum);
    check(clear_reads == NumSlices * Channels, "the clearing orbit reads every count once");
    run(100);

    // SERVO_MIN of 0, where only the zero taken for an uncorrectable count word keeps its
    // channel from moving
    cfg[cfg_bank].min_count = '0;
    swaps_before = swap_launches.size();
    while (swap_launches.size() < swaps_before + 2) tick();

    check(
        seen_equal > 0 && seen_below > 0 && seen_at_min > 0 && seen_clamp_up > 0 &&
              seen_clamp_down > 0,
        $sformatf(
        "decision cases seen: equal %0d, below %0d, at SERVO_MIN %0d, clamps %0d %0d",
        seen_equal,
        seen_below,
        seen_at_min,
        seen_clamp_up,
        seen_clamp_down
        ));
    check(
        seen_bad_offset[0] > 0 && seen_bad_count[0] > 0 && seen_bad_offset[1] > 0 &&
              seen_bad_count[1] > 0 && seen_bad_clear > 0 && seen_bad_count_min_zero > 0,
        $sformatf(
        "uncorrectable words seen: offsets %0d, counts %0d (%0d at SERVO_MIN 0) in passes, %0d, %0d in copy passes, %0d in clearing orbits",
        seen_bad_offset[0],
        seen_bad_count[0],
        seen_bad_count_min_zero,
        seen_bad_offset[1],
        seen_bad_count[1],
        seen_bad_clear
        ));
    for (int t = 0; t < UpsetTargets; t++)
    check(upsets[t] > 0, $sformatf("no upset of three-copy register %0d", t));
    $display("tb_servo: %0d upsets, first register %0d, controller %0d, step counts %0d",
             upsets.sum(), upsets[0], upsets[UpsetCtrl], upsets[UpsetTally]);
    $display("tb_servo: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_servo: %0d checks failed", failed);
    $finish;
  end

endmodule
