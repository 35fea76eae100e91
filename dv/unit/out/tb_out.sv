// Output framer and latency buffer at short, default and longest offsets, and with late frames
module tb_out;

  localparam int unsigned Seed = 5;
  localparam int unsigned WatchdogCycles = 40_000;
  localparam int unsigned NumHarnesses = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  bit done[NumHarnesses];
  int unsigned passed[NumHarnesses];
  int unsigned failed[NumHarnesses];
  longint unsigned cycle;
  bit watchdog_fired;

  always @(posedge clk) cycle <= cycle + 1;

  // The data of the first comes at the last cycle that still makes its frame
  tb_out_harness #(
      .OutOffset(30),
      .Delay    (20)
  ) u_short (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  tb_out_harness #(
      .OutOffset(238),
      .Delay    (150)
  ) u_default (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  // Early data and the longest offset fill most of the frame buffer
  tb_out_harness #(
      .OutOffset(262),
      .Delay    (12)
  ) u_longest (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  // Frames one or two cycles late, and frames that never come, must still give a frame
  tb_out_harness #(
      .OutOffset(30),
      .Delay    (20),
      .Late     (1'b1)
  ) u_late (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );

  function automatic int unsigned total(input int unsigned counts[NumHarnesses]);
    int unsigned sum;
    sum = 0;
    foreach (counts[i]) sum += counts[i];
    return sum;
  endfunction

  initial begin
    void'($urandom(Seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    fork
      wait (done.and());
      begin
        repeat (WatchdogCycles) @(negedge clk);
        $display("tb_out: watchdog expired at cycle %0d", cycle);
        watchdog_fired = 1'b1;
      end
    join_any
    $display("%0d passed, %0d failed", total(passed), total(failed) + 32'(watchdog_fired));
    if (total(failed) != 0 || watchdog_fired) $fatal(1, "tb_out: checks failed");
    $finish;
  end

endmodule
