// Lane receiver deskew on lane 0, against a reference of the arrival rules
module tsk_rx_formal
  import tsk_pkg::*;
  import tsk_rx_pkg::*;
#(
    parameter int unsigned Watch = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic launch_i,
    input xing_t launch_xing_i,
    input logic valid_i,
    input logic sof_i,
    input logic [31:0] data_i
);

  // Roles of the reference crossings: the next one (only while it holds a late header), the
  // last launched one and the two before it
  localparam logic [1:0] Next = 2'd0;
  localparam logic [1:0] Cur = 2'd1;
  localparam logic [1:0] Prev = 2'd2;
  localparam logic [1:0] Old = 2'd3;
  localparam logic [4:0] AgeMax = 5'd31;
  localparam int unsigned FirstRecord = EnergyWords + 1;

  typedef struct packed {
    logic launched;
    logic live;
    logic [4:0] age;
    xing_t xing;
    seq_t seq;
    logic [1:0] slot;
    logic complete;
    logic twice;
    logic [CountW-1:0] count;
    logic [31:0] word;
    logic bad_count;
    logic bad_length;
    logic bad_xing;
    logic bad_window;
    logic late_next;
    logic late_zero;
  } entry_t;

  // Launch context
  seq_t seq_q;
  logic [1:0] mod3_q;
  ctx_t ctx;

  always_comb begin
    ctx = '0;
    ctx.xing = launch_xing_i;
    ctx.seq = seq_q;
    ctx.seq_mod3 = mod3_q;
    ctx.first = launch_xing_i == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q  <= '0;
      mod3_q <= '0;
    end else if (launch_i) begin
      seq_q  <= seq_q + 1'b1;
      mod3_q <= mod3_q == 2'd2 ? 2'd0 : mod3_q + 2'd1;
    end
  end

  // Receiver with lane 0 driven and the other lanes idle
  health_t health;
  logic health_save;
  lane_mask_t lane_sticky;
  logic lane_bad;
  logic vtx_done;
  logic vtx_taken;
  logic [ZW-1:0] vtx_taken_z;
  slice_cell_t [NumSlices-1:0] cells;
  logic cell_start;
  ctx_t cell_ctx;
  logic et_valid;
  logic [2:0] et_group;
  et_rows_t et_rows;
  ctx_t et_ctx;
  logic err_valid;
  ctx_t err_ctx;
  lane_err_t [NumLanes-1:0] err;

  tsk_rx u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lane_valid_i   (NumLanes'(valid_i)),
      .lane_sof_i     (NumLanes'(sof_i)),
      .lane_data_i    ({{(NumLanes - 1) {32'd0}}, data_i}),
      .lane_reset_i   (1'b0),
      .vtx_valid_i    (1'b0),
      .vtx_crossing_i ('0),
      .vtx_z_i        ('0),
      .vtx_t_valid_i  (1'b0),
      .vtx_t_i        ('0),
      .launch_i       (launch_i),
      .ctx_i          (ctx),
      .servo_ctx_i    ('0),
      .cfg_i          ('0),
      .recover_count_i(RecoverW'(2)),
      .health_o       (health),
      .health_save_o  (health_save),
      .health_load_i  (1'b0),
      .health_i       ('0),
      .lane_sticky_o  (lane_sticky),
      .lane_bad_o     (lane_bad),
      .vtx_done_o     (vtx_done),
      .vtx_taken_o    (vtx_taken),
      .vtx_taken_z_o  (vtx_taken_z),
      .cell_o         (cells),
      .cell_start_o   (cell_start),
      .cell_ctx_o     (cell_ctx),
      .et_valid_o     (et_valid),
      .et_group_o     (et_group),
      .et_rows_o      (et_rows),
      .et_ctx_o       (et_ctx),
      .err_valid_o    (err_valid),
      .err_ctx_o      (err_ctx),
      .err_o          (err)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // Reference state
  entry_t [3:0] entry_q;
  logic open_q;
  logic [1:0] open_role_q;
  logic [WordCountW-1:0] words_q;
  logic [CountW-1:0] open_count_q;
  logic [31:0] open_word_q;
  logic done_q;
  logic [1:0] done_role_q;
  logic result_q;
  entry_t result_entry_q;
  logic [3:0] result_age_q;

  // Launch schedule: launches at least one crossing apart, any gap allowed. The crossing number
  // counts up by one or wraps to 0 at exactly one crossing, and a launch after a gap is a
  // crossing 0.
  always_comb begin
    if (!rst_ni) assume (!launch_i);
    if (entry_q[Cur].launched && entry_q[Cur].age < 5'(CyclesPerCrossing)) assume (!launch_i);
    if (launch_i) begin
      if (entry_q[Cur].launched && entry_q[Cur].age == 5'(CyclesPerCrossing))
        assume (launch_xing_i == entry_q[Cur].xing + 1'b1 || launch_xing_i == '0);
        else assume (launch_xing_i == '0);
    end
  end

  // Reference for one cycle: launch, readout and gap first, then the lane word
  entry_t [3:0] entry;
  logic open;
  logic [1:0] open_role;
  logic [WordCountW-1:0] words;
  logic [CountW-1:0] open_count;
  logic [31:0] open_word;
  logic done;
  logic [1:0] done_role;
  logic read;
  entry_t read_entry;
  logic header;
  xing_t header_xing;
  logic [CountW-1:0] header_count;

  assign header = valid_i && sof_i;
  assign header_xing = data_i[XingW-1:0];
  assign header_count = data_i[XingW+:CountW];

  always_comb begin
    entry = entry_q;
    open = open_q;
    open_role = open_role_q;
    words = words_q;
    open_count = open_count_q;
    open_word = open_word_q;
    done = done_q;
    done_role = done_role_q;
    read = 1'b0;
    read_entry = '0;

    // Launch
    if (launch_i) begin
      entry[Old] = entry_q[Prev];
      entry[Prev] = entry_q[Cur];
      entry[Cur] = entry_q[Next];
      entry[Cur].launched = 1'b1;
      entry[Cur].live = 1'b1;
      entry[Cur].age = '0;
      entry[Cur].xing = launch_xing_i;
      entry[Cur].seq = seq_q;
      entry[Cur].slot = mod3_q;
      entry[Cur].bad_xing = launch_xing_i == '0 ? entry_q[Next].late_zero : entry_q[Next].late_next;
      entry[Next] = '0;
      if (open_role_q == Prev) open = 1'b0;
      if (done_role_q == Prev) done = 1'b0;
      open_role = open_role_q + 2'd1;
      done_role = done_role_q + 2'd1;
    end

    // Readout at cycle 19 after the launch
    for (int role = Cur; role <= Prev; role++) begin
      if (entry[role].live && entry[role].age == 5'(ReadoutCycle)) begin
        read = 1'b1;
        read_entry = entry[role];
        entry[role].live = 1'b0;
        if (open_role == 2'(role)) open = 1'b0;
        if (done_role == 2'(role)) done = 1'b0;
      end
    end

    // No launch one crossing after the last one drops what its late headers charged
    if (!launch_i && entry[Cur].launched && entry[Cur].age == 5'(CyclesPerCrossing)) begin
      entry[Next] = '0;
      if (open_role == Next) open = 1'b0;
      if (done_role == Next) done = 1'b0;
    end

    // Lane word
    if (header) begin
      if (open) entry[open_role].bad_length = 1'b1;
      open = 1'b0;
      done = 1'b0;
      if (entry[Cur].live && entry[Cur].age <= 5'(MaxSkew)) begin
        open = 1'b1;
        open_role = Cur;
        entry[Cur].bad_count |= header_count > CountW'(CellsPerFrame);
        entry[Cur].bad_xing |= header_xing != entry[Cur].xing;
      end else if (entry[Cur].live && entry[Cur].age < 5'(CyclesPerCrossing)) begin
        open = 1'b1;
        open_role = Next;
        entry[Next].live = 1'b1;
        entry[Next].slot = mod3_q;
        entry[Next].bad_window = 1'b1;
        entry[Next].bad_count |= header_count > CountW'(CellsPerFrame);
        entry[Next].late_next |= header_xing != entry[Cur].xing + 1'b1;
        entry[Next].late_zero |= header_xing != '0;
      end
      words = WordCountW'(1);
      open_count = header_count;
    end else if (valid_i) begin
      if (open) begin
        if (words == WordCountW'(Watch)) open_word = data_i;
        if (words == WordCountW'(WordsPerFrame - 1)) begin
          entry[open_role].twice |= entry[open_role].complete;
          entry[open_role].complete = 1'b1;
          entry[open_role].count = open_count;
          entry[open_role].word = open_word;
          open = 1'b0;
          done = 1'b1;
          done_role = open_role;
        end else begin
          words = words + 1'b1;
        end
      end else if (done) begin
        entry[done_role].bad_length = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      for (int role = Cur; role <= Old; role++) entry_q[role].age <= AgeMax;
      open_q <= 1'b0;
      open_role_q <= '0;
      words_q <= '0;
      open_count_q <= '0;
      open_word_q <= '0;
      done_q <= 1'b0;
      done_role_q <= '0;
      result_q <= 1'b0;
      result_entry_q <= '0;
    end else begin
      entry_q <= entry;
      for (int role = Cur; role <= Old; role++) begin
        if (entry[role].age != AgeMax) entry_q[role].age <= entry[role].age + 1'b1;
      end
      open_q <= open;
      open_role_q <= open_role;
      words_q <= words;
      open_count_q <= open_count;
      open_word_q <= open_word;
      done_q <= done;
      done_role_q <= done_role;
      result_q <= read;
      if (read) result_entry_q <= read_entry;
    end
  end

  tsk_formal_counter #(
      .Width(4)
  ) u_result_age (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (read),
      .count_o(result_age_q)
  );

  // What the readout of a crossing must show, from the cycle after the readout
  logic shown_q;
  logic masked;
  logic [TowersPerLane-1:0][TowerEtW-1:0] towers;
  logic [TowersPerLane-1:0][TowerEtW-1:0] towers_q;
  logic [EnergyBits-1:0] energy_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) shown_q <= 1'b0;
    else if (read) shown_q <= 1'b1;
  end

  assign masked = cell_ctx.lane_mask[0];

  always_comb begin
    for (int t = 0; t < TowersPerLane; t++) towers[t] = et_rows[t/4%RowsPerGroup][t%4];
  end

  always_ff @(posedge clk_i) begin
    if (et_valid && et_group == '0) towers_q <= towers;
  end

  logic [EnergyBits-1:0] towers_flat;

  assign energy_seen = {towers[15:12], towers_q[11:0]};
  assign towers_flat = towers;

  always_comb begin
    if (rst_ni) begin
      // Every launched crossing is read out once, 20 cycles after its launch, with its own
      // context and error kinds
      assert (err_valid == result_q);
      assert (cell_start == result_q);
      if (result_q) begin
        assert (err_ctx.seq == result_entry_q.seq);
        assert (err_ctx.xing == result_entry_q.xing);
        assert (err[0][ErrCount] == result_entry_q.bad_count);
        assert (err[0][ErrLength] == result_entry_q.bad_length);
        assert (err[0][ErrXing] == result_entry_q.bad_xing);
        assert (err[0][ErrWindow] == result_entry_q.bad_window);
        assert (err[0][ErrMissing] == !result_entry_q.complete);
        if (err[0][ErrCrc]) assert (result_entry_q.complete);
        if (!masked) assert (err[0] == '0);
        assert (et_valid && et_group == '0);
      end

      // ET beats of groups 0 to 7 in the eight cycles from each readout, and no other beat
      assert (et_valid == (shown_q && result_age_q < 4'(NumRowGroups)));
      if (et_valid) assert (et_group == 3'(result_age_q));

      // The frame's words, in the ET rows and the cell slots of that readout only
      if (result_q) begin
        if (masked) assert (towers[11:0] == '0);
        for (int b = 0; b < 32; b++) begin
          if (Watch <= EnergyWords && 32 * (Watch - 1) + b < TowerEtW * 4 * RowsPerGroup && !masked)
            assert (towers_flat[32*(Watch-1)+b] == result_entry_q.word[b]);
        end
      end
      if (shown_q && result_age_q == 4'd1) begin
        assert (et_valid && et_group == 3'd1);
        if (masked)
          assert (energy_seen == '0);
          else if (Watch <= EnergyWords)
            assert (energy_seen[32*(Watch-1)+:32] == result_entry_q.word);
      end
      if (cells[0].valid && !cells[0].lane_odd) begin
        assert (shown_q && !masked && result_age_q < 4'(CellsPerFrame));
        assert (32'(result_age_q) < 32'(result_entry_q.count));
        if (32'(result_age_q) + FirstRecord == Watch) assert (cells[0].rec == result_entry_q.word);
      end
      if (shown_q && !masked && result_age_q < 4'(CellsPerFrame) &&
          32'(result_age_q) < 32'(result_entry_q.count))
        assert (cells[0].valid);
    end
  end

  // Reference invariants, and the receiver's state against the reference. These make the
  // proof inductive.
  slot_flags_t [DeskewSlots-1:0] flags;
  lane_frame_t frame;

  assign flags = u_dut.g_lane[0].u_lane.flags_q;
  assign frame = u_dut.g_lane[0].u_lane.frame_q;

  // The watched word in the deskew buffer and in its read register
  logic [DeskewSlots-1:0][31:0] stored;
  logic [31:0] stored_read;

  if (Watch <= EnergyWords) begin : g_watch_energy
    for (genvar slot = 0; slot < DeskewSlots; slot++) begin : g_slot
      assign stored[slot] = u_dut.g_lane[0].u_lane.g_energy[Watch-1].u_energy.g_flops.mem_q[slot];
    end
    assign stored_read = u_dut.g_lane[0].u_lane.g_energy[Watch-1].u_energy.g_flops.rdata_q;
  end else begin : g_watch_record
    for (genvar slot = 0; slot < DeskewSlots; slot++) begin : g_slot
      assign stored[slot] =
          u_dut.g_lane[0].u_lane.u_record.g_flops.mem_q[CellsPerFrame*slot+Watch-FirstRecord];
    end
    assign stored_read = u_dut.g_lane[0].u_lane.u_record.g_flops.rdata_q;
  end

  logic [1:0] cur_slot;
  logic [1:0] prev_slot;

  assign cur_slot  = mod3_q == 2'd0 ? 2'd2 : mod3_q - 2'd1;
  assign prev_slot = mod3_q == 2'd2 ? 2'd0 : mod3_q + 2'd1;

  always_comb begin
    if (rst_ni) begin
      // Reference
      assert (mod3_q <= 2'd2);
      assert (!entry_q[Next].launched);
      if (!entry_q[Next].live)
        assert (entry_q[Next] == '0);
        else
          assert (entry_q[Next].slot == mod3_q && entry_q[Next].bad_window &&
                   !entry_q[Next].complete && !entry_q[Next].twice && !entry_q[Next].bad_xing &&
                   entry_q[Cur].live && entry_q[Cur].age inside {5'd10, 5'd11});
      if (entry_q[Cur].launched)
        assert (entry_q[Cur].slot == cur_slot && entry_q[Cur].seq == seq_q - 1'b1);
      if (entry_q[Prev].launched) begin
        assert (entry_q[Cur].launched && entry_q[Prev].slot == prev_slot);
        assert (entry_q[Prev].seq == seq_q - 2'd2);
        assert (6'(entry_q[Prev].age) >= 6'(entry_q[Cur].age) + 6'(CyclesPerCrossing) ||
                entry_q[Prev].age == AgeMax);
      end
      assert (!entry_q[Old].live);
      for (int role = Cur; role <= Old; role++) begin
        if (entry_q[role].launched) assert (entry_q[role].age != '0);
      end
      if (entry_q[Old].launched) begin
        assert (entry_q[Prev].launched && entry_q[Old].slot == mod3_q);
        assert (entry_q[Old].seq == seq_q - 2'd3);
        assert (6'(entry_q[Old].age) >= 6'(entry_q[Prev].age) + 6'(CyclesPerCrossing) ||
                entry_q[Old].age == AgeMax);
      end
      for (int role = Cur; role <= Prev; role++) begin
        assert (entry_q[role].live == (entry_q[role].launched &&
                                       entry_q[role].age <= 5'(ReadoutCycle)));
        assert (!entry_q[role].twice);
        if (entry_q[role].launched && entry_q[role].complete)
          assert (entry_q[role].age > 5'(MaxSkew));
      end
      if (open_q) begin
        assert (open_role_q <= Prev && entry_q[open_role_q].live);
        assert (!entry_q[open_role_q].complete);
        if (open_role_q == Next)
          assert (5'(words_q) + 5'(MaxSkew + 1) <= entry_q[Cur].age);
          else assert (5'(words_q) <= entry_q[open_role_q].age + 5'd2);
        assert (words_q >= WordCountW'(1) && words_q <= WordCountW'(WordsPerFrame - 1));
      end
      if (done_q) assert (done_role_q <= Prev && entry_q[done_role_q].live);
      if (done_q) assert (entry_q[done_role_q].complete);
      assert (!(open_q && done_q));

      // Crossing phase and readout schedule
      assert (u_dut.active_q == (entry_q[Cur].launched && entry_q[Cur].age >= 5'd1 &&
                                 entry_q[Cur].age <= 5'(LastPhase)));
      if (u_dut.active_q) assert (u_dut.phase_q == PhaseW'(entry_q[Cur].age));
      assert (u_dut.window_end_q == (entry_q[Cur].launched &&
                                     entry_q[Cur].age == 5'(CyclesPerCrossing)));
      if (entry_q[Cur].launched) begin
        assert (u_dut.xing_q == entry_q[Cur].xing);
        assert (u_dut.next_xing_q == entry_q[Cur].xing + 1'b1);
        assert (u_dut.slot_q == entry_q[Cur].slot);
      end
      for (int k = 0; k < ReadStart - 1; k++) begin
        assert (u_dut.launch_pipe_q[k] ==
                ((entry_q[Cur].launched && entry_q[Cur].age == 5'(k + 1)) ||
                 (entry_q[Prev].launched && entry_q[Prev].age == 5'(k + 1)) ||
                 (entry_q[Old].launched && entry_q[Old].age == 5'(k + 1))));
        for (int role = Cur; role <= Old; role++) begin
          if (entry_q[role].launched && entry_q[role].age == 5'(k + 1))
            assert (u_dut.slot_pipe_q[k] == entry_q[role].slot);
        end
      end
      assert (u_dut.read_q == ((entry_q[Cur].launched && entry_q[Cur].age inside {[18 : 28]}) ||
                               (entry_q[Prev].launched && entry_q[Prev].age inside {[18 : 28]}) ||
                               (entry_q[Old].launched && entry_q[Old].age inside {[18 : 28]})));
      assert (u_dut.fill_q == ((entry_q[Cur].launched && entry_q[Cur].age inside {[19 : 29]}) ||
                               (entry_q[Prev].launched && entry_q[Prev].age inside {[19 : 29]}) ||
                               (entry_q[Old].launched && entry_q[Old].age inside {[19 : 29]})));
      for (int role = Cur; role <= Old; role++) begin
        if (entry_q[role].launched && entry_q[role].age inside {[18 : 28]}) begin
          assert (u_dut.read_step_q == StepW'(entry_q[role].age - 5'd18));
          assert (u_dut.read_slot_q == entry_q[role].slot);
        end
        if (entry_q[role].launched && entry_q[role].age inside {[19 : 29]}) begin
          assert (u_dut.fill_step_q == StepW'(entry_q[role].age - 5'd19));
          assert (u_dut.fill_ctx_q.xing == entry_q[role].xing);
          assert (u_dut.fill_ctx_q.seq == entry_q[role].seq);
        end
        if (entry_q[role].live) begin
          assert (u_dut.slot_ctx_q[entry_q[role].slot].xing == entry_q[role].xing);
          assert (u_dut.slot_ctx_q[entry_q[role].slot].seq == entry_q[role].seq);
        end
      end

      // Readout registers: the lane's mask and count, and the watched word on its way out
      if (shown_q) assert (u_dut.mask_q[0] == masked);
      assert (result_q == (shown_q && result_age_q == '0));
      if (shown_q) assert (u_dut.count_q[0] == result_entry_q.count);
      if (shown_q && result_age_q < 4'(CyclesPerCrossing)) begin
        logic found;
        found = 1'b0;
        for (int role = Cur; role <= Old; role++) begin
          if (entry_q[role].launched &&
              32'(entry_q[role].age) == 32'(result_age_q) + ReadoutCycle + 1)
            found = 1'b1;
        end
        assert (found);
      end
      if (shown_q && !masked) begin
        assert (result_entry_q.complete && !result_entry_q.bad_count);
        assert (!result_entry_q.bad_length && !result_entry_q.bad_xing);
        assert (!result_entry_q.bad_window);
      end
      for (int role = Cur; role <= Old; role++) begin
        if (entry_q[role].launched && entry_q[role].complete &&
            entry_q[role].age <= 5'(ReadoutCycle + CellSlots - 1)) begin
          assert (stored[entry_q[role].slot] == entry_q[role].word);
          if (Watch <= EnergyWords) begin
            if (entry_q[role].age >= 5'(ReadoutCycle) &&
                entry_q[role].age < 5'(ReadoutCycle + NumRowGroups))
              assert (stored_read == entry_q[role].word);
          end else if (32'(entry_q[role].age) + FirstRecord == ReadoutCycle + Watch) begin
            assert (stored_read == entry_q[role].word);
          end
        end
        if (entry_q[role].launched && entry_q[role].age > 5'(ReadoutCycle) &&
            entry_q[role].age <= 5'(ReadoutCycle + CyclesPerCrossing)) begin
          assert (shown_q && 32'(result_age_q) == 32'(entry_q[role].age) - ReadoutCycle - 1);
          assert (result_entry_q.seq == entry_q[role].seq);
          assert (result_entry_q.complete == entry_q[role].complete);
          assert (result_entry_q.count == entry_q[role].count);
          assert (result_entry_q.word == entry_q[role].word);
        end
      end

      // Lane frame against the reference
      assert (frame.state != FrameIdle || (!open_q && !done_q));
      assert ((frame.state == FrameOpen) == open_q);
      assert ((frame.state == FrameDone) == done_q);
      if (open_q) begin
        assert (frame.slot == entry_q[open_role_q].slot);
        assert (frame.words == words_q);
        assert (frame.count == open_count_q);
        if (words_q > WordCountW'(Watch)) assert (stored[frame.slot] == open_word_q);
      end
      if (done_q) assert (frame.slot == entry_q[done_role_q].slot);

      // Slot flags against the reference
      for (int slot = 0; slot < DeskewSlots; slot++) begin
        logic owned;
        entry_t owner;
        header_err_t header_flags;
        owned = 1'b0;
        owner = '0;
        for (int role = Next; role <= Prev; role++) begin
          if (entry_q[role].live && entry_q[role].slot == 2'(slot)) begin
            owned = 1'b1;
            owner = entry_q[role];
          end
        end
        header_flags = flags[slot].header;
        if (frame.state == FrameOpen && frame.slot == 2'(slot)) header_flags |= frame.err;
        if (!owned) begin
          assert (flags[slot] == '0);
          assert (frame.state == FrameIdle || frame.slot != 2'(slot));
        end else begin
          assert (flags[slot].full == owner.complete);
          assert (flags[slot].count == owner.count);
          assert (flags[slot].length == owner.bad_length);
          if (flags[slot].crc) assert (owner.complete);
          assert (header_flags.count == owner.bad_count);
          assert (header_flags.window == owner.bad_window);
          if (owner.launched) begin
            assert (owner.bad_xing == (header_flags.xing ||
                (owner.xing == '0 ? header_flags.xing_zero : header_flags.xing_next)));
          end else begin
            assert (!header_flags.xing);
            assert (header_flags.xing_next == owner.late_next);
            assert (header_flags.xing_zero == owner.late_zero);
          end
          if (owner.complete) assert (stored[slot] == owner.word);
        end
      end
    end
  end

endmodule
