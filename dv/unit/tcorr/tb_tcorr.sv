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
    ServoFreeMode,
    ServoOff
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
  bit crossing_upset_en[MaxCrossings];
  int unsigned count_bad_cells;
  int unsigned count_mem_init;

  // Uncorrectable words of the model, by table, copy and word address
  bit bad_word[int unsigned];

  function automatic int unsigned word_key(input int unsigned table_index, input int unsigned copy,
                                           input int unsigned addr);
    return (table_index << 24) | (copy << 16) | addr;
  endfunction

  function automatic bit cell_bad(input int unsigned index, input int unsigned lane,
                                  input cell_rec_t rec);
    int unsigned bank;
    int unsigned obank;
    int unsigned copy;
    bank  = 32'(crossing_ctx[index].bank);
    obank = 32'(crossing_servo[index].obank);
    copy  = lane / 2;
    return bad_word.exists(
        word_key(0, copy, offset_word(obank, lane, rec))
    ) || bad_word.exists(
        word_key(1, copy, walk_word(bank, rec))
    ) || bad_word.exists(
        word_key(2, copy, path_word(bank, rec, crossing_ctx[index].zbin))
    );
  endfunction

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
    crossing_upset_en[index] = upset_en;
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

          bit bad;

          r = record[index][lane][rec];
          want = reference(index, lane, r);
          bad = !r.sat && cell_bad(index, lane, r);
          if (bad) count_bad_cells++;
          check(corr[s].upset == (bad && crossing_upset_en[index]), $sformatf(
                "crossing %0d slot %0d slice %0d upset %0d", index, slot, s, corr[s].upset));
          check(
              (corr[s].lane_odd == lane[0]) && (corr[s].tower == r.tower)
                && (corr[s].depth == r.depth) && (corr[s].energy == r.energy)
                && (corr[s].sat == (r.sat || bad))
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
          check(cell_bad(index, lane, r) || (corr[s].tcorr == want), $sformatf(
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
      if (servo_mode == ServoOff) begin
        read_pending = 1'b0;
        read_late = 1'b0;
        continue;
      end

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

  // Word addresses of the specification's Location table
  function automatic int unsigned offset_word(input int unsigned obank, input int unsigned lane,
                                              input cell_rec_t rec);
    return 256 * obank + 128 * (lane % 2) + 8 * 32'(rec.tower) + 32'(rec.depth);
  endfunction

  function automatic int unsigned walk_word(input int unsigned bank, input cell_rec_t rec);
    return 1024 * bank + 32'(rec.energy) / 4;
  endfunction

  function automatic int unsigned path_word(input int unsigned bank, input cell_rec_t rec,
                                            input zbin_t zbin);
    return 512 * bank + 128 * (32'(rec.tower) / 4) + 16 * 32'(rec.depth) + 32'(zbin);
  endfunction

  // Code word of a field, from the specification's Code section
  function automatic logic [31:0] code_word(input logic [25:0] data, input int unsigned width);
    logic [4:0] check_bits;
    logic [31:0] code;
    int unsigned column;

    check_bits = '0;
    column = 2;
    for (int unsigned i = 0; i < width; i++) begin
      do column++; while ((column & (column - 1)) == 0);
      if (data[i]) check_bits ^= 5'(column);
    end
    code = 32'(data) & ((32'd1 << width) - 1);
    code |= 32'(check_bits) << width;
    code |= 32'(^code) << (width + 5);
    return code;
  endfunction

  function automatic int unsigned code_width(input int unsigned table_index);
    return (table_index == 0) ? OffsetCodeW : WalkCodeW;
  endfunction

  function automatic int unsigned field_width(input int unsigned table_index);
    return (table_index == 0) ? OffsetW : WalkW;
  endfunction

  // Backdoor of the RAM models of each slice: offset and path in 256-word macros, walk in one
  // 2,048-word macro
  for (genvar s = 0; s < NumSlices; s++) begin : g_backdoor
    function automatic logic [38:0] peek(input int unsigned table_index, input int unsigned addr);
      case (table_index)
        0:
        case (addr / 256)
          0:
          return 39'(u_dut.g_slice[s].u_slice.u_offset.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[addr%256]);
          default:
          return 39'(u_dut.g_slice[s].u_slice.u_offset.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[addr%256]);
        endcase
        1:
        return u_dut.g_slice[s].u_slice.u_walk.g_macro.g_depth[0].g_width[0].g_2048x39.u_macro.mem[addr];
        default:
        case (addr / 256)
          0:
          return 39'(u_dut.g_slice[s].u_slice.u_path.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[addr%256]);
          1:
          return 39'(u_dut.g_slice[s].u_slice.u_path.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[addr%256]);
          2:
          return 39'(u_dut.g_slice[s].u_slice.u_path.g_macro.g_depth[2].g_width[0].g_256x34.u_macro.mem[addr%256]);
          default:
          return 39'(u_dut.g_slice[s].u_slice.u_path.g_macro.g_depth[3].g_width[0].g_256x34.u_macro.mem[addr%256]);
        endcase
      endcase
    endfunction

    function automatic void poke(input int unsigned table_index, input int unsigned addr,
                                 input logic [38:0] value);
      case (table_index)
        0:
        case (addr / 256)
          0:
          u_dut.g_slice[s].u_slice.u_offset.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[addr%256] = value[33:0];
          default:
          u_dut.g_slice[s].u_slice.u_offset.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[addr%256] = value[33:0];
        endcase
        1:
        u_dut.g_slice[s].u_slice.u_walk.g_macro.g_depth[0].g_width[0].g_2048x39.u_macro.mem[addr] = value;
        default:
        case (addr / 256)
          0:
          u_dut.g_slice[s].u_slice.u_path.g_macro.g_depth[0].g_width[0].g_256x34.u_macro.mem[addr%256] = value[33:0];
          1:
          u_dut.g_slice[s].u_slice.u_path.g_macro.g_depth[1].g_width[0].g_256x34.u_macro.mem[addr%256] = value[33:0];
          2:
          u_dut.g_slice[s].u_slice.u_path.g_macro.g_depth[2].g_width[0].g_256x34.u_macro.mem[addr%256] = value[33:0];
          default:
          u_dut.g_slice[s].u_slice.u_path.g_macro.g_depth[3].g_width[0].g_256x34.u_macro.mem[addr%256] = value[33:0];
        endcase
      endcase
    endfunction
  end

  function automatic logic [38:0] mem_peek(input int unsigned copy, input int unsigned table_index,
                                           input int unsigned addr);
    case (copy)
      0: return g_backdoor[0].peek(table_index, addr);
      1: return g_backdoor[1].peek(table_index, addr);
      2: return g_backdoor[2].peek(table_index, addr);
      3: return g_backdoor[3].peek(table_index, addr);
      4: return g_backdoor[4].peek(table_index, addr);
      5: return g_backdoor[5].peek(table_index, addr);
      6: return g_backdoor[6].peek(table_index, addr);
      7: return g_backdoor[7].peek(table_index, addr);
      8: return g_backdoor[8].peek(table_index, addr);
      9: return g_backdoor[9].peek(table_index, addr);
      10: return g_backdoor[10].peek(table_index, addr);
      11: return g_backdoor[11].peek(table_index, addr);
      12: return g_backdoor[12].peek(table_index, addr);
      13: return g_backdoor[13].peek(table_index, addr);
      14: return g_backdoor[14].peek(table_index, addr);
      15: return g_backdoor[15].peek(table_index, addr);
      16: return g_backdoor[16].peek(table_index, addr);
      default: return g_backdoor[17].peek(table_index, addr);
    endcase
  endfunction

  function automatic void mem_poke(input int unsigned copy, input int unsigned table_index,
                                   input int unsigned addr, input logic [38:0] value);
    case (copy)
      0: g_backdoor[0].poke(table_index, addr, value);
      1: g_backdoor[1].poke(table_index, addr, value);
      2: g_backdoor[2].poke(table_index, addr, value);
      3: g_backdoor[3].poke(table_index, addr, value);
      4: g_backdoor[4].poke(table_index, addr, value);
      5: g_backdoor[5].poke(table_index, addr, value);
      6: g_backdoor[6].poke(table_index, addr, value);
      7: g_backdoor[7].poke(table_index, addr, value);
      8: g_backdoor[8].poke(table_index, addr, value);
      9: g_backdoor[9].poke(table_index, addr, value);
      10: g_backdoor[10].poke(table_index, addr, value);
      11: g_backdoor[11].poke(table_index, addr, value);
      12: g_backdoor[12].poke(table_index, addr, value);
      13: g_backdoor[13].poke(table_index, addr, value);
      14: g_backdoor[14].poke(table_index, addr, value);
      15: g_backdoor[15].poke(table_index, addr, value);
      16: g_backdoor[16].poke(table_index, addr, value);
      default: g_backdoor[17].poke(table_index, addr, value);
    endcase
  endfunction

  // Stored bits of one word flipped. Two flips leave the word uncorrectable.
  function automatic void flip(input int unsigned copy, input int unsigned table_index,
                               input int unsigned addr, input int unsigned first,
                               input int first_more = -1);
    logic [38:0] word;
    word = mem_peek(copy, table_index, addr);
    word[first] = !word[first];
    if (first_more >= 0) begin
      word[first_more] = !word[first_more];
      bad_word[word_key(table_index, copy, addr)] = 1'b1;
    end
    mem_poke(copy, table_index, addr, word);
  endfunction

  // Field held by a word in the model tables
  function automatic logic [31:0] model_field(
      input int unsigned copy, input int unsigned table_index, input int unsigned addr);
    int unsigned bank;
    int unsigned local_index;
    case (table_index)
      0: begin
        bank = addr / 256;
        local_index = addr % 256;
        return 32'(unsigned'(offset_table[bank][256*copy+local_index]));
      end
      1: return 32'(unsigned'(walk_table[addr/1024][addr%1024]));
      default: begin
        bank = addr / 512;
        local_index = addr % 512;
        return 32'(path_table[bank][512*(copy/SlicesPerRow)+local_index]);
      end
    endcase
  endfunction

  function automatic bit word_clean(input int unsigned copy, input int unsigned table_index,
                                    input int unsigned addr);
    return mem_peek(copy, table_index, addr) ==
        39'(code_word(26'(model_field(copy, table_index, addr)), field_width(table_index)));
  endfunction

  // Reports of the unit, summed from a clear
  int unsigned   seen_corrected;
  int unsigned   seen_uncorrectable;
  int unsigned   seen_found;
  upset_report_t first_found;

  always @(negedge clk) begin
    if (rst_n) begin
      seen_corrected += 32'(upset.corrected);
      seen_uncorrectable += 32'(upset.uncorrectable);
      if (upset.found) begin
        if (seen_found == 0) first_found = upset;
        seen_found++;
      end
      check(!tmr_err, "three-copy register error without an upset");
    end
  end

  task automatic clear_reports();
    seen_corrected = 0;
    seen_uncorrectable = 0;
    seen_found = 0;
    first_found = '0;
  endtask

  task automatic check_reports(input string what, input int unsigned corrected,
                               input int unsigned uncorrectable, input bit found,
                               input upset_mem_e memory = MemOffset, input int unsigned copy = 0,
                               input int unsigned addr = 0);
    check(seen_corrected == corrected && seen_uncorrectable == uncorrectable, $sformatf(
          "%s: %0d corrected and %0d uncorrectable reported, expected %0d and %0d",
          what,
          seen_corrected,
          seen_uncorrectable,
          corrected,
          uncorrectable
          ));
    check((seen_found != 0) == found, $sformatf("%s: found %0d", what, seen_found));
    if (found && seen_found != 0) begin
      check(
          first_found.memory == memory && 32'(first_found.copy) == copy
            && 32'(first_found.addr) == addr,
          $sformatf(
          "%s: located table %0d copy %0d word %0d, expected %0d %0d %0d",
          what,
          first_found.memory,
          first_found.copy,
          first_found.addr,
          memory,
          copy,
          addr
          ));
    end
  endtask

  // A crossing of bank and offset bank 1 with the given records of one lane, at T0 = 0
  task automatic lane_crossing(input int unsigned lane, input cell_rec_t recs[$]);
    int unsigned index;
    index = launched;
    crossing_ctx[index] = '0;
    crossing_ctx[index].seq = seq_t'(index);
    crossing_ctx[index].bank = 1'b1;
    crossing_ctx[index].zbin = 3;
    crossing_servo[index] = '0;
    crossing_servo[index].obank = 1'b1;
    crossing_event[index] = 0;
    crossing_example[index] = 1'b0;
    record_count[index] = '{default: 0};
    record_count[index][lane] = recs.size();
    foreach (recs[r]) record[index][lane][r] = recs[r];
    cfg[1].t0 = '0;
    drive_crossing(index);
    repeat (12) @(negedge clk);
  endtask

  task automatic lut_read_status(input lut_id_e id, input bit bank, input int unsigned index,
                                 output logic [31:0] rdata, output bit err);
    int unsigned waited = 0;
    lut_req = '{
        valid: 1'b1,
        write: 1'b0,
        id: id,
        bank: bank ? BankSel1 : BankSel0,
        index: LutIndexW'(index),
        wdata: '0
    };
    do begin
      @(negedge clk);
      waited++;
    end while (!lut_rsp.ack && (waited <= MaxWait + 8));
    check(lut_rsp.ack && waited <= IdleWait, $sformatf("read of LUT %0d acked after %0d", id, waited
          ));
    rdata = lut_rsp.rdata;
    err   = lut_rsp.err;
    @(negedge clk);
    lut_req = '0;
    @(negedge clk);
  endtask

  // One servo read of every slice's offset channel, checked two cycles after its RAM cycle
  task automatic servo_read(input bit bank, input int unsigned channel, input int unsigned copy,
                            input bit want_bad);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      servo_req[s] = '0;
      servo_req[s].en = 1'b1;
      servo_req[s].bank = bank;
      servo_req[s].channel = ServoChannelW'(channel);
    end
    @(negedge clk);
    servo_req = '0;
    @(negedge clk);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      bit bad;
      bad = (s == copy) && want_bad;
      check(servo_bad[s] == bad, $sformatf(
            "servo read of slice %0d channel %0d flagged %0d", s, channel, servo_bad[s]));
      if (!bad) begin
        check(servo_rdata[s] == offset_table[bank][ServoChannels*s+channel], $sformatf(
              "servo read of slice %0d channel %0d gave %h", s, channel, servo_rdata[s]));
      end
    end
    repeat (2) @(negedge clk);
  endtask

  // LUT index of a word, in the window of its table
  function automatic int unsigned lut_index_of(
      input int unsigned copy, input int unsigned table_index, input int unsigned addr);
    case (table_index)
      0: return 256 * copy + addr % 256;
      1: return addr % 1024;
      default: return 512 * (copy / SlicesPerRow) + addr % 512;
    endcase
  endfunction

  function automatic int unsigned bank_of(input int unsigned table_index, input int unsigned addr);
    case (table_index)
      0: return addr / 256;
      1: return addr / 1024;
      default: return addr / 512;
    endcase
  endfunction

  // Single and double upsets in the words of one cell, of each table in turn
  task automatic run_cell_upsets();
    for (int unsigned t = 0; t < 3; t++) begin
      int unsigned lane;
      int unsigned copy;
      int unsigned addr;
      int unsigned index;
      cell_rec_t rec;
      cell_rec_t sat_rec;
      cell_rec_t recs[$];
      logic [31:0] rdata;
      bit err;

      // A restart keeps the scrubber far below the bank 1 words used here
      upset_en = 1'b0;
      @(negedge clk);
      upset_en = 1'b1;
      // The bus reads walk words from slice 0 and path words from the first slice of a row
      case (t)
        0: lane = 7;
        1: lane = 1;
        default: lane = 12;
      endcase
      copy = lane / 2;
      rec = '0;
      rec.tower = 4'(5 + t);
      rec.depth = 3'(2 + t);
      rec.energy = 12'(400 + 40 * t);
      rec.time_raw = 12'(900 + t);
      sat_rec = rec;
      sat_rec.sat = 1'b1;
      case (t)
        0: addr = offset_word(1, lane, rec);
        1: addr = walk_word(1, rec);
        default: addr = path_word(1, rec, 3);
      endcase
      index = lut_index_of(copy, t, addr);

      // A corrected word gives the right time and no report
      clear_reports();
      flip(copy, t, addr, 4);
      recs = '{rec};
      lane_crossing(lane, recs);
      check_reports($sformatf("table %0d single upset, cell", t), 0, 0, 1'b0);

      // The bus read of it is counted as corrected
      clear_reports();
      lut_read_status(lut_id_e'(t), 1'b1, index, rdata, err);
      check(!err && (rdata == model_field(copy, t, addr)), $sformatf(
            "table %0d single upset: bus read %h err %0d", t, rdata, err));
      check_reports($sformatf("table %0d single upset, bus read", t), 1, 0, 1'b0);

      // A second bad bit saturates the cell that uses the word. The saturated record reads it
      // too, but does not use it.
      clear_reports();
      flip(copy, t, addr, 9);
      bad_word[word_key(t, copy, addr)] = 1'b1;
      recs = '{rec, sat_rec};
      lane_crossing(lane, recs);
      check_reports($sformatf("table %0d double upset, cell", t), 0, 1, 1'b1, upset_mem_e'(t), copy,
                    addr);

      clear_reports();
      lut_read_status(lut_id_e'(t), 1'b1, index, rdata, err);
      check(err && rdata == '0, $sformatf(
            "table %0d double upset: bus read %h err %0d", t, rdata, err));
      check_reports($sformatf("table %0d double upset, bus read", t), 0, 1, 1'b1, upset_mem_e'(t),
                    copy, addr);

      // The servo's read of an active offset flags it and counts it
      if (t == 0) begin
        servo_mode = ServoOff;
        repeat (2) @(negedge clk);
        clear_reports();
        servo_read(1'b1, addr % 256, copy, 1'b1);
        check_reports("offset double upset, servo read", 0, 1, 1'b1, MemOffset, copy, addr);
        clear_reports();
        servo_read(1'b1, (addr + 1) % 256, copy, 1'b0);
        check_reports("offset clean word, servo read", 0, 0, 1'b0);
        servo_mode = ServoReadOnly;
      end

      // Without UPSET_EN the cell is still saturated, with no upset bit and no report
      upset_en = 1'b0;
      repeat (3) @(negedge clk);
      clear_reports();
      recs = '{rec};
      lane_crossing(lane, recs);
      lut_read_status(lut_id_e'(t), 1'b1, index, rdata, err);
      check(err && rdata == '0, $sformatf("table %0d double upset without UPSET_EN: err %0d", t, err
            ));
      check_reports($sformatf("table %0d double upset without UPSET_EN", t), 0, 0, 1'b0);

      // A write repairs the word
      lut_write(lut_id_e'(t), BankSel1, index, random_field(lut_id_e'(t)), IdleWait);
      bad_word.delete(word_key(t, copy, addr));
      check(word_clean(copy, t, addr), $sformatf("table %0d word %0d not repaired", t, addr));
      upset_en = 1'b1;
      repeat (3) @(negedge clk);
      clear_reports();
      lane_crossing(lane, recs);
      check_reports($sformatf("table %0d repaired word", t), 0, 0, 1'b0);
    end
    upset_en = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // A word for the scrubber to repair and the cycles it took
  typedef struct {
    int unsigned copy;
    int unsigned table_index;
    int unsigned addr;
    int unsigned repaired;
  } repair_t;

  // Scrubber repairs, from the moment UPSET_EN rises. Word a is read within
  // 11 (a + R + 1) + 16 cycles and repaired at most 11 cycles later.
  task automatic run_scrub_repair();
    repair_t repairs[$];
    int unsigned start;
    int unsigned bad_copy;
    int unsigned bad_addr;
    bit done;

    upset_en = 1'b0;
    repeat (3) @(negedge clk);
    repairs = '{
        '{copy: 0, table_index: 0, addr: 10, repaired: 0},
        '{copy: 9, table_index: 0, addr: 10, repaired: 0},
        '{copy: 7, table_index: 1, addr: 40, repaired: 0},
        '{copy: 2, table_index: 2, addr: 30, repaired: 0}
    };
    foreach (repairs[i]) flip(repairs[i].copy, repairs[i].table_index, repairs[i].addr, 3 + i);

    // An uncorrectable walk word after the repaired one is located and left alone
    bad_copy = 1;
    bad_addr = 45;
    flip(bad_copy, 1, bad_addr, 0, 7);
    clear_reports();
    upset_en = 1'b1;
    start = cycle;
    done = 1'b0;
    while (!done && (cycle - start) < 11 * (bad_addr + 1 + 1) + 16 + 40) begin
      @(negedge clk);
      done = 1'b1;
      foreach (repairs[i]) begin
        if (repairs[i].repaired == 0 && word_clean(
                repairs[i].copy, repairs[i].table_index, repairs[i].addr
            )) begin
          repairs[i].repaired = cycle - start;
        end
        if (repairs[i].repaired == 0) done = 1'b0;
      end
    end
    foreach (repairs[i]) begin
      check(repairs[i].repaired != 0 && repairs[i].repaired <= 11 * (repairs[i].addr + 1) + 16 + 11,
            $sformatf(
            "table %0d copy %0d word %0d repaired after %0d cycles",
            repairs[i].table_index,
            repairs[i].copy,
            repairs[i].addr,
            repairs[i].repaired
            ));
    end
    while ((cycle - start) < 11 * (bad_addr + 1 + 1) + 16) @(negedge clk);
    check_reports("scrubber repairs", 4, 0, 1'b1, MemWalk, bad_copy, bad_addr);
    check(!word_clean(bad_copy, 1, bad_addr), "uncorrectable word written by the scrubber");

    // Clearing UPSET_EN stops the scrubber, and a write repairs the bad word
    upset_en = 1'b0;
    lut_write(LutWalk, BankSel0, bad_addr, random_field(LutWalk), IdleWait);
    bad_word.delete(word_key(1, bad_copy, bad_addr));
    repeat (3) @(negedge clk);
  endtask

  // A bus write to a word between the scrubber's read and its write-back stands, and the
  // write-back of another copy of the same word still goes ahead
  task automatic run_scrub_cancel();
    localparam int unsigned Addr = 5;
    logic [31:0] value;
    int unsigned waited;

    upset_en = 1'b0;
    repeat (3) @(negedge clk);
    flip(1, 0, Addr, 6);
    flip(2, 0, Addr, 11);
    clear_reports();
    upset_en = 1'b1;

    // The scrubber's read of the word is taken from inside the unit, only to time the write
    waited   = 0;
    while (!(u_dut.u_offset_scrub.read_o && u_dut.u_offset_scrub.addr_o == 9'(Addr))
           && waited < 11 * (Addr + 2) + 16) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 11 * (Addr + 2) + 16, "scrubber never read the offset word");
    value = random_field(LutOffset);
    lut_write(LutOffset, BankSel0, lut_index_of(1, 0, Addr), value, IdleWait);
    repeat (40) @(negedge clk);
    check(word_clean(1, 0, Addr), "the bus write did not stand");
    check(word_clean(2, 0, Addr), "the other copy was not repaired");
    check_reports("write-back cancelled in one copy", 1, 0, 1'b0);

    // A write-back cancelled in its only copy leaves the word as written
    flip(4, 1, 6, 8);
    upset_en = 1'b0;
    @(negedge clk);
    clear_reports();
    upset_en = 1'b1;
    waited   = 0;
    while (!(u_dut.u_walk_scrub.read_o && u_dut.u_walk_scrub.addr_o == 11'd6)
           && waited < 11 * 8 + 16) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 11 * 8 + 16, "scrubber never read the walk word");
    lut_write(LutWalk, BankSel0, 6, random_field(LutWalk), IdleWait);
    repeat (40) @(negedge clk);
    check(word_clean(4, 1, 6), "the bus write to the walk word did not stand");
    check_reports("write-back cancelled in its only copy", 0, 0, 1'b0);
    upset_en = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // Memory initialization over random power-up contents, with a write-back pending
  task automatic run_mem_init();
    localparam int unsigned Late = 2100;
    localparam int unsigned Marked = 5;
    localparam logic [38:0] Pattern = 39'h15_5555;
    int unsigned sizes[3] = '{512, 2048, 1024};
    int unsigned waited;
    int unsigned end_cycle;
    int unsigned repaired;

    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned t = 0; t < 3; t++) begin
        for (int unsigned a = 0; a < sizes[t]; a++) begin
          mem_poke(s, t, a, 39'({$urandom(), $urandom()}) & ((39'd1 << code_width(t)) - 1));
        end
      end
    end

    // A corrected word is held for write-back when initialization starts
    mem_poke(0, 1, 3, 39'(code_word(26'h0ABC, WalkW) ^ 32'h10));
    upset_en = 1'b0;
    @(negedge clk);
    upset_en = 1'b1;
    waited   = 0;
    while (!(u_dut.u_walk_scrub.read_o && u_dut.u_walk_scrub.addr_o == 11'd3) && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 200, "scrubber never read walk word 3");
    repeat (5) @(negedge clk);
    clear_reports();
    for (int unsigned k = 0; k < MemInitWords; k++) begin
      mem_init = '{valid: 1'b1, addr: MemInitAddrW'(k)};
      @(negedge clk);

      // Words marked after their own cycle show that nothing writes past a table's end
      if (k == Late) begin
        for (int unsigned t = 0; t < 3; t++) mem_poke(3, t, Marked, Pattern);
      end
    end
    mem_init  = '0;
    end_cycle = cycle;
    for (int unsigned t = 0; t < 3; t++) begin
      check(mem_peek(3, t, Marked) == Pattern, $sformatf(
            "table %0d word %0d written after its cycle of initialization", t, Marked));
      mem_poke(3, t, Marked, '0);
    end

    // The scrub address starts again at 0, so word 2 is repaired within the bound
    flip(4, 2, 2, 5);
    repaired = 0;
    while (repaired == 0 && (cycle - end_cycle) < 11 * 3 + 16 + 11 + 20) begin
      @(negedge clk);
      if (mem_peek(4, 2, 2) == '0) repaired = cycle - end_cycle;
    end
    check(repaired != 0 && repaired <= 11 * 3 + 16 + 11, $sformatf(
          "path word 2 repaired %0d cycles after initialization", repaired));
    repeat (3) @(negedge clk);
    check_reports("initialization and one repair", 1, 0, 1'b0);
    upset_en = 1'b0;
    repeat (3) @(negedge clk);

    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned t = 0; t < 3; t++) begin
        for (int unsigned a = 0; a < sizes[t]; a++) begin
          logic [38:0] want;
          want = '0;
          if (mem_peek(s, t, a) != want) begin
            check(1'b0, $sformatf(
                  "after initialization slice %0d table %0d word %0d is %h",
                  s,
                  t,
                  a,
                  mem_peek(
                      s, t, a
                  )
                  ));
          end
        end
      end
    end
    for (int unsigned t = 0; t < 3; t++) begin
      for (int unsigned n = 0; n < 20; n++) begin
        logic [31:0] rdata;
        bit err;
        lut_read_status(lut_id_e'(t), 1'($urandom()), $urandom_range(table_size(lut_id_e'(t)) - 1),
                        rdata, err);
        check(!err && rdata == '0, $sformatf("table %0d reads %h after initialization", t, rdata));
      end
    end
    count_mem_init++;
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

    // Upset protection
    check(code_word(26'h1, OffsetW) == 32'h23_0001, "code word of the specification's example");
    run_cell_upsets();
    run_scrub_repair();
    run_scrub_cancel();
    run_mem_init();

    repeat (40) @(negedge clk);
    check(checked == launched, $sformatf("%0d crossings in, %0d out", launched, checked));
    check(count_bad_cells != 0, "no cell on an uncorrectable word");
    check(count_mem_init == 1, "no memory initialization");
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
