// Control unit testbench: the same checks at a short and at the default output latency
module tb_ctrl;

  localparam int unsigned WatchdogCycles = 2_000_000;

  int unsigned passed[2];
  int unsigned failed[2];
  bit done[2];

  // Register header against the specification
  import "DPI-C" function int tb_header_count();
  import "DPI-C" function int unsigned tb_header_value(input int item);

  int unsigned header_passed = 0;
  int unsigned header_failed = 0;

  initial begin
    if (tb_header_count() != tb_ctrl_ref_pkg::HeaderItems) begin
      header_failed++;
      $display("ERROR: register header holds %0d checked values, expected %0d", tb_header_count(),
               tb_ctrl_ref_pkg::HeaderItems);
    end else begin
      for (int item = 0; item < tb_ctrl_ref_pkg::HeaderItems; item++) begin
        if (tb_header_value(item) == tb_ctrl_ref_pkg::HeaderExpected[item]) header_passed++;
        else begin
          header_failed++;
          $display("ERROR: register header value %0d is %h, expected %h", item, tb_header_value(
                   item), tb_ctrl_ref_pkg::HeaderExpected[item]);
        end
      end
    end
  end

  tb_ctrl_bench #(
      .OutLatency(60),
      .Seed(1),
      .LongRun(1'b1)
  ) u_short (
      .passed_o(passed[0]),
      .failed_o(failed[0]),
      .done_o  (done[0])
  );

  tb_ctrl_bench #(
      .OutLatency(240),
      .Seed(2),
      .LongRun(1'b0)
  ) u_default (
      .passed_o(passed[1]),
      .failed_o(failed[1]),
      .done_o  (done[1])
  );

  // Watchdog on the benches' own clock
  int unsigned cycles = 0;
  always @(posedge u_short.clk) begin
    cycles <= cycles + 1;
    if (cycles >= WatchdogCycles) begin
      $display("tb_ctrl: %0d passed, %0d failed", passed[0] + passed[1], failed[0] + failed[1] + 1);
      $fatal(1, "tb_ctrl: watchdog after %0d cycles", cycles);
    end
  end

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;

    wait (done[0] && done[1]);
    total_passed = passed[0] + passed[1] + header_passed;
    total_failed = failed[0] + failed[1] + header_failed;
    $display("tb_ctrl: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "tb_ctrl: %0d checks failed", total_failed);
    $finish;
  end

endmodule
