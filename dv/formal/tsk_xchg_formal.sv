// Halo exchange forwarding and source select, against the exchange tables
module tsk_xchg_formal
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
    input logic                                 sync_launch_i
);

  logic [NumXchgStreams-1:0] out_valid;
  logic [NumXchgStreams-1:0] out_sof;
  logic [NumXchgStreams-1:0][31:0] out_data;
  logic [NumLanes-1:0] seen_valid;
  logic [NumLanes-1:0] seen_sof;
  logic [NumLanes-1:0][31:0] seen_data;
  halo_src_t halo_src;
  logic tmr_err;

  // The vertex, launch and spy commands pass through plain delay lines outside the proof
  tsk_xchg u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lane_valid_i  (lane_valid_i),
      .lane_sof_i    (lane_sof_i),
      .lane_data_i   (lane_data_i),
      .vtx_valid_i   (1'b0),
      .vtx_crossing_i('0),
      .vtx_z_i       ('0),
      .vtx_t_valid_i (1'b0),
      .vtx_t_i       ('0),
      .halo_src_i    (halo_src_i),
      .xchg_valid_i  (xchg_valid_i),
      .xchg_sof_i    (xchg_sof_i),
      .xchg_data_i   (xchg_data_i),
      .xchg_valid_o  (out_valid),
      .xchg_sof_o    (out_sof),
      .xchg_data_o   (out_data),
      .launch_i      (1'b0),
      .ctx_i         ('0),
      .sync_launch_i (sync_launch_i),
      .rx_launch_o   (),
      .rx_ctx_o      (),
      .spy_arm_i     (1'b0),
      .spy_play_i    (1'b0),
      .spy_write_i   (1'b0),
      .rx_spy_arm_o  (),
      .rx_spy_play_o (),
      .rx_spy_write_o(),
      .lane_valid_o  (seen_valid),
      .lane_sof_o    (seen_sof),
      .lane_data_o   (seen_data),
      .vtx_valid_o   (),
      .vtx_crossing_o(),
      .vtx_z_o       (),
      .vtx_t_valid_o (),
      .vtx_t_o       (),
      .halo_src_o    (halo_src),
      .tmr_err_o     (tmr_err)
  );

  // Reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Reset history, bit k set when reset was off k + 1 cycles ago
  logic [2:0] ran_q = '0;

  always_ff @(posedge clk_i) ran_q <= {ran_q[1:0], rst_ni};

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
      .out_valid_i (out_valid),
      .out_sof_i   (out_sof),
      .out_data_i  (out_data),
      .seen_valid_i(seen_valid),
      .seen_sof_i  (seen_sof),
      .seen_data_i (seen_data),
      .link_past_o (link_past),
      .in_past_o   (in_past),
      .out_word_o  (out_word),
      .seen_word_o (seen_word)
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

  // These make the strap and the lanes' copies of it inductive
  always_comb begin
    if (rst_ni) begin
      assert (u_dut.strap_q == held_q);
      assert (u_dut.src_q == in_force_q);
      assert (u_dut.u_src.copy_q[0] == u_dut.u_src.copy_q[1]);
      assert (u_dut.u_src.copy_q[0] == u_dut.u_src.copy_q[2]);
      assert (!tmr_err);
      assert (u_dut.lane_src_q == {(4 * NumLanes) {in_force_q}});
      assert (halo_src == (sync_launch_i ? held_q : in_force_q));
    end
  end

  // Each out-stream carries its lane's link word of two cycles before
  for (genvar stream = 0; stream < NumXchgStreams; stream++) begin : g_stream
    localparam int unsigned Lane = ref_out_lane(stream);

    always_comb begin
      if (rst_ni && ran_q[1:0] == '1) assert (out_word[stream] == link_past[1][Lane]);
    end
  end

  // A lane on a stream sees the in-stream of one cycle before whatever its link carries, and
  // any other lane its link of three cycles before
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    for (genvar order = 0; order < 3; order++) begin : g_order
      localparam int unsigned Stream = ref_candidate(lane, order);

      if (Stream != NoStream) begin : g_candidate
        always_comb begin
          if (rst_ni && ran_q[0] && ref_source(lane, in_force_q) == Stream) begin
            assert (seen_word[lane] == in_past[Stream]);
          end
        end
      end
    end

    always_comb begin
      if (rst_ni && ran_q == '1 && ref_source(lane, in_force_q) == NoStream) begin
        assert (seen_word[lane] == link_past[2][lane]);
      end
    end
  end

endmodule
