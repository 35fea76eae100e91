// Register map and field rules of the interface specification, for the control testbench
package tb_ctrl_ref_pkg;

  import tsk_pkg::*;

  localparam int unsigned IdValue = 32'h5453_4B31;
  localparam int unsigned VersionValue = 32'h0001_0006;
  localparam int ResetOrbitLen = 3564;
  localparam int ResetRecoverCount = 16;
  localparam int OrbitLenMin = 32;
  localparam int FracMinMax = 256;
  localparam int NarrowFracMax = 256;
  localparam int TauCoreResetValue = 1;
  localparam int TauEtMinResetValue = 32767;
  localparam int SyncGap = 352;
  localparam int TestSpyDepth = 32;
  localparam int LutTimeout = 1024;
  localparam int ErrBits = 8;
  localparam int ErrUpset = 7;
  localparam int MemInitCycles = 8192;
  localparam int CtrlMemInit = 2;
  localparam int StatusInit = 9;
  localparam int ServoOrbitsMax = 16;

  typedef enum int {
    RegNone,
    RegId,
    RegVersion,
    RegCtrl,
    RegStatus,
    RegErr,
    RegIrqEn,
    RegOrbitLen,
    RegRecover,
    RegCrossing,
    RegOrbit,
    RegSticky0,
    RegSticky1,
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
    RegBanked,
    RegMonCtrl,
    RegSnapOrbit,
    RegSnapSkipped,
    RegSpyCtrl
  } ref_reg_e;

  typedef enum int {
    KindNone,
    KindReg,
    KindLut
  } kind_e;

  typedef struct {
    kind_e kind;
    ref_reg_e name;
    int param;
    bit read_only;
    bit banked;
    bit snapshot;
    bit spy;
    lut_id_e lut_id;
    int index;
  } ref_map_t;

  // Banked parameters in address order: sixteen scalars, the z and ET edges, then the six
  // servo parameters
  localparam int NumScalars = 16;
  localparam int NumServoParams = 6;
  localparam int NumParams = NumScalars + 2 * 15 + NumServoParams;
  localparam int ParamFracMin = 6;
  localparam int ParamTMax = 5;
  localparam int ParamVtxTimeEn = 8;
  localparam int ParamVtxTOffset = 9;
  localparam int ParamOotEn = 10;
  localparam int ParamOotThr = 11;
  localparam int ParamOotFrac = 12;
  localparam int ParamTauCore = 13;
  localparam int ParamNarrowFrac = 14;
  localparam int ParamTauEtMin = 15;
  localparam int ParamZEdge0 = 16;
  localparam int ParamEtEdge0 = 31;
  localparam int ParamServoOrbits = 46;
  localparam int ParamServoWin = 47;
  localparam int ParamServoEMin = 48;
  localparam int ParamServoStep = 49;
  localparam int ParamServoDead = 50;
  localparam int ParamServoMin = 51;
  localparam int ScalarBits[NumScalars] = '{2, 10, 1, 16, 12, 13, 9, 3, 1, 16, 1, 17, 10, 2, 9, 15};
  localparam int ServoBits[NumServoParams] = '{5, 12, 12, 8, 8, 13};
  localparam int ServoReset[NumServoParams] = '{1, 64, 0, 1, 0, 1};

  function automatic int param_bits(int param);
    if (param < NumScalars) return ScalarBits[param];
    if (param >= ParamServoOrbits) return ServoBits[param-ParamServoOrbits];
    if (param < ParamEtEdge0) return 12;
    return 17;
  endfunction

  function automatic int unsigned param_mask(int param);
    return (32'h1 << param_bits(param)) - 1;
  endfunction

  function automatic int unsigned param_reset(int param);
    if (param >= ParamServoOrbits) return ServoReset[param-ParamServoOrbits];
    if (param == ParamTauCore) return TauCoreResetValue;
    if (param == ParamTauEtMin) return TauEtMinResetValue;
    return param == ParamTMax ? 4096 : 0;
  endfunction

  function automatic int unsigned param_addr(int param);
    if (param < NumScalars) return 32'h100 + 4 * param;
    if (param >= ParamServoOrbits) return 32'h1C0 + 4 * (param - ParamServoOrbits);
    if (param < ParamEtEdge0) return 32'h140 + 4 * (param - ParamZEdge0);
    return 32'h180 + 4 * (param - ParamEtEdge0);
  endfunction

  // Field of each LUT entry, as a read returns it
  function automatic int unsigned lut_mask(lut_id_e id, int index);
    case (id)
      LutOffset, LutWeight: return 32'h0000_FFFF;
      LutWalk, LutPath: return 32'h0000_1FFF;
      LutThrDelayed, LutThrEarly: return 32'h0003_FFFF;
      LutTauIso: return 32'h0001_FFFF;
      LutMon: return index >= 64 ? 32'h0000_FFFF : 32'hFFFF_FFFF;
      LutHist: return 32'h00FF_FFFF;
      LutSpy: return index % 2 == 1 ? 32'h0000_0003 : 32'hFFFF_FFFF;
      LutSpyVtx: return 32'h03FF_FFFF;
      LutSpyHealth: return index == 0 ? 32'hFFFF_FFFF : 32'h0000_000F;
      default: return 0;
    endcase
  endfunction

  function automatic bit is_config_lut(lut_id_e id);
    return id inside {
      LutOffset, LutWalk, LutPath, LutWeight, LutThrDelayed, LutThrEarly, LutTauIso
    };
  endfunction

  function automatic ref_map_t lut_window(lut_id_e id, int unsigned addr, int unsigned base);
    ref_map_t m;
    m = '{default: 0, kind: KindLut, name: RegNone, lut_id: id};
    m.index = int'((addr - base) / 4);
    m.banked = is_config_lut(id);
    return m;
  endfunction

  function automatic ref_map_t map(int unsigned addr);
    ref_map_t m;
    int unsigned word;
    m = '{default: 0, kind: KindReg, name: RegNone, lut_id: LutOffset};
    word = addr & ~32'h3;

    case (word)
      32'h00000: m.name = RegId;
      32'h00004: m.name = RegVersion;
      32'h00008: m.name = RegCtrl;
      32'h0000C: m.name = RegStatus;
      32'h00010: m.name = RegErr;
      32'h00014: m.name = RegIrqEn;
      32'h00018: m.name = RegOrbitLen;
      32'h0001C: m.name = RegRecover;
      32'h00020: m.name = RegCrossing;
      32'h00024: m.name = RegOrbit;
      32'h00028: m.name = RegSticky0;
      32'h0002C: m.name = RegSticky1;
      32'h00030: m.name = RegOrbitLenActive;
      32'h00034: m.name = RegServoCtrl;
      32'h00038: m.name = RegServoStatus;
      32'h0003C: m.name = RegServoSteps;
      32'h00040: m.name = RegServoMoves;
      32'h00044: m.name = RegServoSkips;
      32'h00048: m.name = RegUpsetCtrl;
      32'h0004C: m.name = RegUpsetCorr;
      32'h00050: m.name = RegUpsetUncorr;
      32'h00054: m.name = RegUpsetLoc;
      32'h00058: m.name = RegUpsetVote;
      32'h30000: m.name = RegMonCtrl;
      32'h30004: m.name = RegSnapOrbit;
      32'h30008: m.name = RegSnapSkipped;
      32'h50000: m.name = RegSpyCtrl;
      default:   m.name = RegNone;
    endcase
    m.read_only = m.name inside {RegId, RegVersion, RegStatus, RegCrossing, RegOrbit, RegSticky0,
                                 RegSticky1, RegOrbitLenActive, RegSnapOrbit, RegSnapSkipped,
                                 RegServoStatus, RegServoSteps, RegServoMoves, RegServoSkips};
    m.snapshot = m.name inside {RegSnapOrbit, RegSnapSkipped};
    if (m.name != RegNone) return m;

    for (int param = 0; param < NumParams; param++) begin
      if (word == param_addr(param)) begin
        m.name   = RegBanked;
        m.param  = param;
        m.banked = 1'b1;
        return m;
      end
    end

    if (word >= 32'h10000 && word < 32'h10000 + 4 * 4608)
      return lut_window(LutOffset, word, 32'h10000);
    if (word >= 32'h18000 && word < 32'h18000 + 4 * 1024)
      return lut_window(LutWalk, word, 32'h18000);
    if (word >= 32'h1C000 && word < 32'h1C000 + 4 * 3072)
      return lut_window(LutPath, word, 32'h1C000);
    if (word >= 32'h20000 && word < 32'h20000 + 4 * 4096)
      return lut_window(LutWeight, word, 32'h20000);
    if (word >= 32'h24000 && word < 32'h24000 + 4 * 384) begin
      return lut_window(LutThrDelayed, word, 32'h24000);
    end
    if (word >= 32'h24800 && word < 32'h24800 + 4 * 384)
      return lut_window(LutThrEarly, word, 32'h24800);
    if (word >= 32'h25000 && word < 32'h25000 + 4 * 384)
      return lut_window(LutTauIso, word, 32'h25000);

    // Snapshot counters: SNAP_CROSSINGS to SNAP_UPSET, then 36 lanes of 6 error kinds
    if ((word >= 32'h3000C && word <= 32'h30034) ||
        (word >= 32'h30100 && word < 32'h30100 + 4 * 8 * 36 && ((word - 32'h30100) / 4) % 8 < 6)) begin
      m = lut_window(LutMon, word, 32'h30000);
      m.read_only = 1'b1;
      m.snapshot = 1'b1;
      return m;
    end
    if (word >= 32'h40000 && word < 32'h40000 + 4 * 64 * 24) begin
      m = lut_window(LutHist, word, 32'h40000);
      m.read_only = 1'b1;
      m.snapshot = 1'b1;
      return m;
    end

    // Spy words of 36 lanes at a stride of 512 words, and the vertex memory
    if (word >= 32'h80000 && word < 32'h80000 + 8 * 512 * 36) begin
      m = lut_window(LutSpy, word, 32'h80000);
      m.spy = 1'b1;
      return m;
    end
    if (word >= 32'hB0000 && word < 32'hB0000 + 4 * 512) begin
      m = lut_window(LutSpyVtx, word, 32'hB0000);
      m.spy = 1'b1;
      return m;
    end

    // SPY_STICKY0 and SPY_STICKY1 are read-only registers that the monitor holds
    if (word == 32'h50004 || word == 32'h50008) begin
      m = lut_window(LutSpyHealth, word, 32'h50004);
      m.read_only = 1'b1;
      return m;
    end

    m.kind = KindNone;
    return m;
  endfunction

  // A spy index that the monitor built with TestSpyDepth refuses
  function automatic bit spy_refused(lut_id_e id, int index);
    if (id == LutSpy) return (index / 2) % 512 > 11 * TestSpyDepth + 7;
    if (id == LutSpyVtx) return index >= TestSpyDepth;
    return 1'b0;
  endfunction

  // Register header values, as the specification gives them, in the order of tb_ctrl_regs.c
  localparam int HeaderItems = 153;
  localparam int unsigned HeaderExpected[HeaderItems] = '{
      32'h00000,
      32'h00004,
      32'h00008,
      32'h0000C,
      32'h00010,
      32'h00014,
      32'h00018,
      32'h0001C,
      32'h00020,
      32'h00024,
      32'h00028,
      32'h0002C,
      32'h00030,
      32'h00100,
      32'h00104,
      32'h00108,
      32'h0010C,
      32'h00110,
      32'h00114,
      32'h00118,
      32'h0011C,
      32'h00120,
      32'h00124,
      32'h00128,
      32'h0012C,
      32'h00130,
      32'h00178,
      32'h001B8,
      32'h10000,
      4608,
      32'h18000,
      1024,
      32'h1C000,
      3072,
      32'h20000,
      4096,
      32'h24000,
      384,
      32'h24800,
      384,
      32'h30000,
      32'h30004,
      32'h30008,
      32'h3000C,
      32'h3001C,
      32'h30020,
      32'h30024,
      32'h30574,
      32'h417FC,
      32'h50000,
      32'h50004,
      32'h50008,
      32'hA3B38,
      32'h81014,
      32'hB007C,
      360,
      947,
      3071,
      383,
      1023,
      32'h5453_4B31,
      32'h0001_0006,
      3564,
      16,
      4096,
      32'h3,
      32'h155,
      32'hAA,
      32'h15,
      32'h2A,
      32'h000F_0FFF,
      16,
      32'h3,
      32'h3FF,
      32'h1,
      32'hFFFF,
      32'hFFF,
      32'h1FFF,
      32'h1FF,
      32'h7,
      32'h1,
      32'hFFFF,
      32'h1,
      32'h1_FFFF,
      32'h3FF,
      32'hFFF,
      32'h1_FFFF,
      32'hFFFF,
      32'h1FFF,
      32'h1FFF,
      32'hFFFF,
      32'h3_FFFF,
      32'h3_FFFF,
      32'hFFFF,
      32'hFF_FFFF,
      32'h3,
      32'h1FFF,
      32'h01FF_E000,
      13,
      32'h0200_0000,
      25,
      32'h3,
      32'h3,
      32'h00034,
      32'h00038,
      32'h0003C,
      32'h00040,
      32'h00044,
      32'h001C0,
      32'h001C4,
      32'h001C8,
      32'h001CC,
      32'h001D0,
      32'h001D4,
      32'h40,
      32'hFF,
      32'h1,
      32'hF05,
      32'h7A,
      4,
      8,
      32'h0054_3210,
      32'h1FFF_1FFF,
      16,
      32'h1FFF_1FFF,
      16,
      32'h1F,
      32'h0001_1001,
      32'hFFF,
      32'h0040_0001,
      32'hFFF,
      32'hFF,
      32'h0001_0001,
      32'hFF,
      32'h1FFF,
      1,
      32'h00048,
      32'h0004C,
      32'h00050,
      32'h00054,
      32'h00058,
      32'h30034,
      32'h4,
      32'h200,
      32'h80,
      32'h1,
      32'h807F_FFFF,
      13,
      19,
      31,
      6,
      8,
      8192
  };

endpackage
