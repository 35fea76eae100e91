// Control unit register map and internal types
package tsk_ctrl_pkg;

  import tsk_pkg::*;

  localparam logic [31:0] VersionValue = 32'h0001_0006;
  localparam int unsigned AddrW = 20;
  localparam int unsigned ErrBits = 8;
  localparam int unsigned StatusSpyPlaying = 8;
  localparam int unsigned StatusInit = 9;
  localparam int unsigned StatusHaloLsb = 16;
  localparam int unsigned StatusBits = StatusHaloLsb + NumXchgDirs;

  // ERR and IRQ_EN bits
  localparam int unsigned ErrBc0 = 0;
  localparam int unsigned ErrLane = 1;
  localparam int unsigned ErrSnapReady = 2;
  localparam int unsigned ErrSync = 3;
  localparam int unsigned ErrApb = 4;
  localparam int unsigned ErrSpyDone = 5;
  localparam int unsigned ErrServoStep = 6;
  localparam int unsigned ErrUpset = 7;

  // CTRL bits
  localparam int unsigned CtrlCommit = 0;
  localparam int unsigned CtrlResync = 1;
  localparam int unsigned CtrlMemInit = 2;

  // Two crossing-0 launches are at least this far apart
  localparam int unsigned MinOrbitCycles = MinOrbitLen * CyclesPerCrossing;
  localparam int unsigned MaxFracMin = 256;
  localparam int unsigned ServoStatusBits = 12;

  // A LUT request that no unit answers ends with PSLVERR after this many cycles
  localparam int unsigned LutTimeout = 1024;

  // Register addresses
  localparam logic [AddrW-1:0] AddrId = 20'h00000;
  localparam logic [AddrW-1:0] AddrVersion = 20'h00004;
  localparam logic [AddrW-1:0] AddrCtrl = 20'h00008;
  localparam logic [AddrW-1:0] AddrStatus = 20'h0000C;
  localparam logic [AddrW-1:0] AddrErr = 20'h00010;
  localparam logic [AddrW-1:0] AddrIrqEn = 20'h00014;
  localparam logic [AddrW-1:0] AddrOrbitLen = 20'h00018;
  localparam logic [AddrW-1:0] AddrRecoverCount = 20'h0001C;
  localparam logic [AddrW-1:0] AddrCrossing = 20'h00020;
  localparam logic [AddrW-1:0] AddrOrbit = 20'h00024;
  localparam logic [AddrW-1:0] AddrLaneSticky0 = 20'h00028;
  localparam logic [AddrW-1:0] AddrLaneSticky1 = 20'h0002C;
  localparam logic [AddrW-1:0] AddrOrbitLenActive = 20'h00030;
  localparam logic [AddrW-1:0] AddrServoCtrl = 20'h00034;
  localparam logic [AddrW-1:0] AddrServoStatus = 20'h00038;
  localparam logic [AddrW-1:0] AddrServoSteps = 20'h0003C;
  localparam logic [AddrW-1:0] AddrServoMoves = 20'h00040;
  localparam logic [AddrW-1:0] AddrServoSkips = 20'h00044;
  localparam logic [AddrW-1:0] AddrUpsetCtrl = 20'h00048;
  localparam logic [AddrW-1:0] AddrUpsetCorr = 20'h0004C;
  localparam logic [AddrW-1:0] AddrUpsetUncorr = 20'h00050;
  localparam logic [AddrW-1:0] AddrUpsetLoc = 20'h00054;
  localparam logic [AddrW-1:0] AddrUpsetVote = 20'h00058;
  localparam logic [AddrW-1:0] AddrWindow = 20'h00100;
  localparam logic [AddrW-1:0] AddrSeedThr = 20'h00104;
  localparam logic [AddrW-1:0] AddrPuEn = 20'h00108;
  localparam logic [AddrW-1:0] AddrT0 = 20'h0010C;
  localparam logic [AddrW-1:0] AddrEMin = 20'h00110;
  localparam logic [AddrW-1:0] AddrTMax = 20'h00114;
  localparam logic [AddrW-1:0] AddrFracMin = 20'h00118;
  localparam logic [AddrW-1:0] AddrHistShift = 20'h0011C;
  localparam logic [AddrW-1:0] AddrVtxTimeEn = 20'h00120;
  localparam logic [AddrW-1:0] AddrVtxTOffset = 20'h00124;
  localparam logic [AddrW-1:0] AddrOotEn = 20'h00128;
  localparam logic [AddrW-1:0] AddrOotThr = 20'h0012C;
  localparam logic [AddrW-1:0] AddrOotFrac = 20'h00130;
  localparam logic [AddrW-1:0] AddrTauCore = 20'h00134;
  localparam logic [AddrW-1:0] AddrNarrowFrac = 20'h00138;
  localparam logic [AddrW-1:0] AddrTauEtMin = 20'h0013C;
  localparam logic [AddrW-1:0] AddrZEdge = 20'h00140;
  localparam logic [AddrW-1:0] AddrEtEdge = 20'h00180;
  localparam logic [AddrW-1:0] AddrServoOrbits = 20'h001C0;
  localparam logic [AddrW-1:0] AddrServoWin = 20'h001C4;
  localparam logic [AddrW-1:0] AddrServoEMin = 20'h001C8;
  localparam logic [AddrW-1:0] AddrServoStep = 20'h001CC;
  localparam logic [AddrW-1:0] AddrServoDead = 20'h001D0;
  localparam logic [AddrW-1:0] AddrServoMin = 20'h001D4;
  localparam logic [AddrW-1:0] AddrMonCtrl = 20'h30000;
  localparam logic [AddrW-1:0] AddrSnapOrbit = 20'h30004;
  localparam logic [AddrW-1:0] AddrSnapSkipped = 20'h30008;
  localparam logic [AddrW-1:0] AddrSnapCounts = 20'h3000C;
  localparam logic [AddrW-1:0] AddrSnapLaneErr = 20'h30100;
  localparam logic [AddrW-1:0] AddrSpyCtrl = 20'h50000;
  localparam logic [AddrW-1:0] AddrSpySticky0 = 20'h50004;
  localparam logic [AddrW-1:0] AddrSpySticky1 = 20'h50008;

  // Windows forwarded on the LUT bus
  localparam logic [AddrW-1:0] BaseOffset = 20'h10000;
  localparam logic [AddrW-1:0] BaseWalk = 20'h18000;
  localparam logic [AddrW-1:0] BasePath = 20'h1C000;
  localparam logic [AddrW-1:0] BaseWeight = 20'h20000;
  localparam logic [AddrW-1:0] BaseThrDelayed = 20'h24000;
  localparam logic [AddrW-1:0] BaseThrEarly = 20'h24800;
  localparam logic [AddrW-1:0] BaseTauIso = 20'h25000;
  localparam logic [AddrW-1:0] BaseHist = 20'h40000;
  localparam logic [AddrW-1:0] BaseSpy = 20'h80000;
  localparam logic [AddrW-1:0] BaseSpyVtx = 20'hB0000;

  // SNAP_CROSSINGS to SNAP_UPSET
  localparam int unsigned SnapCountRegs = 11;
  localparam int unsigned LaneErrStride = 8;
  localparam int unsigned HistEntries = NumRows * HistBins;
  localparam int unsigned SpyWords = NumLanes * SpyLaneStride * 2;
  localparam int unsigned SpyVtxWords = SpyLaneStride;

  // Registers served inside the unit. The banked ones run from RegWindow to RegEtEdge.
  typedef enum logic [5:0] {
    RegId,
    RegVersion,
    RegCtrl,
    RegStatus,
    RegErr,
    RegIrqEn,
    RegOrbitLen,
    RegRecoverCount,
    RegCrossing,
    RegOrbit,
    RegLaneSticky0,
    RegLaneSticky1,
    RegOrbitLenActive,
    RegServoCtrl,
    RegServoStatus,
    RegServoSteps,
    RegServoMoves,
    RegServoSkips,
    RegUpsetCtrl,
    RegUpsetCorr,
    RegUpsetUncorr,
    RegUpsetLoc,
    RegUpsetVote,
    RegWindow,
    RegSeedThr,
    RegPuEn,
    RegT0,
    RegEMin,
    RegTMax,
    RegFracMin,
    RegHistShift,
    RegVtxTimeEn,
    RegVtxTOffset,
    RegOotEn,
    RegOotThr,
    RegOotFrac,
    RegTauCore,
    RegNarrowFrac,
    RegTauEtMin,
    RegServoOrbits,
    RegServoWin,
    RegServoEMin,
    RegServoStep,
    RegServoDead,
    RegServoMin,
    RegZEdge,
    RegEtEdge,
    RegMonCtrl,
    RegSnapOrbit,
    RegSnapSkipped,
    RegSpyCtrl
  } reg_e;

  localparam int unsigned NumRegs = int'(RegSpyCtrl) + 1;
  localparam int unsigned EdgeW = 4;

  typedef logic [NumRegs-1:0] reg_sel_t;

  // Access flags of a local register
  typedef logic [2:0] reg_flags_t;

  localparam reg_flags_t Plain = 3'b000;
  localparam reg_flags_t ReadOnly = 3'b100;
  localparam reg_flags_t Banked = 3'b010;
  localparam reg_flags_t Snapshot = 3'b001;

  // Local register map, which both decode() and read_select() are built from. The edge tables
  // take one word per edge and start on a 64-byte boundary.
  typedef struct packed {
    logic [AddrW-1:0] addr;
    int unsigned words;
    reg_flags_t flags;
  } reg_map_t;

  localparam reg_map_t RegMap[NumRegs] = '{
      RegId: '{AddrId, 1, ReadOnly},
      RegVersion: '{AddrVersion, 1, ReadOnly},
      RegCtrl: '{AddrCtrl, 1, Plain},
      RegStatus: '{AddrStatus, 1, ReadOnly},
      RegErr: '{AddrErr, 1, Plain},
      RegIrqEn: '{AddrIrqEn, 1, Plain},
      RegOrbitLen: '{AddrOrbitLen, 1, Plain},
      RegRecoverCount: '{AddrRecoverCount, 1, Plain},
      RegCrossing: '{AddrCrossing, 1, ReadOnly},
      RegOrbit: '{AddrOrbit, 1, ReadOnly},
      RegLaneSticky0: '{AddrLaneSticky0, 1, ReadOnly},
      RegLaneSticky1: '{AddrLaneSticky1, 1, ReadOnly},
      RegOrbitLenActive: '{AddrOrbitLenActive, 1, ReadOnly},
      RegServoCtrl: '{AddrServoCtrl, 1, Plain},
      RegServoStatus: '{AddrServoStatus, 1, ReadOnly},
      RegServoSteps: '{AddrServoSteps, 1, ReadOnly},
      RegServoMoves: '{AddrServoMoves, 1, ReadOnly},
      RegServoSkips: '{AddrServoSkips, 1, ReadOnly},
      RegUpsetCtrl: '{AddrUpsetCtrl, 1, Plain},
      // The upset reports are read-only, but a write of any value clears them
      RegUpsetCorr: '{
          AddrUpsetCorr,
          1,
          Plain
      },
      RegUpsetUncorr: '{AddrUpsetUncorr, 1, Plain},
      RegUpsetLoc: '{AddrUpsetLoc, 1, Plain},
      RegUpsetVote: '{AddrUpsetVote, 1, Plain},
      RegWindow: '{AddrWindow, 1, Banked},
      RegSeedThr: '{AddrSeedThr, 1, Banked},
      RegPuEn: '{AddrPuEn, 1, Banked},
      RegT0: '{AddrT0, 1, Banked},
      RegEMin: '{AddrEMin, 1, Banked},
      RegTMax: '{AddrTMax, 1, Banked},
      RegFracMin: '{AddrFracMin, 1, Banked},
      RegHistShift: '{AddrHistShift, 1, Banked},
      RegVtxTimeEn: '{AddrVtxTimeEn, 1, Banked},
      RegVtxTOffset: '{AddrVtxTOffset, 1, Banked},
      RegOotEn: '{AddrOotEn, 1, Banked},
      RegOotThr: '{AddrOotThr, 1, Banked},
      RegOotFrac: '{AddrOotFrac, 1, Banked},
      RegTauCore: '{AddrTauCore, 1, Banked},
      RegNarrowFrac: '{AddrNarrowFrac, 1, Banked},
      RegTauEtMin: '{AddrTauEtMin, 1, Banked},
      RegServoOrbits: '{AddrServoOrbits, 1, Banked},
      RegServoWin: '{AddrServoWin, 1, Banked},
      RegServoEMin: '{AddrServoEMin, 1, Banked},
      RegServoStep: '{AddrServoStep, 1, Banked},
      RegServoDead: '{AddrServoDead, 1, Banked},
      RegServoMin: '{AddrServoMin, 1, Banked},
      RegZEdge: '{AddrZEdge, NumZEdges, Banked},
      RegEtEdge: '{AddrEtEdge, NumEtEdges, Banked},
      RegMonCtrl: '{AddrMonCtrl, 1, Plain},
      RegSnapOrbit: '{AddrSnapOrbit, 1, ReadOnly | Snapshot},
      RegSnapSkipped: '{AddrSnapSkipped, 1, ReadOnly | Snapshot},
      RegSpyCtrl: '{AddrSpyCtrl, 1, Plain}
  };

  // One decoded APB address
  typedef struct packed {
    logic hit;
    logic lut;
    reg_e regsel;
    logic [EdgeW-1:0] edge_index;
    lut_id_e lut_id;
    logic [LutIndexW-1:0] index;
    logic read_only;
    logic banked;
    logic snapshot;
    logic spy_memory;
  } decode_t;

  // An APB access as its setup phase registered it, with the state a write keeps from then
  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic write;
    logic [31:0] wdata;
    logic [3:0] strb;
    logic [2:0] prot;
    logic synced;
    logic active_bank;
    logic hold;
  } apb_access_t;

  // A register write at its completion, with the bank fixed at its setup phase
  typedef struct packed {
    logic valid;
    reg_e regsel;
    logic [EdgeW-1:0] edge_index;
    logic [31:0] data;
    bank_sel_e bank;
  } reg_write_t;

  // Timer state as software sees it in the current cycle
  typedef struct packed {
    logic synced;
    logic bank;
    logic commit;
    logic resync;
    logic hold;
    xing_t xing;
    logic [PhaseW-1:0] phase;
    logic [31:0] orbit;
    logic [XingW-1:0] orbit_len_active;
  } timer_view_t;

  // One bank of every banked parameter
  typedef struct packed {
    cfg_t cfg;
    servo_cfg_t servo;
    shape_cfg_t shape;
  } bank_cfg_t;

  // Registers that software writes in Control and status, held in three copies
  typedef struct packed {
    logic [ErrBits-1:0] err;
    logic [ErrBits-1:0] irq_en;
    logic [XingW-1:0] orbit_len;
    logic [RecoverW-1:0] recover_count;
    logic spy_arm;
    logic spy_play;
    logic spy_write;
    logic spy_ran_play;
    logic servo_en;
    logic servo_en_set;
    logic upset_en;
  } reg_state_t;

  // Memory initialization, held in three copies. tail repeats running one cycle late.
  typedef struct packed {
    logic running;
    logic tail;
    logic [MemInitAddrW-1:0] addr;
  } mem_init_state_t;

  typedef struct packed {
    logic pending;
    logic held;
    logic [31:0] orbit;
    logic [31:0] skipped;
  } snap_view_t;

  function automatic logic in_window(input logic [AddrW-1:0] addr, input logic [AddrW-1:0] base,
                                     input int unsigned words);
    return addr >= base && 32'(addr) < 32'(base) + 4 * words;
  endfunction

  function automatic logic [LutIndexW-1:0] window_index(input logic [AddrW-1:0] addr,
                                                        input logic [AddrW-1:0] base);
    return LutIndexW'((addr - base) >> 2);
  endfunction

  // Register read by a plain address compare, one bit per register. It selects exactly the
  // aligned addresses that decode() finds local, but is much shallower, so the read data mux
  // starts early in the first access cycle.
  function automatic reg_sel_t read_select(input logic [AddrW-1:0] addr);
    reg_sel_t sel;
    sel = '0;
    for (int unsigned r = 0; r < NumRegs; r++) begin
      if (RegMap[r].words == 1) begin
        sel[r] = addr == RegMap[r].addr;
      end else begin
        sel[r] = addr[AddrW-1:EdgeW+2] == RegMap[r].addr[AddrW-1:EdgeW+2] &&
            addr[1:0] == 2'b00 && 32'(addr[EdgeW+1:2]) < RegMap[r].words;
      end
    end
    return sel;
  endfunction

  function automatic decode_t decode(input logic [AddrW-1:0] addr);
    decode_t d;
    logic found;

    d = '0;
    d.hit = 1'b1;

    // Local registers
    found = 1'b0;
    for (int unsigned r = 0; r < NumRegs; r++) begin
      if (RegMap[r].words == 1 && addr == RegMap[r].addr) begin
        found = 1'b1;
        d.regsel = reg_e'(r);
        {d.read_only, d.banked, d.snapshot} = RegMap[r].flags;
      end
    end

    if (!found) begin
      d.lut   = 1'b1;
      d.index = window_index(addr, BaseOffset);

      // Edge tables
      for (int unsigned r = 0; r < NumRegs; r++) begin
        if (RegMap[r].words > 1 && in_window(addr, RegMap[r].addr, RegMap[r].words)) begin
          found = 1'b1;
          {d.lut, d.regsel} = {1'b0, reg_e'(r)};
          {d.read_only, d.banked, d.snapshot} = RegMap[r].flags;
          d.edge_index = EdgeW'(window_index(addr, RegMap[r].addr));
        end
      end

      // LUT windows
      if (!found) begin
        if (in_window(addr, BaseOffset, OffsetEntries)) begin
          {d.lut_id, d.banked} = {LutOffset, 1'b1};
        end else if (in_window(addr, BaseWalk, WalkEntries)) begin
          {d.lut_id, d.banked} = {LutWalk, 1'b1};
          d.index = window_index(addr, BaseWalk);
        end else if (in_window(addr, BasePath, PathEntries)) begin
          {d.lut_id, d.banked} = {LutPath, 1'b1};
          d.index = window_index(addr, BasePath);
        end else if (in_window(addr, BaseWeight, WeightEntries)) begin
          {d.lut_id, d.banked} = {LutWeight, 1'b1};
          d.index = window_index(addr, BaseWeight);
        end else if (in_window(addr, BaseThrDelayed, ThrEntries)) begin
          {d.lut_id, d.banked} = {LutThrDelayed, 1'b1};
          d.index = window_index(addr, BaseThrDelayed);
        end else if (in_window(addr, BaseThrEarly, ThrEntries)) begin
          {d.lut_id, d.banked} = {LutThrEarly, 1'b1};
          d.index = window_index(addr, BaseThrEarly);
        end else if (in_window(addr, BaseTauIso, TauIsoEntries)) begin
          {d.lut_id, d.banked} = {LutTauIso, 1'b1};
          d.index = window_index(addr, BaseTauIso);
        end else if (in_window(
                addr, AddrSnapCounts, SnapCountRegs
            ) || (in_window(
                addr, AddrSnapLaneErr, NumLanes * LaneErrStride
            ) && 32'(addr[4:2]) < NumErrKinds)) begin
          {d.lut_id, d.read_only, d.snapshot} = {LutMon, 2'b11};
          d.index = window_index(addr, AddrMonCtrl);
        end else if (in_window(addr, BaseHist, HistEntries)) begin
          {d.lut_id, d.read_only, d.snapshot} = {LutHist, 2'b11};
          d.index = window_index(addr, BaseHist);
        end else if (in_window(addr, BaseSpy, SpyWords)) begin
          {d.lut_id, d.spy_memory} = {LutSpy, 1'b1};
          d.index = window_index(addr, BaseSpy);
        end else if (in_window(addr, BaseSpyVtx, SpyVtxWords)) begin
          {d.lut_id, d.spy_memory} = {LutSpyVtx, 1'b1};
          d.index = window_index(addr, BaseSpyVtx);
        end else if (addr == AddrSpySticky0 || addr == AddrSpySticky1) begin
          {d.lut_id, d.read_only} = {LutSpyHealth, 1'b1};
          d.index = window_index(addr, AddrSpySticky0);
        end else begin
          d = '0;
        end
      end
    end

    return d;
  endfunction

endpackage
