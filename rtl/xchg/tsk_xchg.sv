// Halo exchange and input stage
//
// We register every link, strap and vertex input once and forward the lanes that the
// neighbours need as halo one cycle later, so an out-stream carries the link word of two
// cycles earlier. Each halo lane then takes a registered in-stream or its own link delayed by
// two more cycles, so a word reaches the receiver at the same time through either path. The
// vertex, the launch context and the spy commands are delayed by the same two cycles, which
// keeps every arrival window of the receiver and the spy at its place for link lanes.
module tsk_xchg
  import tsk_pkg::*;
  import tsk_xchg_pkg::*;
(
    input logic clk_i,
    // The out-stream valids clear on the synchronized reset at a clock edge, and the
    // assertions disable on it
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic [NumLanes-1:0]       lane_valid_i,
    input logic [NumLanes-1:0]       lane_sof_i,
    input logic [NumLanes-1:0][31:0] lane_data_i,

    input logic                  vtx_valid_i,
    input logic      [XingW-1:0] vtx_crossing_i,
    input logic      [   ZW-1:0] vtx_z_i,
    input logic                  vtx_t_valid_i,
    input vtx_time_t             vtx_t_i,

    input halo_src_t halo_src_i,

    input logic [NumXchgStreams-1:0]       xchg_valid_i,
    input logic [NumXchgStreams-1:0]       xchg_sof_i,
    input logic [NumXchgStreams-1:0][31:0] xchg_data_i,

    output logic [NumXchgStreams-1:0]       xchg_valid_o,
    output logic [NumXchgStreams-1:0]       xchg_sof_o,
    output logic [NumXchgStreams-1:0][31:0] xchg_data_o,

    input  logic launch_i,
    input  ctx_t ctx_i,
    input  logic sync_launch_i,
    output logic rx_launch_o,
    output ctx_t rx_ctx_o,

    input  logic spy_arm_i,
    input  logic spy_play_i,
    input  logic spy_write_i,
    output logic rx_spy_arm_o,
    output logic rx_spy_play_o,
    output logic rx_spy_write_o,

    output logic [NumLanes-1:0]       lane_valid_o,
    output logic [NumLanes-1:0]       lane_sof_o,
    output logic [NumLanes-1:0][31:0] lane_data_o,

    output logic                  vtx_valid_o,
    output logic      [XingW-1:0] vtx_crossing_o,
    output logic      [   ZW-1:0] vtx_z_o,
    output logic                  vtx_t_valid_o,
    output vtx_time_t             vtx_t_o,

    output halo_src_t halo_src_o,

    output logic tmr_err_o
);

  `include "tsk_assert.svh"

  // Input registers
  logic [NumLanes-1:0] link_valid_q;
  logic [NumLanes-1:0] link_sof_q;
  logic [NumLanes-1:0][31:0] link_data_q;
  logic vtx_valid_q;
  logic [XingW-1:0] vtx_crossing_q;
  logic [ZW-1:0] vtx_z_q;
  logic vtx_t_valid_q;
  vtx_time_t vtx_t_q;
  halo_src_t strap_q;
  logic [NumXchgStreams-1:0] in_valid_q;
  logic [NumXchgStreams-1:0] in_sof_q;
  logic [NumXchgStreams-1:0][31:0] in_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= '0;
      link_sof_q <= '0;
      vtx_valid_q <= 1'b0;
      strap_q <= '0;
      in_valid_q <= '0;
      in_sof_q <= '0;
    end else begin
      link_valid_q <= lane_valid_i;
      link_sof_q <= lane_sof_i;
      vtx_valid_q <= vtx_valid_i;
      strap_q <= halo_src_i;
      in_valid_q <= xchg_valid_i;
      in_sof_q <= xchg_sof_i;
    end
  end

  always_ff @(posedge clk_i) begin
    link_data_q <= lane_data_i;
    vtx_crossing_q <= vtx_crossing_i;
    vtx_z_q <= vtx_z_i;
    vtx_t_valid_q <= vtx_t_valid_i;
    vtx_t_q <= vtx_t_i;
    in_data_q <= xchg_data_i;
  end

  // Out-streams. The valid and start bits have no asynchronous reset, so a neighbour's
  // inputs change only on clock edges, even while our reset falls between two of them. The
  // registers are kept apart from the link delay, which holds the same words, so that each
  // can be placed at its own port.
  (* keep *) logic [NumXchgStreams-1:0] out_valid_q;
  (* keep *) logic [NumXchgStreams-1:0] out_sof_q;
  (* keep *) logic [NumXchgStreams-1:0][31:0] out_data_q;

  for (genvar stream = 0; stream < NumXchgStreams; stream++) begin : g_out
    localparam int unsigned Lane = out_stream_lane(stream);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        out_valid_q[stream] <= 1'b0;
        out_sof_q[stream]   <= 1'b0;
      end else begin
        out_valid_q[stream] <= link_valid_q[Lane];
        out_sof_q[stream]   <= link_sof_q[Lane];
      end
    end

    always_ff @(posedge clk_i) out_data_q[stream] <= link_data_q[Lane];
  end

  assign xchg_valid_o = out_valid_q;
  assign xchg_sof_o   = out_sof_q;
  assign xchg_data_o  = out_data_q;

  // Link delay, matching the neighbour's output register and our in-stream register
  logic [XchgDelay-1:0][NumLanes-1:0] delay_valid_q;
  logic [XchgDelay-1:0][NumLanes-1:0] delay_sof_q;
  logic [XchgDelay-1:0][NumLanes-1:0][31:0] delay_data_q;
  logic [XchgDelay-1:0] delay_vtx_valid_q;
  logic [XchgDelay-1:0][XingW-1:0] delay_vtx_crossing_q;
  logic [XchgDelay-1:0][ZW-1:0] delay_vtx_z_q;
  logic [XchgDelay-1:0] delay_vtx_t_valid_q;
  vtx_time_t [XchgDelay-1:0] delay_vtx_t_q;
  logic [XchgDelay-1:0] delay_launch_q;
  ctx_t [XchgDelay-1:0] delay_ctx_q;
  logic [XchgDelay-1:0] delay_spy_arm_q;
  logic [XchgDelay-1:0] delay_spy_play_q;
  logic [XchgDelay-1:0] delay_spy_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
      delay_sof_q <= '0;
      delay_vtx_valid_q <= '0;
      delay_launch_q <= '0;
      delay_spy_arm_q <= '0;
      delay_spy_play_q <= '0;
      delay_spy_write_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[XchgDelay-2:0], link_valid_q};
      delay_sof_q <= {delay_sof_q[XchgDelay-2:0], link_sof_q};
      delay_vtx_valid_q <= {delay_vtx_valid_q[XchgDelay-2:0], vtx_valid_q};
      delay_launch_q <= {delay_launch_q[XchgDelay-2:0], launch_i};
      delay_spy_arm_q <= {delay_spy_arm_q[XchgDelay-2:0], spy_arm_i};
      delay_spy_play_q <= {delay_spy_play_q[XchgDelay-2:0], spy_play_i};
      delay_spy_write_q <= {delay_spy_write_q[XchgDelay-2:0], spy_write_i};
    end
  end

  always_ff @(posedge clk_i) begin
    delay_data_q <= {delay_data_q[XchgDelay-2:0], link_data_q};
    delay_vtx_crossing_q <= {delay_vtx_crossing_q[XchgDelay-2:0], vtx_crossing_q};
    delay_vtx_z_q <= {delay_vtx_z_q[XchgDelay-2:0], vtx_z_q};
    delay_vtx_t_valid_q <= {delay_vtx_t_valid_q[XchgDelay-2:0], vtx_t_valid_q};
    delay_vtx_t_q <= {delay_vtx_t_q[XchgDelay-2:0], vtx_t_q};
    delay_ctx_q <= {delay_ctx_q[XchgDelay-2:0], ctx_i};
  end

  assign vtx_valid_o = delay_vtx_valid_q[XchgDelay-1];
  assign vtx_crossing_o = delay_vtx_crossing_q[XchgDelay-1];
  assign vtx_z_o = delay_vtx_z_q[XchgDelay-1];
  assign vtx_t_valid_o = delay_vtx_t_valid_q[XchgDelay-1];
  assign vtx_t_o = delay_vtx_t_q[XchgDelay-1];
  assign rx_launch_o = delay_launch_q[XchgDelay-1];
  assign rx_ctx_o = delay_ctx_q[XchgDelay-1];
  assign rx_spy_arm_o = delay_spy_arm_q[XchgDelay-1];
  assign rx_spy_play_o = delay_spy_play_q[XchgDelay-1];
  assign rx_spy_write_o = delay_spy_write_q[XchgDelay-1];

  // Strap in force, taken when the timer synchronizes. No crossing is in flight then. It is
  // kept for the whole time the block stays synchronized, so it has three copies.
  halo_src_t src_q;
  logic src_err;
  logic tmr_err_q;

  tsk_tmr_reg #(
      .Width($bits(halo_src_t))
  ) u_src (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (sync_launch_i),
      .d_i   (strap_q),
      .q_o   (src_q),
      .err_o (src_err)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tmr_err_q <= 1'b0;
    else tmr_err_q <= src_err;
  end

  assign halo_src_o = sync_launch_i ? strap_q : src_q;
  assign tmr_err_o  = tmr_err_q;

  // Source select. Each lane keeps its own copies of the strap in force, one per byte of its
  // word, because a single strap register fanned out to every lane's decode and each decoded
  // select then drove the whole 34-bit mux of its lane. The copies are kept, or synthesis
  // merges them back into one register. They reload from the vote in every cycle, so an upset
  // in one of them lasts a cycle like one in a link register.
  localparam int unsigned Parts = 4;
  localparam int unsigned PartW = 32 / Parts;

  (* keep *) halo_src_t [NumLanes-1:0][Parts-1:0] lane_src_q;
  lane_source_t [NumLanes-1:0][Parts-1:0] source_part;
  lane_source_t [NumLanes-1:0] source;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lane_src_q <= '0;
    else lane_src_q <= {(Parts * NumLanes) {halo_src_o}};
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    for (genvar part = 0; part < Parts; part++) begin : g_part
      assign source_part[lane][part] = lane_source(lane, lane_src_q[lane][part]);
    end

    assign source[lane] = source_part[lane][0];

    always_comb begin
      lane_valid_o[lane] = delay_valid_q[XchgDelay-1][lane];
      lane_sof_o[lane]   = delay_sof_q[XchgDelay-1][lane];
      lane_data_o[lane]  = delay_data_q[XchgDelay-1][lane];
      for (int unsigned option = 0; option < NumOptions; option++) begin
        if (source_part[lane][0].option[option]) begin
          lane_valid_o[lane] = in_valid_q[option_stream(lane, option)];
          lane_sof_o[lane]   = in_sof_q[option_stream(lane, option)];
        end
        for (int unsigned part = 0; part < Parts; part++) begin
          if (source_part[lane][part].option[option]) begin
            lane_data_o[lane][PartW*part+:PartW] =
                in_data_q[option_stream(lane, option)][PartW*part+:PartW];
          end
        end
      end
    end

    `TSK_ASSERT(a_lane_strap, lane_src_q[lane] == {Parts{src_q}})
  end

  // Words as the ports and the receiver see them, for the assertions
  localparam int unsigned LinkAge = XchgDelay + 1;

  logic [NumLanes-1:0][WordW-1:0] link_word;
  logic [NumLanes-1:0][WordW-1:0] seen_word;
  logic [NumXchgStreams-1:0][WordW-1:0] in_word;
  logic [NumXchgStreams-1:0][WordW-1:0] out_word;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_word
    assign link_word[lane] = word_of(lane_valid_i[lane], lane_sof_i[lane], lane_data_i[lane]);
    assign seen_word[lane] = word_of(lane_valid_o[lane], lane_sof_o[lane], lane_data_o[lane]);

    // A lane sees its in-stream one cycle after the port, or its link three cycles after
    for (genvar option = 0; option < NumOptions; option++) begin : g_option
      localparam int unsigned Stream = option_stream(lane, option);

      if (has_option(lane, option)) begin : g_stream
        logic take;
        assign take = source[lane].option[option];
        `TSK_ASSERT(a_lane_from_stream,
                    $past(rst_ni) && take |-> seen_word[lane] == $past(in_word[Stream]))
      end
    end

    `TSK_ASSERT(a_lane_from_link,
                rst_ni [* LinkAge + 1] ##0 !source[lane].take |-> seen_word[lane] == $past(
                    link_word[lane], LinkAge
                ))
  end

  // The vertex word with its time, in and out
  localparam int unsigned VtxWordW = XingW + ZW + 1 + VtxTimeW;

  logic [VtxWordW-1:0] vtx_word_in;
  logic [VtxWordW-1:0] vtx_word_out;

  assign vtx_word_in  = {vtx_crossing_i, vtx_z_i, vtx_t_valid_i, vtx_t_i};
  assign vtx_word_out = {vtx_crossing_o, vtx_z_o, vtx_t_valid_o, vtx_t_o};

  // Each out-stream word is the link word of two cycles earlier
  for (genvar stream = 0; stream < NumXchgStreams; stream++) begin : g_stream_word
    localparam int unsigned Lane = out_stream_lane(stream);

    assign in_word[stream] = word_of(xchg_valid_i[stream], xchg_sof_i[stream], xchg_data_i[stream]);
    assign out_word[stream] = word_of(
        xchg_valid_o[stream], xchg_sof_o[stream], xchg_data_o[stream]
    );

    `TSK_ASSERT(a_forward,
                rst_ni [* XchgDelay + 1] |-> out_word[stream] == $past(link_word[Lane], 2))
  end

  `TSK_ASSERT(a_src_at_sync, src_q != $past(src_q) |-> $past(sync_launch_i))
  `TSK_ASSERT(a_launch_delay, rx_launch_o == $past(launch_i, XchgDelay))
  `TSK_ASSERT(a_vtx_delay, rst_ni [* LinkAge + 1] |-> vtx_valid_o == $past(vtx_valid_i, LinkAge))
  `TSK_ASSERT(a_vtx_word_delay, rst_ni [* LinkAge + 1] ##0 vtx_valid_o |-> vtx_word_out == $past
                                (vtx_word_in, LinkAge))
  `TSK_ASSERT_KNOWN(a_out_valid_known, xchg_valid_o)
  `TSK_ASSERT_KNOWN(a_tmr_err_known, tmr_err_o)
  `TSK_ASSERT_KNOWN(a_lane_valid_known, lane_valid_o)

endmodule
