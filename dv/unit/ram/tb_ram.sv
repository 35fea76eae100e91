// Random read and write of the RAM wrappers against reference arrays
module tb_ram;

  localparam int unsigned Cycles = 3000;
  localparam int unsigned NumSp = 3;
  localparam int unsigned NumDual = 7;

  // Flop and macro sizes of each wrapper. The register-file sizes cover four and sixteen
  // macros deep, words over two and three macros, and a single tile of fewer than 64 rows.
  // The flop arrays of 100, 15 and 3 words leave addresses past their end, which must read
  // as zero.
  localparam int unsigned SpWords[NumSp] = '{128, 8192, 100};
  localparam int unsigned SpWidth[NumSp] = '{13, 16, 11};
  localparam int unsigned DualWords[NumDual] = '{64, 256, 1024, 128, 32, 15, 3};
  localparam int unsigned DualWidth[NumDual] = '{24, 24, 12, 70, 142, 32, 32};

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned passed[NumSp+NumDual];
  int unsigned failed[NumSp+NumDual];
  bit done[NumSp+NumDual];
  int unsigned past_end_turn;

  for (genvar i = 0; i < NumSp; i++) begin : g_sp
    localparam int unsigned Words = SpWords[i];
    localparam int unsigned Width = SpWidth[i];
    localparam int unsigned AddrW = $clog2(Words);

    logic req = 1'b0;
    logic we = 1'b0;
    logic [AddrW-1:0] addr = '0;
    logic [Width-1:0] wdata = '0;
    logic [Width-1:0] rdata;

    tsk_ram_sp #(
        .Words(Words),
        .Width(Width)
    ) u_dut (
        .clk_i  (clk),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    initial begin
      logic [Width-1:0] model[Words];
      bit written[Words];
      int unsigned written_addr[$];
      logic [Width-1:0] expected;
      bit expected_known;

      for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
        @(negedge clk);

        // Read data holds from the last read until the next one
        if (expected_known) begin
          if (rdata === expected) passed[i]++;
          else begin
            failed[i]++;
            $error("sp %0dx%0d: read %h, expected %h", Words, Width, rdata, expected);
          end
        end

        // Next access, reads mostly of written words
        req = $urandom_range(3) != 0;
        we  = written_addr.size() == 0 || $urandom_range(1) == 0;
        if (we || $urandom_range(4) == 0) addr = AddrW'($urandom_range(Words - 1));
        else addr = AddrW'(written_addr[$urandom_range(written_addr.size()-1)]);
        wdata = Width'($urandom());

        if (req && we) begin
          if (!written[addr]) written_addr.push_back(32'(addr));
          written[addr] = 1'b1;
          model[addr]   = wdata;
        end else if (req) begin
          expected_known = written[addr];
          expected = model[addr];
        end
      end

      @(negedge clk);
      req = 1'b0;
      done[i] = 1'b1;

      // Reads past the end, with the range assertion held off from a cycle before the first
      // to a cycle after the last, since every attempt looks one cycle ahead. The wrappers
      // take turns once every random run is over, because Verilator applies $assertoff to
      // every assertion rather than the one named.
      wait (done.and() && past_end_turn == i);
      if (Words < 2 ** AddrW) begin
        $assertoff(0, u_dut.a_addr_range);
        repeat (2) @(negedge clk);
        for (int unsigned address = Words; address < 2 ** AddrW; address++) begin
          req  = 1'b1;
          we   = 1'b0;
          addr = AddrW'(address);
          @(negedge clk);
          req = 1'b0;
          if (rdata === '0) passed[i]++;
          else begin
            failed[i]++;
            $error("sp %0dx%0d: read %h past the end at %0d", Words, Width, rdata, address);
          end
        end
        repeat (2) @(negedge clk);
        $asserton(0, u_dut.a_addr_range);
      end
      past_end_turn++;
    end
  end

  for (genvar i = 0; i < NumDual; i++) begin : g_dual
    localparam int unsigned Index = NumSp + i;
    localparam int unsigned Words = DualWords[i];
    localparam int unsigned Width = DualWidth[i];
    localparam int unsigned AddrW = $clog2(Words);

    logic we = 1'b0;
    logic [AddrW-1:0] waddr = '0;
    logic [Width-1:0] wdata = '0;
    logic re = 1'b0;
    logic [AddrW-1:0] raddr = '0;
    logic [Width-1:0] rdata;

    tsk_ram_1r1w #(
        .Words(Words),
        .Width(Width)
    ) u_dut (
        .clk_i  (clk),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );

    initial begin
      logic [Width-1:0] model[Words];
      bit written[Words];
      int unsigned written_addr[$];
      logic [Width-1:0] expected;
      bit expected_known;
      int unsigned collisions;

      for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
        @(negedge clk);

        if (expected_known) begin
          if (rdata === expected) passed[Index]++;
          else begin
            failed[Index]++;
            $error("1r1w %0dx%0d: read %h, expected %h", Words, Width, rdata, expected);
          end
        end

        // A quarter of the cycles read the word written in the same cycle
        we = $urandom_range(1) == 0;
        re = written_addr.size() != 0 && $urandom_range(3) != 0;
        waddr = AddrW'($urandom_range(Words - 1));
        wdata = Width'($urandom());
        if (written_addr.size() != 0) begin
          raddr = AddrW'(written_addr[$urandom_range(written_addr.size()-1)]);
        end
        if (re && $urandom_range(3) == 0) begin
          we = 1'b1;
          waddr = raddr;
        end
        if (re && we && raddr == waddr) collisions++;

        // Old contents are read before this cycle's write lands
        if (re) begin
          expected_known = written[raddr];
          expected = model[raddr];
        end
        if (we) begin
          if (!written[waddr]) written_addr.push_back(32'(waddr));
          written[waddr] = 1'b1;
          model[waddr]   = wdata;
        end
      end

      if (collisions == 0) begin
        failed[Index]++;
        $error("1r1w %0dx%0d: no read of a word written in the same cycle", Words, Width);
      end

      @(negedge clk);
      we = 1'b0;
      re = 1'b0;
      done[Index] = 1'b1;

      // Reads past the end, as for the single-port wrapper
      wait (done.and() && past_end_turn == Index);
      if (Words < 2 ** AddrW) begin
        $assertoff(0, u_dut.a_raddr_range);
        repeat (2) @(negedge clk);
        for (int unsigned address = Words; address < 2 ** AddrW; address++) begin
          re = 1'b1;
          raddr = AddrW'(address);
          @(negedge clk);
          re = 1'b0;
          if (rdata === '0) passed[Index]++;
          else begin
            failed[Index]++;
            $error("1r1w %0dx%0d: read %h past the end at %0d", Words, Width, rdata, address);
          end
        end
        repeat (2) @(negedge clk);
        $asserton(0, u_dut.a_raddr_range);
      end
      past_end_turn++;
    end
  end

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;

    wait (past_end_turn == NumSp + NumDual);
    foreach (passed[i]) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("tb_ram: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "tb_ram: %0d checks failed", total_failed);
    $finish;
  end

endmodule
