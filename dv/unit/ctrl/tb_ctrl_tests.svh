// Test sequence of tb_ctrl_bench, included into its module

localparam logic [19:0] AddrId = 20'h00000;
localparam logic [19:0] AddrVersion = 20'h00004;
localparam logic [19:0] AddrCtrl = 20'h00008;
localparam logic [19:0] AddrStatus = 20'h0000C;
localparam logic [19:0] AddrErr = 20'h00010;
localparam logic [19:0] AddrIrqEn = 20'h00014;
localparam logic [19:0] AddrOrbitLen = 20'h00018;
localparam logic [19:0] AddrRecover = 20'h0001C;
localparam logic [19:0] AddrCrossing = 20'h00020;
localparam logic [19:0] AddrOrbit = 20'h00024;
localparam logic [19:0] AddrSticky0 = 20'h00028;
localparam logic [19:0] AddrSticky1 = 20'h0002C;
localparam logic [19:0] AddrOrbitLenActive = 20'h00030;
localparam logic [19:0] AddrServoCtrl = 20'h00034;
localparam logic [19:0] AddrServoStatus = 20'h00038;
localparam logic [19:0] AddrServoSteps = 20'h0003C;
localparam logic [19:0] AddrServoMoves = 20'h00040;
localparam logic [19:0] AddrServoSkips = 20'h00044;
localparam logic [19:0] AddrUpsetCtrl = 20'h00048;
localparam logic [19:0] AddrUpsetCorr = 20'h0004C;
localparam logic [19:0] AddrUpsetUncorr = 20'h00050;
localparam logic [19:0] AddrUpsetLoc = 20'h00054;
localparam logic [19:0] AddrUpsetVote = 20'h00058;
localparam logic [19:0] AddrUnmapped = 20'h0005C;
localparam logic [19:0] AddrSeedThr = 20'h00104;
localparam logic [19:0] AddrT0 = 20'h0010C;
localparam logic [19:0] AddrEMin = 20'h00110;
localparam logic [19:0] AddrFracMin = 20'h00118;
localparam logic [19:0] AddrVtxTimeEn = 20'h00120;
localparam logic [19:0] AddrVtxTOffset = 20'h00124;
localparam logic [19:0] AddrOotEn = 20'h00128;
localparam logic [19:0] AddrOotThr = 20'h0012C;
localparam logic [19:0] AddrOotFrac = 20'h00130;
localparam logic [19:0] AddrTauCore = 20'h00134;
localparam logic [19:0] AddrNarrowFrac = 20'h00138;
localparam logic [19:0] AddrTauEtMin = 20'h0013C;
localparam logic [19:0] AddrZEdge = 20'h00140;
localparam logic [19:0] AddrServoOrbits = 20'h001C0;
localparam logic [19:0] AddrServoWin = 20'h001C4;
localparam logic [19:0] AddrServoEMin = 20'h001C8;
localparam logic [19:0] AddrServoStep = 20'h001CC;
localparam logic [19:0] AddrServoDead = 20'h001D0;
localparam logic [19:0] AddrServoMin = 20'h001D4;
localparam logic [19:0] AddrMonCtrl = 20'h30000;
localparam logic [19:0] AddrSnapOrbit = 20'h30004;
localparam logic [19:0] AddrSnapSkipped = 20'h30008;
localparam logic [19:0] AddrSnapCrossings = 20'h3000C;
localparam logic [19:0] AddrSnapVtxTime = 20'h30020;
localparam logic [19:0] AddrSnapVetoed = 20'h30024;
localparam logic [19:0] AddrSnapNarrow = 20'h30028;
localparam logic [19:0] AddrSnapTau = 20'h3002C;
localparam logic [19:0] AddrSnapNarrowDly = 20'h30030;
localparam logic [19:0] AddrSnapUpset = 20'h30034;
localparam logic [19:0] AddrSpyCtrl = 20'h50000;
localparam logic [19:0] BaseWeight = 20'h20000;
localparam logic [19:0] BaseOffset = 20'h10000;
localparam logic [19:0] BaseTauIso = 20'h25000;
localparam logic [19:0] AddrWindow = 20'h00100;

localparam int StatusSync = 0;
localparam int StatusCommit = 1;
localparam int StatusBank = 2;
localparam int StatusResync = 3;
localparam int StatusHold = 4;
localparam int StatusSnapPending = 5;
localparam int StatusSnapHeld = 6;

localparam int TestOrbitLen = 32;
localparam int ResyncOrbitLen = 40;
localparam int OrbitCycles = 11 * TestOrbitLen;
localparam int RandomAccesses = 1500;
localparam int LongLaunches = 66_000;

typedef struct {
  lut_id_e id;
  logic [19:0] base;
  int entries;
} window_t;

localparam int NumConfigLuts = 7;
window_t config_luts[NumConfigLuts] = '{
    '{LutOffset, 20'h10000, 4608},
    '{LutWalk, 20'h18000, 1024},
    '{LutPath, 20'h1C000, 3072},
    '{LutWeight, 20'h20000, 4096},
    '{LutThrDelayed, 20'h24000, 384},
    '{LutThrEarly, 20'h24800, 384},
    '{LutTauIso, 20'h25000, 384}
};

task automatic section(input string name);
  $display("OutLatency %0d, cycle %0d: %s", OutLatency, now(), name);
endtask

// Outputs and the launch log are read at the falling edge after the one the sequence is on
task automatic settle();
  @(negedge clk);
endtask

// Context of the launch of port cycle `port`, which shows on launch_o one cycle later
function automatic bit launched(input int port, output ctx_t launch_ctx);
  foreach (launch_log[i]) begin
    if (launch_log[i].cycle == port + 1) begin
      launch_ctx = launch_log[i].ctx;
      return 1'b1;
    end
  end
  launch_ctx = '0;
  return 1'b0;
endfunction

function automatic int launches_after(input int port);
  int count;
  count = 0;
  foreach (launch_log[i]) if (launch_log[i].cycle > port + 1) count++;
  return count;
endfunction

function automatic bank_sel_e shadow_of(input bit active);
  return active ? BankSel0 : BankSel1;
endfunction

task automatic read_status(output logic [31:0] status);
  read_reg(AddrStatus, status);
endtask

// Monitor stand-in. A capture or playback shows in STATUS while it runs, and its done pulse
// comes in the first cycle after the run.
task automatic spy_start(input bit play);
  drv.spy_capturing = !play;
  drv.spy_playing   = play;
endtask

task automatic spy_finish();
  drv.spy_capturing = 1'b0;
  drv.spy_playing = 1'b0;
  drv.spy_done = 1'b1;
  @(negedge clk);
  drv.spy_done = 1'b0;
endtask

task automatic spy_run(input bit play, input int cycles);
  spy_start(play);
  idle(cycles);
  spy_finish();
endtask

// ---------------------------------------------------------------------------------------------
// Reset
// ---------------------------------------------------------------------------------------------

// An access and a bc0 in the first cycle that the block serves after reset
task automatic test_first_cycle();
  int first;
  logic [31:0] data;
  bit error;
  bit aborted;
  ctx_t first_ctx;

  section("access and bc0 in the first cycle after reset");
  @(negedge clk);
  drv.rst_n = 1'b0;
  repeat (4) @(negedge clk);
  first = now() + 1;
  bc0_pulses.push_back(first);
  drv.rst_n = 1'b1;
  apb(1'b0, AddrId, 32'h0, 4'h0, data, error, aborted);
  check(last_result.setup == first && last_result.done == first + 2, $sformatf(
        "first access set up at %0d and done at %0d, reset left at %0d",
        last_result.setup,
        last_result.done,
        first
        ));
  check(!error && data == IdValue, "ID read in the first cycle after reset");
  settle();
  check(launched(first, first_ctx
        ) && first_ctx.first && first_ctx.xing == 0 && first_ctx.seq == 0 && !first_ctx.bank,
        "crossing 0 launched from a bc0 in the first cycle after reset");
  expect_read(AddrOrbitLenActive, ResetOrbitLen, "orbit length after the first sync");
  idle(60);
  check(launches_after(first) >= 5, "launches every 11 cycles after the first bc0");
  bc0_pulses.delete();
endtask

// Reset while launches run and a LUT read waits, the master holding its access phase
task automatic test_reset_in_traffic();
  int released;
  int log_size;
  logic [31:0] data;
  bit error;
  bit aborted;

  section("reset in the middle of traffic");
  write_reg(AddrIrqEn, 32'hFF);
  write_reg(AddrSeedThr, 32'h123);
  rsp_silent = 1'b1;
  apb_through_reset = 1'b1;
  fork
    apb(1'b0, 20'h18010, 32'h0, 4'h0, data, error, aborted);
    begin
      idle(20);
      rsp_silent = 1'b0;
      drv.rst_n  = 1'b0;
      idle(3);
      drv.rst_n = 1'b1;
      released  = now() + 1;
    end
  join
  apb_through_reset = 1'b0;
  settle();
  check(!aborted && !error && model_result.setup == released, $sformatf(
        "access phase held over reset is served after it (taken at %0d, reset left at %0d)",
        model_result.setup,
        released
        ));

  log_size = launch_log.size();
  idle(40);
  check(launch_log.size() == log_size, "no launch after reset before a bc0");
endtask

// Resets the block and returns the first cycle it serves, where the next access is set up
task automatic reset_block(output int first);
  @(negedge clk);
  drv.rst_n = 1'b0;
  repeat (4) @(negedge clk);
  first = now() + 1;
  drv.rst_n = 1'b1;
endtask

// Write, LUT write and refused write set up in the first cycle after reset, each read back at once
task automatic test_first_cycle_write();
  int first;
  int write_done;

  section("write in the first cycle after reset, then a read of it at once");
  reset_block(first);
  write_reg(AddrIrqEn, 32'h2D);
  check(last_result.setup == first && last_result.done == first + 1 && !last_result.error,
        $sformatf(
        "IRQ_EN write set up at %0d done at %0d, reset left at %0d",
        last_result.setup,
        last_result.done,
        first
        ));
  expect_read(AddrIrqEn, 32'h2D, "IRQ_EN read at once after a first-cycle write");
  check(last_result.setup == first + 2 && last_result.done == first + 4,
        "read set up in the cycle after the write completed, with one wait state");

  reset_block(first);
  write_reg(BaseWeight + 4 * 9, 32'h1234_BEEF);
  check(
      last_result.setup == first && !last_result.error && lut_log.size() > 0 &&
            lut_log[$].req.write && lut_log[$].req.id == LutWeight && lut_log[$].req.index == 9 &&
            lut_log[$].req.bank == BankSelBoth,
      "WEIGHT write set up in the first cycle after reset goes to both banks");
  write_done = last_result.done;
  expect_read(BaseWeight + 4 * 9, 32'h0000_BEEF, "WEIGHT entry read at once after its write");
  check(last_result.setup == write_done + 1, "WEIGHT read set up as the write completed");

  reset_block(first);
  expect_error(1'b1, AddrId, 32'h1, 4'hF, "ID write in the first cycle after reset");
  check(last_result.setup == first && last_result.done == first + 1,
        "refused write in the first cycle after reset ends at once");
  expect_read(AddrErr, 32'h10, "ERR.4 read at once after the refused write");
  expect_read(AddrId, IdValue, "ID after the refused write");
endtask

// Reset right after a setup phase, and in the wait of a LUT read, then an access in the first
// cycle after it. Nothing decoded before the reset may answer that access.
task automatic test_reset_after_setup();
  int first;
  logic [31:0] data;
  bit error;
  bit aborted;

  section("reset after a setup phase leaves no decode behind");
  fork
    apb(1'b1, AddrUnmapped, 32'h1, 4'hF, data, error, aborted);
    begin
      @(negedge clk);
      drv.rst_n = 1'b0;
    end
  join
  check(aborted, "refused write cut by reset");
  repeat (3) @(negedge clk);
  first = now() + 1;
  drv.rst_n = 1'b1;
  expect_read(AddrId, IdValue, "ID read set up in the first cycle after reset");
  check(last_result.setup == first && last_result.done == first + 2,
        "ID read after a reset that cut a refused write takes one wait state");

  rsp_silent = 1'b1;
  fork
    apb(1'b0, BaseWeight + 4 * 3, 32'h0, 4'h0, data, error, aborted);
    begin
      repeat (3) @(negedge clk);
      drv.rst_n = 1'b0;
    end
  join
  rsp_silent = 1'b0;
  check(aborted, "LUT read cut by reset in its wait");
  repeat (3) @(negedge clk);
  first = now() + 1;
  drv.rst_n = 1'b1;
  expect_read(AddrVersion, VersionValue, "VERSION read set up in the first cycle after reset");
  check(last_result.setup == first && last_result.done == first + 2,
        "VERSION read after a reset that cut a LUT read takes one wait state");
endtask

task automatic test_reset_values();
  section("reset values");
  expect_read(AddrId, IdValue, "ID");
  expect_read(AddrVersion, VersionValue, "VERSION");
  expect_read(AddrCtrl, 0, "CTRL");
  expect_read(AddrStatus, 0, "STATUS");
  expect_read(AddrErr, 0, "ERR");
  expect_read(AddrIrqEn, 0, "IRQ_EN");
  expect_read(AddrOrbitLen, ResetOrbitLen, "ORBIT_LEN");
  expect_read(AddrRecover, ResetRecoverCount, "RECOVER_COUNT");
  expect_read(AddrCrossing, 32'h000F_0000, "CROSSING");
  expect_read(AddrOrbit, 0, "ORBIT");
  expect_read(AddrOrbitLenActive, ResetOrbitLen, "ORBIT_LEN_ACTIVE");
  expect_read(AddrMonCtrl, 0, "MON_CTRL");
  expect_read(AddrSpyCtrl, 0, "SPY_CTRL");
  expect_read(AddrServoCtrl, 0, "SERVO_CTRL");
  expect_read(AddrServoStatus, 0, "SERVO_STATUS");
  expect_read(AddrServoSteps, 0, "SERVO_STEPS");
  expect_read(AddrServoMoves, 0, "SERVO_MOVES");
  expect_read(AddrServoSkips, 0, "SERVO_SKIPS");
  expect_read(AddrServoOrbits, 1, "SERVO_ORBITS");
  expect_read(AddrServoWin, 64, "SERVO_WIN");
  expect_read(AddrServoEMin, 0, "SERVO_EMIN");
  expect_read(AddrServoStep, 1, "SERVO_STEP");
  expect_read(AddrServoDead, 0, "SERVO_DEAD");
  expect_read(AddrServoMin, 1, "SERVO_MIN");
  expect_read(AddrTauCore, TauCoreResetValue, "TAU_CORE");
  expect_read(AddrNarrowFrac, 0, "NARROW_FRAC");
  expect_read(AddrTauEtMin, TauEtMinResetValue, "TAU_ET_MIN");
  for (int param = 0; param < NumParams; param++) begin
    expect_read(20'(param_addr(param)), param_reset(param), $sformatf("banked parameter %0d", param
                ));
  end
  settle();
  check(recover_count == 16 && !irq && !spy_arm && !spy_play && !spy_write,
        "control outputs after reset");
  for (int bank = 0; bank < 2; bank++) begin
    check(
        shape_cfg[bank].tau_core == 2'(TauCoreResetValue) && shape_cfg[bank].narrow_frac == 0 &&
          shape_cfg[bank].tau_et_min == 15'(TauEtMinResetValue),
        $sformatf("shape parameters of bank %0d after reset", bank));
  end
endtask

// ---------------------------------------------------------------------------------------------
// Register kinds and errors
// ---------------------------------------------------------------------------------------------

task automatic test_register_kinds();
  section("RO, RW, W1S, W1C and banked registers");

  // Read-write, reserved bits ignored
  write_reg(AddrIrqEn, 32'hFFFF_FFFF);
  expect_read(AddrIrqEn, 32'hFF, "IRQ_EN keeps bits 7:0");
  write_reg(AddrIrqEn, 32'h0000_0012);
  expect_read(AddrIrqEn, 32'h12, "IRQ_EN");
  write_reg(AddrOrbitLen, 32'hFFFF_F040);
  expect_read(AddrOrbitLen, 32'h040, "ORBIT_LEN keeps bits 11:0");
  write_reg(AddrOrbitLen, 4095);
  expect_read(AddrOrbitLen, 4095, "ORBIT_LEN at its maximum");
  write_reg(AddrOrbitLen, TestOrbitLen);
  expect_read(AddrOrbitLenActive, ResetOrbitLen, "ORBIT_LEN_ACTIVE waits for synchronization");
  write_reg(AddrRecover, 32'h0001_2345);
  expect_read(AddrRecover, 32'h345, "RECOVER_COUNT keeps bits 11:0");
  settle();
  check(recover_count == 12'h345, "recover_count_o follows RECOVER_COUNT");
  write_reg(AddrRecover, 1);
  expect_read(AddrRecover, 1, "RECOVER_COUNT at its minimum");

  // Write-1-to-set with zeros is no command
  write_reg(AddrCtrl, 32'hFFFF_FFF8);
  expect_read(AddrCtrl, 0, "CTRL ignores reserved bits");
  write_reg(AddrMonCtrl, 32'hFFFF_FFFC);
  expect_read(AddrMonCtrl, 0, "MON_CTRL ignores reserved bits");

  // Write-1-to-clear, with events setting bits
  drv.lane_bad = 1'b1;
  @(negedge clk);
  drv.lane_bad = 1'b0;
  spy_run(1'b0, 3);
  expect_error(1'b0, AddrUnmapped, 0, 4'h0, "unmapped read");
  expect_read(AddrErr, 32'h32, "ERR holds lane error, APB error and spy done");
  write_reg(AddrErr, 32'h10);
  expect_read(AddrErr, 32'h22, "ERR bit 4 cleared alone");
  write_reg(AddrIrqEn, 32'h02);
  settle();
  check(irq, "irq_o from the enabled lane error");
  write_reg(AddrErr, 32'hFFFF_FFFF);
  expect_read(AddrErr, 0, "ERR cleared");
  settle();
  check(!irq, "irq_o low with ERR clear");
  write_reg(AddrIrqEn, 0);

  // Banked, both banks before synchronization
  write_reg(AddrT0, 32'hFFFF_8001);
  expect_read(AddrT0, 32'h8001, "T0 reads 16 bits, not sign-extended");
  settle();
  check(cfg[0].t0 == 16'h8001 && cfg[1].t0 == 16'h8001, "T0 written to both banks");
  write_reg(AddrVtxTOffset, 32'hFFFF_8002);
  expect_read(AddrVtxTOffset, 32'h8002, "VTX_T_OFFSET reads 16 bits, not sign-extended");
  write_reg(AddrVtxTimeEn, 32'hFFFF_FFFF);
  expect_read(AddrVtxTimeEn, 32'h1, "VTX_TIME_EN keeps bit 0");
  settle();
  check(
      cfg[0].vtx_t_offset == -16'sd32766 && cfg[1].vtx_t_offset == -16'sd32766 &&
        cfg[0].vtx_time_en && cfg[1].vtx_time_en,
      "VTX_T_OFFSET and VTX_TIME_EN in both banks");
  write_reg(AddrFracMin, 256);
  expect_read(AddrFracMin, 256, "FRAC_MIN at its maximum");
endtask

task automatic test_errors();
  logic [19:0] unmapped[$];
  logic [19:0] read_only[$];
  int unsigned pulses;

  section("every PSLVERR case");
  clear_err();

  // Misaligned
  for (int offset = 1; offset < 4; offset++) begin
    expect_error(1'b0, 20'(offset), 0, 4'h0, "misaligned read");
    expect_error(1'b1, AddrIrqEn + 20'(offset), 32'h3F, 4'hF, "misaligned write");
    expect_error(1'b1, 20'h10000 + 20'(offset), 32'h1, 4'hF, "misaligned LUT write");
  end
  expect_read(AddrIrqEn, 0, "misaligned write had no effect");
  expect_read(AddrErr, 32'h10, "ERR.4 after PSLVERR");
  clear_err();

  // Unmapped, next to every window and register group
  unmapped = '{
      AddrUnmapped,
      20'h001D8,
      20'h001DC,
      20'h001FC,
      20'h000FC,
      20'h24FFC,
      20'h25600,
      20'h0017C,
      20'h001BC,
      20'h00200,
      20'h0FFFC,
      20'h14800,
      20'h17FFC,
      20'h19000,
      20'h1F000,
      20'h24600,
      20'h24E00,
      20'h25FFC,
      20'h30038,
      20'h300FC,
      20'h30118,
      20'h3011C,
      20'h30580,
      20'h3FFFC,
      20'h41800,
      20'h5000C,
      20'hA4000,
      20'hAFFFC,
      20'hB0800,
      20'hFFFFC
  };
  foreach (unmapped[i]) begin
    expect_error(1'b0, unmapped[i], 0, 4'h0, "unmapped read");
    expect_error(1'b1, unmapped[i], 32'h1, 4'hF, "unmapped write");
  end

  // Partial strobes
  expect_error(1'b1, AddrIrqEn, 32'h3F, 4'h7, "write with strobes 0111");
  expect_error(1'b1, AddrIrqEn, 32'h3F, 4'h0, "write with no strobe");
  expect_error(1'b1, AddrSeedThr, 32'h3F, 4'hE, "banked write with strobes 1110");
  expect_error(1'b1, BaseWeight + 4, 32'h3F, 4'h1, "LUT write with strobes 0001");
  expect_read(AddrIrqEn, 0, "partial write had no effect");

  // Read-only
  read_only = '{
      AddrId,
      AddrVersion,
      AddrStatus,
      AddrCrossing,
      AddrOrbit,
      AddrSticky0,
      AddrSticky1,
      AddrOrbitLenActive,
      AddrServoStatus,
      AddrServoSteps,
      AddrServoMoves,
      AddrServoSkips,
      AddrSnapOrbit,
      AddrSnapSkipped,
      AddrSnapCrossings,
      AddrSnapVtxTime,
      AddrSnapVetoed,
      AddrSnapNarrow,
      AddrSnapTau,
      AddrSnapNarrowDly,
      AddrSnapUpset,
      20'h30100,
      20'h40000
  };
  foreach (read_only[i]) begin
    expect_error(1'b1, read_only[i], 32'hFFFF_FFFF, 4'hF, "write to a read-only register");
  end

  // Values out of range
  expect_error(1'b1, AddrOrbitLen, 31, 4'hF, "ORBIT_LEN of 31");
  expect_error(1'b1, AddrOrbitLen, 0, 4'hF, "ORBIT_LEN of 0");
  expect_error(1'b1, AddrOrbitLen, 32'h0001_0010, 4'hF, "ORBIT_LEN of 16 with reserved bits");
  expect_error(1'b1, AddrRecover, 0, 4'hF, "RECOVER_COUNT of 0");
  expect_error(1'b1, AddrRecover, 32'h1000, 4'hF, "RECOVER_COUNT of 0 with reserved bits");
  expect_error(1'b1, AddrFracMin, 257, 4'hF, "FRAC_MIN of 257");
  expect_error(1'b1, AddrFracMin, 511, 4'hF, "FRAC_MIN of 511");
  write_reg(AddrNarrowFrac, 256);
  check(!last_result.error, "NARROW_FRAC of 256 accepted");
  expect_error(1'b1, AddrNarrowFrac, 257, 4'hF, "NARROW_FRAC of 257");
  expect_error(1'b1, AddrNarrowFrac, 511, 4'hF, "NARROW_FRAC of 511");
  expect_error(1'b1, AddrNarrowFrac, 32'hFFFF_FFFF, 4'hF, "NARROW_FRAC of 511 with reserved bits");
  expect_read(AddrOrbitLen, TestOrbitLen, "refused ORBIT_LEN had no effect");
  expect_read(AddrFracMin, 256, "refused FRAC_MIN had no effect");
  expect_read(AddrNarrowFrac, 256, "refused NARROW_FRAC had no effect");
  settle();
  check(shape_cfg[0].narrow_frac == 256 && shape_cfg[1].narrow_frac == 256,
        "refused NARROW_FRAC left both banks at 256");
  write_reg(AddrNarrowFrac, 0);

  // Snapshot while none is held
  expect_error(1'b0, AddrSnapOrbit, 0, 4'h0, "SNAP_ORBIT without snapshot");
  expect_error(1'b0, AddrSnapSkipped, 0, 4'h0, "SNAP_SKIPPED without snapshot");
  expect_error(1'b0, AddrSnapCrossings, 0, 4'h0, "SNAP_CROSSINGS without snapshot");
  expect_error(1'b0, AddrSnapVtxTime, 0, 4'h0, "SNAP_VTXTIME without snapshot");
  expect_error(1'b0, AddrSnapVetoed, 0, 4'h0, "SNAP_VETOED without snapshot");
  expect_error(1'b0, AddrSnapNarrow, 0, 4'h0, "SNAP_NARROW without snapshot");
  expect_error(1'b0, AddrSnapTau, 0, 4'h0, "SNAP_TAU without snapshot");
  expect_error(1'b0, AddrSnapNarrowDly, 0, 4'h0, "SNAP_NARROWDLY without snapshot");
  expect_error(1'b0, 20'h30100 + 4 * (8 * 35 + 5), 0, 4'h0, "SNAP_LANEERR without snapshot");
  expect_error(1'b0, 20'h40000 + 4 * (64 * 23 + 63), 0, 4'h0, "HIST without snapshot");

  // Spy memory while capturing or playing
  drv.spy_capturing = 1'b1;
  expect_error(1'b0, 20'h80000, 0, 4'h0, "SPY_DATA read while capturing");
  expect_error(1'b1, 20'h80004, 32'h3, 4'hF, "SPY_FLAGS write while capturing");
  expect_error(1'b0, 20'hB0000, 0, 4'h0, "SPY_VTX read while capturing");
  expect_read(AddrStatus, 32'h080, "STATUS.7 while capturing");
  spy_finish();
  spy_start(1'b1);
  expect_error(1'b1, 20'h80000, 32'h1234, 4'hF, "SPY_DATA write while playing");
  expect_error(1'b0, 20'hB0004, 0, 4'h0, "SPY_VTX read while playing");
  expect_read(AddrStatus, 32'h100, "STATUS.8 while playing");
  spy_finish();

  // The strap in force passes through to STATUS
  drv.halo_src = 8'hA5;
  expect_read(AddrStatus, 32'hA5_0000, "STATUS.HALO_SRC 0xa5");
  drv.halo_src = 8'h5A;
  expect_read(AddrStatus, 32'h5A_0000, "STATUS.HALO_SRC 0x5a");
  drv.halo_src = 8'h00;

  // ARM and PLAY in one write
  pulses = spy_write_pulses;
  expect_error(1'b1, AddrSpyCtrl, 32'h3, 4'hF, "ARM and PLAY in one write");
  expect_read(AddrSpyCtrl, 0, "neither ARM nor PLAY acted");
  settle();
  check(!spy_arm && !spy_play && spy_write_pulses == pulses,
        "spy outputs stay low and no write pulse follows");

  expect_read(AddrErr, 32'h30, "ERR.4 after the refused accesses, ERR.5 after the spy runs");
  clear_err();
endtask

// ---------------------------------------------------------------------------------------------
// Back-to-back accesses
// ---------------------------------------------------------------------------------------------

int unsigned psel_low_cycles = 0;
always @(negedge clk) if (rst_n && !psel) psel_low_cycles++;

// Wait states of an access: none for a register or refused write, one for a register or refused
// read, and at least two for a LUT access
typedef enum int {
  NoWait,
  OneWait,
  LutWait
} wait_e;

// The access just done was set up in the cycle after `done`, with the wait states of its kind
task automatic check_follows(inout int done, input wait_e waits, input string what);
  check(last_result.setup == done + 1, $sformatf(
        "%s set up at %0d, previous access done at %0d", what, last_result.setup, done));
  if (waits == LutWait) begin
    check(last_result.done >= last_result.setup + 3, $sformatf(
          "%s set up at %0d done at %0d", what, last_result.setup, last_result.done));
  end else begin
    check(last_result.done == last_result.setup + 1 + int'(waits), $sformatf(
          "%s set up at %0d done at %0d", what, last_result.setup, last_result.done));
  end
  done = last_result.done;
endtask

// Each setup phase follows the completing cycle of the access before it, with psel held high
task automatic test_back_to_back();
  int done;
  int unsigned low_before;

  section("back-to-back accesses with psel held high");
  clear_err();
  low_before = psel_low_cycles;
  done = last_result.done;

  write_reg(AddrIrqEn, 32'h15);
  check_follows(done, NoWait, "IRQ_EN write");
  expect_read(AddrIrqEn, 32'h15, "IRQ_EN read at once after its write");
  check_follows(done, OneWait, "IRQ_EN read");
  expect_read(AddrId, IdValue, "ID");
  check_follows(done, OneWait, "ID read");
  expect_error(1'b0, AddrUnmapped, 0, 4'h0, "unmapped read between register reads");
  check_follows(done, OneWait, "unmapped read");
  expect_error(1'b1, AddrOrbitLen, 31, 4'hF, "ORBIT_LEN of 31 between register reads");
  check_follows(done, NoWait, "refused ORBIT_LEN write");
  expect_read(AddrOrbitLen, TestOrbitLen, "ORBIT_LEN read at once after a refused write");
  check_follows(done, OneWait, "ORBIT_LEN read");
  expect_error(1'b0, AddrSnapOrbit, 0, 4'h0, "SNAP_ORBIT without snapshot");
  check_follows(done, OneWait, "refused SNAP_ORBIT read");
  expect_error(1'b0, AddrSnapCrossings, 0, 4'h0, "SNAP_CROSSINGS without snapshot");
  check_follows(done, OneWait, "refused read in the monitor window");
  expect_error(1'b1, BaseWeight + 4 * 11, 32'h1, 4'h3, "WEIGHT write with strobes 0011");
  check_follows(done, NoWait, "refused LUT write");

  write_reg(AddrSeedThr, 32'h0000_01A5);
  check_follows(done, NoWait, "SEED_THR write");
  expect_read(AddrSeedThr, 32'h1A5, "SEED_THR read at once after its write");
  check_follows(done, OneWait, "SEED_THR read");
  write_reg(AddrZEdge + 4 * 14, 32'h0000_0ABC);
  check_follows(done, NoWait, "last z edge write");
  expect_read(AddrZEdge + 4 * 14, 32'hABC, "last z edge read at once after its write");
  check_follows(done, OneWait, "last z edge read");

  write_reg(BaseWeight + 4 * 11, 32'h1234_5678);
  check_follows(done, LutWait, "WEIGHT write");
  expect_read(BaseWeight + 4 * 11, 32'h5678, "WEIGHT read at once after its write");
  check_follows(done, LutWait, "WEIGHT read");
  expect_read(AddrVersion, VersionValue, "VERSION at once after a LUT read");
  check_follows(done, OneWait, "VERSION read");
  expect_error(1'b1, AddrId, 32'h1, 4'hF, "ID write after a register read");
  check_follows(done, NoWait, "refused ID write");
  expect_read(AddrErr, 32'h10, "ERR.4 read at once after the refused accesses");
  check_follows(done, OneWait, "ERR read");
  write_reg(AddrErr, 32'hFF);
  check_follows(done, NoWait, "ERR clear");
  expect_read(AddrErr, 0, "ERR read at once after its clear");
  check_follows(done, OneWait, "ERR read after the clear");
  write_reg(AddrIrqEn, 32'h0);
  check_follows(done, NoWait, "IRQ_EN write back to 0");

  check(psel_low_cycles == low_before, $sformatf(
        "psel low in %0d cycles of the sequence", psel_low_cycles - low_before));
endtask

// Checks and read values belong to the first access cycle, not to the setup phase
task automatic test_first_access_cycle();
  logic [31:0] data;
  logic [NumLanes-1:0] sticky;
  bit error;
  bit aborted;

  section("checks and read values of the first access cycle");
  clear_err();

  // Spy memory busy in the setup phase only, then in the first access cycle only
  fork
    apb(1'b0, 20'h80000 + 8 * 5, 32'h0, 4'h0, data, error, aborted);
    begin
      spy_start(1'b0);
      @(negedge clk);
      spy_finish();
    end
  join
  check(!error, "spy memory read with the capture ended by its first access cycle");
  fork
    apb(1'b0, 20'h80000 + 8 * 5, 32'h0, 4'h0, data, error, aborted);
    begin
      @(negedge clk);
      spy_start(1'b1);
      @(negedge clk);
      spy_finish();
    end
  join
  check(error && data == 0, "spy memory read with a playback from its first access cycle");
  fork
    apb(1'b1, 20'h80004 + 8 * 5, 32'h1, 4'hF, data, error, aborted);
    begin
      @(negedge clk);
      spy_start(1'b0);
      @(negedge clk);
      spy_finish();
    end
  join
  check(error && last_result.done == last_result.setup + 1,
        "spy memory write with a capture from its first access cycle ends there with PSLVERR");
  expect_read(AddrErr, 32'h30, "ERR.4 from the refused spy accesses, ERR.5 from the runs");
  clear_err();

  // A register read returns the value of its first access cycle
  sticky = NumLanes'({$urandom(), $urandom()});
  fork
    apb(1'b0, AddrSticky0, 32'h0, 4'h0, data, error, aborted);
    begin
      drv.lane_sticky = ~sticky;
      @(negedge clk);
      drv.lane_sticky = sticky;
    end
  join
  check(!error && data == sticky[31:0], $sformatf(
        "LANE_STICKY0 read %h, expected %h of the first access cycle", data, sticky[31:0]));

  // PWDATA of a read carries nothing and may change in every cycle of it
  fork
    apb(1'b0, AddrId, 32'h0, 4'h0, data, error, aborted);
    repeat (2) begin
      @(negedge clk);
      drv.pwdata = $urandom();
    end
  join
  check(!error && data == IdValue && last_result.done == last_result.setup + 2, $sformatf(
        "ID read %h with PWDATA changing in its wait state", data));
  fork
    apb(1'b0, BaseWeight + 4 * 3, 32'h0, 4'h0, data, error, aborted);
    while (!pready) begin
      @(negedge clk);
      drv.pwdata = $urandom();
    end
  join
  check(!error && last_result.done >= last_result.setup + 3,
        "WEIGHT read with PWDATA changing in its wait states");
endtask

// ---------------------------------------------------------------------------------------------
// LUT bus
// ---------------------------------------------------------------------------------------------

// Writes and reads back one entry; the model checks id, index, bank and timing
task automatic lut_write_read(input logic [19:0] base, input lut_id_e id, input int index,
                              input logic [31:0] value, input bank_sel_e write_bank);
  logic [31:0] data;
  int log_size;
  log_size = lut_log.size();
  write_reg(base + 20'(4 * index), value);
  check(
      lut_log.size() == log_size + 1 && lut_log[$].req.write && lut_log[$].req.id == id &&
            int'(lut_log[$].req.index) == index && lut_log[$].req.wdata == value,
      $sformatf("one LUT write for %s index %0d", id.name(), index));
  if (is_config_lut(id)) begin
    check(lut_log[$].req.bank == write_bank, $sformatf(
          "%s write to bank select %s", id.name(), lut_log[$].req.bank.name()));
  end
  read_reg(base + 20'(4 * index), data);
  check(data == (value & lut_mask(id, index)), $sformatf(
        "%s[%0d] read %h after writing %h", id.name(), index, data, value));
endtask

task automatic test_config_luts(input bank_sel_e write_bank);
  foreach (config_luts[i]) begin
    lut_write_read(config_luts[i].base, config_luts[i].id, 0, $urandom(), write_bank);
    lut_write_read(config_luts[i].base, config_luts[i].id, config_luts[i].entries - 1, $urandom(),
                   write_bank);
    lut_write_read(config_luts[i].base, config_luts[i].id, $urandom_range(
                   config_luts[i].entries - 1, 0), $urandom(), write_bank);
  end
endtask

task automatic test_spy_memory();
  lut_write_read(20'h80000, LutSpy, 0, 32'hDEAD_BEEF, BankSel0);
  lut_write_read(20'h80000, LutSpy, 1, 32'hFFFF_FFFF, BankSel0);
  lut_write_read(20'h80000, LutSpy, 2 * (512 * 35 + 359), $urandom(), BankSel0);
  lut_write_read(20'h80000, LutSpy, 2 * (512 * 17 + 100) + 1, $urandom(), BankSel0);
  lut_write_read(20'hB0000, LutSpyVtx, 0, 32'h0000_1ABC, BankSel0);
  lut_write_read(20'hB0000, LutSpyVtx, 31, $urandom(), BankSel0);

  // Past the spy depth the monitor refuses
  expect_error(1'b0, 20'h80000 + 20'(8 * 360), 0, 4'h0, "SPY_DATA past the spy depth");
  expect_error(1'b1, 20'hB0000 + 4 * 32, 32'h1, 4'hF, "SPY_VTX past the spy depth");
endtask

task automatic test_unsynced_writes();
  section("writes before synchronization go to both banks");
  for (int param = 0; param < NumParams; param++) begin
    logic [31:0] value;
    value = $urandom();
    if (param == ParamFracMin) value = $urandom_range(FracMinMax, 0);
    if (param == ParamNarrowFrac) value = $urandom_range(NarrowFracMax, 0);
    if (param == ParamServoOrbits) value = $urandom_range(ServoOrbitsMax, 1);
    if (param == ParamServoWin || param == ParamServoStep) value = $urandom_range(255, 1);
    write_reg(20'(param_addr(param)), value);
    expect_read(20'(param_addr(param)), value & param_mask(param), "banked parameter");
  end
  settle();
  check(cfg[0] == cfg[1], "both banks equal after writes before synchronization");
  check(shape_cfg[0] == shape_cfg[1], "both shape banks equal after writes before synchronization");
  test_config_luts(BankSelBoth);
  test_spy_memory();
  clear_err();
endtask

// ---------------------------------------------------------------------------------------------
// Synchronization, commit and swap
// ---------------------------------------------------------------------------------------------

task automatic test_sync_and_commit();
  int first;
  ctx_t first_ctx;
  logic [31:0] status;
  cfg_t kept;

  section("commit before synchronization, then sync at ORBIT_LEN 32");
  write_reg(AddrCtrl, 32'h1);
  expect_read(AddrCtrl, 32'h1, "COMMIT reads 1 while armed");
  read_status(status);
  check(status[StatusCommit] && !status[StatusSync], "STATUS.COMMIT before synchronization");

  first = now() + 30;
  start_bc0(first, TestOrbitLen);

  // Status in the cycle after the synchronizing bc0, which is the read's first access cycle
  setup_at(first);
  read_status(status);
  check(status[StatusSync] && status[StatusBank] && !status[StatusCommit],
        "STATUS in the cycle after the synchronizing bc0");
  wait_until(first + 3);
  check(launched(first, first_ctx) && first_ctx.first && first_ctx.bank, $sformatf(
        "first crossing on the committed bank 1 (ctx %p)", first_ctx));
  read_status(status);
  check(status[StatusSync] && !status[StatusCommit] && status[StatusBank],
        "synchronized on bank 1, commit done");
  expect_read(AddrOrbitLenActive, TestOrbitLen, "ORBIT_LEN_ACTIVE taken at synchronization");
  expect_read(AddrErr, 32'h08, "ERR.3 after synchronization");
  clear_err();
  wait_until(first + 2 * OrbitCycles + 20);
  check(launches_after(first) == 2 * TestOrbitLen + 1, "one launch every 11 cycles");

  // Shadow is bank 0 now
  settle();
  kept = cfg[1];
  write_reg(AddrSeedThr, 32'h2A5);
  settle();
  check(cfg[0].seed_thr == 10'h2A5 && cfg[1] == kept, "write after synchronization to bank 0 only");
  expect_read(AddrSeedThr, 32'h2A5, "read returns the shadow bank");
endtask

task automatic test_swap_timing();
  int zero;
  int swap;
  int next_swap;
  bit active;
  ctx_t zero_ctx;
  logic [31:0] status;
  logic [31:0] data;
  bank_sel_e old_shadow;

  section("commit and swap timing");
  read_status(status);
  active = status[StatusBank];

  // COMMIT completing with a crossing-0 launch waits for the following one
  zero   = next_zero(now() + 20);
  setup_at(zero - 1);
  write_reg(AddrCtrl, 32'h1);
  check(last_result.done == zero, "COMMIT done with the crossing-0 launch");
  swap = zero + OrbitCycles;
  wait_until(zero + 3);
  check(launched(zero, zero_ctx) && zero_ctx.first && zero_ctx.bank == active,
        "no swap at the launch that completes the COMMIT");

  // Banked write accepted in the swap cycle goes to the old shadow bank and is not held
  setup_at(swap);
  write_reg(AddrSeedThr, 32'h0AA);
  check(last_result.done == swap + 1, "banked write accepted with the swap is not held");
  settle();
  check(launched(swap, zero_ctx) && zero_ctx.first && zero_ctx.bank == !active,
        "crossing 0 after COMMIT flips the bank in ctx_o");
  check(cfg[!active].seed_thr == 10'h0AA,
        "write accepted with the swap lands in the old shadow bank");

  // Hold for writes to banked registers only
  read_status(status);
  check(status[StatusHold] && status[StatusBank] == !active, "STATUS.HOLD after the swap");
  write_reg(AddrIrqEn, 32'h0);
  check(last_result.done == last_result.setup + 1, "other register writes are not held");
  read_reg(AddrSeedThr, data);
  check(last_result.done == last_result.setup + 2, "reads are not held");
  write_reg(AddrSeedThr, 32'h155);
  check(last_result.done == swap + OutLatency, $sformatf(
        "held write done at %0d, expected OutLatency + 11 after the last old-bank launch at %0d",
        last_result.done,
        swap - 11
        ));
  settle();
  check(cfg[active].seed_thr == 10'h155 && cfg[!active].seed_thr == 10'h0AA,
        "held write lands in the new shadow bank");
  read_status(status);
  check(!status[StatusHold], "STATUS.HOLD clear after the hold");

  // LUT write accepted just before the swap keeps its bank while it waits for the bus
  write_reg(AddrCtrl, 32'h1);
  next_swap = swap + OrbitCycles;
  old_shadow = shadow_of(!active);
  rsp_min_delay = 6;
  rsp_max_delay = 10;
  setup_at(next_swap - 1);
  write_reg(BaseWeight + 4 * 7, 32'h1234);
  rsp_min_delay = 0;
  rsp_max_delay = MaxAckDelay;
  check(lut_log[$].cycle > next_swap && lut_log[$].req.bank == old_shadow,
        "LUT write accepted before the swap lands in the old shadow bank after it");

  // LUT write accepted during the hold waits for it
  write_reg(BaseWeight + 4 * 8, 32'h5678);
  check(lut_log[$].cycle > next_swap + OutLatency && lut_log[$].req.bank == shadow_of(active),
        "LUT write during the hold is requested after it, to the new shadow bank");

  // Banked write accepted the cycle before a swap completes with it, in the old shadow bank
  write_reg(AddrCtrl, 32'h1);
  next_swap += OrbitCycles;
  setup_at(next_swap - 1);
  write_reg(AddrSeedThr, 32'h0F0);
  check(last_result.done == next_swap, "write accepted before the swap is not held");
  settle();
  check(cfg[!active].seed_thr == 10'h0F0, "write accepted before the swap in the old shadow bank");
  wait_until(next_swap + OutLatency + 2);

  // LUT write accepted in the swap cycle is not held, although its first access cycle is in the
  // hold, and lands in the old shadow bank
  write_reg(AddrCtrl, 32'h1);
  next_swap += OrbitCycles;
  setup_at(next_swap);
  write_reg(BaseWeight + 4 * 9, 32'h9ABC);
  check(lut_log[$].req.bank == shadow_of(!active) && last_result.done < next_swap + 20,
        "LUT write accepted with the swap is not held and lands in the old shadow bank");
  wait_until(next_swap + OutLatency + 2);
endtask

// A read whose first access cycle is a launch sees that launch and any swap at it, while a
// write set up in the cycle of a swap keeps the bank and hold of the cycle before
task automatic test_launch_reads();
  int zero;
  int swap;
  int unsigned orbit;
  bit active;
  logic [31:0] status;
  logic [31:0] data;
  logic [31:0] lut_value;

  section("reads whose first access cycle is a launch or a swap");
  read_status(status);
  active = status[StatusBank];

  // CROSSING around the launches of crossings 11 to 13
  zero   = next_zero(now() + 20);
  setup_at(zero + 11 * 11 - 2);
  expect_read(AddrCrossing, 32'h000A_000A,
              "CROSSING in the cycle before the launch of crossing 11");
  setup_at(zero + 11 * 12 - 1);
  expect_read(AddrCrossing, 32'h0000_000C, "CROSSING in the launch cycle of crossing 12");
  setup_at(zero + 11 * 13);
  expect_read(AddrCrossing, 32'h0001_000D, "CROSSING in the cycle after the launch of crossing 13");

  // ORBIT and CROSSING at crossing-0 launches
  read_reg(AddrOrbit, data);
  orbit = data;
  setup_at(zero + OrbitCycles - 2);
  expect_read(AddrOrbit, orbit, "ORBIT in the cycle before a crossing-0 launch");
  setup_at(zero + 2 * OrbitCycles - 1);
  expect_read(AddrOrbit, orbit + 2, "ORBIT in the launch cycle of crossing 0");
  setup_at(zero + 3 * OrbitCycles - 1);
  expect_read(AddrCrossing, 32'h0000_0000, "CROSSING in the launch cycle of crossing 0");

  // Both banks of SEED_THR and one WEIGHT entry loaded, then STATUS in the swap cycle
  write_reg(AddrSeedThr, 32'h111);
  write_reg(BaseWeight + 4 * 21, 32'h1111);
  write_reg(AddrCtrl, 32'h1);
  swap = next_zero(now() + 2);
  setup_at(swap - 1);
  expect_read(AddrStatus, {29'd0, !active, 2'b01},
              "STATUS in the swap cycle: new bank, COMMIT clear, HOLD still low");
  active = !active;
  write_reg(AddrSeedThr, 32'h222);
  write_reg(BaseWeight + 4 * 21, 32'h2222);

  // CTRL in the swap cycle
  write_reg(AddrCtrl, 32'h1);
  expect_read(AddrCtrl, 32'h1, "CTRL.COMMIT while armed");
  swap = next_zero(now() + 2);
  setup_at(swap - 1);
  expect_read(AddrCtrl, 32'h0, "CTRL in the swap cycle: COMMIT clear");
  active = !active;

  // A banked register in the swap cycle reads the new shadow bank, which holds the old orbit's
  // value and not the one just written
  write_reg(AddrSeedThr, 32'h333);
  write_reg(BaseWeight + 4 * 21, 32'h3333);
  write_reg(AddrCtrl, 32'h1);
  expect_read(AddrSeedThr, 32'h333, "SEED_THR in the shadow bank before the swap");
  swap = next_zero(now() + 2);
  setup_at(swap - 1);
  expect_read(AddrSeedThr, 32'h222, "SEED_THR in the swap cycle: the new shadow bank");
  active = !active;

  // A banked LUT entry in the swap cycle, from the new shadow bank
  write_reg(BaseWeight + 4 * 21, 32'h4444);
  write_reg(AddrCtrl, 32'h1);
  swap = next_zero(now() + 2);
  setup_at(swap - 1);
  read_reg(BaseWeight + 4 * 21, lut_value);
  check(lut_log[$].req.bank == shadow_of(!active) && lut_value == 32'h3333, $sformatf(
        "WEIGHT read in the swap cycle: bank select %s, %h, expected %s and 3333",
        lut_log[$].req.bank.name(),
        lut_value,
        shadow_of(
            !active
        ).name()
        ));
  active = !active;

  // A banked write set up in the swap cycle lands in the bank that becomes active and is not
  // held. STATUS.HOLD is high from the cycle after the swap.
  write_reg(AddrCtrl, 32'h1);
  swap = next_zero(now() + 2);
  setup_at(swap);
  write_reg(AddrSeedThr, 32'h255);
  check(last_result.done == swap + 1, "banked write set up in the swap cycle is not held");
  settle();
  check(cfg[!active].seed_thr == 10'h255, "banked write set up in the swap cycle in the new bank");
  active = !active;
  write_reg(AddrCtrl, 32'h1);
  swap = next_zero(now() + 2);
  setup_at(swap);
  expect_read(AddrStatus, {27'd0, 1'b1, 1'b0, !active, 2'b01},
              "STATUS in the cycle after the swap: HOLD high");
  active = !active;
  wait_until(swap + OutLatency + 2);
endtask

// The veto parameters in each bank: field, reserved bits, and a write held after a swap
task automatic test_oot_registers();
  int swap;
  bit active;
  logic [31:0] status;
  cfg_t kept;

  section("OOT_EN, OOT_THR and OOT_FRAC in both banks");
  read_status(status);
  active = status[StatusBank];
  settle();
  kept = cfg[active];

  // Every bit written to the shadow bank, only the field kept
  write_reg(AddrOotEn, 32'hFFFF_FFFF);
  write_reg(AddrOotThr, 32'hFFFF_FFFF);
  write_reg(AddrOotFrac, 32'hFFFF_FFFF);
  expect_read(AddrOotEn, 32'h1, "OOT_EN keeps bit 0");
  expect_read(AddrOotThr, 32'h1_FFFF, "OOT_THR keeps bits 16:0");
  expect_read(AddrOotFrac, 32'h3FF, "OOT_FRAC keeps bits 9:0");
  settle();
  check(
      cfg[!active].oot_en && cfg[!active].oot_thr == 17'h1_FFFF && cfg[!active].oot_frac == 10'h3FF,
      "veto parameters in the shadow bank");
  check(cfg[active] == kept, "veto writes leave the active bank alone");

  // After the swap the other bank is the shadow, and its writes wait for the hold
  write_reg(AddrCtrl, 32'h1);
  swap = next_zero(last_result.done);
  setup_at(swap + 1);
  write_reg(AddrOotThr, 32'hFFFE_0123);
  check(last_result.done >= swap + OutLatency, $sformatf(
        "OOT_THR write after the swap at %0d done at %0d, before the hold ended",
        swap,
        last_result.done
        ));
  write_reg(AddrOotEn, 32'hFFFF_FFFE);
  write_reg(AddrOotFrac, 32'h0000_5955);
  expect_read(AddrOotEn, 32'h0, "OOT_EN of the new shadow bank");
  expect_read(AddrOotThr, 32'h0_0123, "OOT_THR of the new shadow bank");
  expect_read(AddrOotFrac, 32'h155, "OOT_FRAC of the new shadow bank");
  settle();
  check(!cfg[active].oot_en && cfg[active].oot_thr == 17'h0_0123 && cfg[active].oot_frac == 10'h155,
        "veto parameters in the new shadow bank");
  check(
      cfg[!active].oot_en && cfg[!active].oot_thr == 17'h1_FFFF && cfg[!active].oot_frac == 10'h3FF,
      "veto parameters kept in the active bank");
endtask

// The shape parameters in each bank: field, the NARROW_FRAC limit, and a write held after a swap
task automatic test_shape_registers();
  int swap;
  bit active;
  logic [31:0] status;
  shape_cfg_t kept;

  section("TAU_CORE, NARROW_FRAC and TAU_ET_MIN in both banks");
  clear_err();
  read_status(status);
  active = status[StatusBank];
  settle();
  kept = shape_cfg[active];

  // Every bit written to the shadow bank, only the field kept
  write_reg(AddrTauCore, 32'hFFFF_FFFF);
  write_reg(AddrNarrowFrac, 32'hFFFF_FF00);
  write_reg(AddrTauEtMin, 32'hFFFF_FFFF);
  expect_read(AddrTauCore, 32'h3, "TAU_CORE keeps bits 1:0");
  expect_read(AddrNarrowFrac, 32'h100, "NARROW_FRAC keeps bits 8:0");
  expect_read(AddrTauEtMin, 32'h7FFF, "TAU_ET_MIN keeps bits 14:0");
  expect_error(1'b1, AddrNarrowFrac, 32'h0000_0101, 4'hF, "NARROW_FRAC of 257 while synchronized");
  expect_read(AddrNarrowFrac, 32'h100, "refused NARROW_FRAC left the shadow bank alone");
  clear_err();
  settle();
  check(
      shape_cfg[!active].tau_core == 2'h3 && shape_cfg[!active].narrow_frac == 9'h100 &&
        shape_cfg[!active].tau_et_min == 15'h7FFF,
      "shape parameters in the shadow bank");
  check(shape_cfg[active] == kept, "shape writes leave the active bank alone");

  // After the swap the other bank is the shadow, and its writes wait for the hold
  write_reg(AddrCtrl, 32'h1);
  swap = next_zero(last_result.done);
  setup_at(swap + 1);
  write_reg(AddrNarrowFrac, 32'h0000_0081);
  check(last_result.done >= swap + OutLatency, $sformatf(
        "NARROW_FRAC write after the swap at %0d done at %0d, before the hold ended",
        swap,
        last_result.done
        ));
  write_reg(AddrTauCore, 32'hFFFF_FFFC);
  write_reg(AddrTauEtMin, 32'h0001_2345);
  expect_read(AddrTauCore, 32'h0, "TAU_CORE of the new shadow bank");
  expect_read(AddrNarrowFrac, 32'h081, "NARROW_FRAC of the new shadow bank");
  expect_read(AddrTauEtMin, 32'h2345, "TAU_ET_MIN of the new shadow bank");
  settle();
  check(
      shape_cfg[active].tau_core == 2'h0 && shape_cfg[active].narrow_frac == 9'h081 &&
        shape_cfg[active].tau_et_min == 15'h2345,
      "shape parameters in the new shadow bank");
  check(
      shape_cfg[!active].tau_core == 2'h3 && shape_cfg[!active].narrow_frac == 9'h100 &&
        shape_cfg[!active].tau_et_min == 15'h7FFF,
      "shape parameters kept in the active bank");
endtask

task automatic test_synced_luts();
  logic [31:0] status;
  section("LUT access for every window, shadow bank");
  read_status(status);
  test_config_luts(shadow_of(status[StatusBank]));
  test_spy_memory();
  clear_err();
endtask

task automatic test_bc0_check();
  int zero;
  section("bc0 check while synchronized");
  clear_err();
  idle(2 * OrbitCycles);
  expect_read(AddrErr, 0, "bc0 in step with crossing 0 is no error");

  zero = next_zero(now() + 20);
  bc0_pulses.push_back(zero + 5);
  wait_until(zero + 10);
  expect_read(AddrErr, 32'h01, "bc0 off crossing 0 sets ERR.BC0");
  clear_err();

  zero = next_zero(now() + 20);
  bc0_pulses.push_back(zero - 1);
  wait_until(zero + 10);
  expect_read(AddrErr, 32'h01, "bc0 one cycle early sets ERR.BC0");
  clear_err();

  // A missing bc0 is no error
  zero = next_zero(now() + 20);
  bc0_periodic = 1'b0;
  wait_until(zero + 20);
  start_bc0(zero + OrbitCycles, TestOrbitLen);
  wait_until(zero + OrbitCycles + 20);
  expect_read(AddrErr, 0, "crossing 0 without bc0 is no error");
  bc0_pulses.delete();
endtask

// ---------------------------------------------------------------------------------------------
// Snapshot
// ---------------------------------------------------------------------------------------------

task automatic test_snapshot();
  int zero;
  int take;
  int held_at;
  int unsigned ended;
  int unsigned pulses;
  ctx_t zero_ctx;
  logic [31:0] status;
  logic [31:0] data;

  section("snapshot request, hold, skip and release");
  clear_err();

  // Request completing with a crossing-0 launch is taken at the next one
  zero = next_zero(now() + 20);
  setup_at(zero - 1);
  write_reg(AddrMonCtrl, 32'h1);
  check(last_result.done == zero, "SNAP_REQ done with the crossing-0 launch");
  expect_read(AddrMonCtrl, 32'h1, "SNAP_REQ reads 1 while pending");
  read_reg(AddrOrbit, data);
  ended = data;
  take = zero + OrbitCycles;
  held_at = take + OutLatency + 11;
  wait_until(take + 3);
  check(launched(zero, zero_ctx) && !zero_ctx.snap,
        "no snapshot at the launch completing SNAP_REQ");
  check(launched(take, zero_ctx) && zero_ctx.snap, "snapshot taken at the next crossing-0 launch");
  read_status(status);
  check(status[StatusSnapPending] && !status[StatusSnapHeld], "snapshot pending while it freezes");
  expect_error(1'b0, AddrSnapOrbit, 0, 4'h0, "SNAP_ORBIT while freezing");

  // Held OutLatency + 11 cycles after the launch that took it. A read sees the state of its first
  // access cycle, one after its setup.
  setup_at(held_at - 2);
  read_status(status);
  check(!status[StatusSnapHeld], "not held one cycle before OutLatency + 11");
  read_status(status);
  check(status[StatusSnapHeld] && !status[StatusSnapPending], "held after OutLatency + 11");
  expect_read(AddrErr, 32'h14, "ERR.2 when the snapshot is held, ERR.4 from the early read");
  clear_err();
  expect_read(AddrSnapOrbit, ended, "SNAP_ORBIT is the orbit that ended");
  expect_read(AddrSnapSkipped, 0, "SNAP_SKIPPED starts at 0");
  read_reg(AddrSnapCrossings, data);
  read_reg(AddrSnapVtxTime, data);
  check(lut_log[$].req.id == LutMon && lut_log[$].req.index == 8, "SNAP_VTXTIME read forwarded");
  read_reg(AddrSnapVetoed, data);
  check(lut_log[$].req.id == LutMon && lut_log[$].req.index == 9, "SNAP_VETOED read forwarded");
  read_reg(AddrSnapNarrow, data);
  check(lut_log[$].req.id == LutMon && lut_log[$].req.index == 10, "SNAP_NARROW read forwarded");
  read_reg(AddrSnapTau, data);
  check(lut_log[$].req.id == LutMon && lut_log[$].req.index == 11, "SNAP_TAU read forwarded");
  read_reg(AddrSnapNarrowDly, data);
  check(lut_log[$].req.id == LutMon && lut_log[$].req.index == 12, "SNAP_NARROWDLY read forwarded");
  read_reg(20'h30100 + 4 * (8 * 35 + 5), data);
  read_reg(20'h40000 + 4 * (64 * 23 + 63), data);
  read_reg(20'h40000, data);
  check(lut_log[$].req.id == LutHist && lut_log[$].req.index == 0, "HIST read forwarded");

  // Holes of the snapshot window stay unmapped while a snapshot is held
  expect_error(1'b0, 20'h30118, 0, 4'h0, "SNAP_LANEERR error kind 6");
  expect_error(1'b0, 20'h3011C, 0, 4'h0, "SNAP_LANEERR error kind 7");
  expect_error(1'b0, 20'h30580, 0, 4'h0, "SNAP_LANEERR lane 36");
  expect_error(1'b0, 20'h30038, 0, 4'h0, "past SNAP_UPSET");
  expect_error(1'b0, 20'h41800, 0, 4'h0, "HIST ring 24");
  clear_err();

  // Requests while held are ignored; orbits that end are skipped
  write_reg(AddrMonCtrl, 32'h1);
  expect_read(AddrMonCtrl, 0, "SNAP_REQ while held is ignored");
  wait_until(take + 3 * OrbitCycles + 5);
  expect_read(AddrSnapSkipped, 3, "three orbit boundaries skipped while held");
  expect_read(AddrSnapOrbit, ended, "SNAP_ORBIT unchanged while held");

  // A boundary is counted by a read whose first access cycle is its launch
  setup_at(take + 4 * OrbitCycles - 2);
  expect_read(AddrSnapSkipped, 3, "SNAP_SKIPPED in the cycle before the fourth boundary");
  setup_at(take + 5 * OrbitCycles - 1);
  expect_read(AddrSnapSkipped, 5, "SNAP_SKIPPED in the launch cycle of the fifth boundary");

  // Release at once
  pulses = release_pulses;
  write_reg(AddrMonCtrl, 32'h2);
  settle();
  settle();
  check(release_pulses == pulses + 1, "snap_release_o pulse on SNAP_REL");
  expect_error(1'b0, AddrSnapSkipped, 0, 4'h0, "SNAP_SKIPPED after release");
  write_reg(AddrMonCtrl, 32'h2);
  settle();
  settle();
  check(release_pulses == pulses + 1, "no release pulse without a held snapshot");

  // Second snapshot, read in the cycle in which it becomes held, OutLatency + 11 cycles after
  // its launch
  zero = next_zero(now() + 20);
  setup_at(zero - 10);
  write_reg(AddrMonCtrl, 32'h1);
  read_reg(AddrOrbit, data);
  ended = data;
  setup_at(zero + FrameDone - 1);
  expect_read(AddrSnapOrbit, ended, "SNAP_ORBIT read whose first access cycle holds the snapshot");
  read_status(status);
  check(status[StatusSnapHeld], "second snapshot held at OutLatency + 11");

  // Release and request in one write at a crossing-0 launch
  zero = next_zero(now() + 20);
  setup_at(zero - 1);
  write_reg(AddrMonCtrl, 32'h3);
  wait_until(zero + OrbitCycles + 3);
  check(launched(zero, zero_ctx) && !zero_ctx.snap,
        "release and request at a crossing-0 launch: not taken at that launch");
  check(launched(zero + OrbitCycles, zero_ctx) && zero_ctx.snap, "taken at the boundary after");
  wait_until(zero + OrbitCycles + OutLatency + 15);
  write_reg(AddrMonCtrl, 32'h2);
  clear_err();
endtask

// ---------------------------------------------------------------------------------------------
// Spy commands, lanes and interrupts
// ---------------------------------------------------------------------------------------------

// Checks SPY_CTRL, the spy outputs and ERR.5 after a done pulse, then clears ERR
task automatic expect_spy(input logic [31:0] spy_ctrl, input bit arm, input bit play,
                          input string what);
  expect_read(AddrSpyCtrl, spy_ctrl, what);
  check(spy_arm === arm && spy_play === play, $sformatf(
        "%s: spy_arm_o %b and spy_play_o %b, expected %b and %b", what, spy_arm, spy_play, arm, play
        ));
  expect_read(AddrErr, 32'h20, {what, ": ERR.5 at the done pulse"});
  clear_err();
endtask

// Called at the falling edge of a SPY_CTRL write's completion cycle
task automatic expect_spy_pulse(input string what);
  check(!spy_write, {what, ": spy_write_o early"});
  settle();
  check(spy_write, {what, ": spy_write_o in the cycle after the write"});
  settle();
  check(!spy_write, {what, ": spy_write_o longer than one cycle"});
endtask

// A SPY_CTRL write with its pulse, and the commands it gives to the spy
task automatic write_spy(input logic [31:0] data, input string what);
  write_reg(AddrSpyCtrl, data);
  expect_spy_pulse(what);
  check(spy_arm === data[0] && spy_play === data[1], $sformatf(
        "%s: spy_arm_o %b and spy_play_o %b after writing %h", what, spy_arm, spy_play, data));
endtask

// A SPY_CTRL write that completes in the cycle of the done pulse of a run
task automatic write_spy_at_done(input bit play, input logic [31:0] data);
  int done_cycle;
  spy_start(play);
  idle(4);
  done_cycle = now() + 3;
  setup_at(done_cycle - 1);
  fork
    write_reg(AddrSpyCtrl, data);
    begin
      @(negedge clk);
      spy_finish();
    end
  join
  check(last_result.done == done_cycle, "SPY_CTRL write completes with spy_done");
  expect_spy_pulse("SPY_CTRL write with spy_done");
endtask

task automatic test_spy_and_lanes();
  int done_cycle;
  int unsigned pulses;
  section("spy commands, lane sticky bits and interrupts");
  clear_err();

  write_spy(32'h1, "ARM");
  expect_read(AddrSpyCtrl, 32'h1, "ARM set");
  spy_run(1'b0, 5);
  expect_spy(0, 1'b0, 1'b0, "ARM cleared when done");

  write_spy(32'h2, "PLAY");
  write_spy(32'h0, "PLAY written with 0");

  // A run with no command still sets ERR.5
  spy_run(1'b1, 3);
  expect_spy(0, 1'b0, 1'b0, "playback done with no command");

  // PLAY written during a capture waits for it, and only the playback's own done clears it
  write_spy(32'h1, "ARM");
  spy_start(1'b0);
  idle(3);
  write_spy(32'h2, "PLAY during a capture");
  idle(3);
  spy_finish();
  expect_spy(32'h2, 1'b0, 1'b1, "PLAY written during a capture stays at its done");
  spy_run(1'b1, 6);
  expect_spy(0, 1'b0, 1'b0, "PLAY cleared at the playback's done");

  // The spy holds the lanes after a playback until it sees a write pulse, so nothing but a
  // SPY_CTRL write may give one
  pulses = spy_write_pulses;
  idle(20);
  check(!spy_play && spy_write_pulses == pulses, "no write pulse after a playback until written");
  write_spy(32'h0, "write of 0 after a playback");

  // PLAY written with 1 after a playback comes with its pulse, so a new playback can start
  write_spy(32'h2, "PLAY");
  spy_run(1'b1, 4);
  expect_spy(0, 1'b0, 1'b0, "PLAY cleared at the playback's done");
  write_spy(32'h2, "PLAY written again after a playback");
  spy_run(1'b1, 5);
  expect_spy(0, 1'b0, 1'b0, "PLAY cleared at the second playback's done");

  // ARM written after a playback
  write_spy(32'h1, "ARM after a playback");
  spy_run(1'b0, 4);
  expect_spy(0, 1'b0, 1'b0, "ARM cleared at the capture's done");

  // ARM written during a playback outlasts its done
  write_spy(32'h2, "PLAY");
  spy_start(1'b1);
  idle(3);
  write_spy(32'h1, "ARM during a playback");
  idle(3);
  spy_finish();
  expect_spy(32'h1, 1'b1, 1'b0, "ARM written during a playback stays at its done");
  spy_run(1'b0, 6);
  expect_spy(0, 1'b0, 1'b0, "ARM cleared at the capture's done");

  // A SPY_CTRL write completing with spy_done wins for both bits
  write_spy(32'h1, "ARM");
  write_spy_at_done(1'b0, 32'h1);
  expect_spy(32'h1, 1'b1, 1'b0, "ARM written at the capture's done");
  write_spy_at_done(1'b0, 32'h2);
  expect_spy(32'h2, 1'b0, 1'b1, "PLAY written at the capture's done");
  write_spy_at_done(1'b1, 32'h2);
  expect_spy(32'h2, 1'b0, 1'b1, "PLAY written at the playback's done");
  write_spy_at_done(1'b1, 32'h0);
  expect_spy(0, 1'b0, 1'b0, "PLAY written with 0 at the playback's done");
  write_spy(32'h2, "PLAY");
  write_spy_at_done(1'b1, 32'h1);
  expect_spy(32'h1, 1'b1, 1'b0, "ARM written at the playback's done");
  spy_run(1'b0, 3);
  expect_spy(0, 1'b0, 1'b0, "ARM cleared at the capture's done");

  // Lane sticky bits
  for (int i = 0; i < 4; i++) begin
    logic [NumLanes-1:0] sticky;
    sticky = NumLanes'({$urandom(), $urandom()});
    drv.lane_sticky = sticky;
    expect_read(AddrSticky0, sticky[31:0], "LANE_STICKY0");
    expect_read(AddrSticky1, 32'(sticky[35:32]), "LANE_STICKY1");
  end

  // An event wins over a W1C of its bit in the same cycle
  clear_err();
  done_cycle = now() + 3;
  setup_at(done_cycle - 1);
  fork
    write_reg(AddrErr, 32'hFF);
    begin
      @(negedge clk);
      drv.lane_bad = 1'b1;
      @(negedge clk);
      drv.lane_bad = 1'b0;
    end
  join
  check(last_result.done == done_cycle, "W1C completes with a lane error");
  expect_read(AddrErr, 32'h02, "lane error in the cycle of its clear stays set");

  // Every ERR bit through IRQ_EN
  clear_err();
  write_reg(AddrIrqEn, 32'hFF);
  drv.lane_bad = 1'b1;
  @(negedge clk);
  drv.lane_bad = 1'b0;
  settle();
  settle();
  check(irq, "irq_o on a lane error");
  write_reg(AddrIrqEn, 32'hFD);
  settle();
  check(!irq, "irq_o masked by IRQ_EN");
  write_reg(AddrIrqEn, 0);
  clear_err();
endtask

// ---------------------------------------------------------------------------------------------
// Resync
// ---------------------------------------------------------------------------------------------

// Waits for the sync after a resync whose last launch was `last` and last crossing 0 `zero`
// With `after` clear, a banked write is accepted in the cycle of the synchronizing bc0 and goes
// to both banks. With it set, an ORBIT_LEN write completes in that cycle and must not take
// effect, and a banked write accepted one cycle later goes to the new shadow bank only.
task automatic resync_and_sync(input int last, input int zero, input int orbit_len, input bit after,
                               input logic [31:0] expected_err);
  int allowed;
  ctx_t sync_ctx;
  logic [31:0] data;
  logic [31:0] status;
  logic [CellEW-1:0] e_min;

  allowed = last + FrameDone;
  if (zero + SyncGap > allowed) allowed = zero + SyncGap;

  // Pulses while waiting are ignored, also one cycle before the block may sync
  bc0_pulses.push_back(last + 30);
  bc0_pulses.push_back(allowed - 1);
  bc0_pulses.push_back(allowed);
  wait_until(allowed - 6);
  expect_read(AddrCtrl, {30'd0, 1'b1, m_commit}, "RESYNC reads 1 while waiting");
  check(launches_after(last) == 0, "no launch while waiting");

  e_min = CellEW'(12'hA50 + 32'(after));
  if (after) begin
    setup_at(allowed - 1);
    write_reg(AddrOrbitLen, orbit_len + 8);
  end else begin
    setup_at(allowed);
  end
  write_reg(AddrEMin, 32'(e_min));
  check(last_result.setup == allowed + 32'(after), "banked write accepted around the sync");
  read_status(status);
  settle();
  if (!after) begin
    check(cfg[0].e_min == e_min && cfg[1].e_min == e_min,
          "banked write accepted with the synchronizing bc0 goes to both banks");
  end else begin
    check(cfg[!status[StatusBank]].e_min == e_min && cfg[status[StatusBank]].e_min != e_min,
          "banked write accepted after the synchronizing bc0 goes to the shadow bank only");
  end

  wait_until(allowed + 3);
  check(launches_after(last) == 1 && launched(allowed, sync_ctx
        ) && sync_ctx.first && sync_ctx.xing == 0, $sformatf(
        "new crossing 0 from the first bc0 allowed, at %0d", allowed));
  expect_read(AddrOrbitLenActive, orbit_len,
              "ORBIT_LEN as it stood before the sync cycle takes effect");
  write_reg(AddrOrbitLen, orbit_len);
  expect_read(AddrErr, expected_err, "bc0 while waiting is no error");
  clear_err();
  read_reg(AddrCtrl, data);
  check(data[1] == 1'b0, "RESYNC clear once synchronized");
  start_bc0(allowed + 11 * orbit_len, orbit_len);
  bc0_pulses.delete();
endtask

task automatic test_resync();
  int zero;
  int last;
  logic [31:0] status;
  logic [31:0] data;
  ctx_t last_ctx;
  int unsigned orbit_before;
  bit active;

  section("resync: stop, drain, the 352-cycle rule and a new crossing 0");
  clear_err();
  write_reg(AddrOrbitLen, ResyncOrbitLen);
  expect_read(AddrOrbitLenActive, TestOrbitLen, "new ORBIT_LEN waits for a resync");

  // RESYNC completing with a crossing-0 launch, so the 352-cycle rule decides
  zero = next_zero(now() + 20);
  setup_at(zero - 1);
  write_reg(AddrCtrl, 32'h2);
  check(last_result.done == zero, "RESYNC done with a launch");
  bc0_periodic = 1'b0;
  read_reg(AddrOrbit, data);
  orbit_before = data;
  read_status(status);
  check(!status[StatusSync] && status[StatusResync] && status[StatusHold],
        "STATUS after RESYNC: not synchronized, waiting, holding");
  active = status[StatusBank];

  // Banked write during the drain waits for the last frame, then goes to both banks
  write_reg(AddrSeedThr, 32'h1C3);
  check(last_result.done == zero + FrameDone, $sformatf(
        "banked write held until the last frame is out (done at %0d)", last_result.done));
  settle();
  check(cfg[0].seed_thr == 10'h1C3 && cfg[1].seed_thr == 10'h1C3,
        "write after the drain goes to both banks");
  write_reg(AddrCtrl, 32'h1);
  resync_and_sync(zero, zero, ResyncOrbitLen, 1'b1, 32'h08);
  check(launched(zero, last_ctx) && last_ctx.first, "the launch completing RESYNC still happens");
  expect_read(AddrOrbit, orbit_before + 1, "orbit number goes on");
  read_status(status);
  check(status[StatusSync] && status[StatusBank] == !active && !status[StatusCommit],
        "commit armed during the wait flips at the new crossing 0");

  // RESYNC late in an orbit with a commit armed, so the drain decides. A bc0 in the cycle the
  // RESYNC completes is still checked.
  active = !active;
  zero   = next_zero(now() + 20);
  wait_until(zero + 5);
  write_reg(AddrCtrl, 32'h1);
  last = zero + 11 * 30;
  bc0_pulses.push_back(last);
  setup_at(last - 1);
  write_reg(AddrCtrl, 32'h2);
  bc0_periodic = 1'b0;
  write_reg(AddrCtrl, 32'h2);
  resync_and_sync(last, zero, ResyncOrbitLen, 1'b0, 32'h09);
  check(launched(last, last_ctx) && last_ctx.xing == 30, "crossing 30 launched with the RESYNC");
  read_status(status);
  check(status[StatusBank] == !active, "commit survives the resync and flips at crossing 0");
endtask

// Stops launches with a RESYNC completing at the launch of crossing `xing` after the next
// crossing 0, and returns that launch, the crossing 0 before it and the first cycle a bc0 syncs
task automatic stop_at(input int xing, output int last, output int zero, output int allowed);
  zero = next_zero(now() + 20);
  last = zero + 11 * xing;
  setup_at(last - 1);
  write_reg(AddrCtrl, 32'h2);
  bc0_periodic = 1'b0;
  allowed = last + FrameDone;
  if (zero + SyncGap > allowed) allowed = zero + SyncGap;
  bc0_pulses.push_back(allowed);
endtask

task automatic test_sync_corners();
  int zero;
  int last;
  int allowed;
  int unsigned skipped;
  int unsigned orbit_before;
  logic [31:0] status;
  logic [31:0] data;
  ctx_t sync_ctx;
  bit active;

  section("snapshot, COMMIT and status around a synchronizing bc0");
  clear_err();

  // A held snapshot counts the synchronizing launch as a skipped boundary
  write_reg(AddrMonCtrl, 32'h1);
  zero = next_zero(now() + 2);
  wait_until(zero + FrameDone + 2);
  read_status(status);
  active = status[StatusBank];
  stop_at(5, last, zero, allowed);
  read_reg(AddrSnapSkipped, data);
  skipped = data;

  // COMMIT completing in the sync cycle is armed for the next crossing-0 launch
  setup_at(allowed - 1);
  write_reg(AddrCtrl, 32'h1);
  read_reg(AddrSnapSkipped, data);
  check(last_result.setup == allowed + 1 && data == skipped + 1,
        "SNAP_SKIPPED counts the synchronizing launch");
  wait_until(allowed + 3);
  check(launched(allowed, sync_ctx) && sync_ctx.first && sync_ctx.bank == active,
        "COMMIT completing with the synchronizing bc0 does not flip at it");
  start_bc0(allowed + 11 * ResyncOrbitLen, ResyncOrbitLen);
  wait_until(allowed + 11 * ResyncOrbitLen + 3);
  check(launched(allowed + 11 * ResyncOrbitLen, sync_ctx) && sync_ctx.bank == !active,
        "that COMMIT flips at the crossing-0 launch after");
  write_reg(AddrMonCtrl, 32'h2);

  // A request during the wait is taken at the synchronizing launch
  stop_at(3, last, zero, allowed);
  read_reg(AddrOrbit, data);
  orbit_before = data;
  write_reg(AddrMonCtrl, 32'h1);
  setup_at(allowed);
  read_reg(AddrCrossing, data);
  check(data == 32'h0001_0000, $sformatf(
        "CROSSING %h in the cycle after the synchronizing bc0", data));
  wait_until(allowed + 3);
  check(launched(allowed, sync_ctx) && sync_ctx.snap, "snapshot taken at the synchronizing launch");
  setup_at(allowed + FrameDone - 2);
  read_status(status);
  check(!status[StatusSnapHeld], "not held before OutLatency + 11");
  read_status(status);
  check(status[StatusSnapHeld], "held OutLatency + 11 after the synchronizing launch");
  expect_read(AddrSnapOrbit, orbit_before, "SNAP_ORBIT is the orbit cut by the resync");
  write_reg(AddrMonCtrl, 32'h2);
  start_bc0(allowed + 11 * ResyncOrbitLen, ResyncOrbitLen);

  // A request completing in the sync cycle waits for the next crossing-0 launch
  stop_at(7, last, zero, allowed);
  setup_at(allowed - 1);
  write_reg(AddrMonCtrl, 32'h1);
  start_bc0(allowed + 11 * ResyncOrbitLen, ResyncOrbitLen);
  wait_until(allowed + 11 * ResyncOrbitLen + 3);
  check(launched(allowed, sync_ctx) && !sync_ctx.snap,
        "SNAP_REQ completing with the synchronizing bc0 is not taken at it");
  check(launched(allowed + 11 * ResyncOrbitLen, sync_ctx) && sync_ctx.snap,
        "that SNAP_REQ is taken at the crossing-0 launch after");
  wait_until(allowed + 11 * ResyncOrbitLen + FrameDone + 2);
  write_reg(AddrMonCtrl, 32'h2);

  // A COMMIT completing in the sync cycle re-arms after the armed one flips there
  read_status(status);
  active = status[StatusBank];
  stop_at(4, last, zero, allowed);
  write_reg(AddrCtrl, 32'h1);
  setup_at(allowed - 1);
  write_reg(AddrCtrl, 32'h1);
  start_bc0(allowed + 11 * ResyncOrbitLen, ResyncOrbitLen);
  wait_until(allowed + 3);
  check(launched(allowed, sync_ctx) && sync_ctx.bank == !active,
        "armed COMMIT flips at the synchronizing launch");
  read_status(status);
  check(status[StatusCommit], "COMMIT completing in the sync cycle stays armed");
  wait_until(allowed + 11 * ResyncOrbitLen + 3);
  check(launched(allowed + 11 * ResyncOrbitLen, sync_ctx) && sync_ctx.bank == active,
        "and flips at the crossing-0 launch after");

  // A RESYNC completing in the sync cycle lets that crossing 0 go and no later one
  stop_at(6, last, zero, allowed);
  setup_at(allowed - 1);
  write_reg(AddrCtrl, 32'h2);
  wait_until(allowed + 40);
  check(launched(allowed, sync_ctx) && sync_ctx.first && launches_after(allowed) == 0,
        "RESYNC in the sync cycle: crossing 0 launched, nothing after");
  read_status(status);
  check(!status[StatusSync] && status[StatusResync], "waiting again after that RESYNC");
  write_reg(AddrSeedThr, 32'h0A5);
  check(last_result.done == allowed + FrameDone, $sformatf(
        "write held until the frame of that crossing 0 is out (done at %0d)", last_result.done));
  last = allowed;
  allowed = last + SyncGap;
  if (last + FrameDone > allowed) allowed = last + FrameDone;
  bc0_pulses.push_back(allowed);
  wait_until(allowed + 3);
  check(launched(allowed, sync_ctx) && sync_ctx.first, "synchronized after the second wait");
  start_bc0(allowed + 11 * ResyncOrbitLen, ResyncOrbitLen);
  bc0_pulses.delete();
  clear_err();
endtask

// ---------------------------------------------------------------------------------------------
// Calibration servo
// ---------------------------------------------------------------------------------------------

int unsigned en_set_pulses = 0;
always @(negedge clk) if (rst_n && servo_en_set) en_set_pulses++;

task automatic test_servo_registers();
  servo_view_t view;
  int unsigned pulses;

  section("servo control, status, counts and ERR.6");
  clear_err();

  // EN alone is kept, and every write with EN set pulses en_set, also when EN is already set
  pulses = en_set_pulses;
  write_reg(AddrServoCtrl, 32'hFFFF_FFFF);
  expect_read(AddrServoCtrl, 32'h1, "SERVO_CTRL keeps bit 0");
  settle();
  check(servo_en && en_set_pulses == pulses + 1, "EN set with one pulse");
  write_reg(AddrServoCtrl, 32'h1);
  settle();
  settle();
  check(servo_en && en_set_pulses == pulses + 2, "EN written with 1 again pulses again");
  write_reg(AddrServoCtrl, 32'hFFFF_FFFE);
  expect_read(AddrServoCtrl, 0, "SERVO_CTRL cleared");
  settle();
  check(!servo_en && en_set_pulses == pulses + 2, "EN written with 0 gives no pulse");

  // Status fields at their places in SERVO_STATUS, SERVO_MOVES and SERVO_SKIPS
  view = '0;
  view.owned = 1'b1;
  view.frozen = 1'b1;
  view.phase = ServoWaiting;
  view.orbit = 4'hA;
  view.pass_busy = 1'b1;
  view.steps = 32'hDEAD_BEEF;
  view.up = 13'h1ABC;
  view.down = 13'h0123;
  view.low = 13'h1FFF;
  view.clamped = 13'h0001;
  drv.servo_view = view;
  expect_read(AddrServoStatus, 32'h0000_0A45, "SERVO_STATUS owned, frozen, waiting, orbit 10");
  expect_read(AddrServoSteps, 32'hDEAD_BEEF, "SERVO_STEPS");
  expect_read(AddrServoMoves, 32'h0123_1ABC, "SERVO_MOVES up and down");
  expect_read(AddrServoSkips, 32'h0001_1FFF, "SERVO_SKIPS below minimum and clamped");
  view = '0;
  view.obank = 1'b1;
  view.release_run = 1'b1;
  view.phase = ServoAbandoned;
  view.orbit = 4'hF;
  view.down = 13'h1FFF;
  view.clamped = 13'h1000;
  drv.servo_view = view;
  expect_read(AddrServoStatus, 32'h0000_0F5A, "SERVO_STATUS obank, release, abandoned, orbit 15");
  expect_read(AddrServoMoves, 32'h1FFF_0000, "SERVO_MOVES down only");
  expect_read(AddrServoSkips, 32'h1000_0000, "SERVO_SKIPS clamped only");
  drv.servo_view = '0;
  expect_read(AddrErr, 0, "no error from the servo registers");

  // A step done sets ERR.6, which raises irq_o through IRQ_EN.6 only
  drv.servo_step_done = 1'b1;
  @(negedge clk);
  drv.servo_step_done = 1'b0;
  expect_read(AddrErr, 32'h40, "ERR.6 after a servo step");
  write_reg(AddrIrqEn, 32'h3F);
  settle();
  check(!irq, "irq_o low with IRQ_EN.6 clear");
  write_reg(AddrIrqEn, 32'h40);
  settle();
  check(irq, "irq_o from ERR.6");
  write_reg(AddrErr, 32'h40);
  expect_read(AddrErr, 0, "ERR.6 cleared");
  settle();
  check(!irq, "irq_o low after the clear");

  // A step done in the cycle of the clear wins
  fork
    write_reg(AddrErr, 32'h40);
    begin
      @(negedge clk);
      drv.servo_step_done = 1'b1;
      @(negedge clk);
      drv.servo_step_done = 1'b0;
    end
  join
  check(last_result.done == last_result.setup + 1, "ERR clear completes in its first access cycle");
  expect_read(AddrErr, 32'h40, "ERR.6 set in the cycle of its clear stays set");
  write_reg(AddrIrqEn, 0);
  clear_err();
endtask

task automatic test_servo_parameters();
  section("banked servo parameters");
  clear_err();

  // Only the field is kept
  write_reg(AddrServoOrbits, 32'hFFFF_FFF0);
  expect_read(AddrServoOrbits, 16, "SERVO_ORBITS of 16 with reserved bits");
  write_reg(AddrServoWin, 32'hFFFF_F001);
  expect_read(AddrServoWin, 1, "SERVO_WIN of 1 with reserved bits");
  write_reg(AddrServoEMin, 32'hFFFF_FFFF);
  expect_read(AddrServoEMin, 32'hFFF, "SERVO_EMIN keeps bits 11:0");
  write_reg(AddrServoStep, 32'h0000_01FF);
  expect_read(AddrServoStep, 32'hFF, "SERVO_STEP keeps bits 7:0");
  write_reg(AddrServoDead, 32'h0000_01FF);
  expect_read(AddrServoDead, 32'hFF, "SERVO_DEAD keeps bits 7:0");
  write_reg(AddrServoMin, 32'hFFFF_FFFF);
  expect_read(AddrServoMin, 32'h1FFF, "SERVO_MIN keeps bits 12:0");
  settle();
  check(
      servo_cfg[0].orbits == 16 && servo_cfg[1].orbits == 16 && servo_cfg[0].win == 1 &&
        servo_cfg[1].emin == 12'hFFF && servo_cfg[0].step == 8'hFF && servo_cfg[1].dead == 8'hFF &&
        servo_cfg[0].min_count == 13'h1FFF && servo_cfg[1].min_count == 13'h1FFF,
      "servo parameters written to both banks before synchronization");

  // Zero is allowed where the range starts at 0
  write_reg(AddrServoEMin, 0);
  write_reg(AddrServoDead, 0);
  write_reg(AddrServoMin, 0);
  write_reg(AddrServoOrbits, 1);
  expect_read(AddrErr, 0, "SERVO_EMIN, SERVO_DEAD and SERVO_MIN of 0, SERVO_ORBITS of 1");

  // Values out of range, judged on the field
  expect_error(1'b1, AddrServoOrbits, 0, 4'hF, "SERVO_ORBITS of 0");
  expect_error(1'b1, AddrServoOrbits, 17, 4'hF, "SERVO_ORBITS of 17");
  expect_error(1'b1, AddrServoOrbits, 31, 4'hF, "SERVO_ORBITS of 31");
  expect_error(1'b1, AddrServoOrbits, 32'h0000_0020, 4'hF, "SERVO_ORBITS of 0 with reserved bits");
  expect_error(1'b1, AddrServoWin, 0, 4'hF, "SERVO_WIN of 0");
  expect_error(1'b1, AddrServoWin, 32'h0000_1000, 4'hF, "SERVO_WIN of 0 with reserved bits");
  expect_error(1'b1, AddrServoStep, 0, 4'hF, "SERVO_STEP of 0");
  expect_error(1'b1, AddrServoStep, 32'h0000_0100, 4'hF, "SERVO_STEP of 0 with reserved bits");
  expect_error(1'b1, AddrServoMin, 32'h1FFF, 4'h7, "SERVO_MIN with strobes 0111");
  expect_read(AddrServoOrbits, 1, "refused SERVO_ORBITS had no effect");
  expect_read(AddrServoWin, 1, "refused SERVO_WIN had no effect");
  expect_read(AddrServoStep, 32'hFF, "refused SERVO_STEP had no effect");
  expect_read(AddrServoMin, 0, "refused SERVO_MIN had no effect");
  expect_read(AddrErr, 32'h10, "ERR.4 after the refused servo parameters");

  // Back to the reset values
  write_reg(AddrServoWin, 64);
  write_reg(AddrServoStep, 1);
  write_reg(AddrServoDead, 0);
  write_reg(AddrServoMin, 1);
  write_reg(AddrServoEMin, 0);
  clear_err();
endtask

// Offset accesses while the servo owns the table, checked in the first access cycle
task automatic test_servo_ownership();
  logic [31:0] data;
  bit error;
  bit aborted;
  int log_size;

  section("offset table owned by the servo");
  clear_err();
  write_reg(BaseOffset + 4 * 77, 32'h0000_1234);
  drv.servo_view = '0;
  drv.servo_view.owned = 1'b1;
  drv.servo_view.obank = 1'b1;

  // Writes are refused at once and reach no unit, in either bank
  log_size = lut_log.size();
  expect_error(1'b1, BaseOffset + 4 * 77, 32'h0000_5678, 4'hF, "offset write while owned");
  check(last_result.done == last_result.setup + 1, "refused offset write ends in its first cycle");
  expect_error(1'b1, BaseOffset + 4 * 4607, 32'h1, 4'hF, "last offset entry written while owned");
  check(lut_log.size() == log_size, "no LUT request for a refused offset write");

  // Reads outside a pass come from the active offset bank
  read_reg(BaseOffset + 4 * 77, data);
  check(
      !last_result.error && lut_log[$].req.id == LutOffset && lut_log[$].req.index == 77 &&
            lut_log[$].req.bank == BankSel1 && data == 32'h1234,
      "offset read while owned from offset bank 1");
  drv.servo_view.obank = 1'b0;
  read_reg(BaseOffset + 4 * 4607, data);
  check(!last_result.error && lut_log[$].req.bank == BankSel0,
        "offset read while owned from offset bank 0");

  // Reads during a pass are refused, other tables are not affected
  drv.servo_view.pass_busy = 1'b1;
  log_size = lut_log.size();
  expect_error(1'b0, BaseOffset + 4 * 77, 0, 4'h0, "offset read during a pass");
  check(last_result.done == last_result.setup + 2, "refused offset read takes one wait state");
  check(lut_log.size() == log_size, "no LUT request for a refused offset read");
  lut_write_read(BaseWeight, LutWeight, 5, 32'h0000_ABCD, BankSelBoth);
  expect_read(AddrErr, 32'h10, "ERR.4 from the refused offset accesses");
  clear_err();

  // Ownership that ends after the setup phase does not refuse, ownership from the first access
  // cycle does
  fork
    apb(1'b1, BaseOffset + 4 * 9, 32'h0000_0009, 4'hF, data, error, aborted);
    begin
      @(negedge clk);
      drv.servo_view = '0;
    end
  join
  check(!error && lut_log[$].req.write && lut_log[$].req.index == 9,
        "offset write with ownership ended by its first access cycle");
  fork
    apb(1'b1, BaseOffset + 4 * 10, 32'h0000_0010, 4'hF, data, error, aborted);
    begin
      @(negedge clk);
      drv.servo_view.owned = 1'b1;
    end
  join
  check(error && last_result.done == last_result.setup + 1,
        "offset write owned from its first access cycle ends there with PSLVERR");
  drv.servo_view.owned = 1'b0;
  fork
    apb(1'b0, BaseOffset + 4 * 11, 32'h0, 4'h0, data, error, aborted);
    begin
      @(negedge clk);
      drv.servo_view.owned = 1'b1;
      drv.servo_view.pass_busy = 1'b1;
      @(negedge clk);
      drv.servo_view = '0;
    end
  join
  check(error && data == 0, "offset read with a pass from its first access cycle");
  drv.servo_view = '0;
  expect_read(AddrErr, 32'h10, "ERR.4 from the refused offset accesses");
  clear_err();
endtask

// A give-back that changes the offset bank holds banked writes like a swap, and also those set up
// in its own launch cycle
task automatic test_servo_giveback();
  int zero;
  int hold_end;
  logic [31:0] status;
  bit active;
  logic [31:0] data;
  bit error;
  bit aborted;

  section("give-back: write hold and offset writes around it");
  clear_err();
  read_status(status);
  active = status[StatusBank];

  // An offset write whose first access cycle is the give-back launch is still refused, and a
  // banked write set up in the cycle after it is held
  zero = next_zero(now() + 20);
  giveback_cycle = zero;
  hold_end = zero - 11 + FrameDone;
  drv.servo_view = '0;
  drv.servo_view.owned = 1'b1;
  drv.servo_view.obank = !active;
  setup_at(zero - 1);
  fork
    apb(1'b1, BaseOffset + 4 * 21, 32'h0000_0021, 4'hF, data, error, aborted);
    begin
      wait_until(zero);
      drv.servo_view = '0;
    end
  join
  check(error && last_result.done == zero, "offset write in the give-back launch cycle refused");
  write_reg(AddrSeedThr, 32'h111);
  check(last_result.setup == zero + 1 && last_result.done == hold_end, $sformatf(
        "banked write after the give-back held until %0d, done at %0d", hold_end, last_result.done
        ));
  read_status(status);
  check(!status[StatusHold] && status[StatusBank] == active,
        "hold over and the bank kept after the give-back");
  giveback_cycle = Never;
  clear_err();

  // A banked write set up in the give-back launch cycle is held
  zero = next_zero(now() + 20);
  giveback_cycle = zero;
  hold_end = zero - 11 + FrameDone;
  setup_at(zero);
  write_reg(AddrSeedThr, 32'h222);
  check(
      last_result.done == hold_end, $sformatf(
      "banked write set up with the give-back done at %0d, expected %0d", last_result.done, hold_end
      ));
  settle();
  check(cfg[!active].seed_thr == 10'h222, "held write lands in the shadow bank");

  // One set up the cycle before is not
  zero = next_zero(now() + 20);
  giveback_cycle = zero;
  setup_at(zero - 1);
  write_reg(AddrSeedThr, 32'h333);
  check(last_result.done == zero, "banked write set up before the give-back is not held");
  read_status(status);
  check(status[StatusHold], "STATUS.HOLD after the give-back");
  wait_until(zero - 11 + FrameDone + 2);

  // An offset LUT write set up with the give-back waits for the hold, then goes to the shadow bank
  zero = next_zero(now() + 20);
  giveback_cycle = zero;
  hold_end = zero - 11 + FrameDone;
  setup_at(zero);
  write_reg(BaseOffset + 4 * 22, 32'h0000_0022);
  check(
      !last_result.error && lut_log[$].req.id == LutOffset && lut_log[$].cycle > hold_end &&
            lut_log[$].req.bank == shadow_of(
      active),
      "offset write set up with the give-back requested after the hold, in the shadow bank");

  // Without the give-back signal the same launch holds nothing
  zero = next_zero(now() + 20);
  giveback_cycle = Never;
  setup_at(zero);
  write_reg(AddrSeedThr, 32'h044);
  check(last_result.done == zero + 1, "banked write with a plain crossing-0 launch is not held");
  clear_err();
endtask

// A copy pass of the servo while the block waits after a resync keeps it from synchronizing
task automatic test_servo_busy();
  int   zero;
  int   last;
  int   allowed;
  int   sync_at;
  ctx_t sync_ctx;

  section("no synchronization while an unsynchronized copy pass runs");
  clear_err();
  stop_at(4, last, zero, allowed);

  // The pass starts in the cycle in which the timer would take the allowed bc0, and wins
  busy_from  = allowed + 1;
  busy_until = allowed + 40;
  bc0_pulses.push_back(allowed + 20);
  bc0_pulses.push_back(allowed + 39);
  sync_at = allowed + 40;
  bc0_pulses.push_back(sync_at);
  wait_until(sync_at + 3);
  check(!launched(allowed, sync_ctx) && !launched(allowed + 20, sync_ctx) && !launched(
        allowed + 39, sync_ctx), "bc0 ignored while the copy pass runs");
  check(launched(sync_at, sync_ctx) && sync_ctx.first && launches_after(last) == 1,
        "first bc0 after the copy pass synchronizes");
  expect_read(AddrErr, 32'h08, "a bc0 during the copy pass is no error");
  start_bc0(sync_at + 11 * ResyncOrbitLen, ResyncOrbitLen);
  bc0_pulses.delete();
  busy_from  = Never;
  busy_until = Never;
  clear_err();
endtask

// ---------------------------------------------------------------------------------------------
// LUT refusals and a bus that does not answer
// ---------------------------------------------------------------------------------------------

task automatic test_lut_refusals();
  int setup;
  section("LUT refusal and timeout");
  clear_err();
  rsp_refuse = 1'b1;
  expect_error(1'b0, 20'h18000, 0, 4'h0, "LUT read refused by its unit");
  expect_error(1'b1, 20'h24800, 32'h1, 4'hF, "LUT write refused by its unit");
  rsp_refuse = 1'b0;
  expect_read(AddrErr, 32'h10, "ERR.4 on a refused LUT access");

  rsp_silent = 1'b1;
  setup = now() + 1;
  expect_error(1'b0, BaseWeight, 0, 4'h0, "LUT read that no unit answers");
  check(last_result.setup == setup && last_result.done == setup + 2 + LutTimeout,
        "unanswered LUT access ends after the timeout");
  rsp_silent = 1'b0;
  clear_err();
endtask

// ---------------------------------------------------------------------------------------------
// Upset protection
// ---------------------------------------------------------------------------------------------

function automatic upset_report_t report(input int corrected, input int uncorrectable,
                                         input bit found, input upset_mem_e memory, input int copy,
                                         input int addr);
  upset_report_t r;
  r.corrected = UpsetCountW'(corrected);
  r.uncorrectable = UpsetCountW'(uncorrectable);
  r.found = found;
  r.memory = memory;
  r.copy = UpsetCopyW'(copy);
  r.addr = UpsetAddrW'(addr);
  return r;
endfunction

// Drives the reports and copy errors of one cycle at the port, the next one
task automatic send_reports(input upset_report_t reports[UpsetSources],
                            input logic [TmrUnits-1:0] errors);
  for (int unit = 0; unit < UpsetSources; unit++) drv.upset[unit] = reports[unit];
  drv.tmr_err = errors;
  @(negedge clk);
  drv.upset   = '0;
  drv.tmr_err = '0;
endtask

task automatic settle_reports();
  idle(ReportSettle);
endtask

task automatic test_upset_registers();
  upset_report_t none[UpsetSources];
  upset_report_t reports[UpsetSources];
  int done_cycle;

  section("upset registers");
  none = '{default: '0};
  expect_read(AddrUpsetCtrl, 0, "UPSET_CTRL after reset");
  expect_read(AddrUpsetCorr, 0, "UPSET_CORR after reset");
  expect_read(AddrUpsetUncorr, 0, "UPSET_UNCORR after reset");
  expect_read(AddrUpsetLoc, 0, "UPSET_LOC after reset");
  expect_read(AddrUpsetVote, 0, "UPSET_VOTE after reset");

  // EN alone is kept, and drives upset_en_o from the cycle after the write
  write_reg(AddrUpsetCtrl, 32'hFFFF_FFFF);
  check(!last_result.error, "UPSET_CTRL write accepted");
  expect_read(AddrUpsetCtrl, 1, "UPSET_CTRL keeps bit 0");
  check(upset_en, "upset_en_o follows UPSET_CTRL.EN");
  write_reg(AddrUpsetCtrl, 0);
  settle();
  check(!upset_en, "upset_en_o cleared with UPSET_CTRL.EN");

  // Counts of every unit are added, and each count clears alone on a write of any value
  reports = '{
      report(3, 1, 0, MemOffset, 0, 0),
      report(5, 2, 0, MemOffset, 0, 0),
      report(0, 3, 0, MemOffset, 0, 0),
      report(127, 4, 0, MemOffset, 0, 0)
  };
  send_reports(reports, '0);
  send_reports(reports, '0);
  settle_reports();
  expect_read(AddrUpsetCorr, 270, "UPSET_CORR adds the corrected words of every unit");
  expect_read(AddrUpsetUncorr, 20, "UPSET_UNCORR adds the uncorrectable words of every unit");
  expect_read(AddrUpsetLoc, 0, "UPSET_LOC holds nothing without a word found");
  expect_read(AddrErr, 0, "no ERR.7 without a word found");
  write_reg(AddrUpsetCorr, 32'hDEAD_BEEF);
  check(!last_result.error, "a write to UPSET_CORR is not refused");
  expect_read(AddrUpsetCorr, 0, "UPSET_CORR cleared by a write");
  expect_read(AddrUpsetUncorr, 20, "UPSET_UNCORR kept by a write of UPSET_CORR");
  write_reg(AddrUpsetUncorr, 0);
  check(!last_result.error, "a write of 0 to UPSET_UNCORR is not refused");
  expect_read(AddrUpsetUncorr, 0, "UPSET_UNCORR cleared by a write of 0");

  // A report in the cycle of the clearing write counts after the clear, one a cycle earlier
  // does not
  done_cycle = now() + 2;
  fork
    write_reg(AddrUpsetCorr, 32'h1);
    begin
      drv.upset[0] = report(7, 0, 0, MemOffset, 0, 0);
      @(negedge clk);
      drv.upset[0] = report(11, 0, 0, MemOffset, 0, 0);
      @(negedge clk);
      drv.upset[0] = '0;
    end
  join
  check(last_result.done == done_cycle, "UPSET_CORR clear completes with the second report");
  settle_reports();
  expect_read(AddrUpsetCorr, 11, "report of the clearing cycle counted after the clear");

  // Saturation at 2^32 - 1
  u_dut.u_upset.corr_q = 32'hFFFF_FFF0;
  u_dut.u_upset.uncorr_q = 32'hFFFF_FFFE;
  m_corr = 32'hFFFF_FFF0;
  m_uncorr = 32'hFFFF_FFFE;
  m_report_last = now();
  reports = '{report(10, 1, 0, MemOffset, 0, 0), report(10, 0, 0, MemOffset, 0, 0), '0, '0};
  send_reports(reports, '0);
  settle_reports();
  expect_read(AddrUpsetCorr, 32'hFFFF_FFFF, "UPSET_CORR saturates");
  expect_read(AddrUpsetUncorr, 32'hFFFF_FFFF, "UPSET_UNCORR reaches 2^32 - 1");
  send_reports(reports, '0);
  settle_reports();
  expect_read(AddrUpsetCorr, 32'hFFFF_FFFF, "UPSET_CORR stays saturated");
  expect_read(AddrUpsetUncorr, 32'hFFFF_FFFF, "UPSET_UNCORR stays saturated");
  write_reg(AddrUpsetCorr, 0);
  write_reg(AddrUpsetUncorr, 0);
  expect_read(AddrUpsetCorr, 0, "saturated UPSET_CORR cleared");

  // Copy errors of the units count one per cycle, however many units report
  send_reports(none, 6'b000001);
  send_reports(none, 6'b110100);
  send_reports(none, 6'b111111);
  settle_reports();
  expect_read(AddrUpsetVote, 3, "UPSET_VOTE counts cycles with differing copies");
  u_dut.u_upset.vote_q = 32'hFFFF_FFFE;
  m_vote = 32'hFFFF_FFFE;
  m_report_last = now();
  send_reports(none, 6'b000010);
  send_reports(none, 6'b100000);
  send_reports(none, 6'b001000);
  settle_reports();
  expect_read(AddrUpsetVote, 32'hFFFF_FFFF, "UPSET_VOTE saturates");
  write_reg(AddrUpsetVote, 32'hFFFF_FFFF);
  expect_read(AddrUpsetVote, 0, "UPSET_VOTE cleared by a write");

  // ERR.7 and irq_o
  clear_err();
  write_reg(AddrIrqEn, 32'h80);
  settle();
  check(!irq, "irq_o low before a word is found");
  drv.upset[2] = report(0, 1, 1, MemTauIso, 1, 383);
  @(negedge clk);
  drv.upset[2] = '0;
  settle();
  check(irq, "irq_o on ERR.7 with IRQ_EN.7");
  expect_read(AddrErr, 32'h80, "ERR.7 on an uncorrectable word found");
  write_reg(AddrIrqEn, 32'h7F);
  settle();
  check(!irq, "irq_o masked with IRQ_EN.7 clear");
  write_reg(AddrErr, 32'h80);
  expect_read(AddrErr, 0, "ERR.7 cleared");
  write_reg(AddrIrqEn, 0);
  settle_reports();
  expect_read(AddrUpsetLoc, 32'h8000_0000 | (6 << 19) | (1 << 13) | 383,
              "UPSET_LOC of a TAU_ISO word");
  write_reg(AddrUpsetLoc, 0);
  expect_read(AddrUpsetLoc, 0, "UPSET_LOC cleared by a write");

  // Several found in one cycle: lowest table, then copy, then address
  reports = '{
      report(0, 1, 1, MemWeight, 2, 100),
      report(0, 1, 1, MemWalk, 5, 7),
      report(0, 1, 1, MemWalk, 5, 3),
      report(0, 1, 1, MemWalk, 4, 4000)
  };
  send_reports(reports, '0);
  // A lower word found later does not replace the first
  send_reports('{report(0, 1, 1, MemOffset, 0, 0), '0, '0, '0}, '0);
  settle_reports();
  expect_read(AddrUpsetLoc, 32'h8000_0000 | (1 << 19) | (4 << 13) | 4000,
              "UPSET_LOC takes the lowest table, copy and address of the first cycle");
  write_reg(AddrUpsetLoc, 1);
  send_reports('{'0, report(0, 0, 1, MemWalk, 5, 7), report(0, 0, 1, MemWalk, 5, 3), '0}, '0);
  settle_reports();
  expect_read(AddrUpsetLoc, 32'h8000_0000 | (1 << 19) | (5 << 13) | 3,
              "UPSET_LOC takes the lowest address of one table and copy");
  write_reg(AddrUpsetLoc, 1);
  send_reports('{'0, '0, '0, report(0, 0, 1, MemServoCount, 17, 255)}, '0);
  send_reports('{report(0, 0, 1, MemOffset, 0, 1), '0, '0, '0}, '0);
  settle_reports();
  expect_read(AddrUpsetLoc, 32'h8000_0000 | (8 << 19) | (17 << 13) | 255,
              "UPSET_LOC of a servo count word");

  // A clearing write and a word found in its cycle: the word is located after the clear
  done_cycle = now() + 2;
  fork
    write_reg(AddrUpsetLoc, 0);
    begin
      @(negedge clk);
      drv.upset[1] = report(0, 0, 1, MemHist, 3, 700);
      @(negedge clk);
      drv.upset[1] = '0;
    end
  join
  check(last_result.done == done_cycle, "UPSET_LOC clear completes with the word found");
  settle_reports();
  expect_read(AddrUpsetLoc, 32'h8000_0000 | (7 << 19) | (3 << 13) | 700,
              "word found in the cycle of the clear is located");
  write_reg(AddrUpsetLoc, 0);
  write_reg(AddrUpsetUncorr, 0);
  clear_err();
endtask

// MEM_INIT is accepted only while unsynchronized and not owned, and runs for 8,192 cycles
task automatic test_mem_init();
  int first;
  int written;
  int log_size;
  logic [31:0] status;
  logic [31:0] data;
  bit error;
  bit aborted;
  ctx_t sync_ctx;

  section("memory initialization");
  reset_block(first);

  // Refused while the servo owns the offset table
  drv.servo_view.owned = 1'b1;
  expect_error(1'b1, AddrCtrl, 32'h4, 4'hF, "MEM_INIT while the servo owns the offset table");
  drv.servo_view.owned = 1'b0;
  expect_read(AddrCtrl, 0, "refused MEM_INIT does not run");
  expect_read(AddrErr, 32'h10, "ERR.4 on a refused MEM_INIT");
  clear_err();

  // Accepted, with CTRL.MEM_INIT and STATUS.INIT high from the cycle after the write
  written = now() + 2;
  write_reg(AddrCtrl, 32'h4);
  check(!last_result.error && last_result.done == written,
        "MEM_INIT accepted while unsynchronized");
  expect_read(AddrCtrl, 32'h4, "CTRL.MEM_INIT reads 1 while running");
  read_status(status);
  check(status[StatusInit] && !status[StatusSync], "STATUS.INIT while running");
  settle();
  check(mem_init.valid && int'(mem_init.addr) == now() - written - 1,
        "mem_init_o gives word k in cycle k after the write");
  expect_error(1'b1, AddrCtrl, 32'h4, 4'hF, "MEM_INIT while one runs");

  // The LUT bus serves nothing while it runs, and a register write still acts
  expect_error(1'b0, BaseWeight + 8, 0, 4'h0, "WEIGHT read while MEM_INIT runs");
  expect_error(1'b1, BaseOffset + 4, 32'h1234, 4'hF, "OFFSET write while MEM_INIT runs");
  expect_error(1'b1, BaseTauIso, 32'h1, 4'hF, "TAU_ISO write while MEM_INIT runs");
  expect_error(1'b0, 20'h40000, 0, 4'h0, "HIST read while MEM_INIT runs");
  expect_error(1'b0, 20'h80000, 0, 4'h0, "spy data read while MEM_INIT runs");
  expect_error(1'b1, 20'hB0004, 32'h1, 4'hF, "spy vertex write while MEM_INIT runs");
  expect_error(1'b0, 20'h50004, 0, 4'h0, "SPY_STICKY0 read while MEM_INIT runs");
  write_reg(AddrSeedThr, 32'h155);
  check(!last_result.error, "register write while MEM_INIT runs");
  expect_read(AddrSeedThr, 32'h155, "register read while MEM_INIT runs");
  check(lut_log.size() == 0 || lut_log[$].cycle < written, "no LUT request while MEM_INIT runs");

  // bc0 ignored with no error, up to the last cycle of the run
  log_size = launch_log.size();
  bc0_pulses.push_back(written + 100);
  bc0_pulses.push_back(written + 101);
  bc0_pulses.push_back(written + 4000);
  bc0_pulses.push_back(written + MemInitCycles);
  bc0_pulses.push_back(written + MemInitCycles + 1);
  wait_until(written + MemInitCycles - 2);
  check(launch_log.size() == log_size, "no launch from a bc0 while MEM_INIT runs");
  setup_at(written + MemInitCycles - 1);
  expect_read(AddrCtrl, 32'h4, "CTRL.MEM_INIT in the last cycle of the run");
  expect_read(AddrCtrl, 32'h0, "CTRL.MEM_INIT after the run");
  check(launched(written + MemInitCycles + 1, sync_ctx) && sync_ctx.first && sync_ctx.seq == 0,
        "the first bc0 after the run synchronizes");
  check(launches_after(written + MemInitCycles) >= 1 && !launched(written + MemInitCycles, sync_ctx
        ), "bc0 of the last cycle of the run ignored");
  expect_read(AddrErr, 32'h18, "ERR.3 from the sync after the run and no ERR.0");
  expect_error(1'b1, AddrCtrl, 32'h4, 4'hF, "MEM_INIT while synchronized");
  bc0_pulses.delete();

  // Refused while a resync waits
  write_reg(AddrCtrl, 32'h2);
  expect_error(1'b1, AddrCtrl, 32'h4, 4'hF, "MEM_INIT while a resync waits");
  expect_read(AddrCtrl, 32'h2, "CTRL after a refused MEM_INIT");

  // A reset stops a run
  reset_block(first);
  write_reg(AddrCtrl, 32'h4);
  idle(200);
  check(mem_init.valid, "MEM_INIT running before the reset");
  reset_block(first);
  idle(2);
  check(!mem_init.valid, "reset stops MEM_INIT");
  expect_read(AddrCtrl, 0, "CTRL.MEM_INIT clear after a reset");
  expect_read(AddrWindow, 0, "banked read after a reset that stopped MEM_INIT");
  apb(1'b0, BaseWeight + 8, 32'h0, 4'h0, data, error, aborted);
  check(!error, "LUT read served after a reset that stopped MEM_INIT");
endtask

// One copy of a three-copy register flipped by hierarchical reference, in the timer, both
// configuration banks, the APB slave's held access and LUT request, the software registers,
// the MEM_INIT count and the snapshot request
localparam int NumTmrTargets = 9;

function automatic int tmr_width(input int target);
  case (target)
    0: return $bits(u_dut.u_timer.u_state.copy_q[0]);
    1: return $bits(u_dut.u_cfg.g_bank[0].u_bank.copy_q[0]);
    2: return $bits(u_dut.u_cfg.g_bank[1].u_bank.copy_q[0]);
    3: return $bits(u_dut.u_apb.u_access.copy_q[0]);
    4: return $bits(u_dut.u_apb.u_lut_req.copy_q[0]);
    5: return $bits(u_dut.u_apb.u_slave.copy_q[0]);
    6: return $bits(u_dut.u_regs.u_state.copy_q[0]);
    7: return $bits(u_dut.u_regs.u_mem_init.copy_q[0]);
    8: return $bits(u_dut.u_snap.u_request.copy_q[0]);
    default: return $bits(u_dut.u_timer.u_state.copy_q[0]);
  endcase
endfunction

task automatic flip_copy(input int target, input int copy, input int index);
  case (target)
    0: u_dut.u_timer.u_state.copy_q[copy][index] ^= 1'b1;
    1: u_dut.u_cfg.g_bank[0].u_bank.copy_q[copy][index] ^= 1'b1;
    2: u_dut.u_cfg.g_bank[1].u_bank.copy_q[copy][index] ^= 1'b1;
    3: u_dut.u_apb.u_access.copy_q[copy][index] ^= 1'b1;
    4: u_dut.u_apb.u_lut_req.copy_q[copy][index] ^= 1'b1;
    5: u_dut.u_apb.u_slave.copy_q[copy][index] ^= 1'b1;
    6: u_dut.u_regs.u_state.copy_q[copy][index] ^= 1'b1;
    7: u_dut.u_regs.u_mem_init.copy_q[copy][index] ^= 1'b1;
    8: u_dut.u_snap.u_request.copy_q[copy][index] ^= 1'b1;
    default: u_dut.u_timer.u_state.copy_q[copy][index] ^= 1'b1;
  endcase
endtask

int unsigned upsets_injected = 0;

// At a falling edge: the copy differs until the next rising edge reloads it from the vote
task automatic inject_upset_at(input int target, input int copy, input int index);
  flip_copy(target, copy, index);
  upsets_injected++;
  m_vote = saturate(m_vote, 1);
  m_report_last = now();
endtask

task automatic inject_upset(input int target);
  inject_upset_at(target, $urandom_range(2, 0), $urandom_range(tmr_width(target) - 1, 0));
endtask

task automatic test_upset_copies();
  int unsigned vote_before;
  logic [31:0] data;
  bit error;
  bit aborted;
  upset_report_t none[UpsetSources];

  section("one-copy upsets in the three-copy registers");
  none = '{default: '0};
  write_reg(AddrUpsetVote, 0);
  upsets_injected = 0;
  @(negedge clk);

  // Every target, every copy, while the timer runs, and an upset in each of the cycles of a
  // register write and read
  for (int round = 0; round < 12; round++) begin
    for (int target = 0; target < NumTmrTargets; target++) begin
      inject_upset(target);
      @(negedge clk);
      idle($urandom_range(3, 0));
    end
    fork
      write_reg(AddrSeedThr, 32'($urandom_range(1023, 0)));
      begin
        inject_upset(3);
        @(negedge clk);
        inject_upset(5);
        @(negedge clk);
        inject_upset(1 + round % 2);
      end
    join
    @(negedge clk);
    fork
      read_reg(AddrSeedThr, data);
      begin
        @(negedge clk);
        inject_upset(3);
        @(negedge clk);
        inject_upset(5);
      end
    join
    @(negedge clk);
  end

  // Every bit of the software registers, the spy state among them, in one copy or another
  for (int index = 0; index < tmr_width(6); index++) begin
    inject_upset_at(6, index % 3, index);
    idle(2);
  end

  // The held access and LUT request while a LUT read waits for its answer
  rsp_min_delay = 20;
  rsp_max_delay = 30;
  fork
    apb(1'b0, 20'h18000 + 20'(4 * $urandom_range(1023, 0)), 32'h0, 4'h0, data, error, aborted);
    begin
      idle(3);
      for (int i = 0; i < 15; i++) begin
        inject_upset(3 + i % 3);
        @(negedge clk);
      end
    end
  join
  check(!error, "LUT read with upsets in the held access");
  rsp_min_delay = 0;
  rsp_max_delay = MaxAckDelay;

  // Long enough for launches and a crossing-0 launch under upsets in the timer
  for (int i = 0; i < 2 * OrbitCycles; i += 7) begin
    inject_upset(0);
    @(negedge clk);
    idle(6);
  end

  settle_reports();
  expect_read(AddrUpsetVote, upsets_injected,
              "UPSET_VOTE counts one cycle per one-copy upset with UPSET_EN clear");
  vote_before = upsets_injected;
  check(vote_before > 250, "upsets injected");
  write_reg(AddrUpsetVote, 0);
  expect_read(AddrUpsetVote, 0, "UPSET_VOTE cleared after the upsets");
endtask

// ---------------------------------------------------------------------------------------------
// Random traffic against the model
// ---------------------------------------------------------------------------------------------

task automatic random_access();
  logic [19:0] addr;
  logic [31:0] data;
  logic [3:0] strb;
  logic [31:0] rdata;
  bit write;
  bit error;
  bit aborted;
  int pick;
  int param;

  pick  = $urandom_range(99, 0);
  write = 1'($urandom_range(1, 0));
  data  = $urandom();
  strb  = $urandom_range(19, 0) == 0 ? 4'($urandom()) : 4'hF;
  param = $urandom_range(NumParams - 1, 0);

  if (pick < 25) begin
    addr = 20'(4 * $urandom_range(22, 0));
    if (addr == AddrCtrl) data &= 32'h1;
    if (addr == AddrOrbitLen) data = $urandom_range(48, 30);
    if (addr == AddrRecover) data = $urandom_range(2, 0);
    if (addr == AddrErr) data = $urandom_range(63, 0);
  end else if (pick < 45) begin
    addr = 20'(param_addr(param));
    if (param == ParamFracMin || param == ParamNarrowFrac) data = $urandom_range(260, 250);
    if (param == ParamServoOrbits) data = $urandom_range(18, 0);
    if ((param == ParamServoWin || param == ParamServoStep) && $urandom_range(1, 0) != 0) begin
      data = 32'($urandom_range(2, 0)) << 8;
    end
  end else if (pick < 60) begin
    window_t window;
    window = config_luts[$urandom_range(NumConfigLuts-1, 0)];
    addr   = window.base + 20'(4 * $urandom_range(window.entries - 1, 0));
  end else if (pick < 65) begin
    addr = $urandom_range(1, 0) != 0 ? 20'h30000 + 20'(4 * $urandom_range(13, 1)) :
        20'h40000 + 20'(4 * $urandom_range(1535, 0));
  end else if (pick < 70) begin
    addr = $urandom_range(1, 0) != 0 ? 20'h80000 + 20'(4 * $urandom_range(2000, 0)) :
        20'hB0000 + 20'(4 * $urandom_range(40, 0));
  end else if (pick < 75) begin
    addr = AddrMonCtrl;
    data = $urandom_range(3, 0);
  end else if (pick < 80) begin
    addr = AddrSpyCtrl;
    data = $urandom_range(3, 0);
  end else if (pick < 84) begin
    addr = 20'($urandom());
  end else if (pick < 86) begin
    addr  = AddrCtrl;
    write = 1'b1;
    data  = $urandom_range(9, 0) == 0 ? 32'h2 : 32'h1;
    if ($urandom_range(29, 0) == 0) data = 32'h4;
  end else if (pick < 92) begin
    drv.lane_bad = 1'($urandom_range(1, 0));
    drv.lane_sticky = NumLanes'({$urandom(), $urandom()});
    drv.servo_view = servo_view_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    drv.servo_view.pass_busy &= drv.servo_view.owned;
    drv.servo_step_done = $urandom_range(3, 0) == 0;
    if ($urandom_range(2, 0) == 0) begin
      for (int unit = 0; unit < UpsetSources; unit++) begin
        drv.upset[unit] = upset_report_t'({$urandom(), $urandom()});
        drv.upset[unit].memory = upset_mem_e'($urandom_range(int'(MemServoCount), 0));
        drv.upset[unit].found &= $urandom_range(3, 0) == 0;
      end
      drv.tmr_err = TmrUnits'($urandom_range(3, 0) == 0 ? $urandom() : 0);
    end
    if ($urandom_range(9, 0) == 0) begin
      busy_from  = now() + 5;
      busy_until = busy_from + $urandom_range(100, 0);
    end
    @(negedge clk);
    drv.lane_bad = 1'b0;
    drv.servo_step_done = 1'b0;
    drv.upset = '0;
    drv.tmr_err = '0;
    return;
  end else begin
    idle($urandom_range(40, 0));
    return;
  end
  apb(write, addr, data, strb, rdata, error, aborted);
endtask

// Captures and playbacks at random beside the random traffic, whatever SPY_CTRL holds
bit random_traffic = 1'b0;

task automatic random_spy_runs();
  while (random_traffic) begin
    idle($urandom_range(60, 0));
    if (random_traffic) spy_run(1'($urandom_range(1, 0)), $urandom_range(40, 1));
  end
endtask

task automatic test_random();
  int unsigned spy_writes;
  section("random traffic");
  spy_writes = n_spy_writes;
  random_traffic = 1'b1;
  fork
    begin
      for (int i = 0; i < RandomAccesses; i++) random_access();
      random_traffic = 1'b0;
    end
    random_spy_runs();
  join
  check(n_spy_writes - spy_writes >= 10, $sformatf(
        "%0d SPY_CTRL writes in the random traffic", n_spy_writes - spy_writes));
  drv.servo_view = '0;
  idle(3 * FrameDone);
endtask

task automatic test_long();
  int start;
  section("sequence number over its wrap");
  start = now();
  wait_until(start + 11 * LongLaunches);
  check(m_seq > 65536, "sequence number wrapped");
endtask

initial begin
  void'($urandom(Seed));
  test_first_cycle();
  test_first_cycle_write();
  test_reset_after_setup();
  test_reset_in_traffic();
  test_reset_values();
  test_upset_registers();
  test_mem_init();
  test_register_kinds();
  test_errors();
  test_servo_registers();
  test_servo_parameters();
  test_servo_ownership();
  test_back_to_back();
  test_first_access_cycle();
  test_unsynced_writes();
  test_sync_and_commit();
  test_swap_timing();
  test_launch_reads();
  test_oot_registers();
  test_shape_registers();
  test_servo_giveback();
  test_synced_luts();
  test_bc0_check();
  test_snapshot();
  test_spy_and_lanes();
  test_resync();
  test_sync_corners();
  test_servo_busy();
  test_lut_refusals();
  test_upset_copies();
  test_random();
  if (LongRun) test_long();
  $display(
      "OutLatency %0d: %0d launches, %0d syncs, %0d swaps, %0d held writes, %0d snapshots, %0d bc0 errors",
      OutLatency, n_launch, n_sync, n_swap, n_held_writes, n_snap_take, n_bc0_err);
  $display("OutLatency %0d: %0d servo stamps, %0d give-backs, %0d owned offset reads, %0d refused",
           OutLatency, n_stamps, n_givebacks, n_owned_reads, n_servo_refused);
  $display("OutLatency %0d: %0d SPY_CTRL writes", OutLatency, n_spy_writes);
  check(n_givebacks >= 4 && n_owned_reads >= 2 && n_servo_refused >= 4,
        "servo cases reached by the sequence");
  done_o = 1'b1;
end
