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
        check(wcells[s].valid == keep, $sformatf(
              "crossing %0d slot %0d slice %0d valid %0d", index, slot, s, wcells[s].valid));
        if (keep && wcells[s].valid) begin
          t = longint'(r.tcorr);
          magnitude = (t < 0) ? -t : t;
          w = longint'(weight_table[r.bank][r.energy]);
          if (r.sat) count_saturated++;
          else if (magnitude > longint'(crossing_t_max[index])) count_late++;
          if (r.sat || (magnitude > longint'(crossing_t_max[index]))) w = 0;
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

    repeat (40) @(negedge clk);
    check(checked == launched, $sformatf("%0d crossings in, %0d out", launched, checked));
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
