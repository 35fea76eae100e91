// Time correction, its LUT bus and the servo port against a reference model of the three tables
module tb_tcorr;
  import tsk_pkg::*;

  localparam int unsigned Seed = 1;
  localparam int unsigned MaxCycles = 200000;
  localparam int unsigned MaxWait = 32;
  localparam int unsigned IdleWait = 5;
  localparam int unsigned MaxCrossings = 1024;
  localparam int unsigned RecordsPerLane = CellsPerFrame;
  localparam int unsigned SlicesPerRow = LaneBlockCols / 2;
  localparam int unsigned ServoSlot = CyclesPerCrossing - 1;
  localparam int unsigned ServoStep = 4;
  localparam int unsigned FreeStrobes = 64;

  // Offset bank of the crossings, servo agent modes and the offset accesses of LUT traffic
  typedef enum int unsigned {
    ObankRandom,
    ObankBank,
    ObankFixed
  } obank_mode_e;

  typedef enum int unsigned {
    ServoReadOnly,
    ServoPassMode,
    ServoFreeMode
  } servo_mode_e;

  typedef enum int unsigned {
    OffsetAny,
    OffsetRead,
    OffsetNone
  } offset_use_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  slice_cell_t [NumSlices-1:0] cells;
  logic cell_start;
  ctx_t cell_ctx;
  servo_ctx_t cell_servo;
  event_time_t event_time;
  cfg_t [1:0] cfg;
  lut_req_t lut_req;
  lut_rsp_t lut_rsp;
  logic servo_slot;
  servo_offset_req_t [NumSlices-1:0] servo_req;
  logic [NumSlices-1:0][OffsetW-1:0] servo_rdata;
  corr_cell_t [NumSlices-1:0] corr;
  logic [NumSlices-1:0] corr_mark;
  logic corr_start;
  ctx_t corr_ctx;
  logic upset_en;
  mem_init_t mem_init;
  upset_report_t upset;
  logic tmr_err;
  logic [NumSlices-1:0] servo_bad;

  tsk_tcorr u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cell_i       (cells),
      .cell_start_i (cell_start),
      .cell_ctx_i   (cell_ctx),
      .cell_servo_i (cell_servo),
      .event_time_i (event_time),
      .cfg_i        (cfg),
      .lut_req_i    (lut_req),
      .lut_rsp_o    (lut_rsp),
      .servo_slot_o (servo_slot),
      .servo_req_i  (servo_req),
      .servo_rdata_o(servo_rdata),
      .corr_o       (corr),
      .corr_mark_o  (corr_mark),
      .corr_start_o (corr_start),
      .corr_ctx_o   (corr_ctx),
      .upset_en_i   (upset_en),
      .mem_init_i   (mem_init),
      .upset_o      (upset),
      .tmr_err_o    (tmr_err),
      .servo_bad_o  (servo_bad)
  );

  // Reference tables, fields as the specification gives them
  logic signed [OffsetW-1:0] offset_table[2][OffsetEntries];
  logic signed [WalkW-1:0] walk_table[2][WalkEntries];
  logic [FlightW-1:0] path_table[2][PathEntries];

  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  int unsigned count_high;
  int unsigned count_low;
  int unsigned count_inside;
  int unsigned count_busy_wait;
  int unsigned count_from_vtx;
  int unsigned count_top_low;
  int unsigned count_bottom_high;
  int unsigned count_boundary;
  int unsigned count_examples;
  int unsigned count_obank_differs;
  int unsigned count_marked;
  int unsigned count_servo_reads;
  int unsigned count_servo_writes;
  int unsigned count_servo_free;
  int unsigned count_servo_landed;
  int unsigned last_ack;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR: cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int unsigned table_size(input lut_id_e id);
    case (id)
      LutOffset: return OffsetEntries;
      LutWalk:   return WalkEntries;
      default:   return PathEntries;
    endcase
  endfunction

  function automatic logic [31:0] table_read(input lut_id_e id, input bit bank,
                                             input int unsigned index);
    if (index >= table_size(id)) return '0;
    case (id)
      LutOffset: return 32'(unsigned'(offset_table[bank][index]));
      LutWalk:   return 32'(unsigned'(walk_table[bank][index]));
      default:   return 32'(path_table[bank][index]);
    endcase
  endfunction

  function automatic void table_write(input lut_id_e id, input bit bank, input int unsigned index,
                                      input logic [31:0] data);
    if (index >= table_size(id)) return;
    case (id)
      LutOffset: offset_table[bank][index] = data[OffsetW-1:0];
      LutWalk:   walk_table[bank][index] = data[WalkW-1:0];
      default:   path_table[bank][index] = data[FlightW-1:0];
    endcase
  endfunction

  // Mostly realistic values, a few at the ends of each field
  function automatic logic [31:0] random_field(input lut_id_e id);
    logic [31:0] data = $urandom();
    case (id)
      LutOffset: begin
        if ($urandom_range(9) != 0) data = 32'($signed($urandom_range(1000)) - 500);
        else if ($urandom_range(1) == 0) data = 32'h0000_7FFF;
        else data = 32'h0000_8000;
      end
      LutWalk: if ($urandom_range(9) != 0) data = 32'($signed($urandom_range(400)) - 200);
      default: if ($urandom_range(9) != 0) data = 32'($urandom_range(800));
    endcase
    return data;
  endfunction

  // One LUT access as the control unit makes it, ack within the allowed wait
  task automatic lut_access(input bit write, input lut_id_e id, input bank_sel_e bank,
                            input int unsigned index, input logic [31:0] wdata,
                            input int unsigned limit, output logic [31:0] rdata);
    int unsigned waited = 0;

    lut_req = '{
        valid: 1'b1,
        write: write,
        id: id,
        bank: bank,
        index: LutIndexW'(index),
        wdata: wdata
    };
    do begin
      @(negedge clk);
      waited++;
    end while (!lut_rsp.ack && (waited <= MaxWait + 8));
    check(lut_rsp.ack && (waited <= limit), $sformatf(
          "%s of LUT %0d index %0d acked after %0d cycles",
          write ? "write" : "read",
          id,
          index,
          waited
          ));
    check(!lut_rsp.err, "LUT access with err");
    if (waited > IdleWait) count_busy_wait++;
    last_ack = cycle;
    rdata = lut_rsp.rdata;

    // The request drops in the cycle after the ack
    @(negedge clk);
    lut_req = '0;
    @(negedge clk);
  endtask

  task automatic lut_write(input lut_id_e id, input bank_sel_e bank, input int unsigned index,
                           input logic [31:0] data, input int unsigned limit);
    logic [31:0] unused;
    lut_access(1'b1, id, bank, index, data, limit, unused);
    if (bank != BankSel1) table_write(id, 1'b0, index, data);
    if (bank != BankSel0) table_write(id, 1'b1, index, data);
  endtask

  task automatic lut_check_read(input lut_id_e id, input bit bank, input int unsigned index,
                                input int unsigned limit);
    logic [31:0] rdata;
    lut_access(1'b0, id, bank ? BankSel1 : BankSel0, index, $urandom(), limit, rdata);
    check(rdata == table_read(id, bank, index), $sformatf(
          "read of LUT %0d bank %0d index %0d gave %h, expected %h",
          id,
          bank,
          index,
          rdata,
          table_read(
              id, bank, index
          )
          ));
  endtask

  // Crossings and their cells
  ctx_t crossing_ctx[MaxCrossings];
  servo_ctx_t crossing_servo[MaxCrossings];
  int unsigned crossing_start[MaxCrossings];
  int crossing_event[MaxCrossings];
  bit crossing_example[MaxCrossings];
  int unsigned example_lane[MaxCrossings];
  tcorr_t example_want[MaxCrossings];
  int unsigned record_count[MaxCrossings][NumLanes];
  cell_rec_t record[MaxCrossings][NumLanes][RecordsPerLane];
  int unsigned launched;
  int unsigned checked;
  bit traffic_done;
  bit traffic_bank;
  bit traffic_random_bank;
  bit traffic_full;
  bit traffic_gaps;
  obank_mode_e traffic_obank_mode;
  bit traffic_obank;
  int unsigned traffic_pass_percent;
  bit servo_written[2][OffsetEntries];
  servo_mode_e servo_mode;
  bit servo_bank;
  int unsigned servo_strobes;
  bit slot_expected[int unsigned];

  // The offset is read at the crossing's offset bank, everything else at its bank
  function automatic tcorr_t reference(input int unsigned index, input int unsigned lane,
                                       input cell_rec_t rec);
    int unsigned bank;
    int unsigned obank;
    int unsigned channel;
    int unsigned ring;
    longint x;

    bank = 32'(crossing_ctx[index].bank);
    obank = 32'(crossing_servo[index].obank);
    channel = 128 * lane + 8 * 32'(rec.tower) + 32'(rec.depth);
    if (obank != bank) count_obank_differs++;
    if (servo_written[obank][channel]) count_servo_landed++;
    ring = 4 * (lane / 6) + 32'(rec.tower) / 4;
    x = longint'(rec.time_raw);
    x -= longint'(offset_table[obank][channel]);
    x -= longint'(walk_table[bank][32'(rec.energy)/4]);
    x -= longint'(crossing_event[index]);
    x -= longint'(path_table[bank][128*ring+16*32'(rec.depth)+32'(crossing_ctx[index].zbin)]);
    if (x > 4095) begin
      count_high++;
      if (crossing_event[index] == -34816) count_bottom_high++;
      return 13'sd4095;
    end
    if (x < -4096) begin
      count_low++;
      if (crossing_event[index] == 34814) count_top_low++;
      return -13'sd4096;
    end
    count_inside++;
    return TCorrW'(x);
  endfunction

  function automatic void make_crossing(input int unsigned index);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      record_count[index][l] = ($urandom_range(7) == 0) ? 0 : $urandom_range(RecordsPerLane);
      if (traffic_full) record_count[index][l] = RecordsPerLane;
      for (int unsigned r = 0; r < RecordsPerLane; r++) begin
        record[index][l][r] = cell_rec_t'($urandom());
        record[index][l][r].sat = $urandom_range(7) == 0;
      end
    end
  endfunction

  function automatic void drive_slot(input int unsigned index, input int unsigned slot,
                                     input bit active);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      slice_cell_t entry;
      logic [63:0] noise;
      int unsigned lane;
      int unsigned rec;

      noise = {$urandom(), $urandom()};
      entry = noise[$bits(slice_cell_t)-1:0];
      entry.valid = 1'b0;
      lane = 2 * s + ((slot >= CellsPerFrame) ? 1 : 0);
      rec = (slot >= CellsPerFrame) ? slot - CellsPerFrame : slot;
      if (active && (slot < CellSlots) && (rec < record_count[index][lane])) begin
        entry.valid = 1'b1;
        entry.lane_odd = lane[0];
        entry.rec = record[index][lane][rec];
        entry.bank = crossing_ctx[index].bank;
        entry.obank = crossing_servo[index].obank;
        entry.mark = crossing_servo[index].mark;
        entry.zbin = crossing_ctx[index].zbin;
        entry.seq_par = crossing_ctx[index].seq[0];
      end
      cells[s] = entry;
    end
  endfunction

  // Vertex time of a crossing, at either end of its range one time in four
  function automatic int vertex_time();
    case ($urandom_range(
        7
    ))
      0: return 2047;
      1: return -2048;
      default: return $urandom_range(4095) - 2048;
    endcase
  endfunction

  // One crossing of 11 slots, its event time driven only in the start cycle
  task automatic drive_crossing(input int unsigned index);
    if (index >= MaxCrossings) $fatal(1, "tb_tcorr: more than %0d crossings", MaxCrossings);
    crossing_start[index] = cycle;
    launched++;
    if (crossing_servo[index].pass) slot_expected[cycle+ServoSlot] = 1'b1;
    for (int unsigned slot = 0; slot < CyclesPerCrossing; slot++) begin
      cell_start = slot == 0;
      cell_ctx   = crossing_ctx[index];
      cell_servo = slot == 0 ? crossing_servo[index] : servo_ctx_t'($urandom());
      event_time = slot == 0 ? EventTimeW'(crossing_event[index]) : EventTimeW'($urandom());
      drive_slot(index, slot, 1'b1);
      @(negedge clk);
    end
    cell_start = 1'b0;
    cell_servo = servo_ctx_t'($urandom());
    event_time = EventTimeW'($urandom());
    drive_slot(0, 0, 1'b0);
  endtask

  // Cell stream: crossings every 11 cycles with a few gaps, T0 per phase. A share of the
  // crossings takes its event time from a vertex, E = VTX_T_OFFSET + t, and the others T0.
  task automatic run_traffic(
      input int unsigned crossings, input logic signed [T0W-1:0] t0_bank0,
      input logic signed [T0W-1:0] t0_bank1, input int unsigned vertex_percent = 0,
      input logic signed [T0W-1:0] offset_bank0 = 0, input logic signed [T0W-1:0] offset_bank1 = 0);
    seq_t seq = seq_t'($urandom());
    int   last_event;
    int   last_end;
    cfg[0].t0 = t0_bank0;
    cfg[1].t0 = t0_bank1;
    cfg[0].vtx_t_offset = offset_bank0;
    cfg[1].vtx_t_offset = offset_bank1;
    cfg[0].vtx_time_en = vertex_percent != 0;
    cfg[1].vtx_time_en = vertex_percent != 0;
    last_end = -1;
    for (int unsigned n = 0; n < crossings; n++) begin
      int unsigned index;
      logic [127:0] noise;
      bit from_vtx;

      index = launched;
      noise = {$urandom(), $urandom(), $urandom(), $urandom()};
      crossing_ctx[index] = noise[$bits(ctx_t)-1:0];
      crossing_ctx[index].seq = seq++;
      crossing_ctx[index].bank = traffic_random_bank ? 1'($urandom()) : traffic_bank;
      crossing_servo[index] = servo_ctx_t'($urandom());
      case (traffic_obank_mode)
        ObankRandom: ;
        ObankBank: crossing_servo[index].obank = crossing_ctx[index].bank;
        default: crossing_servo[index].obank = traffic_obank;
      endcase
      crossing_servo[index].pass = $urandom_range(99) < traffic_pass_percent;
      from_vtx = $urandom_range(99) < vertex_percent;
      crossing_ctx[index].time_from_vtx = from_vtx;
      if (from_vtx) begin
        crossing_event[index] = int'(crossing_ctx[index].bank ? offset_bank1 : offset_bank0) +
            vertex_time();
        count_from_vtx++;
      end else begin
        crossing_event[index] = int'(crossing_ctx[index].bank ? t0_bank1 : t0_bank0);
      end
      crossing_example[index] = 1'b0;
      make_crossing(index);

      // A crossing right after one with another event time and a cell in slot 9, with a cell
      // of its own in slot 0
      if (last_end == int'(cycle) && crossing_event[index] != last_event &&
          record_count[index-1][1] == RecordsPerLane && record_count[index][0] != 0) begin
        count_boundary++;
      end
      drive_crossing(index);
      last_event = crossing_event[index];
      last_end   = int'(cycle);
      if (traffic_gaps && $urandom_range(7) == 0) repeat ($urandom_range(20)) @(negedge clk);
    end
    repeat (20) @(negedge clk);
  endtask

  // The three examples of the specification's time correction section, each one cell of lane 2
  // (slice 1, slot 0) with its own channel, walk and path entries in bank 0
  task automatic run_examples();
    localparam int unsigned Lane = 2;
    int event_times[3] = '{34814, -34816, 75};
    int raw_times[3] = '{4095, 0, 1000};
    int offsets[3] = '{0, 0, 20};
    int walks[3] = '{0, 0, 5};
    int flights[3] = '{0, 0, 300};
    int wants[3] = '{-4096, 4095, 600};
    seq_t seq = seq_t'($urandom());

    cfg[0].vtx_time_en = 1'b1;
    cfg[1].vtx_time_en = 1'b1;
    for (int unsigned example = 0; example < 3; example++) begin
      int unsigned index;
      cell_rec_t   rec;

      // Tower and depth 0 for the first two, tower 1 depth 1 for the third, energy 4k
      rec = '0;
      rec.tower = TowerIdxW'(example == 2);
      rec.depth = DepthW'(example == 2);
      rec.energy = CellEW'(4 * example);
      rec.time_raw = CellTW'(raw_times[example]);
      lut_write(LutOffset, BankSel0, 128 * Lane + 8 * 32'(rec.tower) + 32'(rec.depth),
                32'(offsets[example]), IdleWait);
      lut_write(LutWalk, BankSel0, 32'(rec.energy) / 4, 32'(walks[example]), IdleWait);
      lut_write(LutPath, BankSel0, 16 * 32'(rec.depth), 32'(flights[example]), IdleWait);

      index = launched;
      crossing_ctx[index] = '0;
      crossing_servo[index] = '0;
      crossing_ctx[index].seq = seq++;
      crossing_ctx[index].time_from_vtx = 1'b1;
      crossing_event[index] = event_times[example];
      crossing_example[index] = 1'b1;
      example_lane[index] = Lane;
      example_want[index] = TCorrW'(wants[example]);
      record_count[index] = '{default: 0};
      record_count[index][Lane] = 1;
      record[index][Lane][0] = rec;
      drive_crossing(index);
    end
    repeat (20) @(negedge clk);
  endtask

  // Output checker: a constant latency, then every slot against the reference
  int unsigned latency;
  bit latency_known;

  initial begin
    int unsigned index;
    int unsigned slot;
    bit in_crossing;

    in_crossing = 1'b0;
    index = 0;
    slot = 0;
    forever begin
      @(negedge clk);
      if (!rst_n) continue;
      check(lut_rsp.ack || (lut_rsp == '0), "response not zero without ack");
      check(servo_slot == slot_expected.exists(cycle), $sformatf(
            "servo slot %0d, expected %0d", servo_slot, slot_expected.exists(cycle)));
      if (corr_start) begin
        check(checked < launched, "start without a crossing");
        index = checked;
        checked++;
        if (!latency_known) begin
          latency = cycle - crossing_start[index];
          latency_known = 1'b1;
          $display("tb_tcorr: latency %0d cycles", latency);
        end
        check(cycle - crossing_start[index] == latency, $sformatf(
              "crossing %0d out after %0d cycles", index, cycle - crossing_start[index]));
        check(corr_ctx == crossing_ctx[index], $sformatf("crossing %0d context differs", index));
        in_crossing = 1'b1;
        slot = 0;
      end
      for (int unsigned s = 0; s < NumSlices; s++) begin
        int unsigned lane;
        int unsigned rec;
        bit want_valid;

        lane = 2 * s + ((slot >= CellsPerFrame) ? 1 : 0);
        rec = (slot >= CellsPerFrame) ? slot - CellsPerFrame : slot;
        want_valid = in_crossing && (slot < CellSlots) && (rec < record_count[index][lane]);
        check(corr[s].valid == want_valid, $sformatf(
              "crossing %0d slot %0d slice %0d valid %0d", index, slot, s, corr[s].valid));
        if (want_valid && corr[s].valid) begin
          cell_rec_t r;
          tcorr_t want;

          r = record[index][lane][rec];
          want = reference(index, lane, r);
          check(
              (corr[s].lane_odd == lane[0]) && (corr[s].tower == r.tower)
                && (corr[s].depth == r.depth) && (corr[s].energy == r.energy) && (corr[s].sat == r.sat)
                && (corr[s].bank == crossing_ctx[index].bank)
                && (corr[s].seq_par == crossing_ctx[index].seq[0])
                && (corr_mark[s] == crossing_servo[index].mark),
              $sformatf("crossing %0d slot %0d slice %0d fields differ", index, slot, s));
          if (corr_mark[s]) count_marked++;
          if (crossing_example[index] && lane == example_lane[index]) begin
            check(corr[s].tcorr == example_want[index], $sformatf(
                  "example crossing %0d: t %0d, the specification gives %0d",
                  index,
                  corr[s].tcorr,
                  example_want[index]
                  ));
            count_examples++;
          end
          check(corr[s].tcorr == want, $sformatf(
                "crossing %0d lane %0d record %0d: t %0d, expected %0d",
                index,
                lane,
                rec,
                corr[s].tcorr,
                want
                ));
        end
      end
      if (in_crossing) begin
        slot++;
        if (slot == CyclesPerCrossing) in_crossing = 1'b0;
      end
    end
  end

  // Servo agent. A request goes out in the cycle after each servo slot, or every
  // ServoFreeSpacing cycles in free mode. In a pass and in free mode even strobes read channel
  // c of the servo's bank and odd strobes write the word read plus a step into the other bank,
  // as the servo does. Otherwise it reads random channels of the servo's bank. Every read word
  // is checked two cycles after its RAM cycle.
  initial begin : servo_agent
    bit slot_seen;
    bit read_pending;
    bit read_late;
    int unsigned free_wait;
    logic [OffsetW-1:0] read_want[NumSlices];
    int unsigned read_index[NumSlices];
    logic [OffsetW-1:0] pass_word[NumSlices];

    slot_seen = 1'b0;
    read_pending = 1'b0;
    read_late = 1'b0;
    free_wait = 0;
    servo_req = '0;
    forever begin
      bit go;

      @(negedge clk);

      // Word of the RAM cycle before the last
      if (read_late) begin
        for (int unsigned s = 0; s < NumSlices; s++) begin
          check(!servo_bad[s], $sformatf("servo read of offset %0d flagged bad", read_index[s]));
          check(servo_rdata[s] == read_want[s], $sformatf(
                "servo read of offset %0d gave %h, expected %h",
                read_index[s],
                servo_rdata[s],
                read_want[s]
                ));
          pass_word[s] = servo_rdata[s];
        end
        count_servo_reads++;
      end
      read_late = read_pending;
      read_pending = 1'b0;

      for (int unsigned s = 0; s < NumSlices; s++) begin
        logic [63:0] noise;
        noise = {$urandom(), $urandom()};
        servo_req[s] = noise[$bits(servo_offset_req_t)-1:0];
        servo_req[s].en = 1'b0;
      end

      if (servo_mode == ServoFreeMode) begin
        go = free_wait == 0;
        free_wait = go ? ServoFreeSpacing - 1 : free_wait - 1;
        if (go) count_servo_free++;
      end else begin
        go = slot_seen;
        free_wait = 0;
      end
      slot_seen = servo_slot && rst_n;

      if (go) begin
        bit write;
        int unsigned channel;

        write   = (servo_mode != ServoReadOnly) && servo_strobes[0];
        channel = (servo_strobes / 2) % ServoChannels;
        for (int unsigned s = 0; s < NumSlices; s++) begin
          int unsigned index;
          bit bank;

          if (servo_mode == ServoReadOnly) channel = $urandom_range(ServoChannels - 1);
          bank = write ? !servo_bank : servo_bank;
          index = ServoChannels * s + channel;
          servo_req[s].en = 1'b1;
          servo_req[s].we = write;
          servo_req[s].bank = bank;
          servo_req[s].channel = ServoChannelW'(channel);
          if (write) begin
            servo_req[s].wdata = pass_word[s] + OffsetW'(ServoStep);
            offset_table[bank][index] = servo_req[s].wdata;
            servo_written[bank][index] = 1'b1;
          end else begin
            read_want[s]  = offset_table[bank][index];
            read_index[s] = index;
          end
        end
        read_pending = !write;
        if (write) count_servo_writes++;
        servo_strobes++;
      end
    end
  end

  // LUT traffic alongside the cell stream, on the bank the cells do not use
  // While the servo owns the offsets the bus only reads the bank that the servo reads, or
  // leaves the offsets alone.
  task automatic lut_background(input bit bank, input offset_use_e offset_use = OffsetAny);
    while (!traffic_done) begin
      lut_id_e id;
      int unsigned index;
      bit write;

      case ($urandom_range(
          2
      ))
        0: id = (offset_use == OffsetNone) ? LutWalk : LutOffset;
        1: id = LutWalk;
        default: id = LutPath;
      endcase
      index = $urandom_range(table_size(id) - 1);
      write = ($urandom_range(1) == 0) && !(id == LutOffset && offset_use != OffsetAny);
      if (write) begin
        lut_write(id, bank ? BankSel1 : BankSel0, index, random_field(id), MaxWait);
      end else if (id == LutOffset && offset_use == OffsetRead) begin
        lut_check_read(id, servo_bank, index, MaxWait);
      end else begin
        lut_check_read(id, 1'($urandom()), index, MaxWait);
      end
      repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

  initial begin
    int unsigned walk_ack;
    int unsigned offset_ack;
    int unsigned last_slot;

    void'($urandom(Seed));
    cells = '0;
    cell_start = 1'b0;
    cell_ctx = '0;
    cell_servo = '0;
    event_time = '0;
    cfg = '0;
    upset_en = 1'b0;
    mem_init = '0;
    lut_req = '0;
    launched = 0;
    checked = 0;
    traffic_done = 1'b0;
    traffic_random_bank = 1'b1;
    traffic_bank = 1'b0;
    traffic_full = 1'b0;
    traffic_gaps = 1'b1;
    traffic_obank_mode = ObankRandom;
    traffic_obank = 1'b0;
    traffic_pass_percent = 30;
    servo_mode = ServoReadOnly;
    servo_bank = 1'b0;
    servo_strobes = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Load every entry of both banks with nothing in flight, so each ack comes at once
    for (int unsigned id = 32'(LutOffset); id <= 32'(LutPath); id++) begin
      for (int unsigned index = 0; index < table_size(lut_id_e'(id)); index++) begin
        if ($urandom_range(3) == 0) begin
          lut_write(lut_id_e'(id), BankSel0, index, random_field(lut_id_e'(id)), IdleWait);
          lut_write(lut_id_e'(id), BankSel1, index, random_field(lut_id_e'(id)), IdleWait);
        end else begin
          lut_write(lut_id_e'(id), BankSelBoth, index, random_field(lut_id_e'(id)), IdleWait);
        end
      end
    end

    // Reads of both banks, the ends of each table and past them
    for (int unsigned n = 0; n < 600; n++) begin
      lut_id_e id;
      id = lut_id_e'($urandom_range(32'(LutPath)));
      lut_check_read(id, 1'($urandom()), $urandom_range(table_size(id) - 1), IdleWait);
    end
    for (int unsigned id = 32'(LutOffset); id <= 32'(LutPath); id++) begin
      int unsigned size;
      size = table_size(lut_id_e'(id));
      for (int unsigned bank = 0; bank < 2; bank++) begin
        lut_check_read(lut_id_e'(id), 1'(bank), 0, IdleWait);
        lut_check_read(lut_id_e'(id), 1'(bank), size - 1, IdleWait);
        lut_check_read(lut_id_e'(id), 1'(bank), size, IdleWait);
      end

      // A write past the end acks and changes nothing
      lut_write(lut_id_e'(id), BankSelBoth, size + 3, 32'hFFFF_FFFF, IdleWait);
      lut_write(lut_id_e'(id), BankSelBoth, (1 << 13) + 3, 32'hFFFF_FFFF, IdleWait);
      for (int unsigned bank = 0; bank < 2; bank++)
      lut_check_read(lut_id_e'(id), 1'(bank), 3, IdleWait);
    end

    // Requests of other units are never acked
    for (int unsigned id = 32'(LutWeight); id <= 32'(LutSpyVtx); id++) begin
      lut_req = '{
          valid: 1'b1,
          write: 1'b0,
          id: lut_id_e'(id),
          bank: BankSel0,
          index: '0,
          wdata: '0
      };
      repeat (MaxWait + 4) begin
        @(negedge clk);
        check(!lut_rsp.ack, $sformatf("ack for LUT %0d", id));
      end
      lut_req = '0;
      @(negedge clk);
    end

    // Cell traffic at small T0, then T0 at both ends of its range
    run_traffic(60, 16'sd120, -16'sd75);
    run_traffic(20, -16'sh8000, 16'sh7FFF);
    run_traffic(20, 16'sd0, 16'sd0);

    // Event times from the vertex among crossings on T0, then at both ends of their range
    run_traffic(80, 16'sd120, -16'sd75, 60, 16'sd40, -16'sd90);
    run_traffic(40, 16'sd0, 16'sd0, 80, 16'sh7FFF, -16'sh8000);
    run_traffic(40, 16'sd0, 16'sd0, 80, -16'sh8000, 16'sh7FFF);
    run_examples();

    // Writes to bank 1 while bank 0 runs, then bank 1 runs on what was written
    traffic_random_bank = 1'b0;
    traffic_bank = 1'b0;
    traffic_obank_mode = ObankBank;
    fork
      run_traffic(80, 16'sd33, 16'sd0, 50, -16'sd300, 16'sd0);
      lut_background(1'b1);
    join_any
    traffic_done = 1'b1;
    wait fork;
    traffic_bank = 1'b1;
    run_traffic(40, 16'sd0, -16'sd20);

    // A servo pass on offset bank 0 writes bank 1 beside cells and LUT traffic
    traffic_bank = 1'b0;
    traffic_obank_mode = ObankFixed;
    traffic_obank = 1'b0;
    traffic_pass_percent = 80;
    servo_bank = 1'b0;
    servo_strobes = 0;
    servo_mode = ServoPassMode;
    traffic_done = 1'b0;
    fork
      run_traffic(120, 16'sd50, -16'sd50, 30, 16'sd10, -16'sd10);
      lut_background(1'b1, OffsetRead);
    join_any
    traffic_done = 1'b1;
    wait fork;

    // With every lane full a walk read still gets slot 10, while an offset read waits for the
    // end of the pass crossings
    traffic_full = 1'b1;
    traffic_gaps = 1'b0;
    traffic_pass_percent = 100;
    fork
      run_traffic(4, 16'sd0, 16'sd0);
      begin
        repeat (14) @(negedge clk);
        lut_check_read(LutWalk, 1'b0, 17, MaxWait);
        walk_ack = last_ack;
        lut_check_read(LutOffset, servo_bank, 300, MaxWait);
        offset_ack = last_ack;
      end
    join
    last_slot = crossing_start[launched-1] + ServoSlot;
    check(walk_ack < last_slot, $sformatf(
          "walk read acked in cycle %0d, after the last servo slot %0d", walk_ack, last_slot));
    check(offset_ack > last_slot, $sformatf(
          "offset read acked in cycle %0d, before the last servo slot %0d", offset_ack, last_slot));

    // After the swap the cells read what the pass wrote
    traffic_full = 1'b0;
    traffic_gaps = 1'b1;
    traffic_random_bank = 1'b1;
    traffic_pass_percent = 30;
    servo_mode = ServoReadOnly;
    servo_bank = 1'b1;
    traffic_obank = 1'b1;
    run_traffic(60, 16'sd0, 16'sd25);

    // Free mode without crossings, one access every ServoFreeSpacing cycles, with walk and
    // path traffic on the bus
    servo_bank = 1'b0;
    servo_strobes = 0;
    servo_mode = ServoFreeMode;
    traffic_done = 1'b0;
    fork
      repeat (FreeStrobes * ServoFreeSpacing) @(negedge clk);
      lut_background(1'b1, OffsetNone);
    join_any
    traffic_done = 1'b1;
    wait fork;
    servo_mode = ServoReadOnly;
    repeat (4) @(negedge clk);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned channel = 0; channel < FreeStrobes / 2; channel++) begin
        lut_check_read(LutOffset, 1'b1, ServoChannels * s + channel, IdleWait);
      end
    end

    repeat (40) @(negedge clk);
    check(checked == launched, $sformatf("%0d crossings in, %0d out", launched, checked));
    check(count_high != 0, "no cell saturated high");
    check(count_low != 0, "no cell saturated low");
    check(count_inside != 0, "no cell inside the range");
    check(count_busy_wait != 0, "no LUT access had to wait for a free cycle");
    check(count_from_vtx != 0, "no crossing took its event time from a vertex");
    check(count_top_low != 0, "no cell saturated low at the top event time");
    check(count_bottom_high != 0, "no cell saturated high at the bottom event time");
    check(count_boundary != 0, "no crossing met one with another event time");
    check(count_examples == 3, $sformatf("%0d of the 3 examples checked", count_examples));
    check(count_obank_differs != 0, "no cell on an offset bank other than its bank");
    check(count_marked != 0, "no marked cell");
    check(count_servo_reads != 0, "no servo read");
    check(count_servo_writes != 0, "no servo write");
    check(count_servo_landed != 0, "no cell read an offset that the servo wrote");
    check(count_servo_free >= FreeStrobes, $sformatf("%0d free accesses", count_servo_free));
    $display("tb_tcorr: %0d crossings, %0d high, %0d low, %0d inside, %0d waited accesses",
             launched, count_high, count_low, count_inside, count_busy_wait);
    $display("tb_tcorr: %0d times from a vertex, %0d and %0d saturated at the ends, %0d boundaries",
             count_from_vtx, count_top_low, count_bottom_high, count_boundary);
    $display("tb_tcorr: %0d servo reads, %0d writes, %0d free, %0d cells on servo offsets",
             count_servo_reads, count_servo_writes, count_servo_free, count_servo_landed);
    $display("tb_tcorr: %0d cells on another offset bank, %0d marked", count_obank_differs,
             count_marked);
    $display("tb_tcorr: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_tcorr: %0d checks failed", failed);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "tb_tcorr: watchdog expired");
  end

endmodule
