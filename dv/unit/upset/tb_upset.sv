// SECDED code at every code width of the block and the three-copy register under upsets
module tb_upset;
  import tsk_pkg::*;

  localparam int unsigned Cycles = 4000;
  localparam int unsigned NumWidths = 5;
  localparam int unsigned Widths[NumWidths] = '{13, 16, 17, 18, 24};
  localparam int unsigned RegWidth = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int unsigned passed;
  int unsigned failed;

  // Code words: a random field and two random distinct bits every cycle
  for (genvar i = 0; i < NumWidths; i++) begin : g_width
    localparam int unsigned DataW = Widths[i];
    localparam int unsigned CodeW = DataW + SecdedCheckW;
    localparam int unsigned BitW = $clog2(CodeW);

    logic [DataW-1:0] data = '0;
    logic [ BitW-1:0] first = '0;
    logic [ BitW-1:0] second = 1;

    tsk_secded_formal #(
        .DataW(DataW)
    ) u_code (
        .data_i  (data),
        .first_i (first),
        .second_i(second)
    );

    // The wrapper assumes two distinct bits inside the word
    always @(negedge clk) begin
      int unsigned bit_a;
      bit_a = $urandom_range(CodeW - 1);
      data   <= DataW'({$urandom(), $urandom()});
      first  <= BitW'(bit_a);
      second <= BitW'((bit_a + 1 + $urandom_range(CodeW - 2)) % CodeW);
    end

    // Counted here, checked by the bound twins
    always @(posedge clk) begin
      if (rst_n) begin
        if (u_code.one_data == data && u_code.one_single) passed++;
        else failed++;
      end
    end
  end

  bind tsk_secded_formal tsk_secded_props #(
      .DataW(DataW)
  ) u_props (
      .clk_i(tb_upset.clk),
      .*
  );

  // Three-copy register, one copy upset now and then
  logic we = 1'b0;
  logic [RegWidth-1:0] d = '0;
  logic [RegWidth-1:0] q;
  logic err;
  logic [RegWidth-1:0] model_q;
  int unsigned upsets;
  int unsigned err_cycles;
  bit stopping;
  bit upset_last;

  tsk_tmr_reg #(
      .Width     (RegWidth),
      .ResetValue(12'h5A5)
  ) u_reg (
      .clk_i (clk),
      .rst_ni(rst_n),
      .we_i  (we),
      .d_i   (d),
      .q_o   (q),
      .err_o (err)
  );

  bind tsk_tmr_reg tsk_tmr_props #(
      .Width(Width),
      .ResetValue(ResetValue),
      .HasReset(HasReset)
  ) u_props (.*);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_q <= 12'h5A5;
    else if (we) model_q <= d;
  end

  // Constant copy indices, because a variable one was not always seen by Verilator's
  // scheduler in a variable that the register also writes
  task automatic flip_copy(input int unsigned copy, input int unsigned position);
    case (copy)
      0: u_reg.copy_q[0][position] = !u_reg.copy_q[0][position];
      1: u_reg.copy_q[1][position] = !u_reg.copy_q[1][position];
      default: u_reg.copy_q[2][position] = !u_reg.copy_q[2][position];
    endcase
  endtask

  // An upset must show on err_o at once and be gone after the next edge. Upsets are at
  // least two cycles apart, as the register's own check expects.
  always @(negedge clk) begin
    we <= ($urandom_range(3) == 0);
    d  <= RegWidth'($urandom());
    if (err) failed++;
    upset_last <= 1'b0;
    if (rst_n && !stopping && !upset_last && $urandom_range(7) == 0) begin
      flip_copy($urandom_range(2), $urandom_range(RegWidth - 1));
      upsets++;
      upset_last <= 1'b1;
      #1;
      if (err) err_cycles++;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (q == model_q) passed++;
      else failed++;
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(posedge clk);
    stopping = 1'b1;
    repeat (2) @(posedge clk);

    // Every upset shows as exactly one cycle of disagreement
    if (err_cycles == upsets && upsets > 0) passed++;
    else failed++;
    $display("tb_upset: %0d upsets, %0d cycles with copies apart", upsets, err_cycles);
    $display("tb_upset: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
