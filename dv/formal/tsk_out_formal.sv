// Output framer frame timing
module tsk_out_formal
  import tsk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic launch_i,
    input ctx_t launch_ctx_i
);

  localparam int unsigned OutOffset = 30;
  localparam int unsigned History = OutOffset + WordsPerFrame;

  logic [OutLanes-1:0] out_valid;
  logic [OutLanes-1:0] out_sof;
  logic [OutLanes-1:0][31:0] out_data;
  logic flag_valid;
  flag_event_t flag;
  ctx_t flag_ctx;
  logic tmr_err;

  // The frame contents play no part in the timing, so no jets or summaries arrive
  tsk_out #(
      .OutOffset(OutOffset)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .launch_i       (launch_i),
      .launch_ctx_i   (launch_ctx_i),
      .fjet_valid_i   (1'b0),
      .fjet_pair_i    ('0),
      .fjet_i         ('0),
      .summary_valid_i(1'b0),
      .summary_i      ('0),
      .seed_count_i   ('0),
      .fjet_ctx_i     ('0),
      .out_valid_o    (out_valid),
      .out_sof_o      (out_sof),
      .out_data_o     (out_data),
      .flag_valid_o   (flag_valid),
      .flag_o         (flag),
      .flag_ctx_o     (flag_ctx),
      .tmr_err_o      (tmr_err)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // Launches at least one crossing apart, with any gap
  logic [CyclesPerCrossing-2:0] recent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) recent_q <= '0;
    else recent_q <= {recent_q[CyclesPerCrossing-3:0], launch_i};
  end

  always_comb begin
    if (!rst_ni) assume (!launch_i);
    if (recent_q != '0) assume (!launch_i);
  end

  // Launch history, bit k set when a launch was k + 1 cycles ago
  logic [History-1:0] launched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) launched_q <= '0;
    else launched_q <= {launched_q[History-2:0], launch_i};
  end

  // Frame shape
  logic due;
  logic busy;
  logic [3:0] left_q;

  assign due  = launched_q[OutOffset-1];
  assign busy = |launched_q[OutOffset-1+:WordsPerFrame];

  tsk_formal_counter #(
      .Width    (4),
      .LoadValue(4'(WordsPerFrame - 1)),
      .Limit    ('0),
      .Down     (1'b1)
  ) u_left (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (out_sof[0]),
      .count_o(left_q)
  );

  // Launches whose frame has not started, oldest first
  localparam int unsigned MaxPending = (OutOffset + CyclesPerCrossing - 2) / CyclesPerCrossing;
  localparam int unsigned TimeW = 9;

  logic [MaxPending-1:0][5:0] pending_age;
  logic [2:0] pending;

  always_comb begin
    pending_age = '0;
    pending = '0;
    for (int k = OutOffset - 2; k >= 0; k--) begin
      if (launched_q[k]) begin
        pending_age[pending] = 6'(k);
        pending = pending + 3'd1;
      end
    end
  end

  // Queue and head against the launch history. These make the timing inductive.
  logic [TimeW-1:0] now;
  logic [5:0] queued;
  logic [1:0] in_head;
  logic [TimeW-1:0] head_due;
  logic [TimeW-1:0] read_due;

  assign now = u_dut.now_q;
  assign queued = u_dut.queue_wr_q - u_dut.queue_rd_q;
  assign in_head = 2'(u_dut.head_valid_q) + 2'(u_dut.head_load_q);
  assign head_due = u_dut.head_q.due;
  assign read_due = u_dut.queue_rdata.due;

  function automatic logic [TimeW-1:0] due_of(input logic [5:0] age);
    return now + TimeW'(OutOffset - 2) - TimeW'(age);
  endfunction

  // With no upsets the three copies of each register agree
  always_comb begin
    if (rst_ni) begin
      assert (u_dut.u_keep.copy_q[0] == u_dut.u_keep.copy_q[1]);
      assert (u_dut.u_keep.copy_q[0] == u_dut.u_keep.copy_q[2]);
      assert (u_dut.u_queue.copy_q[0] == u_dut.u_queue.copy_q[1]);
      assert (u_dut.u_queue.copy_q[0] == u_dut.u_queue.copy_q[2]);
      assert (!tmr_err);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (recent_q == launched_q[CyclesPerCrossing-2:0]);
      for (int k = 0; k < History - 1; k++) begin
        for (int d = 1; d < CyclesPerCrossing && k + d < History; d++) begin
          assert (!(launched_q[k] && launched_q[k+d]));
        end
      end
      assert (in_head <= 2'd1);
      assert (32'(queued) + 32'(in_head) == 32'(pending));
      if (u_dut.head_valid_q) assert (head_due == due_of(pending_age[0]));
      if (u_dut.head_load_q) assert (read_due == due_of(pending_age[0]));
      for (int j = 0; j < MaxPending; j++) begin
        if (32'(j) < 32'(queued)) begin
          assert (u_dut.queue_q[5'(u_dut.queue_rd_q+6'(j))].due ==
                  due_of(pending_age[32'(j)+32'(in_head)]));
        end
      end
      for (int m = 0; m < WordsPerFrame; m++) begin
        if (launched_q[OutOffset-1+m]) assert (u_dut.sending_q && u_dut.word_q == 4'(m));
      end
      if (!busy) assert (!u_dut.sending_q);
      for (int m = 1; m < WordsPerFrame; m++) begin
        if (launched_q[OutOffset-1+m]) assert (left_q == 4'(WordsPerFrame - m));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (out_sof == {OutLanes{due}});
      assert (out_valid == {OutLanes{busy}});
      if (out_sof[0]) assert (left_q == '0);
      if (out_valid[0] && !out_sof[0]) assert (left_q != '0);
      if (!out_valid[0]) assert (left_q == '0);
    end
  end

endmodule
