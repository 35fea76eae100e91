// Halo exchange forwarding and source select, the properties of tsk_xchg.sby for simulation
module tsk_xchg_props
  import tsk_pkg::*;
  import tsk_xchg_ref_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic      [      NumLanes-1:0]       lane_valid_i,
    input logic      [      NumLanes-1:0]       lane_sof_i,
    input logic      [      NumLanes-1:0][31:0] lane_data_i,
    input halo_src_t                            halo_src_i,
    input logic      [NumXchgStreams-1:0]       xchg_valid_i,
    input logic      [NumXchgStreams-1:0]       xchg_sof_i,
    input logic      [NumXchgStreams-1:0][31:0] xchg_data_i,
    input logic      [NumXchgStreams-1:0]       xchg_valid_o,
    input logic      [NumXchgStreams-1:0]       xchg_sof_o,
    input logic      [NumXchgStreams-1:0][31:0] xchg_data_o,
    input logic                                 sync_launch_i,
    input logic      [      NumLanes-1:0]       lane_valid_o,
    input logic      [      NumLanes-1:0]       lane_sof_o,
    input logic      [      NumLanes-1:0][31:0] lane_data_o,
    input halo_src_t                            halo_src_o
);

  // Strap held for one cycle, and the strap in force taken from it at a sync
  halo_src_t held_q;
  halo_src_t in_force_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      in_force_q <= '0;
    end else begin
      held_q <= halo_src_i;
      if (sync_launch_i) in_force_q <= held_q;
    end
  end

  a_halo_src :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      halo_src_o == (sync_launch_i ? held_q : in_force_q))
  else $error("[%m] assertion %s failed", "a_halo_src");

  // Port words, the link ones kept for three cycles and the in-stream ones for one
  port_word_t [2:0][NumLanes-1:0] link_past;
  port_word_t [NumXchgStreams-1:0] in_past;
  port_word_t [NumXchgStreams-1:0] out_word;
  port_word_t [NumLanes-1:0] seen_word;

  tsk_formal_xchg_history u_history (
      .clk_i       (clk_i),
      .lane_valid_i(lane_valid_i),
      .lane_sof_i  (lane_sof_i),
      .lane_data_i (lane_data_i),
      .xchg_valid_i(xchg_valid_i),
      .xchg_sof_i  (xchg_sof_i),
      .xchg_data_i (xchg_data_i),
      .out_valid_i (xchg_valid_o),
      .out_sof_i   (xchg_sof_o),
      .out_data_i  (xchg_data_o),
      .seen_valid_i(lane_valid_o),
      .seen_sof_i  (lane_sof_o),
      .seen_data_i (lane_data_o),
      .link_past_o (link_past),
      .in_past_o   (in_past),
      .out_word_o  (out_word),
      .seen_word_o (seen_word)
  );

  // Each out-stream carries its lane's link word of two cycles before
  for (genvar stream = 0; stream < NumXchgStreams; stream++) begin : g_stream
    localparam int unsigned Lane = ref_out_lane(stream);

    a_out_link :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rst_ni [* 3] |-> out_word[stream] == link_past[1][Lane])
    else $error("[%m] assertion %s failed", "a_out_link");
  end

  // A lane on a stream sees the in-stream of one cycle before whatever its link carries, and
  // any other lane its link of three cycles before
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic [4:0] source;
    logic on_stream;
    bit stream_checked_q;
    bit link_checked_q;

    assign source = 5'(ref_source(lane, in_force_q));
    assign on_stream = source != 5'(NoStream);

    for (genvar order = 0; order < 3; order++) begin : g_order
      localparam int unsigned Stream = ref_candidate(lane, order);

      if (Stream != NoStream) begin : g_candidate
        a_lane_stream :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            rst_ni [* 2] ##0 source == 5'(Stream) |-> seen_word[lane] == in_past[Stream])
        else $error("[%m] assertion %s failed", "a_lane_stream");
      end
    end

    a_lane_link :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rst_ni [* 4] ##0 !on_stream |-> seen_word[lane] == link_past[2][lane])
    else $error("[%m] assertion %s failed", "a_lane_link");

    // Each halo lane must have been checked on a stream, and each lane on its link
    always_ff @(posedge clk_i) begin
      if (rst_ni && on_stream) stream_checked_q <= 1'b1;
      if (rst_ni && !on_stream) link_checked_q <= 1'b1;
    end

    final begin
      a_lane_checked :
      assert (link_checked_q && (stream_checked_q || ref_candidate(lane, 0) == NoStream))
      else $error("[%m] assertion %s failed", "a_lane_checked");
    end
  end

endmodule

bind tsk_xchg tsk_xchg_props u_formal_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lane_valid_i (lane_valid_i),
    .lane_sof_i   (lane_sof_i),
    .lane_data_i  (lane_data_i),
    .halo_src_i   (halo_src_i),
    .xchg_valid_i (xchg_valid_i),
    .xchg_sof_i   (xchg_sof_i),
    .xchg_data_i  (xchg_data_i),
    .xchg_valid_o (xchg_valid_o),
    .xchg_sof_o   (xchg_sof_o),
    .xchg_data_o  (xchg_data_o),
    .sync_launch_i(sync_launch_i),
    .lane_valid_o (lane_valid_o),
    .lane_sof_o   (lane_sof_o),
    .lane_data_o  (lane_data_o),
    .halo_src_o   (halo_src_o)
);
