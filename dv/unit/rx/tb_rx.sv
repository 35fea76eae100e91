// Lane receiver against a frame-level reference model
module tb_rx;
  import tsk_pkg::*;

  // Receiver schedule in cycles after a launch, as the receiver documents it
  localparam int ReadoutCycle = 19;
  localparam int OutputCycle = 20;
  localparam int VtxDoneCycle = 11;
  localparam int SaveCycle = ReadoutCycle - 1;

  localparam int MaxCycles = 20000;
  localparam int MaxCrossings = 1800;
  localparam int Watchdog = MaxCycles + 200;
  localparam int Seed = 1;
  localparam int MinGap = 251;
  localparam int MaxReports = 30;
  localparam int Words = WordsPerFrame;
  localparam int LastSlotPhase = CyclesPerCrossing - 1;
  localparam int OrbitLens[4] = '{32, 33, 34, 100};

  // Frame plans of one lane and crossing
  typedef enum int {
    KindGood,
    KindPause,
    KindCrc,
    KindCount,
    KindShort,
    KindLong,
    KindXing,
    KindLate9,
    KindLate10,
    KindLate11,
    KindMissing,
    KindSlow,
    KindSkewDown
  } kind_e;

  // Expectations that the plan puts on the reference
  typedef enum int {
    ExpectErr,
    ExpectGood,
    ExpectMasked,
    ExpectUsed
  } expect_e;

  typedef struct {
    int n;
    int lane;
    expect_e what;
    int kind;
  } intent_t;

  typedef struct {
    int k;
    int lane;
    kind_e kind;
  } directed_t;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // Device under test
  logic rst_n;
  logic [NumLanes-1:0] lane_valid;
  logic [NumLanes-1:0] lane_sof;
  logic [NumLanes-1:0][31:0] lane_data;
  logic lane_reset;
  logic vtx_valid;
  logic [XingW-1:0] vtx_crossing;
  logic [ZW-1:0] vtx_z;
  logic vtx_t_valid;
  vtx_time_t vtx_t;
  logic launch_pulse;
  ctx_t ctx;
  servo_ctx_t servo;
  cfg_t [1:0] cfg;
  logic [RecoverW-1:0] recover_count;
  health_t health;
  logic health_save;
  logic health_load;
  health_t health_restore;
  lane_mask_t lane_sticky;
  logic lane_bad;
  logic vtx_done;
  logic vtx_taken;
  logic [ZW-1:0] vtx_taken_z;
  logic vtx_taken_t_valid;
  vtx_time_t vtx_taken_t;
  slice_cell_t [NumSlices-1:0] cells;
  logic cell_start;
  ctx_t cell_ctx;
  servo_ctx_t cell_servo;
  event_time_t event_time;
  logic et_valid;
  logic [2:0] et_group;
  et_rows_t et_rows;
  ctx_t et_ctx;
  logic err_valid;
  ctx_t err_ctx;
  lane_err_t [NumLanes-1:0] err;

  tsk_rx u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .lane_valid_i       (lane_valid),
      .lane_sof_i         (lane_sof),
      .lane_data_i        (lane_data),
      .lane_reset_i       (lane_reset),
      .vtx_valid_i        (vtx_valid),
      .vtx_crossing_i     (vtx_crossing),
      .vtx_z_i            (vtx_z),
      .vtx_t_valid_i      (vtx_t_valid),
      .vtx_t_i            (vtx_t),
      .launch_i           (launch_pulse),
      .ctx_i              (ctx),
      .servo_ctx_i        (servo),
      .cfg_i              (cfg),
      .recover_count_i    (recover_count),
      .health_o           (health),
      .health_save_o      (health_save),
      .health_load_i      (health_load),
      .health_i           (health_restore),
      .lane_sticky_o      (lane_sticky),
      .lane_bad_o         (lane_bad),
      .vtx_done_o         (vtx_done),
      .vtx_taken_o        (vtx_taken),
      .vtx_taken_z_o      (vtx_taken_z),
      .vtx_taken_t_valid_o(vtx_taken_t_valid),
      .vtx_taken_t_o      (vtx_taken_t),
      .cell_o             (cells),
      .cell_start_o       (cell_start),
      .cell_ctx_o         (cell_ctx),
      .cell_servo_o       (cell_servo),
      .event_time_o       (event_time),
      .et_valid_o         (et_valid),
      .et_group_o         (et_group),
      .et_rows_o          (et_rows),
      .et_ctx_o           (et_ctx),
      .err_valid_o        (err_valid),
      .err_ctx_o          (err_ctx),
      .err_o              (err)
  );

  // Stimulus plan, one entry per cycle

  bit p_rst[MaxCycles];
  bit p_launch[MaxCycles];
  ctx_t p_ctx[MaxCycles];
  servo_ctx_t p_servo[MaxCycles];
  bit [NumLanes-1:0] p_valid[MaxCycles];
  bit [NumLanes-1:0] p_sof[MaxCycles];
  bit [31:0] p_data[MaxCycles][NumLanes];
  bit p_lane_reset[MaxCycles];
  bit p_vtx_valid[MaxCycles];
  bit [XingW-1:0] p_vtx_xing[MaxCycles];
  bit [ZW-1:0] p_vtx_z[MaxCycles];
  bit p_vtx_t_valid[MaxCycles];
  bit [VtxTimeW-1:0] p_vtx_t[MaxCycles];
  bit p_health_load[MaxCycles];
  health_t p_health[int];
  bit [RecoverW-1:0] p_recover[MaxCycles];
  cfg_t p_cfg0[int];
  cfg_t p_cfg1[int];
  cfg_t p_cfg_last[2];
  int cfg_plans;

  intent_t intents[$];
  directed_t directed[$];

  int pc;
  int plan_end;
  int t_seq;
  int t_mod3;
  bit t_bank;
  int t_launches;
  int lane_skew[NumLanes];
  bit skip_next[NumLanes];
  bit [RecoverW-1:0] recover_value;
  int plan_launch[MaxCrossings];
  int last_end[NumLanes];

  // CRC-8, polynomial 0x07, one bit at a time. Pure functions that are called in many places
  // are kept out of line, which halves the C++ that Verilator writes for this testbench.

  function automatic bit [7:0] crc_bit(bit [7:0] crc, bit data);
    /*verilator no_inline_task*/
    bit feedback;
    feedback = crc[7] ^ data;
    crc = {crc[6:0], 1'b0};
    if (feedback) crc = crc ^ 8'h07;
    return crc;
  endfunction

  function automatic bit [7:0] frame_crc(bit [31:0] w[Words]);
    /*verilator no_inline_task*/
    bit [7:0] crc;
    crc = 8'hFF;
    for (int bit_index = 23; bit_index >= 0; bit_index--) crc = crc_bit(crc, w[0][bit_index]);
    for (int word = 1; word < Words; word++) begin
      for (int bit_index = 31; bit_index >= 0; bit_index--) begin
        crc = crc_bit(crc, w[word][bit_index]);
      end
    end
    return crc;
  endfunction

  // CRC-8/SMBUS (same polynomial, start 0) of "123456789" is 0xF4
  function automatic bit crc_selftest();
    string text;
    bit [7:0] crc;
    text = "123456789";
    crc  = 8'h00;
    for (int index = 0; index < text.len(); index++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        crc = crc_bit(crc, text[index][bit_index]);
      end
    end
    return crc == 8'hF4;
  endfunction

  // Random values of wide types

  function automatic ctx_t random_ctx();
    bit [95:0] bits;
    for (int index = 0; index < 3; index++) bits[32*index+:32] = $urandom();
    return ctx_t'(bits[$bits(ctx_t)-1:0]);
  endfunction

  function automatic cfg_t random_cfg();
    bit [$bits(cfg_t)-1:0] bits;
    for (int index = 0; index < $bits(cfg_t); index++) bits[index] = 1'($urandom());
    return cfg_t'(bits);
  endfunction

  function automatic health_t random_health_bits();
    bit [479:0] bits;
    for (int index = 0; index < 15; index++) bits[32*index+:32] = $urandom();
    return health_t'(bits[$bits(health_t)-1:0]);
  endfunction

  // Frame builder and placement

  function automatic void make_frame(output bit [31:0] w[Words], input bit [XingW-1:0] xing,
                                     input int count);
    /*verilator no_inline_task*/
    w[0] = {8'h00, 9'($urandom()), 3'(count), xing};
    for (int word = 1; word < Words; word++) w[word] = $urandom();
    w[0][31:24] = frame_crc(w);
  endfunction

  function automatic void put(int c, int lane, bit valid, bit sof, bit [31:0] data);
    if (c >= 0 && c < MaxCycles) begin
      p_valid[c][lane] = valid;
      p_sof[c][lane]   = sof;
      p_data[c][lane]  = data;
    end
  endfunction

  // Words 0 to count-1 from cycle start, with pause_len idle cycles after word pause_after
  function automatic int place(int lane, int start, bit [31:0] w[Words], int count,
                               int pause_after = -1, int pause_len = 0);
    int c;
    c = start;
    for (int word = 0; word < count; word++) begin
      put(c, lane, 1'b1, word == 0, w[word]);
      c++;
      if (word == pause_after) begin
        for (int pause = 0; pause < pause_len; pause++) begin
          put(c, lane, 1'b0, 1'b0, 32'h0);
          c++;
        end
      end
    end
    if (c > last_end[lane]) last_end[lane] = c;
    return c;
  endfunction

  function automatic void expect_kind(int n, int lane, lane_err_e kind);
    intents.push_back('{n: n, lane: lane, what: ExpectErr, kind: int'(kind)});
  endfunction

  function automatic void expect_what(int n, int lane, expect_e what);
    intents.push_back('{n: n, lane: lane, what: what, kind: 0});
  endfunction

  function automatic kind_e random_kind();
    int pick;
    pick = $urandom_range(99);
    if (pick < 80) return KindGood;
    if (pick < 86) return KindPause;
    return kind_e'($urandom_range(int'(KindSkewDown), int'(KindCrc)));
  endfunction

  // Lane frame of crossing n (launched at launch with number xing); next_xing is the number of
  // the next launch, or -1 when none follows 11 cycles later
  function automatic void plan_lane(int n, int launch, bit [XingW-1:0] xing, int next_xing,
                                    int lane, kind_e kind, bit full);
    bit [31:0] w[Words];
    bit [31:0] part[Words];
    int skew;
    int count;
    int pause;
    int last;

    skew  = lane_skew[lane];
    count = full ? CellsPerFrame : $urandom_range(CellsPerFrame);
    if (skip_next[lane]) begin
      skip_next[lane] = 1'b0;
      return;
    end

    // Kinds that need the next crossing fall back to a good frame without one
    if (next_xing < 0 && kind inside {KindLong, KindLate9, KindLate10, KindLate11, KindSlow}) begin
      kind = KindGood;
    end
    if (kind == KindLong && skew > 7) kind = KindGood;
    if (kind == KindPause && skew == MaxSkew) kind = KindGood;
    if (kind == KindSkewDown && skew == 0) kind = KindGood;

    make_frame(w, xing, count);
    case (kind)
      KindGood: begin
        void'(place(lane, launch + skew, w, Words));
      end
      KindPause: begin
        pause = $urandom_range(MaxSkew - skew, 1);
        void'(place(lane, launch + skew, w, Words, $urandom_range(Words - 2), pause));
        lane_skew[lane] = skew + pause;
      end
      KindCrc: begin
        w[0][31:24] ^= 8'(1 << $urandom_range(7));
        void'(place(lane, launch + skew, w, Words));
        expect_kind(n, lane, ErrCrc);
      end
      KindCount: begin
        make_frame(w, xing, $urandom_range(7, 6));
        void'(place(lane, launch + skew, w, Words));
        expect_kind(n, lane, ErrCount);
      end
      KindShort: begin
        make_frame(part, xing, count);
        if (skew > 0) begin
          pause = $urandom_range(skew - 1);
          if (last_end[lane] > launch + pause) begin
            drop_intents(n - 1, lane);
            expect_kind(n - 1, lane, ErrLength);
          end
          void'(place(lane, launch + pause, part, skew - pause));
          void'(place(lane, launch + skew, w, Words));
        end else begin
          pause = $urandom_range(MaxSkew, 1);
          void'(place(lane, launch, part, pause));
          void'(place(lane, launch + pause, w, Words));
        end
        expect_kind(n, lane, ErrLength);
      end
      KindLong: begin
        last  = place(lane, launch + skew, w, Words);
        pause = $urandom_range(3, 1);
        for (int extra = 0; extra < pause; extra++) begin
          put(last + extra, lane, 1'b1, 1'b0, $urandom());
        end
        skip_next[lane] = 1'b1;
        expect_kind(n, lane, ErrLength);
        expect_kind(n + 1, lane, ErrMissing);
      end
      KindXing: begin
        w[0][XingW-1:0] = xing ^ XingW'($urandom_range(4095, 1));
        w[0][31:24] = frame_crc(w);
        void'(place(lane, launch + skew, w, Words));
        expect_kind(n, lane, ErrXing);
      end
      KindLate9, KindLate10: begin
        make_frame(w, XingW'(next_xing), count);
        // A third of them pause past the readout of the next crossing
        pause = ($urandom_range(2) == 0) ? ReadoutCycle : 0;
        void'(place(lane, launch + (kind == KindLate9 ? 9 : 10), w, Words, 4, pause));
        skip_next[lane] = 1'b1;
        expect_kind(n, lane, ErrMissing);
        expect_kind(n + 1, lane, ErrWindow);
        if (pause != 0) expect_kind(n + 1, lane, ErrMissing);
      end
      KindLate11: begin
        void'(place(lane, launch + 11, w, Words));
        skip_next[lane] = 1'b1;
        expect_kind(n, lane, ErrMissing);
        expect_kind(n + 1, lane, ErrXing);
      end
      KindMissing: begin
        lane_skew[lane] = $urandom_range(MaxSkew);
        expect_kind(n, lane, ErrMissing);
      end
      KindSlow: begin
        // Still open at the readout, sometimes with an error that its header shows
        case ($urandom_range(
            2
        ))
          0: begin
            make_frame(w, xing, $urandom_range(7, 6));
            expect_kind(n, lane, ErrCount);
          end
          1: begin
            make_frame(w, xing ^ XingW'($urandom_range(4095, 1)), count);
            expect_kind(n, lane, ErrXing);
          end
          default: ;
        endcase
        pause = ReadoutCycle - (skew + Words - 1) + $urandom_range(2);
        void'(place(lane, launch + skew, w, Words, $urandom_range(Words - 2), pause));
        skip_next[lane] = 1'b1;
        expect_kind(n, lane, ErrMissing);
      end
      KindSkewDown: begin
        lane_skew[lane] = $urandom_range(skew - 1);
        if (last_end[lane] > launch + lane_skew[lane]) begin
          drop_intents(n - 1, lane);
          expect_kind(n - 1, lane, ErrLength);
        end
        void'(place(lane, launch + lane_skew[lane], w, Words));
      end
      default: ;
    endcase
  endfunction

  // The vertex times draw from a generator of their own, so the lane plans stay those that the
  // seed gave before the times were added
  int unsigned time_state = 32'h1357_9BDF;

  function automatic int unsigned time_draw(int unsigned range);
    time_state ^= time_state << 13;
    time_state ^= time_state >> 17;
    time_state ^= time_state << 5;
    return time_state % (range + 1);
  endfunction

  // Vertex word in cycle c, with a time that is valid four times in five and at either end of
  // its range one time in four
  function automatic void put_vertex(int c, bit [XingW-1:0] xing, bit [ZW-1:0] z);
    p_vtx_valid[c] = 1'b1;
    p_vtx_xing[c] = xing;
    p_vtx_z[c] = z;
    p_vtx_t_valid[c] = time_draw(4) != 0;
    case (time_draw(
        7
    ))
      0: p_vtx_t[c] = 12'h7FF;
      1: p_vtx_t[c] = 12'h800;
      2: p_vtx_t[c] = VtxTimeW'(time_draw(60)) - VtxTimeW'(30);
      default: p_vtx_t[c] = VtxTimeW'(time_draw(32'hFFFF_FFFE));
    endcase
  endfunction

  function automatic void plan_vertex(int launch, bit [XingW-1:0] xing, int orbit_len);
    int pick;
    int phase;
    pick  = $urandom_range(9);
    phase = $urandom_range(LastSlotPhase);
    case (pick)
      0, 1: ;
      2: begin
        // Another crossing's vertex only
        put_vertex(launch + phase, XingW'((int'(xing) + 1) % orbit_len), ZW'($urandom()));
      end
      3: begin
        // Wrong crossing first, then the right one
        put_vertex(launch, xing ^ 12'h800, ZW'($urandom()));
        put_vertex(launch + 1 + phase % 10, xing, ZW'($urandom()));
      end
      4: begin
        // Two matching vertices, the first one counts. Every other time the first has no time
        // and the second has one, which changes nothing.
        for (int index = 0; index < 2; index++) begin
          put_vertex(launch + index * 5 + phase % 5, xing, ZW'($urandom()));
        end
        if (time_draw(1) == 0) begin
          p_vtx_t_valid[launch+phase%5]   = 1'b0;
          p_vtx_t_valid[launch+5+phase%5] = 1'b1;
        end
      end
      5: begin
        // On an edge of one of the banks
        put_vertex(launch + phase, xing, p_cfg_last[$urandom_range(1)].z_edge[$urandom_range(14)]);
      end
      6: begin
        // One cycle after the window, so it belongs to nobody
        put_vertex(launch + CyclesPerCrossing, xing, ZW'($urandom()));
      end
      7: begin
        put_vertex(launch + phase, xing, ZW'($urandom()));
      end
      default: begin
        // Both ends of the z range
        put_vertex(launch + phase, xing, (pick == 9) ? 12'h7FF : 12'h800);
      end
    endcase
  endfunction

  function automatic void plan_cfg(int at);
    for (int bank = 0; bank < 2; bank++) begin
      cfg_t value;
      value = random_cfg();
      // Bank 1 has no edge at the bottom of the range, so z = -2048 gives bin 0 there
      for (int edge_index = 0; edge_index < NumZEdges; edge_index++) begin
        case ($urandom_range(
            5
        ))
          0: value.z_edge[edge_index] = (bank == 0) ? 12'h800 : 12'h801;
          1: value.z_edge[edge_index] = 12'h7FF;
          2: value.z_edge[edge_index] = ZW'($urandom_range(40)) - ZW'(20);
          default: value.z_edge[edge_index] = ZW'($urandom());
        endcase
      end
      // Vertex time on most plans, its offset at either end of its range on some
      value.vtx_time_en = (cfg_plans + bank) % 3 != 2;
      case ((cfg_plans + 2 * bank) % 4)
        0: value.vtx_t_offset = 16'sh7FFF;
        1: value.vtx_t_offset = -16'sh8000;
        2: value.vtx_t_offset = T0W'(time_draw(200)) - T0W'(100);
        default: ;
      endcase
      if (bank == 0) p_cfg0[at] = value;
      else p_cfg1[at] = value;
      p_cfg_last[bank] = value;
    end
    cfg_plans++;
  endfunction

  function automatic void set_recover(int value);
    recover_value = RecoverW'(value);
  endfunction

  function automatic void fill_recover(int from, int to);
    for (int c = from; c < to && c < MaxCycles; c++) p_recover[c] = recover_value;
  endfunction

  function automatic void plan_reset(int cycles);
    for (int c = pc; c < pc + cycles; c++) p_rst[c] = 1'b1;
    fill_recover(pc, pc + cycles);
    pc += cycles;
    t_seq  = 0;
    t_mod3 = 0;
    t_bank = 1'b0;
  endfunction

  // Frames during a gap follow an 11-cycle grid that no launch marks, and stop before the end
  function automatic void plan_gap(int cycles, bit frames);
    bit [31:0] w[Words];
    if (frames) begin
      for (int grid = pc; grid + 40 < pc + cycles; grid += CyclesPerCrossing) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          make_frame(w, XingW'($urandom()), $urandom_range(5));
          void'(place(lane, grid + lane_skew[lane], w, Words));
        end
      end
    end
    for (int c = pc; c < pc + cycles; c += 1 + $urandom_range(40)) begin
      put_vertex(c, XingW'($urandom()), ZW'($urandom()));
    end
    fill_recover(pc, pc + cycles);
    pc += cycles;
  endfunction

  function automatic void plan_skews();
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_skew[lane] = (lane + $urandom_range(8)) % (MaxSkew + 1);
      skip_next[lane] = 1'b0;
    end
  endfunction

  // Launches count crossings of an orbit of orbit_len from cycle pc, with their lane frames
  function automatic int plan_run(int orbit_len, int count, bit clean, int flip_bank = 0);
    int first_n;
    first_n = t_launches;
    for (int k = 0; k < count; k++) begin
      int launch;
      bit [XingW-1:0] xing;
      int next_xing;
      ctx_t value;

      launch = pc + CyclesPerCrossing * k;
      xing = XingW'(k % orbit_len);
      next_xing = (k + 1 < count) ? (k + 1) % orbit_len : -1;
      if (xing == 0 && k > 0 && flip_bank != 0) t_bank = !t_bank;

      value = random_ctx();
      value.xing = xing;
      value.seq = SeqW'(t_seq);
      value.seq_mod3 = 2'(t_mod3);
      value.bank = t_bank;
      value.first = xing == 0;
      value.snap = 1'($urandom_range(1));
      p_launch[launch] = 1'b1;
      p_ctx[launch] = value;
      p_servo[launch] = servo_ctx_t'($urandom());
      plan_launch[t_launches] = launch;
      t_seq++;
      t_mod3 = (t_mod3 + 1) % 3;

      for (int lane = 0; lane < NumLanes; lane++) begin
        kind_e kind;
        kind = clean ? KindGood : random_kind();
        foreach (directed[index]) begin
          if (directed[index].k == k && directed[index].lane == lane) kind = directed[index].kind;
        end
        plan_lane(t_launches, launch, xing, next_xing, lane, kind, clean);
        if (clean) expect_what(t_launches, lane, ExpectGood);
      end
      plan_vertex(launch, xing, orbit_len);
      t_launches++;
    end
    directed.delete();
    fill_recover(pc, pc + CyclesPerCrossing * count);
    pc += CyclesPerCrossing * count;
    return first_n;
  endfunction

  function automatic health_t random_health(bit [RecoverW-1:0] recover);
    health_t value;
    for (int lane = 0; lane < NumLanes; lane++) begin
      value.sticky[lane] = $urandom_range(2) == 0;
      value.count[lane]  = RecoverW'($urandom_range(int'(recover) - 1));
    end
    return value;
  endfunction

  // The whole test
  function automatic void plan_all();
    int first_n;
    int launch0;
    int stuck_from;

    pc = 0;
    t_launches = 0;
    plan_cfg(0);

    // A: a launch and skew-0 headers in the first cycle after reset, then every kind of fault
    set_recover(3);
    plan_reset(4);
    plan_skews();
    for (int lane = 0; lane < NumLanes; lane += 9) lane_skew[lane] = 0;
    for (int skew = 0; skew < 3; skew++) begin
      directed.push_back('{k: 20 + 5 * skew, lane: 1, kind: kind_e'(int'(KindLate9) + skew)});
    end
    for (int lane = 0; lane < 4; lane++) begin
      directed.push_back('{k: 149, lane: lane, kind: KindMissing});
    end
    first_n = plan_run(100, 150, 1'b0, 1);

    // A late header before a gap is charged to no crossing and its frame is dropped
    for (int lane = 0; lane < 4; lane++) begin
      bit [31:0] w[Words];
      make_frame(w, XingW'(50), 5);
      void'(place(lane, pc - CyclesPerCrossing + 9 + lane % 2, w, Words));
    end
    plan_gap(MinGap + 40, 1'b1);

    // B: orbit of 32, recovery after 16 clean crossings, a lane stuck with valid high and a
    // lane silent for longer than an orbit
    set_recover(16);
    plan_cfg(pc);
    plan_skews();
    directed.push_back('{k: 10, lane: 3, kind: KindCrc});
    first_n = t_launches;
    launch0 = pc;
    void'(plan_run(32, 130, 1'b1));
    for (int k = 10; k <= 10 + 16; k++) expect_what(first_n + k, 3, ExpectMasked);
    expect_what(first_n + 27, 3, ExpectUsed);
    stuck_from = launch0 + 30 * CyclesPerCrossing + lane_skew[7] + 4;
    for (int c = stuck_from; c < stuck_from + 10 * CyclesPerCrossing; c++) begin
      put(c, 7, 1'b1, 1'b0, 32'hDEAD_BEEF);
    end
    for (int k = 30; k <= 40; k++) drop_intent(first_n + k, 7, ExpectGood);
    for (int k = 31; k <= 40; k++) expect_kind(first_n + k, 7, ErrMissing);
    for (
        int c = launch0 + 50 * CyclesPerCrossing + lane_skew[12];
        c < launch0 + 90 * CyclesPerCrossing + lane_skew[12];
        c++
    ) begin
      put(c, 12, 1'b0, 1'b0, 0);
    end
    for (int k = 50; k < 90; k++) drop_intent(first_n + k, 12, ExpectGood);
    for (int k = 50; k < 90; k++) expect_kind(first_n + k, 12, ErrMissing);
    drop_intent(first_n + 10, 3, ExpectGood);
    plan_gap(MinGap + $urandom_range(100), 1'b1);

    // C: orbits of 32, 33, 34 and 100 with every lane full, across their wraps
    set_recover(4);
    foreach (OrbitLens[index]) begin
      plan_cfg(pc);
      plan_skews();
      void'(plan_run(OrbitLens[index], 2 * OrbitLens[index] + 6, 1'b1, 1));
      plan_gap(MinGap + $urandom_range(150), index % 2 == 0);
    end

    // D: playback switch with health load at a crossing 0, random faults around it
    set_recover(5);
    plan_cfg(pc);
    plan_skews();
    launch0 = pc + 40 * CyclesPerCrossing;
    first_n = plan_run(40, 130, 1'b0);
    plan_lane_reset(launch0);
    p_health_load[launch0+SaveCycle] = 1'b1;
    p_health[launch0+SaveCycle] = random_health(5);
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (lane_skew_at(lane, launch0 - CyclesPerCrossing) > 0) begin
        expect_kind(first_n + 39, lane, ErrMissing);
      end
    end
    plan_lane_reset(pc - 45 * CyclesPerCrossing + 5);
    plan_lane_reset(pc - 20 * CyclesPerCrossing + 9);
    plan_gap(MinGap + 7, 1'b0);

    // E: a reset with crossings in flight, then headers in the first cycle after it
    set_recover(2);
    plan_skews();
    void'(plan_run(50, 26, 1'b0));
    pc = pc - CyclesPerCrossing + 7;
    plan_reset(3);
    for (int lane = 0; lane < NumLanes; lane++) begin
      bit [31:0] w[Words];
      make_frame(w, 0, 5);
      void'(place(lane, pc, w, Words));
      for (int c = pc + Words; c < pc + 2 * CyclesPerCrossing; c++) put(c, lane, 1'b0, 1'b0, 0);
    end
    plan_gap(6, 1'b0);
    plan_cfg(pc);
    for (int lane = 0; lane < NumLanes; lane++) lane_skew[lane] = MaxSkew;
    void'(plan_run(60, 90, 1'b0, 1));
    plan_gap(60, 1'b0);

    plan_end = pc;
  endfunction

  // Every plan check of a crossing and lane
  function automatic void drop_intents(int n, int lane);
    for (int index = intents.size() - 1; index >= 0; index--) begin
      if (intents[index].n == n && intents[index].lane == lane) intents.delete(index);
    end
  endfunction

  // A lane reset cuts the frames of the crossings read out after it
  function automatic void plan_lane_reset(int at);
    p_lane_reset[at] = 1'b1;
    for (int n = 0; n < t_launches; n++) begin
      if (plan_launch[n] > at - ReadoutCycle && plan_launch[n] <= at + 2) begin
        for (int lane = 0; lane < NumLanes; lane++) drop_intents(n, lane);
      end
    end
  endfunction

  function automatic void drop_intent(int n, int lane, expect_e what);
    foreach (intents[index]) begin
      if (intents[index].n == n && intents[index].lane == lane && intents[index].what == what) begin
        intents.delete(index);
        return;
      end
    end
  endfunction

  // Skew of a lane's header in the window of the launch at cycle launch, or -1
  function automatic int lane_skew_at(int lane, int launch);
    for (int phase = 0; phase <= MaxSkew; phase++) begin
      if (p_valid[launch+phase][lane] && p_sof[launch+phase][lane]) return phase;
    end
    return -1;
  endfunction

  // Reference model

  // Crossings in launch order
  int r_launch[MaxCrossings];
  ctx_t r_ctx[MaxCrossings];
  servo_ctx_t r_servo[MaxCrossings];
  bit r_alive[MaxCrossings];
  bit r_vtx_taken[MaxCrossings];
  bit [ZW-1:0] r_vtx_z[MaxCrossings];
  bit r_vtx_t_valid[MaxCrossings];
  bit [VtxTimeW-1:0] r_vtx_t[MaxCrossings];
  int r_crossings;
  int r_last;

  // What each lane has seen for each crossing
  int a_complete[MaxCrossings][NumLanes];
  bit [NumErrKinds-1:0] a_err[MaxCrossings][NumLanes];
  bit [31:0] a_word[MaxCrossings][NumLanes][Words];
  int a_skew[MaxCrossings][NumLanes];

  // Frame being received on each lane
  bit f_open[NumLanes];
  int f_n[NumLanes];
  bit f_late[NumLanes];
  int f_start[NumLanes];
  int f_words[NumLanes];
  bit [31:0] f_word[NumLanes][Words];
  bit [XingW-1:0] f_xing[NumLanes];

  // Health
  bit [NumLanes-1:0] r_sticky;
  bit [RecoverW-1:0] r_count[NumLanes];

  // Results of each readout
  ctx_t o_ctx[MaxCrossings];
  event_time_t o_event[MaxCrossings];
  bit [NumErrKinds-1:0] o_err[MaxCrossings][NumLanes];
  bit [NumLanes-1:0] o_mask[MaxCrossings];
  bit o_read[MaxCrossings];

  // Outputs expected in each cycle, crossing index plus one
  int e_cell[MaxCycles + 64];
  int e_et[MaxCycles + 64];
  int e_err[MaxCycles + 64];
  bit e_bad[MaxCycles + 64];
  bit e_save[MaxCycles + 64];
  bit e_vtx[MaxCycles + 64];
  bit e_vtx_taken[MaxCycles + 64];
  bit [ZW-1:0] e_vtx_z[MaxCycles + 64];
  bit e_vtx_t_valid[MaxCycles + 64];
  bit [VtxTimeW-1:0] e_vtx_t[MaxCycles + 64];
  cfg_t r_cfg[2];

  // Coverage
  int cov_skew[MaxSkew+1];
  int cov_kind[NumErrKinds];
  int cov_late[2];
  int cov_late_dropped;
  int cov_reset_dropped;
  int cov_recovered;
  int cov_loads;
  int cov_saves;
  int cov_vtx_taken;
  int cov_vtx_none;
  int cov_from_vtx;
  int cov_t0_disabled;
  int cov_t0_no_time;
  int cov_t0_no_vertex;
  int cov_event_max;
  int cov_event_min;
  int cov_late_time;
  int cov_zbin[16];
  int cov_wraps;
  int cov_orphans;
  int cov_long;

  function automatic void ref_reset(int c);
    for (int n = 0; n < r_crossings; n++) r_alive[n] = 1'b0;
    r_last   = -1;
    f_open   = '{default: 1'b0};
    r_sticky = '0;
    r_count  = '{default: '0};
    for (int t = c; t < c + 40; t++) begin
      e_cell[t] = 0;
      e_et[t]   = 0;
      e_err[t]  = 0;
      e_bad[t]  = 0;
      e_save[t] = 0;
      e_vtx[t]  = 0;
    end
  endfunction

  // Crossing that a header in cycle c is charged to, or -1
  function automatic int charge(int c, output bit late, output bit [XingW-1:0] xing);
    int phase;
    int next;
    late = 1'b0;
    xing = '0;
    if (r_last < 0) return -1;
    phase = c - r_launch[r_last];
    if (phase <= MaxSkew) begin
      xing = r_ctx[r_last].xing;
      return r_last;
    end
    if (phase > LastSlotPhase) return -1;
    next = r_launch[r_last] + CyclesPerCrossing;
    for (int t = c + 1; t <= next; t++) if (p_rst[t]) return -1;
    if (!p_launch[next]) return -1;
    late = 1'b1;
    xing = p_ctx[next].xing;
    return r_crossings;
  endfunction

  // Errors that a frame shows from its header
  function automatic void fold_header(int lane);
    int n;
    n = f_n[lane];
    if (f_word[lane][0][14:12] > 3'd5) a_err[n][lane][ErrCount] = 1'b1;
    if (f_word[lane][0][11:0] != f_xing[lane]) a_err[n][lane][ErrXing] = 1'b1;
    if (f_late[lane]) a_err[n][lane][ErrWindow] = 1'b1;
  endfunction

  function automatic void fold_complete(int lane);
    int n;
    n = f_n[lane];
    fold_header(lane);
    if (frame_crc(f_word[lane]) != f_word[lane][0][31:24]) a_err[n][lane][ErrCrc] = 1'b1;
    a_complete[n][lane]++;
    a_word[n][lane] = f_word[lane];
    a_skew[n][lane] = f_start[lane] - (f_late[lane] ? r_launch[n-1] : r_launch[n]);
  endfunction

  function automatic void lane_word(int c, int lane);
    bit late;
    bit [XingW-1:0] xing;
    int n;
    if (!p_valid[c][lane]) return;

    // Any header ends the frame before it, even one that falls in no window and opens nothing
    if (p_sof[c][lane]) begin
      if (f_open[lane] && f_words[lane] < Words) begin
        fold_header(lane);
        a_err[f_n[lane]][lane][ErrLength] = 1'b1;
      end
      f_open[lane] = 1'b0;
      n = charge(c, late, xing);
      if (n < 0) begin
        if (r_last >= 0 && c - r_launch[r_last] inside {9, 10}) cov_late_dropped++;
        return;
      end
      if (late) cov_late[c-r_launch[r_last]-9]++;
      f_open[lane] = 1'b1;
      f_n[lane] = n;
      f_late[lane] = late;
      f_start[lane] = c;
      f_words[lane] = 1;
      f_word[lane][0] = p_data[c][lane];
      f_xing[lane] = xing;
    end else if (!f_open[lane]) begin
      cov_orphans++;
    end else if (f_words[lane] < Words) begin
      f_word[lane][f_words[lane]] = p_data[c][lane];
      f_words[lane]++;
      if (f_words[lane] == Words) fold_complete(lane);
    end else begin
      a_err[f_n[lane]][lane][ErrLength] = 1'b1;
      cov_long++;
    end
  endfunction

  function automatic void readout(int n, int c);
    bit [NumLanes-1:0] mask;
    bit [NumErrKinds-1:0] any;
    bit bad_any;
    ctx_t value;

    any = '0;
    bad_any = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      bit [NumErrKinds-1:0] kinds;
      bit bad;
      if (f_open[lane] && f_n[lane] == n) begin
        if (f_words[lane] < Words) fold_header(lane);
        f_open[lane] = 1'b0;
      end
      kinds = a_err[n][lane];
      if (a_complete[n][lane] == 0) kinds[ErrMissing] = 1'b1;
      bad = kinds != '0 || a_complete[n][lane] > 1;

      // Two complete frames in one window need a short frame between them
      check(a_complete[n][lane] <= 1 || kinds[ErrLength], $sformatf(
            "reference: crossing %0d lane %0d has two complete frames and no length error", n, lane
            ));

      mask[lane] = bad || r_sticky[lane];
      for (int kind = 0; kind < NumErrKinds; kind++) if (kinds[kind]) cov_kind[kind]++;
      if (!bad && a_skew[n][lane] >= 0) cov_skew[a_skew[n][lane]]++;

      if (bad) begin
        r_sticky[lane] = 1'b1;
        r_count[lane]  = '0;
      end else if (r_sticky[lane]) begin
        r_count[lane]++;
        if (r_count[lane] >= p_recover[c]) begin
          r_sticky[lane] = 1'b0;
          cov_recovered++;
        end
      end
      o_err[n][lane] = kinds;
      any |= kinds;
      bad_any |= bad;
    end

    value = r_ctx[n];
    value.lane_mask = mask;
    value.err = any;
    value.vtx_valid = r_vtx_taken[n];
    value.zbin = zbin_of(r_vtx_z[n], r_cfg[r_ctx[n].bank]);
    value.time_from_vtx = r_cfg[r_ctx[n].bank].vtx_time_en && r_vtx_taken[n] && r_vtx_t_valid[n];
    // The jet finder sets the previous-crossing bit, so it leaves the receiver clear
    value.prev_used = 1'b0;
    o_ctx[n] = value;
    o_event[n] = event_of(n, r_cfg[r_ctx[n].bank]);
    o_mask[n] = mask;
    o_read[n] = 1'b1;
    cov_zbin[value.zbin]++;

    for (int slot = 0; slot < CyclesPerCrossing; slot++) begin
      e_cell[r_launch[n]+OutputCycle+slot] = n + 1;
    end
    for (int group = 0; group < NumRowGroups; group++) e_et[r_launch[n]+OutputCycle+group] = n + 1;
    e_err[r_launch[n]+OutputCycle] = n + 1;
    e_bad[r_launch[n]+OutputCycle] = bad_any;
  endfunction

  // Event time of the specification, in integers and then to its 17 bits
  function automatic event_time_t event_of(int n, cfg_t value);
    int event_value;
    if (value.vtx_time_en && r_vtx_taken[n] && r_vtx_t_valid[n]) begin
      event_value = int'($signed(value.vtx_t_offset)) + int'($signed(r_vtx_t[n]));
      cov_from_vtx++;
      if (event_value == 34814) cov_event_max++;
      if (event_value == -34816) cov_event_min++;
    end else begin
      event_value = int'($signed(value.t0));
      if (!value.vtx_time_en) cov_t0_disabled += r_vtx_t_valid[n];
      else if (!r_vtx_taken[n]) cov_t0_no_vertex++;
      else cov_t0_no_time++;
    end
    return EventTimeW'(event_value);
  endfunction

  function automatic zbin_t zbin_of(bit [ZW-1:0] z, cfg_t value);
    /*verilator no_inline_task*/
    int total;
    total = 0;
    for (int edge_index = 0; edge_index < NumZEdges; edge_index++) begin
      if ($signed(value.z_edge[edge_index]) <= $signed(z)) total++;
    end
    return zbin_t'(total);
  endfunction

  function automatic void ref_step(int c);
    if (p_cfg0.exists(c)) r_cfg[0] = p_cfg0[c];
    if (p_cfg1.exists(c)) r_cfg[1] = p_cfg1[c];
    if (p_rst[c]) begin
      ref_reset(c);
      return;
    end

    if (p_launch[c]) begin
      r_launch[r_crossings] = c;
      r_ctx[r_crossings] = p_ctx[c];
      r_servo[r_crossings] = p_servo[c];
      r_alive[r_crossings] = 1'b1;
      r_vtx_taken[r_crossings] = 1'b0;
      r_vtx_z[r_crossings] = '0;
      r_vtx_t_valid[r_crossings] = 1'b0;
      r_vtx_t[r_crossings] = '0;
      if (p_ctx[c].first) e_save[c+SaveCycle] = 1'b1;
      if (p_ctx[c].first && r_last >= 0 && r_ctx[r_last].xing != 0) cov_wraps++;
      r_last = r_crossings;
      r_crossings++;
    end

    // A readout sees the words before its own cycle, so it goes before this cycle's words
    for (int n = (r_last > 2 ? r_last - 2 : 0); n <= r_last; n++) begin
      if (r_alive[n] && r_launch[n] + ReadoutCycle == c) readout(n, c);
    end

    if (p_health_load[c]) begin
      r_sticky = p_health[c].sticky;
      for (int lane = 0; lane < NumLanes; lane++) r_count[lane] = p_health[c].count[lane];
      cov_loads++;
    end

    // A lane reset drops the frame in progress with the errors of its header, and the word of
    // the same cycle is already the new input
    if (p_lane_reset[c]) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (f_open[lane] && f_words[lane] < Words) cov_reset_dropped++;
        f_open[lane] = 1'b0;
      end
    end

    for (int lane = 0; lane < NumLanes; lane++) lane_word(c, lane);

    // Vertex of the crossing whose window this is
    if (r_last >= 0 && c - r_launch[r_last] <= LastSlotPhase) begin
      if (p_vtx_valid[c] && p_vtx_xing[c] == r_ctx[r_last].xing && !r_vtx_taken[r_last]) begin
        r_vtx_taken[r_last] = 1'b1;
        r_vtx_z[r_last] = p_vtx_z[c];
        r_vtx_t_valid[r_last] = p_vtx_t_valid[c];
        r_vtx_t[r_last] = p_vtx_t[c];
      end else if (p_vtx_valid[c] && p_vtx_xing[c] == r_ctx[r_last].xing && p_vtx_t_valid[c] &&
                   !r_vtx_t_valid[r_last]) begin
        cov_late_time++;
      end
      if (c - r_launch[r_last] == LastSlotPhase) begin
        e_vtx[r_launch[r_last]+VtxDoneCycle] = 1'b1;
        e_vtx_taken[r_launch[r_last]+VtxDoneCycle] = r_vtx_taken[r_last];
        e_vtx_z[r_launch[r_last]+VtxDoneCycle] = r_vtx_z[r_last];
        e_vtx_t_valid[r_launch[r_last]+VtxDoneCycle] = r_vtx_t_valid[r_last];
        e_vtx_t[r_launch[r_last]+VtxDoneCycle] = r_vtx_t_valid[r_last] ? r_vtx_t[r_last] : '0;
        if (r_vtx_taken[r_last]) cov_vtx_taken++;
        else cov_vtx_none++;
      end
    end
  endfunction

  // Checks

  int passed;
  int failed;
  int dump_n;
  int seed;
  int dump_lane;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxReports) $display("FAIL %s", what);
    end
  endfunction

  function automatic void check_cycle(int c);
    int n;
    int slot;
    bit ok;

    // Cell slots
    n = e_cell[c] - 1;
    if (n < 0) begin
      ok = !cell_start;
      for (int slice = 0; slice < NumSlices; slice++) ok &= !cells[slice].valid;
      check(ok, $sformatf("cycle %0d: cell slot outside a crossing", c));
    end else begin
      slot = c - (r_launch[n] + OutputCycle);
      ok   = cell_start == (slot == 0);
      if (slot == 0) begin
        ok &= cell_ctx === o_ctx[n] && cell_servo === r_servo[n] && event_time === o_event[n];
      end
      check(ok, $sformatf(
            "cycle %0d: cell start, context or event time %0d of crossing %0d slot %0d",
            c,
            event_time,
            n,
            slot
            ));
      for (int slice = 0; slice < NumSlices; slice++) begin
        int lane;
        int record;
        bit valid;
        slice_cell_t entry;
        lane = 2 * slice + (slot >= CellsPerFrame ? 1 : 0);
        record = slot >= CellsPerFrame ? slot - CellsPerFrame : slot;
        valid = slot < CellSlots && !o_mask[n][lane] && record < int'(a_word[n][lane][0][14:12]);
        entry = cells[slice];
        ok = entry.valid === valid && entry.bank === r_ctx[n].bank &&
            entry.obank === r_servo[n].obank && entry.mark === r_servo[n].mark &&
            entry.zbin === o_ctx[n].zbin && entry.seq_par === r_ctx[n].seq[0];
        if (valid) begin
          ok &= entry.lane_odd === (slot >= CellsPerFrame);
          ok &= entry.rec === cell_rec_t'(a_word[n][lane][EnergyWords+1+record]);
        end
        check(ok, $sformatf(
              "cycle %0d: crossing %0d slot %0d slice %0d: %p", c, n, slot, slice, entry));
      end
    end

    // ET row groups
    n = e_et[c] - 1;
    if (n < 0) begin
      check(!et_valid, $sformatf("cycle %0d: ET beat outside a crossing", c));
    end else begin
      int group;
      group = c - (r_launch[n] + OutputCycle);
      ok = et_valid === 1'b1 && et_group === 3'(group) && et_ctx === o_ctx[n];
      for (int row = 0; row < RowsPerGroup; row++) begin
        for (int col = 0; col < NumCols; col++) begin
          int eta;
          int lane;
          int tower;
          bit [EnergyWords*32-1:0] energy;
          bit [TowerEtW-1:0] expected;
          eta   = RowsPerGroup * group + row;
          lane  = (eta / 4) * 6 + col / 4;
          tower = 4 * (eta % 4) + col % 4;
          for (int word = 0; word < EnergyWords; word++) begin
            energy[32*word+:32] = a_word[n][lane][word+1];
          end
          expected = o_mask[n][lane] ? '0 : energy[TowerEtW*tower+:TowerEtW];
          ok &= et_rows[row][col] === expected;
        end
      end
      check(ok, $sformatf("cycle %0d: ET group %0d of crossing %0d", c, group, n));
    end

    // Error event
    n = e_err[c] - 1;
    if (n < 0) begin
      check(!err_valid, $sformatf("cycle %0d: error event outside a crossing", c));
    end else begin
      ok = err_valid === 1'b1 && err_ctx === o_ctx[n];
      for (int lane = 0; lane < NumLanes; lane++) ok &= err[lane] === o_err[n][lane];
      check(ok, $sformatf("cycle %0d: error event of crossing %0d", c, n));
    end
    check(lane_bad === e_bad[c], $sformatf("cycle %0d: lane_bad_o %b", c, lane_bad));

    // Health
    ok = lane_sticky === r_sticky && health.sticky === r_sticky;
    for (int lane = 0; lane < NumLanes; lane++) ok &= health.count[lane] === r_count[lane];
    check(ok, $sformatf("cycle %0d: health, sticky %h expected %h", c, lane_sticky, r_sticky));
    check(health_save === e_save[c], $sformatf("cycle %0d: health_save_o %b", c, health_save));
    if (health_save) cov_saves++;

    // Vertex
    ok = vtx_done === e_vtx[c];
    if (e_vtx[c]) ok &= vtx_taken === e_vtx_taken[c] && vtx_taken_z === e_vtx_z[c];
    if (e_vtx[c]) ok &= vtx_taken_t_valid === e_vtx_t_valid[c] && vtx_taken_t === e_vtx_t[c];
    check(ok, $sformatf(
          "cycle %0d: vertex done %b taken %b z %0d time %b %0d",
          c,
          vtx_done,
          vtx_taken,
          vtx_taken_z,
          vtx_taken_t_valid,
          vtx_taken_t
          ));
  endfunction

  // The reference against what the plan meant
  function automatic void check_intents();
    foreach (intents[index]) begin
      intent_t item;
      bit ok;
      item = intents[index];
      // Crossings cut by a reset are never read out
      if (!o_read[item.n]) continue;
      case (item.what)
        ExpectErr: ok = o_err[item.n][item.lane][item.kind];
        ExpectGood: ok = o_err[item.n][item.lane] == '0;
        ExpectMasked: ok = o_mask[item.n][item.lane];
        default: ok = !o_mask[item.n][item.lane];
      endcase
      check(ok, $sformatf(
            "plan: crossing %0d lane %0d expected %s %0d, errors %b mask %b",
            item.n,
            item.lane,
            item.what.name(),
            item.kind,
            o_err[item.n][item.lane],
            o_mask[item.n][item.lane]
            ));
    end
  endfunction

  function automatic void check_coverage();
    for (int skew = 0; skew <= MaxSkew; skew++) begin
      check(cov_skew[skew] > 0, $sformatf("coverage: no good frame with skew %0d", skew));
    end
    for (int kind = 0; kind < NumErrKinds; kind++) begin
      check(cov_kind[kind] > 0, $sformatf("coverage: no error of kind %0d", kind));
    end
    check(cov_late[0] > 0 && cov_late[1] > 0, "coverage: no header in phase 9 or 10");
    check(cov_late_dropped > 0, "coverage: no late header before a gap");
    check(cov_reset_dropped > 0, "coverage: no frame dropped by a lane reset");
    check(cov_recovered > 0, "coverage: no lane recovered");
    check(cov_loads > 0 && cov_saves > 3, "coverage: no health save or load");
    check(cov_vtx_taken > 0 && cov_vtx_none > 0, "coverage: vertex taken or not");
    check(cov_zbin[0] > 0 && cov_zbin[15] > 0, "coverage: z bins 0 and 15");
    check(cov_from_vtx > 0, "coverage: no event time from a vertex");
    check(cov_t0_disabled > 0, "coverage: no valid vertex time with VTX_TIME_EN clear");
    check(cov_t0_no_time > 0, "coverage: no vertex without a time");
    check(cov_t0_no_vertex > 0, "coverage: no crossing without a vertex under VTX_TIME_EN");
    check(cov_event_max > 0 && cov_event_min > 0, "coverage: event time at either end");
    check(cov_late_time > 0, "coverage: no later vertex with a time after one without");
    $display(
        "tb_rx: event time from the vertex %0d (%0d at the top, %0d at the bottom), T0 %0d %0d %0d",
        cov_from_vtx, cov_event_max, cov_event_min, cov_t0_disabled, cov_t0_no_time,
        cov_t0_no_vertex);
    check(cov_wraps >= 10, "coverage: orbit wraps");
    check(cov_orphans > 0 && cov_long > 0, "coverage: orphan and long words");
  endfunction

  // Run

  initial begin
    rst_n = 1'b0;
    launch_pulse = 1'b0;
    lane_valid = '0;
    lane_reset = 1'b0;
    vtx_valid = 1'b0;
    health_load = 1'b0;
    // +seed=N draws another plan
    seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    if (!crc_selftest()) begin
      $display("FAIL reference CRC differs from the published CRC-8 check value");
      failed++;
    end

    plan_all();
    if (plan_end + 64 > MaxCycles) $fatal(1, "plan of %0d cycles does not fit", plan_end);
    $display("tb_rx: %0d cycles, %0d launches, %0d plan checks", plan_end, t_launches,
             intents.size());

    r_last = -1;
    for (int c = 0; c < plan_end; c++) begin
      @(negedge clk);
      if (p_cfg0.exists(c)) cfg[0] = p_cfg0[c];
      if (p_cfg1.exists(c)) cfg[1] = p_cfg1[c];
      rst_n = !p_rst[c];
      recover_count = p_recover[c];
      launch_pulse = p_launch[c];
      ctx = p_launch[c] ? p_ctx[c] : random_ctx();
      servo = p_launch[c] ? p_servo[c] : servo_ctx_t'($urandom());
      for (int lane = 0; lane < NumLanes; lane++) begin
        lane_valid[lane] = p_valid[c][lane];
        lane_sof[lane]   = p_valid[c][lane] ? p_sof[c][lane] : 1'($urandom());
        lane_data[lane]  = p_valid[c][lane] ? p_data[c][lane] : $urandom();
      end
      lane_reset = p_lane_reset[c];
      vtx_valid = p_vtx_valid[c];
      vtx_crossing = p_vtx_valid[c] ? p_vtx_xing[c] : XingW'($urandom());
      vtx_z = p_vtx_valid[c] ? p_vtx_z[c] : ZW'($urandom());
      vtx_t_valid = p_vtx_valid[c] ? p_vtx_t_valid[c] : 1'(time_draw(1));
      vtx_t = p_vtx_valid[c] ? p_vtx_t[c] : VtxTimeW'(time_draw(32'hFFFF_FFFE));
      health_load = p_health_load[c];
      health_restore = p_health_load[c] ? p_health[c] : random_health_bits();

      if (!p_rst[c]) check_cycle(c);
      ref_step(c);
    end

    // Lane words around one crossing, for +dump_n=CROSSING +dump_lane=LANE
    if ($value$plusargs("dump_n=%d", dump_n) && $value$plusargs("dump_lane=%d", dump_lane)) begin
      for (int c = r_launch[dump_n] - 25; c < r_launch[dump_n] + 30; c++) begin
        $display("%0d ph %0d: v %b s %b d %h launch %b lreset %b", c, c - r_launch[dump_n],
                 p_valid[c][dump_lane], p_sof[c][dump_lane], p_data[c][dump_lane], p_launch[c],
                 p_lane_reset[c]);
      end
    end
    check_intents();
    check_coverage();
    $display("tb_rx: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rx: %0d checks failed", failed);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "tb_rx: watchdog expired");
  end

endmodule
