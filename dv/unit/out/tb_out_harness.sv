// One output framer with its launch and jet driver and a checker of every output cycle
module tb_out_harness
  import tsk_pkg::*;
#(
    parameter int unsigned OutOffset = 30,
    parameter int unsigned Delay = 20,
    parameter bit Late = 1'b0,
    parameter int unsigned Crossings = 300,
    parameter int unsigned OrbitLen = 37
) (
    input  logic        clk,
    input  logic        rst_n,
    output bit          done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int unsigned FrameWords = 11;
  localparam int unsigned LastSummary = OutOffset - 2;
  localparam int unsigned JetBits = $bits(fjet_t);
  localparam int unsigned SummaryBits = $bits(summary_t);
  localparam bit Tight = LastSummary - Delay - 5 <= 5;

  typedef enum int {
    DataOk,
    DataLate,
    DataMissing
  } mode_e;

  logic launch = 1'b0;
  ctx_t launch_ctx = '0;
  logic fjet_valid = 1'b0;
  logic [2:0] fjet_pair = '0;
  fjet_t [JetsPerCycle-1:0] fjet = '0;
  logic summary_valid = 1'b0;
  summary_t summary = '0;
  logic [SeedCountW-1:0] seed_count = '0;
  ctx_t fjet_ctx = '0;
  logic [OutLanes-1:0] out_valid;
  logic [OutLanes-1:0] out_sof;
  logic [OutLanes-1:0][31:0] out_data;
  logic flag_valid;
  flag_event_t flag;
  ctx_t flag_ctx;
  logic tmr_err;

  tsk_out #(
      .OutOffset(OutOffset)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .launch_i       (launch),
      .launch_ctx_i   (launch_ctx),
      .fjet_valid_i   (fjet_valid),
      .fjet_pair_i    (fjet_pair),
      .fjet_i         (fjet),
      .summary_valid_i(summary_valid),
      .summary_i      (summary),
      .seed_count_i   (seed_count),
      .fjet_ctx_i     (fjet_ctx),
      .out_valid_o    (out_valid),
      .out_sof_o      (out_sof),
      .out_data_o     (out_data),
      .flag_valid_o   (flag_valid),
      .flag_o         (flag),
      .flag_ctx_o     (flag_ctx),
      .tmr_err_o      (tmr_err)
  );

  longint unsigned cycle;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("offset %0d, cycle %0d: %s", OutOffset, cycle, what);
    end
  endtask

  // Reference CRC-8, bit by bit as the specification states it
  function automatic logic [7:0] ref_crc(input logic [31:0] words[FrameWords]);
    logic [7:0] crc;
    crc = 8'hFF;
    for (int w = 0; w < int'(FrameWords); w++) begin
      for (int b = (w == 0 ? 23 : 31); b >= 0; b--) begin
        if (crc[7] ^ words[w][b]) crc = {crc[6:0], 1'b0} ^ 8'h07;
        else crc = {crc[6:0], 1'b0};
      end
    end
    return crc;
  endfunction

  typedef struct {
    fjet_t jets[NumJets];
    summary_t totals;
    logic [SeedCountW-1:0] seeds;
    ctx_t ctx;
  } xdata_t;

  typedef struct {
    longint unsigned start;
    logic [31:0] words[OutLanes][FrameWords];
    flag_event_t flag;
    ctx_t ctx;
    bit ok;
  } frame_t;

  // Reference frame builder from the output frame tables
  function automatic frame_t ref_frame(input xdata_t x, input bit ok, input ctx_t launch_ctx);
    frame_t f;
    int jet_count;
    logic err;

    jet_count = 0;
    if (ok) foreach (x.jets[r]) if (x.jets[r].valid) jet_count++;
    err = ok ? (x.ctx.lane_mask != '0) : 1'b1;
    for (int k = 0; k < int'(OutLanes); k++) begin
      for (int w = 0; w < int'(FrameWords); w++) f.words[k][w] = '0;
      f.words[k][0][23] = err;
      f.words[k][0][22:21] = 2'(k);
      f.words[k][0][20:17] = 4'(jet_count);
      f.words[k][0][16] = launch_ctx.bank;
      f.words[k][0][15] = launch_ctx.xing == '0;
      f.words[k][0][14] = ok && x.totals.upset;
      f.words[k][0][11:0] = launch_ctx.xing;
      if (ok) begin
        for (int j = 0; j < 3; j++) begin
          fjet_t jet;
          jet = x.jets[3*k+j];
          if (jet.valid) begin
            f.words[k][1+3*j][31] = 1'b1;
            f.words[k][1+3*j][30] = jet.timed;
            f.words[k][1+3*j][29] = jet.prompt;
            f.words[k][1+3*j][28] = jet.delayed;
            f.words[k][1+3*j][27] = jet.early;
            f.words[k][1+3*j][26:22] = jet.eta;
            f.words[k][1+3*j][21:17] = jet.phi;
            f.words[k][1+3*j][16:0] = jet.et;
            f.words[k][2+3*j][31] = jet.vetoed;
            f.words[k][2+3*j][30] = jet.e_prev[16];
            f.words[k][2+3*j][29] = jet.narrow;
            f.words[k][2+3*j][28] = jet.tau;
            f.words[k][2+3*j][27:22] = jet.e_iso;
            f.words[k][2+3*j][21:18] = jet.et_bin;
            f.words[k][2+3*j][17:0] = jet.time_q;
            f.words[k][3+3*j][31:16] = jet.e_prev[15:0];
            f.words[k][3+3*j][15:0] = jet.spread;
          end
        end
        case (k)
          0: begin
            f.words[k][10][31:28] = x.totals.n_delayed;
            f.words[k][10][27:24] = x.totals.n_early;
            f.words[k][10][20:0]  = x.totals.ht_delayed;
          end
          1: f.words[k][10] = x.ctx.lane_mask[31:0];
          2: begin
            f.words[k][10][3:0]   = x.ctx.lane_mask[35:32];
            f.words[k][10][9:4]   = x.ctx.err;
            f.words[k][10][10]    = x.ctx.vtx_valid;
            f.words[k][10][14:11] = x.ctx.zbin;
            f.words[k][10][15]    = x.ctx.time_from_vtx;
          end
          default: begin
            f.words[k][10][6:0]   = x.seeds;
            f.words[k][10][10:7]  = x.totals.n_prompt;
            f.words[k][10][14:11] = x.totals.n_vetoed;
            f.words[k][10][15]    = x.ctx.prev_used;
            f.words[k][10][19:16] = x.totals.n_narrow;
            f.words[k][10][23:20] = x.totals.n_tau;
            f.words[k][10][27:24] = x.totals.n_narrow_delayed;
          end
        endcase
      end
      f.words[k][0][31:24] = ref_crc(f.words[k]);
    end
    f.ok = ok;
    f.flag = '0;
    f.flag.err_flag = err;
    if (ok) begin
      f.flag.n_prompt = x.totals.n_prompt;
      f.flag.n_delayed = x.totals.n_delayed;
      f.flag.n_early = x.totals.n_early;
      f.flag.n_vetoed = x.totals.n_vetoed;
      f.flag.n_narrow = x.totals.n_narrow;
      f.flag.n_tau = x.totals.n_tau;
      f.flag.n_narrow_delayed = x.totals.n_narrow_delayed;
      f.flag.upset = x.totals.upset;
      f.flag.time_from_vtx = x.ctx.time_from_vtx;
      f.ctx = x.ctx;
    end else begin
      f.ctx = launch_ctx;
    end
    return f;
  endfunction

  // A timed jet has exactly one of the four flags, and is vetoed only when the previous map
  // counts. A tau jet is always narrow. Empty ranks keep random contents, which the frame must
  // not show.
  function automatic fjet_t random_jet(input bit valid, input bit prev_used);
    fjet_t j;
    int kind;
    j = fjet_t'(JetBits'({$urandom(), $urandom(), $urandom()}));
    j.valid = valid;
    if (valid) begin
      {j.prompt, j.delayed, j.early, j.vetoed} = '0;
      kind = $urandom_range(prev_used ? 3 : 2);
      if (j.timed) begin
        case (kind)
          0: j.prompt = 1'b1;
          1: j.delayed = 1'b1;
          2: j.early = 1'b1;
          default: j.vetoed = 1'b1;
        endcase
      end
      j.e_prev = JetEtW'($urandom_range(82_863));
      j.tau = j.tau && j.narrow;
    end
    return j;
  endfunction

  frame_t expect_frame[$];
  frame_t expect_flag[$];
  int unsigned tight_seen;
  int unsigned empty_seen;
  int unsigned full_seen;
  int unsigned error_flag_seen;
  int unsigned vtx_time_seen;
  int unsigned prev_used_seen;
  int unsigned vetoed_seen;
  int unsigned e_prev_high_seen;
  int unsigned narrow_seen;
  int unsigned tau_seen;
  int unsigned narrow_delayed_seen;
  int unsigned iso_full_seen;
  int unsigned shape_full_seen;
  int unsigned late_expected;
  int unsigned late_seen;
  int unsigned resync_seen;
  int unsigned max_waiting;
  int unsigned upset_seen;
  int unsigned vote_upsets;
  int unsigned vote_errors;

  // One copy of a three-copy register upset now and then, which must change no output. Each
  // upset shows as one cycle of tmr_err_o.
  localparam int unsigned KeepBits = $bits(u_dut.keep_q);
  localparam int unsigned QueueBits = $bits(u_dut.queue_q);

  always @(negedge clk) if (rst_n && tmr_err) vote_errors++;

  always @(negedge clk) begin
    if (rst_n && !done && $urandom_range(40) == 0) begin
      int copy;
      copy = $urandom_range(2);
      if ($urandom_range(1) == 0) begin
        int unsigned position;
        position = $urandom_range(KeepBits - 1);
        u_dut.u_keep.copy_q[copy][position] = ~u_dut.u_keep.copy_q[copy][position];
      end else begin
        int unsigned position;
        position = $urandom_range(QueueBits - 1);
        u_dut.u_queue.copy_q[copy][position] = ~u_dut.u_queue.copy_q[copy][position];
      end
      vote_upsets++;
      repeat (3) @(negedge clk);
    end
  end

  // Jets and summary of one crossing, Delay cycles after its launch
  task automatic feed(input xdata_t x, input longint unsigned launch_cycle, input int extra);
    while (cycle < launch_cycle + longint'(Delay)) @(negedge clk);
    for (int p = 0; p < int'(PairsPerCrossing); p++) begin
      fjet_valid = 1'b1;
      fjet_pair = 3'(p);
      fjet[0] = x.jets[2*p];
      fjet[1] = x.jets[2*p+1];
      seed_count = x.seeds;
      fjet_ctx = x.ctx;
      if (p == int'(PairsPerCrossing) - 1 && extra == 0) begin
        summary_valid = 1'b1;
        summary = x.totals;
      end
      @(negedge clk);
      summary_valid = 1'b0;
    end
    fjet_valid = 1'b0;
    fjet = 'x;
    fjet_ctx = 'x;
    if (extra > 0) begin
      repeat (extra - 1) @(negedge clk);
      summary_valid = 1'b1;
      summary = x.totals;
      @(negedge clk);
      summary_valid = 1'b0;
      summary = 'x;
    end
  endtask

  // Launches, with resync gaps of any length
  initial begin
    int unsigned xing;
    int unsigned seq;

    wait (rst_n);
    repeat (3) @(negedge clk);
    xing = 0;
    seq  = 0;
    for (int n = 0; n < int'(Crossings); n++) begin
      xdata_t x;
      mode_e mode;
      int extra;
      int n_jets;
      int gap;
      frame_t f;
      longint unsigned start;

      if (n != 0) begin
        gap = 11;
        if (n % 41 == 20) begin
          gap  = $urandom_range(12, OutOffset + 40);
          xing = 0;
          resync_seen++;
        end
        repeat (gap - 1) @(negedge clk);
      end

      // Launch context as the control unit stamps it
      launch_ctx = '0;
      launch_ctx.xing = XingW'(xing);
      launch_ctx.seq = SeqW'(seq);
      launch_ctx.seq_mod3 = 2'(seq % 3);
      launch_ctx.bank = 1'(($urandom_range(7) == 0) ^ (seq / 50 % 2));
      launch_ctx.first = xing == 0;
      launch_ctx.snap = launch_ctx.first && ($urandom_range(1) == 1);
      launch = 1'b1;
      start = cycle + longint'(OutOffset);

      // The crossing's jets, summary and completed context
      x.ctx = launch_ctx;
      x.ctx.lane_mask = $urandom_range(2) == 0 ? NumLanes'({$urandom(), $urandom()}) : '0;
      x.ctx.err = lane_err_t'($urandom());
      x.ctx.vtx_valid = 1'($urandom());
      x.ctx.zbin = zbin_t'($urandom());
      x.ctx.time_from_vtx = 1'($urandom());
      x.ctx.prev_used = xing != 0 && $urandom_range(3) != 0;
      if (x.ctx.time_from_vtx) vtx_time_seen++;
      if (x.ctx.prev_used) prev_used_seen++;
      case (n % 7)
        0: n_jets = 0;
        1: n_jets = NumJets;
        default: n_jets = $urandom_range(NumJets);
      endcase
      if (n_jets == 0) empty_seen++;
      if (n_jets == NumJets) full_seen++;
      foreach (x.jets[r]) x.jets[r] = random_jet(r < n_jets, x.ctx.prev_used);

      // Now and then every jet narrow, tau and delayed, with E_iso at its limit, so that each
      // count reaches 12
      if (n % 14 == 1) begin
        shape_full_seen++;
        foreach (x.jets[r]) begin
          {x.jets[r].narrow, x.jets[r].tau, x.jets[r].timed, x.jets[r].delayed} = 4'b1111;
          {x.jets[r].prompt, x.jets[r].early, x.jets[r].vetoed} = 3'b000;
          x.jets[r].e_iso = '1;
        end
      end

      x.totals = summary_t'(SummaryBits'({$urandom(), $urandom()}));
      if (x.totals.upset) upset_seen++;
      x.totals.n_vetoed = '0;
      x.totals.n_narrow = '0;
      x.totals.n_tau = '0;
      x.totals.n_narrow_delayed = '0;
      foreach (x.jets[r]) begin
        if (x.jets[r].valid && x.jets[r].vetoed) x.totals.n_vetoed++;
        if (x.jets[r].valid && x.jets[r].e_prev[16]) e_prev_high_seen++;
        if (x.jets[r].valid && x.jets[r].narrow) x.totals.n_narrow++;
        if (x.jets[r].valid && x.jets[r].tau) x.totals.n_tau++;
        if (x.jets[r].valid && x.jets[r].narrow && x.jets[r].delayed) x.totals.n_narrow_delayed++;
        if (x.jets[r].valid && x.jets[r].e_iso == '1) iso_full_seen++;
      end
      vetoed_seen += 32'(x.totals.n_vetoed);
      narrow_seen += 32'(x.totals.n_narrow);
      tau_seen += 32'(x.totals.n_tau);
      narrow_delayed_seen += 32'(x.totals.n_narrow_delayed);
      x.seeds = SeedCountW'(n_jets == NumJets ? $urandom_range(NumJets, 64) : n_jets);
      if (x.ctx.lane_mask != '0) error_flag_seen++;

      // Late frames land one or two cycles past the last cycle that works
      mode  = DataOk;
      extra = $urandom_range(0, LastSummary - Delay - 5 < 5 ? LastSummary - Delay - 5 : 5);
      if (Late) begin
        if (n % 5 == 1) begin
          mode  = DataLate;
          extra = LastSummary - Delay - 5 + 1 + (n % 2);
        end else if (n >= 32 && (n - 32) % 5 == 1) begin
          mode = DataMissing;
        end
      end
      if (mode == DataOk && Delay + 5 + extra == LastSummary) tight_seen++;

      f = ref_frame(x, mode == DataOk, launch_ctx);
      f.start = start;
      expect_frame.push_back(f);
      expect_flag.push_back(f);
      if (mode != DataOk) late_expected++;
      if (mode != DataMissing) begin
        fork
          feed(x, start - longint'(OutOffset), extra);
        join_none
      end

      @(negedge clk);
      launch = 1'b0;
      launch_ctx = 'x;
      xing = (xing + 1) % OrbitLen;
      seq++;
    end

    while (expect_frame.size() != 0) @(negedge clk);
    repeat (30) @(negedge clk);
    check(expect_flag.size() == 0, "flag events missing at the end");
    check(upset_seen != 0 && upset_seen != Crossings, "upset bit not covered both ways");
    check(vote_errors == vote_upsets && vote_upsets > 20, $sformatf(
          "%0d cycles of copies that differ, %0d upsets of one copy", vote_errors, vote_upsets));
    check(
        empty_seen != 0 && full_seen != 0 && error_flag_seen != 0 && resync_seen != 0 &&
              vtx_time_seen != 0 && vtx_time_seen != Crossings && prev_used_seen != 0 &&
              prev_used_seen != Crossings && vetoed_seen != 0 && e_prev_high_seen != 0 &&
              narrow_seen != 0 && tau_seen != 0 && narrow_delayed_seen != 0 &&
              iso_full_seen != 0 && shape_full_seen != 0,
        "frame kinds not covered");
    if (Late) begin
      check(late_seen == late_expected, $sformatf(
            "late frames caught %0d times, expected %0d", late_seen, late_expected));
    end else begin
      if (Tight) check(tight_seen != 0, "no summary arrived at the last cycle that works");
      check(late_seen == 0, "late frame detected");
    end
    $display(
        "tb_out: offset %0d, delay %0d: %0d frames, %0d at the last cycle, %0d late, %0d waiting at most",
        OutOffset, Delay, Crossings, tight_seen, late_seen, max_waiting);
    done = 1'b1;
  end

  // The late case drives the framer outside its contract on purpose
  initial begin
    if (Late) $assertoff(0, u_dut);
  end

  always @(negedge clk) begin
    if (rst_n && u_dut.frame_missing) late_seen++;
    if ($countones(u_dut.ready_q) > max_waiting) max_waiting = $countones(u_dut.ready_q);
  end

  // Every output cycle against the reference
  always @(negedge clk) begin
    if (rst_n) begin
      if (expect_frame.size() != 0 && cycle >= expect_frame[0].start) begin
        int w;
        w = int'(cycle - expect_frame[0].start);
        check(out_valid == '1 && out_sof == {OutLanes{w == 0}}, $sformatf(
              "word %0d of the frame due at %0d: valid %b sof %b",
              w,
              expect_frame[0].start,
              out_valid,
              out_sof
              ));
        for (int k = 0; k < int'(OutLanes); k++) begin
          check(out_data[k] == expect_frame[0].words[k][w], $sformatf(
                "lane %0d word %0d of the frame due at %0d: %h, expected %h",
                k,
                w,
                expect_frame[0].start,
                out_data[k],
                expect_frame[0].words[k][w]
                ));
        end
        if (w == FrameWords - 1) void'(expect_frame.pop_front());
      end else begin
        check(out_valid == '0 && out_sof == '0 && out_data == '0, "lanes not idle between frames");
      end

      if (flag_valid) begin
        if (expect_flag.size() == 0) check(1'b0, "flag event with no crossing");
        else begin
          frame_t f;
          f = expect_flag.pop_front();
          check(cycle >= f.start && cycle <= f.start + longint'(FrameWords) - 1,
                "flag event out of its frame");
          check(flag == f.flag, $sformatf("flag event %p, expected %p", flag, f.flag));
          if (f.ok) check(flag_ctx == f.ctx, "flag event context");
          else begin
            check(
                flag_ctx.xing == f.ctx.xing && flag_ctx.seq == f.ctx.seq &&
                      flag_ctx.first == f.ctx.first && flag_ctx.snap == f.ctx.snap &&
                      flag_ctx.bank == f.ctx.bank,
                "flag event context of a missing frame");
          end
        end
      end
    end
  end

endmodule
