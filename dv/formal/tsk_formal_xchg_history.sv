// Port words of the halo exchange, shared by the proof wrapper and its simulation twin
module tsk_formal_xchg_history
  import tsk_pkg::*;
  import tsk_xchg_ref_pkg::*;
(
    input  logic                                          clk_i,
    input  logic       [      NumLanes-1:0]               lane_valid_i,
    input  logic       [      NumLanes-1:0]               lane_sof_i,
    input  logic       [      NumLanes-1:0][        31:0] lane_data_i,
    input  logic       [NumXchgStreams-1:0]               xchg_valid_i,
    input  logic       [NumXchgStreams-1:0]               xchg_sof_i,
    input  logic       [NumXchgStreams-1:0][        31:0] xchg_data_i,
    input  logic       [NumXchgStreams-1:0]               out_valid_i,
    input  logic       [NumXchgStreams-1:0]               out_sof_i,
    input  logic       [NumXchgStreams-1:0][        31:0] out_data_i,
    input  logic       [      NumLanes-1:0]               seen_valid_i,
    input  logic       [      NumLanes-1:0]               seen_sof_i,
    input  logic       [      NumLanes-1:0][        31:0] seen_data_i,
    output port_word_t [               2:0][NumLanes-1:0] link_past_o,
    output port_word_t [NumXchgStreams-1:0]               in_past_o,
    output port_word_t [NumXchgStreams-1:0]               out_word_o,
    output port_word_t [      NumLanes-1:0]               seen_word_o
);

  port_word_t [NumLanes-1:0] link_word;
  port_word_t [NumXchgStreams-1:0] in_word;
  port_word_t [2:0][NumLanes-1:0] link_q;
  port_word_t [NumXchgStreams-1:0] in_q;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      link_word[lane]   = {lane_valid_i[lane], lane_sof_i[lane], lane_data_i[lane]};
      seen_word_o[lane] = {seen_valid_i[lane], seen_sof_i[lane], seen_data_i[lane]};
    end
    for (int stream = 0; stream < NumXchgStreams; stream++) begin
      in_word[stream]    = {xchg_valid_i[stream], xchg_sof_i[stream], xchg_data_i[stream]};
      out_word_o[stream] = {out_valid_i[stream], out_sof_i[stream], out_data_i[stream]};
    end
  end

  // Link words of the last three cycles, newest first, and in-stream words of the last one
  always_ff @(posedge clk_i) begin
    link_q <= {link_q[1:0], link_word};
    in_q   <= in_word;
  end

  assign link_past_o = link_q;
  assign in_past_o   = in_q;

endmodule
