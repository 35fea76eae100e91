// Synthesized netlist from unknown values: the outputs must be known once reset is released
module tb_gates;
  timeunit 1ns; timeprecision 10ps;

  import tsk_pkg::*;

  localparam int unsigned IdleCycles = 2;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 200;

  // Strap of instance A of a 2 × 2 chip, which takes the φ+, η+ and η+φ+ streams
  localparam halo_src_t Strap = 8'h8a;

  logic clk;
  logic rst_n;
  logic bc0;
  logic [NumLanes-1:0] lane_valid;
  logic [NumLanes-1:0] lane_sof;
  logic [NumLanes-1:0][31:0] lane_data;
  logic vtx_valid;
  logic [XingW-1:0] vtx_crossing;
  logic [ZW-1:0] vtx_z;
  logic vtx_t_valid;
  vtx_time_t vtx_t;
  halo_src_t halo_src;
  logic [NumXchgStreams-1:0] stream_out_valid;
  logic [NumXchgStreams-1:0] stream_out_sof;
  // verilator lint_off UNUSEDSIGNAL
  logic [NumXchgStreams-1:0][31:0] stream_out_data;
  // verilator lint_on UNUSEDSIGNAL
  logic [NumXchgStreams-1:0] stream_in_valid;
  logic [NumXchgStreams-1:0] stream_in_sof;
  logic [NumXchgStreams-1:0][31:0] stream_in_data;
  logic [OutLanes-1:0] out_valid;
  logic [OutLanes-1:0] out_sof;
  logic [OutLanes-1:0][31:0] out_data;
  logic psel;
  logic penable;
  logic pwrite;
  logic [19:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  int unsigned checks;
  int unsigned failures;

  tsk_top dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .bc0_i         (bc0),
      .lane_valid_i  (lane_valid),
      .lane_sof_i    (lane_sof),
      .lane_data_i   (lane_data),
      .vtx_valid_i   (vtx_valid),
      .vtx_crossing_i(vtx_crossing),
      .vtx_z_i       (vtx_z),
      .vtx_t_valid_i (vtx_t_valid),
      .vtx_t_i       (vtx_t),
      .halo_src_i    (halo_src),
      .xchg_valid_o  (stream_out_valid),
      .xchg_sof_o    (stream_out_sof),
      .xchg_data_o   (stream_out_data),
      .xchg_valid_i  (stream_in_valid),
      .xchg_sof_i    (stream_in_sof),
      .xchg_data_i   (stream_in_data),
      .out_valid_o   (out_valid),
      .out_sof_o     (out_sof),
      .out_data_o    (out_data),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (pprot),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .irq_o         (irq)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // State outputs, which only reset can make known
  function automatic logic state_outputs_unknown();
    return $isunknown({out_valid, out_sof, out_data, pready, pslverr, prdata, irq});
  endfunction

  // The out-stream data is left out, being meaningful only while its valid bit is high
  function automatic logic outputs_unknown();
    return state_outputs_unknown() || $isunknown({stream_out_valid, stream_out_sof});
  endfunction

  // Out-stream valid and start of frame are low from the first rising edge in reset, and then
  // carry the idle links
  task automatic check_streams_low(input string phase, input int unsigned cycle);
    checks++;
    a_streams_low :
    assert ({stream_out_valid, stream_out_sof} === '0)
    else begin
      failures++;
      $error("out-streams not low %0d cycles %s: xchg_valid_o %h xchg_sof_o %h", cycle, phase,
             stream_out_valid, stream_out_sof);
    end
  endtask

  // Idle inputs with known values throughout
  initial begin
    checks = 0;
    failures = 0;
    rst_n = 1'b1;
    bc0 = 1'b0;
    lane_valid = '0;
    lane_sof = '0;
    lane_data = {NumLanes{32'h5a5a_a5a5}};
    vtx_valid = 1'b0;
    vtx_crossing = '0;
    vtx_z = '0;
    vtx_t_valid = 1'b0;
    vtx_t = '0;
    halo_src = Strap;
    stream_in_valid = '0;
    stream_in_sof = '0;
    stream_in_data = {NumXchgStreams{32'ha5a5_5a5a}};
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    // Before any reset some state output must still be unknown, else the start from X is not
    // real. The out-stream bits are not asked, because they forward the idle links two cycles
    // later and can be known before any reset.
    repeat (IdleCycles) @(negedge clk);
    checks++;
    a_unknown_start :
    assert (state_outputs_unknown())
    else begin
      failures++;
      $error("outputs were known before reset, so the netlist did not start from X");
    end

    // Outputs move after rising edges only, so the falling edge sees them settled
    rst_n = 1'b0;
    for (int unsigned cycle = 1; cycle <= ResetCycles; cycle++) begin
      @(negedge clk);
      check_streams_low("into reset", cycle);
    end
    rst_n = 1'b1;

    for (int unsigned cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      checks++;
      a_outputs_known :
      assert (!outputs_unknown())
      else begin
        failures++;
        $error(
            "unknown output %0d cycles after reset: out_valid %b out_sof %b pready %b pslverr %b irq %b xchg_valid %h xchg_sof %h",
            cycle, out_valid, out_sof, pready, pslverr, irq, stream_out_valid, stream_out_sof);
      end
      check_streams_low("after reset", cycle);
    end

    $display("gates: %0d passed, %0d failed", checks - failures, failures);
    $finish;
  end

endmodule
