// Weighting, cuts and products against a reference model of the weight table
module tb_weight;
  import tsk_pkg::*;

  localparam int unsigned Seed = 1;
  localparam int unsigned MaxCycles = 200000;
  localparam int unsigned MaxWait = 32;
  localparam int unsigned IdleWait = 5;
  localparam int unsigned MaxCrossings = 256;
  localparam int unsigned RecordsPerLane = CellsPerFrame;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  corr_cell_t [NumSlices-1:0] cells;
  logic cells_start;
  ctx_t cells_ctx;
  cfg_t [1:0] cfg;
  lut_req_t lut_req;
  lut_rsp_t lut_rsp;
  wcell_t [NumSlices-1:0] wcells;
  logic wcells_start;
  ctx_t wcells_ctx;
  logic upset_en;
  mem_init_t mem_init;
  upset_report_t upset;
  logic tmr_err;
  xing_upset_t xing_upset;

  tsk_weight u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .corr_i       (cells),
      .corr_start_i (cells_start),
      .corr_ctx_i   (cells_ctx),
      .cfg_i        (cfg),
      .lut_req_i    (lut_req),
      .lut_rsp_o    (lut_rsp),
      .wcell_o      (wcells),
      .wcell_start_o(wcells_start),
      .wcell_ctx_o  (wcells_ctx),
      .upset_en_i   (upset_en),
      .mem_init_i   (mem_init),
      .upset_o      (upset),
      .tmr_err_o    (tmr_err),
      .xing_upset_o (xing_upset)
  );

  logic [WeightW-1:0] weight_table[2][WeightEntries];

  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  int unsigned count_dropped;
  int unsigned count_saturated;
  int unsigned count_late;
  int unsigned count_timed;
  int unsigned count_largest;
  int unsigned count_busy_wait;
  int unsigned count_bad_cells;
  int unsigned count_xing;
  int unsigned count_xing_upset;
  int unsigned count_mem_init;

  // Uncorrectable weight word of each copy, by word address
  int unsigned bad_weight[int unsigned];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR: cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [WeightW-1:0] random_weight();
    case ($urandom_range(
        9
    ))
      0: return '0;
      1: return '1;
      default: return WeightW'($urandom());
    endcase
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
          "%s of index %0d acked after %0d cycles", write ? "write" : "read", index, waited));
    check(!lut_rsp.err, "LUT access with err");
    if (waited > IdleWait) count_busy_wait++;
    rdata = lut_rsp.rdata;

    // The request drops in the cycle after the ack
    @(negedge clk);
    lut_req = '0;
    @(negedge clk);
  endtask

  task automatic lut_write(input bank_sel_e bank, input int unsigned index, input logic [31:0] data,
                           input int unsigned limit);
    logic [31:0] unused;
    lut_access(1'b1, LutWeight, bank, index, data, limit, unused);
    if (index < WeightEntries) begin
      if (bank != BankSel1) weight_table[0][index] = data[WeightW-1:0];
      if (bank != BankSel0) weight_table[1][index] = data[WeightW-1:0];
    end
  endtask

  task automatic lut_check_read(input bit bank, input int unsigned index, input int unsigned limit);
    logic [31:0] rdata;
    logic [31:0] want;
    lut_access(1'b0, LutWeight, bank ? BankSel1 : BankSel0, index, $urandom(), limit, rdata);
    want = (index < WeightEntries) ? 32'(weight_table[bank][index]) : '0;
    check(rdata == want, $sformatf(
          "read of bank %0d index %0d gave %h, expected %h", bank, index, rdata, want));
  endtask

  // Crossings and their cells
  ctx_t crossing_ctx[MaxCrossings];
  bit crossing_upset_en[MaxCrossings];
  bit crossing_upset[MaxCrossings];
  int unsigned crossing_start[MaxCrossings];
  logic [CellEW-1:0] crossing_e_min[MaxCrossings];
  logic [TCorrW-1:0] crossing_t_max[MaxCrossings];
  int unsigned record_count[MaxCrossings][NumLanes];
  corr_cell_t record[MaxCrossings][NumLanes][RecordsPerLane];
  int unsigned launched;
  int unsigned checked;
  bit traffic_done;
  bit traffic_bank;
  bit traffic_random_bank;

  // Times at and around the cut and the ends of the range
  function automatic tcorr_t random_time(input logic [TCorrW-1:0] t_max);
    longint edge_value;
    longint value;
    edge_value = longint'(t_max) + longint'($urandom_range(2)) - 1;
    case ($urandom_range(
        7
    ))
      0: value = edge_value;
      1: value = -edge_value;
      2: value = -4096;
      3: value = 4095;
      default: return tcorr_t'($urandom());
    endcase
    if (value > 4095) value = 4095;
    if (value < -4096) value = -4096;
    return tcorr_t'(value);
  endfunction

  function automatic logic [CellEW-1:0] random_energy(input logic [CellEW-1:0] e_min);
    case ($urandom_range(
        5
    ))
      0: return e_min;
      1: return e_min - 1'b1;
      2: return '1;
      default: return CellEW'($urandom());
    endcase
  endfunction

  function automatic void make_crossing(input int unsigned index);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      record_count[index][l] = ($urandom_range(7) == 0) ? 0 : $urandom_range(RecordsPerLane);
      for (int unsigned r = 0; r < RecordsPerLane; r++) begin
        logic [63:0] noise;
        noise = {$urandom(), $urandom()};
        record[index][l][r] = noise[$bits(corr_cell_t)-1:0];
        record[index][l][r].valid = 1'b1;
        record[index][l][r].lane_odd = l[0];
        record[index][l][r].sat = $urandom_range(7) == 0;
        record[index][l][r].upset = record[index][l][r].sat && ($urandom_range(15) == 0);
        record[index][l][r].tcorr = random_time(crossing_t_max[index]);
        record[index][l][r].energy = random_energy(crossing_e_min[index]);
        record[index][l][r].bank = crossing_ctx[index].bank;
        record[index][l][r].seq_par = crossing_ctx[index].seq[0];
      end
    end
  endfunction

  function automatic void drive_slot(input int unsigned index, input int unsigned slot,
                                     input bit active);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      corr_cell_t entry;
      logic [63:0] noise;
      int unsigned lane;
      int unsigned rec;

      noise = {$urandom(), $urandom()};
      entry = noise[$bits(corr_cell_t)-1:0];
      entry.valid = 1'b0;
      lane = 2 * s + ((slot >= CellsPerFrame) ? 1 : 0);
      rec = (slot >= CellsPerFrame) ? slot - CellsPerFrame : slot;
      if (active && (slot < CellSlots) && (rec < record_count[index][lane])) begin
        entry = record[index][lane][rec];
      end
      cells[s] = entry;
    end
  endfunction

  // Cell stream: crossings every 11 cycles with a few gaps
  task automatic run_traffic(input int unsigned crossings);
    seq_t seq = seq_t'($urandom());
    for (int unsigned n = 0; n < crossings; n++) begin
      int unsigned index;
      logic [127:0] noise;

      index = launched;
      noise = {$urandom(), $urandom(), $urandom(), $urandom()};
      crossing_ctx[index] = noise[$bits(ctx_t)-1:0];
      crossing_ctx[index].seq = seq++;
      crossing_ctx[index].bank = traffic_random_bank ? 1'($urandom()) : traffic_bank;
      crossing_e_min[index] = cfg[crossing_ctx[index].bank].e_min;
      crossing_t_max[index] = cfg[crossing_ctx[index].bank].t_max;
      make_crossing(index);
      crossing_start[index] = cycle;
      crossing_upset_en[index] = upset_en;
      launched++;
      for (int unsigned slot = 0; slot < CyclesPerCrossing; slot++) begin
        cells_start = slot == 0;
        cells_ctx   = crossing_ctx[index];
        drive_slot(index, slot, 1'b1);
        @(negedge clk);
      end
      cells_start = 1'b0;
      drive_slot(0, 0, 1'b0);
      if ($urandom_range(7) == 0) repeat ($urandom_range(20)) @(negedge clk);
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

      // One crossing upset report after each crossing's last cell
      if (xing_upset.valid) begin
        check(count_xing < checked && !(in_crossing && slot < CellSlots && count_xing == index),
              "crossing upset report before the crossing's last cell");
        check(
            xing_upset.seq == crossing_ctx[count_xing].seq && xing_upset.upset == crossing_upset[
              count_xing],
            $sformatf(
            "crossing %0d upset report seq %h upset %0d, expected %h %0d",
            count_xing,
            xing_upset.seq,
            xing_upset.upset,
            crossing_ctx[count_xing].seq,
            crossing_upset[count_xing]
            ));
        if (xing_upset.upset) count_xing_upset++;
        count_xing++;
      end
      if (wcells_start) begin
        check(checked < launched, "start without a crossing");
        index = checked;
        checked++;
        if (!latency_known) begin
          latency = cycle - crossing_start[index];
          latency_known = 1'b1;
          $display("tb_weight: latency %0d cycles", latency);
        end
        check(cycle - crossing_start[index] == latency, $sformatf(
              "crossing %0d out after %0d cycles", index, cycle - crossing_start[index]));
        check(wcells_ctx == crossing_ctx[index], $sformatf("crossing %0d context differs", index));
        in_crossing = 1'b1;
        slot = 0;
      end
      for (int unsigned s = 0; s < NumSlices; s++) begin
        int unsigned lane;
        int unsigned rec;
        bit present;
        bit keep;
        corr_cell_t r;
        longint magnitude;
        longint w;
        longint t;

        lane = 2 * s + ((slot >= CellsPerFrame) ? 1 : 0);
        rec = (slot >= CellsPerFrame) ? slot - CellsPerFrame : slot;
        present = in_crossing && (slot < CellSlots) && (rec < record_count[index][lane]);
        keep = 1'b0;
        if (present) begin
          r = record[index][lane][rec];
          keep = r.energy >= crossing_e_min[index];
          if (!keep) count_dropped++;
        end
        if (present && r.upset) crossing_upset[index] = 1'b1;
        check(wcells[s].valid == keep, $sformatf(
              "crossing %0d slot %0d slice %0d valid %0d", index, slot, s, wcells[s].valid));
        if (keep && wcells[s].valid) begin
          t = longint'(r.tcorr);
          magnitude = (t < 0) ? -t : t;
          w = longint'(weight_table[r.bank][r.energy]);
          if (r.sat) count_saturated++;
          else if (magnitude > longint'(crossing_t_max[index])) count_late++;
          if (r.sat || (magnitude > longint'(crossing_t_max[index]))) begin
            w = 0;
          end else if (bad_weight.exists(
                  s
              ) && bad_weight[s] == 4096 * 32'(r.bank) + 32'(r.energy)) begin
            w = 0;
            count_bad_cells++;
            if (crossing_upset_en[index]) crossing_upset[index] = 1'b1;
          end
          if (w > 0) count_timed++;
          if ((w == 65535) && (magnitude == 4096)) count_largest++;
          check(
              (wcells[s].lane_odd == lane[0]) && (wcells[s].tower == r.tower)
                && (wcells[s].energy == r.energy) && (wcells[s].seq_par == r.seq_par),
              $sformatf("crossing %0d slot %0d slice %0d fields differ", index, slot, s));
          check((longint'(wcells[s].w) == w) && (wcells[s].timed == (w > 0)) && (longint'($signed(
                wcells[s].wt)) == w * t) && (longint'(wcells[s].wt2) == w * t * t), $sformatf(
                "crossing %0d lane %0d record %0d: w %0d wt %0d wt2 %0d timed %0d, expected %0d %0d %0d",
                index,
                lane,
                rec,
                wcells[s].w,
                wcells[s].wt,
                wcells[s].wt2,
                wcells[s].timed,
                w,
                w * t,
                w * t * t
                ));
        end
      end
      if (in_crossing) begin
        slot++;
        if (slot == CyclesPerCrossing) in_crossing = 1'b0;
      end
    end
  end

  // LUT traffic alongside the cell stream, on the bank the cells do not use
  task automatic lut_background(input bit bank);
    while (!traffic_done) begin
      int unsigned index;
      index = $urandom_range(WeightEntries - 1);
      if ($urandom_range(1) == 0) begin
        lut_write(bank ? BankSel1 : BankSel0, index, 32'(random_weight()), MaxWait);
      end else begin
        lut_check_read(1'($urandom()), index, MaxWait);
      end
      repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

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

  // Backdoor of the weight RAM models, four 2,048-word macros per slice
  for (genvar s = 0; s < NumSlices; s++) begin : g_backdoor
    function automatic logic [38:0] peek(input int unsigned addr);
      case (addr / 2048)
        0:
        return u_dut.g_slice[s].u_slice.u_weight.g_macro.g_depth[0].g_width[0].g_2048x39.u_macro.mem[addr%2048];
        1:
        return u_dut.g_slice[s].u_slice.u_weight.g_macro.g_depth[1].g_width[0].g_2048x39.u_macro.mem[addr%2048];
        2:
        return u_dut.g_slice[s].u_slice.u_weight.g_macro.g_depth[2].g_width[0].g_2048x39.u_macro.mem[addr%2048];
        default:
        return u_dut.g_slice[s].u_slice.u_weight.g_macro.g_depth[3].g_width[0].g_2048x39.u_macro.mem[addr%2048];
      endcase
    endfunction

    function automatic void poke(input int unsigned addr, input logic [38:0] value);
      case (addr / 2048)
        0:
        u_dut.g_slice[s].u_slice.u_weight.g_macro.g_depth[0].g_width[0].g_2048x39.u_macro.mem[addr%2048] = value;
        1:
        u_dut.g_slice[s].u_slice.u_weight.g_macro.g_depth[1].g_width[0].g_2048x39.u_macro.mem[addr%2048] = value;
        2:
        u_dut.g_slice[s].u_slice.u_weight.g_macro.g_depth[2].g_width[0].g_2048x39.u_macro.mem[addr%2048] = value;
        default:
        u_dut.g_slice[s].u_slice.u_weight.g_macro.g_depth[3].g_width[0].g_2048x39.u_macro.mem[addr%2048] = value;
      endcase
    endfunction
  end

  function automatic logic [38:0] mem_peek(input int unsigned copy, input int unsigned addr);
    case (copy)
      0: return g_backdoor[0].peek(addr);
      1: return g_backdoor[1].peek(addr);
      2: return g_backdoor[2].peek(addr);
      3: return g_backdoor[3].peek(addr);
      4: return g_backdoor[4].peek(addr);
      5: return g_backdoor[5].peek(addr);
      6: return g_backdoor[6].peek(addr);
      7: return g_backdoor[7].peek(addr);
      8: return g_backdoor[8].peek(addr);
      9: return g_backdoor[9].peek(addr);
      10: return g_backdoor[10].peek(addr);
      11: return g_backdoor[11].peek(addr);
      12: return g_backdoor[12].peek(addr);
      13: return g_backdoor[13].peek(addr);
      14: return g_backdoor[14].peek(addr);
      15: return g_backdoor[15].peek(addr);
      16: return g_backdoor[16].peek(addr);
      default: return g_backdoor[17].peek(addr);
    endcase
  endfunction

  function automatic void mem_poke(input int unsigned copy, input int unsigned addr,
                                   input logic [38:0] value);
    case (copy)
      0: g_backdoor[0].poke(addr, value);
      1: g_backdoor[1].poke(addr, value);
      2: g_backdoor[2].poke(addr, value);
      3: g_backdoor[3].poke(addr, value);
      4: g_backdoor[4].poke(addr, value);
      5: g_backdoor[5].poke(addr, value);
      6: g_backdoor[6].poke(addr, value);
      7: g_backdoor[7].poke(addr, value);
      8: g_backdoor[8].poke(addr, value);
      9: g_backdoor[9].poke(addr, value);
      10: g_backdoor[10].poke(addr, value);
      11: g_backdoor[11].poke(addr, value);
      12: g_backdoor[12].poke(addr, value);
      13: g_backdoor[13].poke(addr, value);
      14: g_backdoor[14].poke(addr, value);
      15: g_backdoor[15].poke(addr, value);
      16: g_backdoor[16].poke(addr, value);
      default: g_backdoor[17].poke(addr, value);
    endcase
  endfunction

  function automatic void flip(input int unsigned copy, input int unsigned addr,
                               input int unsigned position);
    logic [38:0] word;
    word = mem_peek(copy, addr);
    word[position] = !word[position];
    mem_poke(copy, addr, word);
  endfunction

  function automatic bit word_clean(input int unsigned copy, input int unsigned addr);
    return mem_peek(copy, addr) == 39'(code_word(26'(weight_table[addr/4096][addr%4096]), WeightW));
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
                               input int unsigned copy = 0, input int unsigned addr = 0);
    repeat (3) @(negedge clk);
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
          first_found.memory == MemWeight && 32'(first_found.copy) == copy
            && 32'(first_found.addr) == addr,
          $sformatf(
          "%s: located table %0d copy %0d word %0d, expected 3 %0d %0d",
          what,
          first_found.memory,
          first_found.copy,
          first_found.addr,
          copy,
          addr
          ));
    end
  endtask

  task automatic lut_read_status(input bit bank, input int unsigned index,
                                 output logic [31:0] rdata, output bit err);
    int unsigned waited = 0;
    lut_req = '{
        valid: 1'b1,
        write: 1'b0,
        id: LutWeight,
        bank: bank ? BankSel1 : BankSel0,
        index: LutIndexW'(index),
        wdata: '0
    };
    do begin
      @(negedge clk);
      waited++;
    end while (!lut_rsp.ack && (waited <= MaxWait + 8));
    check(lut_rsp.ack && waited <= IdleWait, $sformatf("weight read acked after %0d", waited));
    rdata = lut_rsp.rdata;
    err   = lut_rsp.err;
    @(negedge clk);
    lut_req = '0;
    @(negedge clk);
  endtask

  // One crossing of bank 1 with the given records in one lane
  task automatic lane_crossing(input int unsigned lane, input corr_cell_t recs[$]);
    int unsigned index;
    index = launched;
    crossing_ctx[index] = '0;
    crossing_ctx[index].seq = seq_t'(16'hA000 + index);
    crossing_ctx[index].bank = 1'b1;
    crossing_e_min[index] = cfg[1].e_min;
    crossing_t_max[index] = cfg[1].t_max;
    record_count[index] = '{default: 0};
    record_count[index][lane] = recs.size();
    foreach (recs[r]) begin
      record[index][lane][r] = recs[r];
      record[index][lane][r].valid = 1'b1;
      record[index][lane][r].lane_odd = lane[0];
      record[index][lane][r].bank = 1'b1;
      record[index][lane][r].seq_par = crossing_ctx[index].seq[0];
    end
    crossing_start[index] = cycle;
    crossing_upset_en[index] = upset_en;
    launched++;
    for (int unsigned slot = 0; slot < CyclesPerCrossing; slot++) begin
      cells_start = slot == 0;
      cells_ctx   = crossing_ctx[index];
      drive_slot(index, slot, 1'b1);
      @(negedge clk);
    end
    cells_start = 1'b0;
    drive_slot(0, 0, 1'b0);
    repeat (12) @(negedge clk);
  endtask

  // Single and double upsets in a weight word, read by cells, the bus and the scrubber
  task automatic run_weight_upsets();
    localparam int unsigned Lane = 9;
    localparam int unsigned Copy = Lane / 2;
    localparam int unsigned Energy = 1500;
    localparam int unsigned Addr = 4096 + Energy;
    corr_cell_t used;
    corr_cell_t dropped;
    corr_cell_t late;
    corr_cell_t saturated;
    corr_cell_t flagged;
    corr_cell_t recs[$];
    logic [31:0] rdata;
    bit err;

    cfg[1].e_min = 12'd100;
    cfg[1].t_max = 13'd500;
    weight_table[1][Energy] = 16'd777;
    lut_write(BankSel1, Energy, 32'd777, IdleWait);
    weight_table[1][50] = 16'd5;
    lut_write(BankSel1, 50, 32'd5, IdleWait);
    used = '0;
    used.energy = 12'(Energy);
    used.tcorr = -13'sd200;
    used.tower = 4'd3;
    late = used;
    late.tcorr = 13'sd501;
    saturated = used;
    saturated.sat = 1'b1;
    dropped = used;
    dropped.energy = 12'd50;

    // Time correction's upset bit reaches the crossing's report with or without UPSET_EN
    flagged = used;
    flagged.energy = 12'd50;
    flagged.sat = 1'b1;
    flagged.upset = 1'b1;
    recs = '{flagged};
    lane_crossing(Lane, recs);

    // A corrected word gives the right weight, and the bus read of slice 0 counts it
    upset_en = 1'b0;
    @(negedge clk);
    upset_en = 1'b1;
    clear_reports();
    flip(Copy, Addr, 3);
    flip(0, Addr, 12);
    recs = '{used, late};
    lane_crossing(Lane, recs);
    check_reports("single upset, cells", 0, 0, 1'b0);
    clear_reports();
    lut_read_status(1'b1, Energy, rdata, err);
    check(!err && rdata == 32'd777, $sformatf("single upset: bus read %h err %0d", rdata, err));
    check_reports("single upset, bus read", 1, 0, 1'b0);

    // A second bad bit gives the cell that uses it zero weight. The cells that do not use it
    // are not counted.
    flip(Copy, Addr, 17);
    flip(0, Addr, 20);
    bad_weight[Copy] = Addr;
    clear_reports();
    recs = '{used, late, saturated, dropped};
    lane_crossing(Lane, recs);
    check_reports("double upset, cells", 0, 1, 1'b1, Copy, Addr);
    clear_reports();
    lut_read_status(1'b1, Energy, rdata, err);
    check(err && rdata == '0, $sformatf("double upset: bus read %h err %0d", rdata, err));
    check_reports("double upset, bus read", 0, 1, 1'b1, 0, Addr);

    // Without UPSET_EN the weight is still zero, with no report and no crossing upset
    upset_en = 1'b0;
    repeat (3) @(negedge clk);
    clear_reports();
    recs = '{used};
    lane_crossing(Lane, recs);
    check_reports("double upset without UPSET_EN", 0, 0, 1'b0);

    // A write repairs the word in every copy
    lut_write(BankSel1, Energy, 32'd778, IdleWait);
    bad_weight.delete();
    check(word_clean(Copy, Addr) && word_clean(0, Addr), "weight word not repaired");
    upset_en = 1'b1;
    repeat (3) @(negedge clk);
    clear_reports();
    lane_crossing(Lane, recs);
    check_reports("repaired word", 0, 0, 1'b0);
    upset_en = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // Scrubber repairs from the moment UPSET_EN rises, and a bus write between a read and its
  // write-back that stands
  task automatic run_weight_scrub();
    int unsigned start;
    int unsigned repaired[2];
    int unsigned waited;

    flip(6, 12, 2);
    flip(11, 12, 9);
    flip(15, 20, 21);
    flip(3, 25, 1);
    flip(3, 25, 4);
    clear_reports();
    upset_en = 1'b1;
    start = cycle;
    repaired = '{0, 0};
    while ((cycle - start) < 11 * (25 + 2 + 1) + 16) begin
      @(negedge clk);
      if (repaired[0] == 0 && word_clean(6, 12) && word_clean(11, 12)) repaired[0] = cycle - start;
      if (repaired[1] == 0 && word_clean(15, 20)) repaired[1] = cycle - start;
    end
    check(repaired[0] != 0 && repaired[0] <= 11 * (12 + 1) + 16 + 11, $sformatf(
          "weight word 12 repaired after %0d cycles", repaired[0]));
    check(repaired[1] != 0 && repaired[1] <= 11 * (20 + 1 + 1) + 16 + 11, $sformatf(
          "weight word 20 repaired after %0d cycles", repaired[1]));
    check(!word_clean(3, 25), "uncorrectable weight word written by the scrubber");
    check_reports("scrubber repairs", 3, 0, 1'b1, 3, 25);
    upset_en = 1'b0;
    lut_write(BankSel0, 25, 32'(random_weight()), IdleWait);

    // The bus write cancels the write-backs of both copies
    repeat (3) @(negedge clk);
    flip(2, 5, 6);
    flip(5, 5, 10);
    clear_reports();
    upset_en = 1'b1;
    waited   = 0;
    while (!(u_dut.u_scrub.read_o && u_dut.u_scrub.addr_o == 13'd5) && waited < 11 * 7 + 16) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 11 * 7 + 16, "scrubber never read weight word 5");
    lut_write(BankSel0, 5, 32'(random_weight()), IdleWait);
    repeat (40) @(negedge clk);
    check(word_clean(2, 5) && word_clean(5, 5), "the bus write to weight word 5 did not stand");
    check_reports("write-backs cancelled", 0, 0, 1'b0);
    upset_en = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // Memory initialization over random power-up contents
  task automatic run_mem_init();
    int unsigned end_cycle;
    int unsigned repaired;

    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned a = 0; a < 2 * WeightEntries; a++) begin
        mem_poke(s, a, 39'({$urandom(), $urandom()}) & ((39'd1 << WeightCodeW) - 1));
      end
    end
    upset_en = 1'b1;
    repeat (30) @(negedge clk);
    clear_reports();
    for (int unsigned k = 0; k < MemInitWords; k++) begin
      mem_init = '{valid: 1'b1, addr: MemInitAddrW'(k)};
      @(negedge clk);
    end
    mem_init  = '0;
    end_cycle = cycle;
    flip(8, 1, 0);
    repaired = 0;
    while (repaired == 0 && (cycle - end_cycle) < 11 * 2 + 16 + 11 + 20) begin
      @(negedge clk);
      if (mem_peek(8, 1) == '0) repaired = cycle - end_cycle;
    end
    check(repaired != 0 && repaired <= 11 * 2 + 16 + 11, $sformatf(
          "weight word 1 repaired %0d cycles after initialization", repaired));
    check_reports("initialization and one repair", 1, 0, 1'b0);
    upset_en = 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned a = 0; a < 2 * WeightEntries; a++) begin
        if (mem_peek(s, a) != '0) begin
          check(1'b0, $sformatf(
                "after initialization slice %0d word %0d is %h", s, a, mem_peek(s, a)));
        end
      end
    end
    for (int unsigned n = 0; n < 20; n++) begin
      logic [31:0] rdata;
      bit err;
      lut_read_status(1'($urandom()), $urandom_range(WeightEntries - 1), rdata, err);
      check(!err && rdata == '0, $sformatf("weight reads %h after initialization", rdata));
    end
    count_mem_init++;
  endtask

  initial begin
    void'($urandom(Seed));
    cells = '0;
    cells_start = 1'b0;
    cells_ctx = '0;
    cfg = '0;
    upset_en = 1'b0;
    mem_init = '0;
    lut_req = '0;
    launched = 0;
    checked = 0;
    traffic_done = 1'b0;
    traffic_random_bank = 1'b1;
    traffic_bank = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Load both banks with nothing in flight, so each ack comes at once
    for (int unsigned index = 0; index < WeightEntries; index++) begin
      if ($urandom_range(3) == 0) begin
        lut_write(BankSel0, index, 32'(random_weight()), IdleWait);
        lut_write(BankSel1, index, 32'(random_weight()), IdleWait);
      end else begin
        lut_write(BankSelBoth, index, 32'(random_weight()), IdleWait);
      end
    end

    // Reads of both banks, the ends of the table and past it
    for (int unsigned n = 0; n < 300; n++) begin
      lut_check_read(1'($urandom()), $urandom_range(WeightEntries - 1), IdleWait);
    end
    for (int unsigned bank = 0; bank < 2; bank++) begin
      lut_check_read(1'(bank), 0, IdleWait);
      lut_check_read(1'(bank), WeightEntries - 1, IdleWait);
      lut_check_read(1'(bank), WeightEntries, IdleWait);
    end
    lut_write(BankSelBoth, WeightEntries + 3, 32'hFFFF_FFFF, IdleWait);
    lut_write(BankSelBoth, 2 * WeightEntries + 3, 32'hFFFF_FFFF, IdleWait);
    for (int unsigned bank = 0; bank < 2; bank++) lut_check_read(1'(bank), 3, IdleWait);

    // Requests of other units are never acked
    for (int unsigned id = 0; id <= 32'(LutSpyVtx); id++) begin
      if (id == 32'(LutWeight)) continue;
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

    // No cut, then cuts that differ per bank
    cfg[0].t_max = 13'd4096;
    cfg[1].t_max = 13'd4096;
    run_traffic(40);
    cfg[0].e_min = 12'd1000;
    cfg[0].t_max = 13'd700;
    cfg[1].e_min = 12'd3000;
    cfg[1].t_max = 13'd0;
    run_traffic(60);
    cfg[0].e_min = 12'd4095;
    cfg[0].t_max = 13'd4095;
    cfg[1].e_min = 12'd1;
    cfg[1].t_max = 13'd2500;
    run_traffic(30);

    // Writes to bank 1 while bank 0 runs, then bank 1 runs on what was written
    traffic_random_bank = 1'b0;
    traffic_bank = 1'b0;
    fork
      run_traffic(80);
      lut_background(1'b1);
    join_any
    traffic_done = 1'b1;
    wait fork;
    traffic_bank = 1'b1;
    run_traffic(40);

    // Upset protection
    check(code_word(26'h1, WeightW) == 32'h23_0001, "code word of the specification's example");
    run_weight_upsets();
    run_weight_scrub();
    run_mem_init();

    repeat (40) @(negedge clk);
    check(checked == launched, $sformatf("%0d crossings in, %0d out", launched, checked));
    check(count_xing == launched, $sformatf(
          "%0d crossing upset reports for %0d crossings", count_xing, launched));
    check(count_xing_upset != 0, "no crossing upset reported");
    check(count_bad_cells != 0, "no cell on an uncorrectable weight word");
    check(count_mem_init == 1, "no memory initialization");
    check(count_dropped != 0, "no cell dropped by the energy cut");
    check(count_saturated != 0, "no saturated cell kept");
    check(count_late != 0, "no cell outside the time cut");
    check(count_timed != 0, "no timed cell");
    check(count_largest != 0, "no product at full weight and |t| = 4096");
    check(count_busy_wait != 0, "no LUT access had to wait for a free cycle");
    $display(
        "tb_weight: %0d crossings, %0d dropped, %0d saturated, %0d late, %0d timed, %0d largest",
        launched, count_dropped, count_saturated, count_late, count_timed, count_largest);
    $display("tb_weight: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_weight: %0d checks failed", failed);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "tb_weight: watchdog expired");
  end

endmodule
