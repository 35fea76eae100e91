// Output framer frame timing, the properties of tsk_out.sby for simulation
module tsk_out_props
  import tsk_pkg::*;
#(
    parameter int unsigned OutOffset = 30
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                launch_i,
    input logic [OutLanes-1:0] out_valid_o,
    input logic [OutLanes-1:0] out_sof_o
);

  // Words left in the frame after this cycle
  logic [3:0] left_q;

  tsk_formal_counter #(
      .Width    (4),
      .LoadValue(4'(WordsPerFrame - 1)),
      .Limit    ('0),
      .Down     (1'b1)
  ) u_left (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (out_sof_o[0]),
      .count_o(left_q)
  );

  // Launch history, bit k set when a launch was k + 1 cycles ago
  logic [OutOffset-1:0] launched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) launched_q <= '0;
    else launched_q <= {launched_q[OutOffset-2:0], launch_i};
  end

  // One frame on all four lanes for every launch, OutOffset cycles later
  a_sof_after_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_i |-> ##OutOffset out_sof_o == '1)
  else $error("[%m] assertion %s failed", "a_sof_after_launch");

  a_sof_from_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_sof_o != '0 |-> out_sof_o == '1 && launched_q[OutOffset-1])
  else $error("[%m] assertion %s failed", "a_sof_from_launch");

  // Valid for exactly the eleven words of each frame
  a_frame_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_sof_o[0] |-> (out_valid_o == '1) [* WordsPerFrame])
  else $error("[%m] assertion %s failed", "a_frame_valid");

  a_valid_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o != '0 |-> out_valid_o == '1 && (out_sof_o[0] || left_q != '0))
  else $error("[%m] assertion %s failed", "a_valid_in_frame");

  // The word count must run out with the frame. A count that never does would let
  // a_valid_in_frame pass on any valid word.
  a_count_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == '0 |-> left_q == '0)
  else $error("[%m] assertion %s failed", "a_count_ends");

  // No frame starts while the previous one has words left
  a_sof_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_sof_o[0] |=> !out_sof_o[0] [* WordsPerFrame - 1])
  else $error("[%m] assertion %s failed", "a_sof_spacing");

endmodule

bind tsk_out tsk_out_props #(
    .OutOffset(OutOffset)
) u_formal_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .launch_i   (launch_i),
    .out_valid_o(out_valid_o),
    .out_sof_o  (out_sof_o)
);
