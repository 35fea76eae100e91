// Halo exchange unit against a reference of the exchange tables and source rules
module tb_xchg;
  import tsk_pkg::*;

  localparam int Seed = 3;
  localparam int MaxEdges = 12000;
  localparam int RandomEdges = 6000;
  localparam int MaxReports = 30;
  localparam int Link = -1;
  localparam int Streams = NumXchgStreams;
  localparam int FallOffsets[6] = '{1, 2, 3, 6, 7, 8};

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // Device under test
  logic rst_n;
  logic [NumLanes-1:0] lane_valid;
  logic [NumLanes-1:0] lane_sof;
  logic [NumLanes-1:0][31:0] lane_data;
  logic vtx_valid;
  logic [XingW-1:0] vtx_crossing;
  logic [ZW-1:0] vtx_z;
  logic vtx_t_valid;
  vtx_time_t vtx_t;
  halo_src_t halo_src;
  logic [Streams-1:0] stream_valid;
  logic [Streams-1:0] stream_sof;
  logic [Streams-1:0][31:0] stream_data;
  logic [Streams-1:0] out_valid;
  logic [Streams-1:0] out_sof;
  logic [Streams-1:0][31:0] out_data;
  logic launch;
  ctx_t ctx;
  logic sync_launch;
  logic rx_launch;
  ctx_t rx_ctx;
  logic spy_arm;
  logic spy_play;
  logic spy_write;
  logic rx_spy_arm;
  logic rx_spy_play;
  logic rx_spy_write;
  logic [NumLanes-1:0] seen_valid;
  logic [NumLanes-1:0] seen_sof;
  logic [NumLanes-1:0][31:0] seen_data;
  logic seen_vtx_valid;
  logic [XingW-1:0] seen_vtx_crossing;
  logic [ZW-1:0] seen_vtx_z;
  logic seen_vtx_t_valid;
  vtx_time_t seen_vtx_t;
  halo_src_t halo_src_shown;
  logic tmr_err;

  tsk_xchg u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lane_valid_i  (lane_valid),
      .lane_sof_i    (lane_sof),
      .lane_data_i   (lane_data),
      .vtx_valid_i   (vtx_valid),
      .vtx_crossing_i(vtx_crossing),
      .vtx_z_i       (vtx_z),
      .vtx_t_valid_i (vtx_t_valid),
      .vtx_t_i       (vtx_t),
      .halo_src_i    (halo_src),
      .xchg_valid_i  (stream_valid),
      .xchg_sof_i    (stream_sof),
      .xchg_data_i   (stream_data),
      .xchg_valid_o  (out_valid),
      .xchg_sof_o    (out_sof),
      .xchg_data_o   (out_data),
      .launch_i      (launch),
      .ctx_i         (ctx),
      .sync_launch_i (sync_launch),
      .rx_launch_o   (rx_launch),
      .rx_ctx_o      (rx_ctx),
      .spy_arm_i     (spy_arm),
      .spy_play_i    (spy_play),
      .spy_write_i   (spy_write),
      .rx_spy_arm_o  (rx_spy_arm),
      .rx_spy_play_o (rx_spy_play),
      .rx_spy_write_o(rx_spy_write),
      .lane_valid_o  (seen_valid),
      .lane_sof_o    (seen_sof),
      .lane_data_o   (seen_data),
      .vtx_valid_o   (seen_vtx_valid),
      .vtx_crossing_o(seen_vtx_crossing),
      .vtx_z_o       (seen_vtx_z),
      .vtx_t_valid_o (seen_vtx_t_valid),
      .vtx_t_o       (seen_vtx_t),
      .halo_src_o    (halo_src_shown),
      .tmr_err_o     (tmr_err)
  );

  // Exchange tables of the interface specification, shared with the proof, with Link where a
  // lane reads no stream

  function automatic int from_ref(int unsigned stream);
    return stream == tsk_xchg_ref_pkg::NoStream ? Link : int'(stream);
  endfunction

  function automatic int out_stream_lane(int stream);
    return int'(tsk_xchg_ref_pkg::ref_out_lane(stream));
  endfunction

  function automatic bit is_corner(int lane);
    return lane inside {0, 5, 30, 35};
  endfunction

  // Candidate streams of a lane in the order it tries them, Link where it has fewer
  function automatic int candidate(int lane, int order);
    return from_ref(tsk_xchg_ref_pkg::ref_candidate(lane, order));
  endfunction

  function automatic int lane_source(int lane, halo_src_t strap);
    return from_ref(tsk_xchg_ref_pkg::ref_source(lane, strap));
  endfunction

  // Inputs as sampled at each edge, and the strap model after it

  bit sampled[MaxEdges];
  bit [NumLanes-1:0] lane_valid_at[MaxEdges];
  bit [NumLanes-1:0] lane_sof_at[MaxEdges];
  bit [31:0] lane_data_at[MaxEdges][NumLanes];
  bit [Streams-1:0] stream_valid_at[MaxEdges];
  bit [Streams-1:0] stream_sof_at[MaxEdges];
  bit [31:0] stream_data_at[MaxEdges][Streams];
  bit vtx_valid_at[MaxEdges];
  bit [XingW-1:0] vtx_crossing_at[MaxEdges];
  bit [ZW-1:0] vtx_z_at[MaxEdges];
  bit vtx_t_valid_at[MaxEdges];
  bit [VtxTimeW-1:0] vtx_t_at[MaxEdges];
  bit launch_at[MaxEdges];
  bit spy_arm_at[MaxEdges];
  bit spy_play_at[MaxEdges];
  bit spy_write_at[MaxEdges];
  ctx_t ctx_at[MaxEdges];
  halo_src_t strap_held[MaxEdges];
  halo_src_t strap_in_force[MaxEdges];

  int edge_index;
  int passed;
  int failed;
  int reports;
  int source_checks[NumLanes][4];
  int stream_lane_checks;
  int vertex_time_checks;
  int spy_write_checks;

  function automatic void record();
    int e;
    e = edge_index;
    sampled[e] = rst_n;
    lane_valid_at[e] = lane_valid;
    lane_sof_at[e] = lane_sof;
    for (int lane = 0; lane < NumLanes; lane++) lane_data_at[e][lane] = lane_data[lane];
    stream_valid_at[e] = stream_valid;
    stream_sof_at[e]   = stream_sof;
    for (int stream = 0; stream < Streams; stream++)
    stream_data_at[e][stream] = stream_data[stream];
    vtx_valid_at[e] = vtx_valid;
    vtx_crossing_at[e] = vtx_crossing;
    vtx_z_at[e] = vtx_z;
    vtx_t_valid_at[e] = vtx_t_valid;
    vtx_t_at[e] = vtx_t;
    launch_at[e] = launch;
    spy_arm_at[e] = spy_arm;
    spy_play_at[e] = spy_play;
    spy_write_at[e] = spy_write;
    ctx_at[e] = ctx;

    // The timer raises sync_launch_i one cycle after the synchronizing bc0_i, so the strap
    // of the cycle before is the one taken
    if (!rst_n) begin
      strap_held[e] = '0;
      strap_in_force[e] = '0;
    end else begin
      strap_held[e] = halo_src;
      strap_in_force[e] = sync_launch ? strap_held[e-1] : strap_in_force[e-1];
    end
  endfunction

  // Every edge from e - count + 1 to e sampled out of reset
  function automatic bit ran(int e, int count);
    for (int k = 0; k < count; k++) begin
      if (e - k < 1 || !sampled[e-k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void report(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < MaxReports) $display("tb_xchg: edge %0d: %s", edge_index, what);
      reports++;
    end
  endfunction

  function automatic void check_word(string what, logic valid, logic sof, logic [31:0] data,
                                     bit expect_valid, bit expect_sof, bit [31:0] expect_data,
                                     bit with_data);
    bit ok;
    string seen;
    ok   = valid === expect_valid && sof === expect_sof && (!with_data || data === expect_data);
    seen = $sformatf("%s is %b %b %h", what, valid, sof, data);
    report(ok, {seen, $sformatf(", expected %b %b %h", expect_valid, expect_sof, expect_data)});
  endfunction

  // Outputs after edge e
  function automatic void check_outputs();
    int e;
    int source;
    int lane;
    bit ok;
    bit select_ok;
    e = edge_index;

    // Each out-stream carries its lane's link input of two cycles before
    for (int stream = 0; stream < Streams; stream++) begin
      lane = out_stream_lane(stream);
      if (ran(e, 2)) begin
        check_word($sformatf("out-stream %0d", stream), out_valid[stream], out_sof[stream],
                   out_data[stream], lane_valid_at[e-1][lane], lane_sof_at[e-1][lane],
                   lane_data_at[e-1][lane], 1);
      end else begin
        check_word($sformatf("out-stream %0d in reset", stream), out_valid[stream], out_sof[stream],
                   out_data[stream], 0, 0, 0, 0);
      end
    end

    if (!rst_n) return;

    // A lane sees its in-stream one cycle after the port, or its link three cycles after. The
    // select's take bit is read as well, so a lane on a stream that repeats its link is caught.
    for (lane = 0; lane < NumLanes; lane++) begin
      source = lane_source(lane, strap_in_force[e]);
      select_ok = u_dut.source[lane].take === (source != Link);
      report(select_ok, $sformatf("lane %0d select does not name stream %0d", lane, source));
      if (source == Link) begin
        if (ran(e, 3)) begin
          check_word($sformatf("lane %0d from its link", lane), seen_valid[lane], seen_sof[lane],
                     seen_data[lane], lane_valid_at[e-2][lane], lane_sof_at[e-2][lane],
                     lane_data_at[e-2][lane], 1);
          if (lane_valid_at[e-2][lane]) source_checks[lane][3]++;
        end else begin
          check_word($sformatf("lane %0d from its link after reset", lane), seen_valid[lane],
                     seen_sof[lane], seen_data[lane], 0, 0, 0, 0);
        end
      end else if (ran(e, 1)) begin
        check_word($sformatf("lane %0d from stream %0d", lane, source), seen_valid[lane],
                   seen_sof[lane], seen_data[lane], stream_valid_at[e][source],
                   stream_sof_at[e][source], stream_data_at[e][source], 1);
        if (stream_valid_at[e][source]) begin
          for (int order = 0; order < 3; order++) begin
            if (candidate(lane, order) == source) source_checks[lane][order]++;
          end
          stream_lane_checks++;
        end
      end else begin
        check_word($sformatf("lane %0d from stream %0d after reset", lane, source),
                   seen_valid[lane], seen_sof[lane], seen_data[lane], 0, 0, 0, 0);
      end
    end

    // Vertex and its time as the links, launch, context and spy commands two cycles late. The
    // time is compared in every cycle, so a time one cycle away from its word is seen.
    if (ran(e, 3)) begin
      ok = seen_vtx_valid === vtx_valid_at[e-2] && seen_vtx_crossing === vtx_crossing_at[e-2];
      ok &= seen_vtx_z === vtx_z_at[e-2];
      report(ok, $sformatf("vertex is %b %h %h", seen_vtx_valid, seen_vtx_crossing, seen_vtx_z));
      ok = seen_vtx_t_valid === vtx_t_valid_at[e-2] && seen_vtx_t === vtx_t_at[e-2];
      report(ok, $sformatf(
             "vertex time is %b %h, expected %b %h",
             seen_vtx_t_valid,
             seen_vtx_t,
             vtx_t_valid_at[e-2],
             vtx_t_at[e-2]
             ));
      if (seen_vtx_valid && seen_vtx_t_valid) vertex_time_checks++;
    end else begin
      report(seen_vtx_valid === 1'b0, "vertex valid after reset");
    end
    if (ran(e, 2)) begin
      report(rx_launch === launch_at[e-1] && rx_ctx === ctx_at[e-1], $sformatf(
             "launch is %b %h, expected %b %h", rx_launch, rx_ctx, launch_at[e-1], ctx_at[e-1]));
      ok = rx_spy_arm === spy_arm_at[e-1] && rx_spy_play === spy_play_at[e-1] &&
          rx_spy_write === spy_write_at[e-1];
      report(ok, $sformatf(
             "spy commands are %b %b %b, expected %b %b %b",
             rx_spy_arm,
             rx_spy_play,
             rx_spy_write,
             spy_arm_at[e-1],
             spy_play_at[e-1],
             spy_write_at[e-1]
             ));
      if (spy_write_at[e-1]) spy_write_checks++;
    end else begin
      ok = rx_launch === 1'b0 && rx_spy_arm === 1'b0 && rx_spy_play === 1'b0;
      report(ok && rx_spy_write === 1'b0, "launch or spy command after reset");
    end
  endfunction

  // Strap shown with the sync_launch_i of the coming edge
  function automatic void check_strap();
    halo_src_t expected;
    if (!rst_n) return;
    expected = sync_launch ? strap_held[edge_index] : strap_in_force[edge_index];
    report(halo_src_shown === expected, $sformatf(
           "halo_src_o is %h with sync %b, expected %h", halo_src_shown, sync_launch, expected));
  endfunction

  // Stimulus

  function automatic ctx_t random_ctx();
    bit [95:0] bits;
    for (int index = 0; index < 3; index++) bits[32*index+:32] = $urandom();
    return ctx_t'(bits[$bits(ctx_t)-1:0]);
  endfunction

  function automatic void drive_random(int valid_percent = 70);
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_valid[lane] = $urandom_range(99) < valid_percent;
      lane_sof[lane]   = $urandom_range(3) == 0;
      lane_data[lane]  = $urandom();
    end
    for (int stream = 0; stream < Streams; stream++) begin
      stream_valid[stream] = $urandom_range(99) < valid_percent;
      stream_sof[stream]   = $urandom_range(3) == 0;
      stream_data[stream]  = $urandom();
    end
    vtx_valid = $urandom_range(3) == 0;
    vtx_crossing = XingW'($urandom());
    vtx_z = ZW'($urandom());
    vtx_t_valid = $urandom_range(1) == 0;
    vtx_t = vtx_time_t'($urandom());
    ctx = random_ctx();
    halo_src = halo_src_t'($urandom());

    // The control shares our reset and never launches or commands the spy in it
    launch = rst_n && $urandom_range(10) == 0;
    spy_arm = rst_n && $urandom_range(7) == 0;
    spy_play = rst_n && $urandom_range(7) == 0;
    spy_write = rst_n && $urandom_range(7) == 0;
    sync_launch = 1'b0;
  endfunction

  int vote_upsets;
  int vote_errors;

  always @(negedge clk) if (rst_n === 1'b1 && tmr_err) vote_errors++;

  // Recording and checks run once per edge, so the stimulus below stays small
  always @(posedge clk) begin
    edge_index++;
    record();
  end

  always @(negedge clk) begin
    check_outputs();
    #4 check_strap();
  end

  // One clock cycle with the inputs as they stand
  task automatic step();
    @(negedge clk);
  endtask

  // Valid and start of frame of the out-streams must not move while reset falls between edges.
  // The offset is 1 to 3 or 6 to 8, so the check one later stays clear of both edges.
  task automatic step_reset_fall(int offset);
    logic [Streams-1:0] valid_before;
    logic [Streams-1:0] sof_before;
    @(posedge clk);
    #(offset);
    valid_before = out_valid;
    sof_before = out_sof;
    rst_n = 1'b0;
    #1;
    report(out_valid === valid_before && out_sof === sof_before, $sformatf(
           "out-streams moved when reset fell %0d after the edge", offset));
    if (offset < 5) @(negedge clk);
  endtask

  // The synchronized reset rises just after an edge
  task automatic step_release();
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
  endtask

  // The reset synchronizer holds the block in reset for at least two edges
  task automatic reset_cycles(int count, int offset);
    drive_random();
    step_reset_fall(offset);
    for (int cycle = 1; cycle < count; cycle++) begin
      drive_random();
      step();
    end
    drive_random();
    step_release();
  endtask

  // Strap v taken by a sync after it was held for one cycle, then traffic on every lane
  task automatic take_strap(halo_src_t value, int cycles);
    drive_random();
    halo_src = value;
    step();
    drive_random();
    sync_launch = 1'b1;
    step();
    for (int cycle = 0; cycle < cycles; cycle++) begin
      drive_random(90);
      step();
    end
  endtask

  function automatic void check_source_use();
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int order = 0; order < 3; order++) begin
        if (candidate(lane, order) != Link) begin
          report(source_checks[lane][order] != 0, $sformatf(
                 "lane %0d never checked on stream %0d", lane, candidate(lane, order)));
        end
      end
      report(source_checks[lane][3] != 0, $sformatf("lane %0d never checked on its link", lane));
    end
  endfunction

  // Fixed expectations of the tables, from the interface specification's examples
  function automatic void check_tables();
    int sides;
    bit order_ok;
    report(out_stream_lane(6) == 4 && candidate(0, 1) == 0, "out-stream 6 carries lane 4");
    order_ok = lane_source(0, 8'h07) == 0 && lane_source(0, 8'h1F) == 24;
    order_ok &= lane_source(35, 8'h08) == 23 && lane_source(35, 8'h00) == Link;
    report(order_ok, "corner order");
    sides = 0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (!is_corner(lane) && candidate(lane, 0) != Link) sides++;
    end
    report(sides == 16, $sformatf("%0d side lanes", sides));
  endfunction

  initial begin
    void'($urandom(Seed));
    check_tables();

    // From power-up in reset, with the links busy
    rst_n = 1'b0;
    drive_random(100);
    step();
    drive_random(100);
    step();
    drive_random(100);
    step_release();

    // The first sampled cycle reaches the out-streams two cycles later
    for (int cycle = 0; cycle < 20; cycle++) begin
      drive_random();
      step();
    end

    // Reset falling at every point of a cycle, from a busy state
    foreach (FallOffsets[index]) begin
      reset_cycles(2 + index % 3, FallOffsets[index]);
      for (int cycle = 0; cycle < 6; cycle++) begin
        drive_random(100);
        step();
      end
    end

    // Every strap value, with a held value that differs before the sync
    for (int value = 0; value < 256; value++) begin
      take_strap(halo_src_t'(value), 5);
      for (int cycle = 0; cycle < 3; cycle++) begin
        drive_random(90);
        halo_src = ~halo_src_t'(value);
        step();
      end
    end

    // Strap changes without a sync have no effect
    take_strap(8'hA5, 2);
    for (int cycle = 0; cycle < 40; cycle++) begin
      drive_random();
      step();
    end

    // Reset returns the strap in force to 0
    reset_cycles(2, 3);
    for (int cycle = 0; cycle < 10; cycle++) begin
      drive_random();
      step();
    end

    // A sync in the first cycle after reset takes the strap of a cycle that was not sampled
    reset_cycles(2, 7);
    drive_random(90);
    halo_src = '1;
    sync_launch = 1'b1;
    step();
    for (int cycle = 0; cycle < 5; cycle++) begin
      drive_random(90);
      step();
    end

    // Upsets of one copy of the strap in force change nothing, and each shows as one cycle of
    // tmr_err_o
    for (int n = 0; n < 400; n++) begin
      drive_random();
      if ($urandom_range(15) == 0) sync_launch = 1'b1;
      if (n % 4 == 0 && n < 396) begin
        int copy;
        int position;
        copy = $urandom_range(2);
        position = $urandom_range($bits(halo_src_t) - 1);
        u_dut.u_src.copy_q[copy][position] = ~u_dut.u_src.copy_q[copy][position];
        vote_upsets++;
      end
      step();
    end
    report(vote_errors == vote_upsets && vote_upsets != 0, $sformatf(
           "%0d cycles of copies that differ, %0d upsets of one copy", vote_errors, vote_upsets));

    // Random syncs, straps and resets
    while (edge_index < RandomEdges) begin
      drive_random();
      if ($urandom_range(15) == 0) sync_launch = 1'b1;
      if ($urandom_range(299) == 0) begin
        reset_cycles($urandom_range(4, 2), FallOffsets[$urandom_range(5)]);
      end else begin
        step();
      end
    end

    check_source_use();
    report(stream_lane_checks != 0, "no lane checked on a stream");
    report(vertex_time_checks != 0, "no valid vertex time checked");
    report(spy_write_checks != 0, "no SPY_CTRL write pulse checked");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_xchg: checks failed");
    $finish;
  end

endmodule
