// Tower accumulator against sums computed directly from the cells of each crossing
module tb_acc;
  import tsk_pkg::*;

  localparam int unsigned Seed = 1;
  localparam int unsigned MaxCrossings = 400;
  localparam int unsigned MaxCycles = 20000;
  localparam int unsigned RecordsPerLane = CellsPerFrame;

  // Crossing kinds
  localparam int unsigned KindEmpty = 0;
  localparam int unsigned KindOneTower = 1;
  localparam int unsigned KindAlternate = 2;
  localparam int unsigned KindDistance1 = 3;
  localparam int unsigned KindDistance4 = 6;
  localparam int unsigned KindMaxPositive = 7;
  localparam int unsigned KindMaxNegative = 8;
  localparam int unsigned KindUntimed = 9;
  localparam int unsigned KindFull = 10;
  localparam int unsigned KindFullNarrow = 11;
  localparam int unsigned KindSparse = 12;
  localparam int unsigned KindRandom = 13;
  localparam int unsigned KindMasked = 14;
  localparam int unsigned NumKinds = 15;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  wcell_t [NumSlices-1:0] wcell;
  logic wcell_start;
  ctx_t wcell_ctx;
  logic mom_valid;
  logic [2:0] mom_group;
  mom_rows_t mom_rows;
  ctx_t mom_ctx;

  tsk_acc u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .wcell_i      (wcell),
      .wcell_start_i(wcell_start),
      .wcell_ctx_i  (wcell_ctx),
      .mom_valid_o  (mom_valid),
      .mom_group_o  (mom_group),
      .mom_rows_o   (mom_rows),
      .mom_ctx_o    (mom_ctx)
  );

  // Crossings, by index in launch order
  ctx_t crossing_ctx[MaxCrossings];
  int unsigned crossing_start[MaxCrossings];
  int unsigned record_count[MaxCrossings][NumLanes];
  logic [TowerIdxW-1:0] record_tower[MaxCrossings][NumLanes][RecordsPerLane];
  logic [WeightW-1:0] record_weight[MaxCrossings][NumLanes][RecordsPerLane];
  logic signed [TCorrW-1:0] record_time[MaxCrossings][NumLanes][RecordsPerLane];
  logic [CellEW-1:0] record_energy[MaxCrossings][NumLanes][RecordsPerLane];
  int unsigned kind_seen[NumKinds];

  // Cells of one lane that hit the tower of the cell one or two before, by copy and distance
  int unsigned repeat_seen[2][2];

  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR: cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [TowerIdxW-1:0] random_tower();
    return TowerIdxW'($urandom_range(TowersPerLane - 1));
  endfunction

  // Five distinct towers in random order
  function automatic void distinct_towers(output logic [TowerIdxW-1:0] towers[RecordsPerLane]);
    logic [TowersPerLane-1:0] used = '0;
    for (int unsigned r = 0; r < RecordsPerLane; r++) begin
      do towers[r] = random_tower(); while (used[towers[r]]);
      used[towers[r]] = 1'b1;
    end
  endfunction

  // Cells of one crossing
  function automatic void make_crossing(input int unsigned index, input int unsigned kind);
    logic [TowerIdxW-1:0] towers[RecordsPerLane];

    kind_seen[kind]++;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      distinct_towers(towers);
      record_count[index][l] = RecordsPerLane;
      for (int unsigned r = 0; r < RecordsPerLane; r++) begin
        record_weight[index][l][r] = WeightW'($urandom());
        record_time[index][l][r]   = TCorrW'($urandom());
        record_energy[index][l][r] = CellEW'($urandom());
        record_tower[index][l][r]  = towers[r];
      end

      case (kind)
        KindEmpty:  record_count[index][l] = 0;
        KindOneTower: begin
          for (int unsigned r = 1; r < RecordsPerLane; r++) record_tower[index][l][r] = towers[0];
        end
        KindAlternate: begin
          for (int unsigned r = 0; r < RecordsPerLane; r++) begin
            record_tower[index][l][r] = towers[r%2];
          end
        end
        KindMaxPositive, KindMaxNegative: begin
          for (int unsigned r = 0; r < RecordsPerLane; r++) begin
            record_tower[index][l][r]  = towers[0];
            record_weight[index][l][r] = '1;
            record_energy[index][l][r] = '1;
            record_time[index][l][r]   = (kind == KindMaxPositive) ? 13'sd4095 : -13'sd4096;
          end
        end
        KindUntimed: begin
          for (int unsigned r = 0; r < RecordsPerLane; r++) begin
            if (r % 2 == 0) record_weight[index][l][r] = '0;
            record_tower[index][l][r] = towers[r/3];
          end
        end
        KindFull: begin
          for (int unsigned r = 0; r < RecordsPerLane; r++) begin
            record_tower[index][l][r] = random_tower();
          end
        end
        KindFullNarrow: begin
          for (int unsigned r = 0; r < RecordsPerLane; r++) begin
            record_tower[index][l][r] = TowerIdxW'($urandom_range(2));
            if ($urandom_range(3) == 0) record_weight[index][l][r] = '0;
          end
        end
        KindSparse: record_count[index][l] = ($urandom_range(5) == 0) ? 1 : 0;
        KindRandom: begin
          record_count[index][l] = $urandom_range(RecordsPerLane);
          for (int unsigned r = 0; r < RecordsPerLane; r++) begin
            record_tower[index][l][r] = TowerIdxW'($urandom_range(7));
            if ($urandom_range(4) == 0) record_weight[index][l][r] = '0;
          end
        end
        KindMasked: begin
          if ($urandom_range(1) == 0) record_count[index][l] = 0;
          for (int unsigned r = 0; r < RecordsPerLane; r++)
          record_tower[index][l][r] = random_tower();
        end
        default: begin
          // Only repeat: the first tower again at the kind's forwarding distance
          int unsigned distance;

          distance = kind - KindDistance1 + 1;
          record_tower[index][l][distance] = towers[0];
          for (int unsigned r = 1; r < RecordsPerLane; r++) begin
            if (r != distance) record_tower[index][l][r] = towers[r];
          end
        end
      endcase

      for (int unsigned r = 1; r < record_count[index][l]; r++) begin
        for (int unsigned d = 1; d <= 2 && d <= r; d++) begin
          if (record_tower[index][l][r] == record_tower[index][l][r-d]) begin
            repeat_seen[crossing_ctx[index].seq[0]][d-1]++;
          end
        end
      end
    end
  endfunction

  // Reference moments of one crossing, summed straight from the cells
  longint want_s0[NumRows][NumCols];
  longint want_s1[NumRows][NumCols];
  longint want_s2[NumRows][NumCols];
  longint want_e[NumRows][NumCols];
  longint want_e_timed[NumRows][NumCols];

  function automatic void reference(input int unsigned index);
    for (int unsigned row = 0; row < NumRows; row++) begin
      for (int unsigned col = 0; col < NumCols; col++) begin
        want_s0[row][col] = 0;
        want_s1[row][col] = 0;
        want_s2[row][col] = 0;
        want_e[row][col] = 0;
        want_e_timed[row][col] = 0;
      end
    end

    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned r = 0; r < record_count[index][l]; r++) begin
        int unsigned t;
        int unsigned row;
        int unsigned col;
        longint w;
        longint time_value;
        longint energy;

        t = 32'(record_tower[index][l][r]);
        row = 4 * (l / 6) + t / 4;
        col = 4 * (l % 6) + t % 4;
        w = longint'(record_weight[index][l][r]);
        time_value = longint'(record_time[index][l][r]);
        energy = longint'(record_energy[index][l][r]);

        want_s0[row][col] += w;
        want_s1[row][col] += w * time_value;
        want_s2[row][col] += w * time_value * time_value;
        want_e[row][col] += energy;
        if (w > 0) want_e_timed[row][col] += energy;
      end
    end
  endfunction

  // A moment matches when every field equals the full-precision sum
  function automatic bit moment_ok(input tower_mom_t mom, input int unsigned row,
                                   input int unsigned col);
    return (longint'(mom.s0) == want_s0[row][col]) &&
        (longint'($signed(mom.s1)) == want_s1[row][col]) &&
        (longint'(mom.s2) == want_s2[row][col]) && (longint'(mom.e) == want_e[row][col]) &&
        (longint'(mom.e_timed) == want_e_timed[row][col]);
  endfunction

  // One slot of the entry stream
  function automatic void drive_slot(input int unsigned index, input int unsigned slot,
                                     input bit active);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      wcell_t entry;
      logic [127:0] noise;
      int unsigned lane;
      int unsigned record;

      // Fields of invalid entries are random and must be ignored
      noise = {$urandom(), $urandom(), $urandom(), $urandom()};
      entry = noise[$bits(wcell_t)-1:0];
      entry.valid = 1'b0;
      lane = 2 * s + ((slot >= CellsPerFrame) ? 1 : 0);
      record = (slot >= CellsPerFrame) ? slot - CellsPerFrame : slot;

      if (active && (slot < CellSlots) && (record < record_count[index][lane])) begin
        longint w;
        longint time_value;

        w = longint'(record_weight[index][lane][record]);
        time_value = longint'(record_time[index][lane][record]);

        entry.valid = 1'b1;
        entry.lane_odd = lane[0];
        entry.tower = record_tower[index][lane][record];
        entry.energy = record_energy[index][lane][record];
        entry.timed = w > 0;
        entry.w = WeightW'(w);
        entry.wt = WtW'(w * time_value);
        entry.wt2 = Wt2W'(w * time_value * time_value);
        entry.seq_par = crossing_ctx[index].seq[0];
      end
      wcell[s] = entry;
    end
  endfunction

  // Stimulus schedule: kind and cycles since the previous start
  int unsigned plan_kind[$];
  int unsigned plan_gap [$];

  task automatic plan(input int unsigned kind, input int unsigned gap);
    plan_kind.push_back(kind);
    plan_gap.push_back(gap);
  endtask

  initial begin
    int unsigned expected[$];
    int unsigned current;
    int unsigned next_group;
    int unsigned latency;
    bit latency_known;
    int unsigned launched;
    int unsigned active_index;
    bit active;
    int unsigned next_start;
    int unsigned reset_at;
    int unsigned reset_end;
    logic [127:0] noise;
    int unsigned beats;
    seq_t seq;

    void'($urandom(Seed));

    // Directed crossings back to back, then the same kinds with gaps, then random traffic
    for (int unsigned kind = 0; kind <= KindSparse; kind++) plan(kind, CyclesPerCrossing);
    plan(KindFull, CyclesPerCrossing);
    plan(KindEmpty, CyclesPerCrossing);
    plan(KindSparse, CyclesPerCrossing);
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      plan(kind, CyclesPerCrossing + $urandom_range(30));
    end
    for (int unsigned n = 0; n < 250; n++) begin
      int unsigned kind;
      case ($urandom_range(
          5
      ))
        0: kind = KindFull;
        1: kind = KindFullNarrow;
        2: kind = KindMasked;
        3: kind = $urandom_range(NumKinds - 1);
        default: kind = KindRandom;
      endcase
      plan(kind, ($urandom_range(9) == 0) ? CyclesPerCrossing + $urandom_range(40
           ) : CyclesPerCrossing);
    end

    // Reset in the middle of a crossing, then three more
    reset_at = plan_kind.size();
    plan(KindFull, 40);
    plan(KindFull, 60);
    plan(KindFullNarrow, CyclesPerCrossing);
    plan(KindRandom, CyclesPerCrossing);

    wcell = '0;
    wcell_start = 1'b0;
    wcell_ctx = '0;
    seq = seq_t'($urandom());
    next_start = 20;
    launched = 0;
    active = 1'b0;
    active_index = 0;
    next_group = 0;
    current = 0;
    latency = 0;
    latency_known = 1'b0;
    beats = 0;
    reset_end = 0;

    for (cycle = 0; cycle < MaxCycles; cycle++) begin
      @(negedge clk);
      if (cycle == 3) rst_n = 1'b1;

      // Read-out beats
      if (mom_valid) begin
        beats++;
        if (next_group == 0) begin
          check(expected.size() != 0, "read-out without a crossing");
          if (expected.size() != 0) begin
            current = expected.pop_front();
            reference(current);
            if (!latency_known) begin
              latency = cycle - crossing_start[current];
              latency_known = 1'b1;
              $display("tb_acc: read-out latency %0d cycles", latency);
            end
            check(cycle - crossing_start[current] == latency, $sformatf(
                  "crossing %0d read out after %0d cycles", current, cycle - crossing_start[current]
                  ));
          end
        end
        check(mom_group == 3'(next_group), $sformatf(
              "crossing %0d beat %0d has group %0d", current, next_group, mom_group));
        check(mom_ctx == crossing_ctx[current], $sformatf(
              "crossing %0d beat %0d context differs", current, next_group));
        for (int unsigned i = 0; i < RowsPerGroup; i++) begin
          for (int unsigned c = 0; c < NumCols; c++) begin
            int unsigned row;

            row = RowsPerGroup * next_group + i;
            check(moment_ok(mom_rows[i][c], row, c), $sformatf(
                  "crossing %0d row %0d col %0d: s0 %0d s1 %0d s2 %0d e %0d et %0d, expected %0d %0d %0d %0d %0d",
                  current,
                  row,
                  c,
                  mom_rows[i][c].s0,
                  mom_rows[i][c].s1,
                  mom_rows[i][c].s2,
                  mom_rows[i][c].e,
                  mom_rows[i][c].e_timed,
                  want_s0[row][c],
                  want_s1[row][c],
                  want_s2[row][c],
                  want_e[row][c],
                  want_e_timed[row][c]
                  ));
          end
        end
        next_group = (next_group + 1) % NumRowGroups;
      end else begin
        check(next_group == 0, $sformatf(
              "crossing %0d read-out stops after beat %0d", current, next_group - 1));
        next_group = 0;
      end

      // Reset in flight drops the crossing and its read-out
      if (active && (launched == reset_at + 1) && (cycle == crossing_start[active_index] + 5)) begin
        rst_n = 1'b0;
        reset_end = cycle + 3;
        active = 1'b0;
        void'(expected.pop_back());
      end else if (!rst_n && (cycle > 10) && (cycle >= reset_end)) begin
        rst_n = 1'b1;
      end

      // Cell stream
      wcell_start = 1'b0;
      if ((launched < plan_kind.size()) && (cycle == next_start)) begin
        active_index = launched;
        active = 1'b1;
        crossing_start[launched] = cycle;
        noise = {$urandom(), $urandom(), $urandom(), $urandom()};
        crossing_ctx[launched] = noise[$bits(ctx_t)-1:0];
        crossing_ctx[launched].seq = seq;
        make_crossing(launched, plan_kind[launched]);
        expected.push_back(launched);
        wcell_start = 1'b1;
        wcell_ctx   = crossing_ctx[launched];
        seq++;
        launched++;
        if (launched < plan_kind.size()) next_start = cycle + plan_gap[launched];
      end else if (!wcell_start) begin
        noise = {$urandom(), $urandom(), $urandom(), $urandom()};
        wcell_ctx = noise[$bits(ctx_t)-1:0];
      end
      drive_slot(active_index, cycle - crossing_start[active_index],
                 active && (cycle - crossing_start[active_index] < CyclesPerCrossing));

      if ((launched == plan_kind.size()) && (expected.size() == 0) && (next_group == 0)
          && (cycle > crossing_start[launched-1] + 40)) begin
        break;
      end
    end

    // Every crossing read out, every kind driven
    check(cycle < MaxCycles, "watchdog: ran out of cycles");
    check(expected.size() == 0, $sformatf("%0d crossings never read out", expected.size()));
    check(beats == NumRowGroups * (launched - 1), $sformatf(
          "%0d beats for %0d crossings", beats, launched - 1));
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      check(kind_seen[kind] != 0, $sformatf("kind %0d never driven", kind));
    end
    for (int unsigned copy = 0; copy < 2; copy++) begin
      for (int unsigned d = 1; d <= 2; d++) begin
        check(repeat_seen[copy][d-1] != 0, $sformatf(
              "copy %0d never saw a tower repeat %0d cells apart", copy, d));
      end
      $display("tb_acc: copy %0d, tower repeats 1 and 2 cells apart: %0d, %0d", copy,
               repeat_seen[copy][0], repeat_seen[copy][1]);
    end

    $display("tb_acc: %0d crossings, %0d beats", launched, beats);
    $display("tb_acc: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_acc: %0d checks failed", failed);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (MaxCycles + 100) @(posedge clk);
    $fatal(1, "tb_acc: watchdog expired");
  end

endmodule
