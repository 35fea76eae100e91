// Torsk-L1T shared types, widths and unit interfaces
package tsk_pkg;

  // Region geometry
  localparam int unsigned NumLanes = 36;
  localparam int unsigned LaneBlockCols = 6;
  localparam int unsigned LaneBlockRows = 6;
  localparam int unsigned TowersPerLane = 16;
  localparam int unsigned NumRows = 24;
  localparam int unsigned NumCols = 24;
  localparam int unsigned NumTowers = NumRows * NumCols;
  localparam int unsigned CoreLo = 4;
  localparam int unsigned CoreHi = 19;
  localparam int unsigned CoreSize = CoreHi - CoreLo + 1;
  localparam int unsigned DepthCells = 8;
  localparam int unsigned NumChannels = NumLanes * TowersPerLane * DepthCells;

  // Crossing schedule
  localparam int unsigned CyclesPerCrossing = 11;
  localparam int unsigned WordsPerFrame = 11;
  localparam int unsigned EnergyWords = 5;
  localparam int unsigned CellsPerFrame = 5;
  localparam int unsigned MaxSkew = 8;
  localparam int unsigned DeskewSlots = 3;
  localparam int unsigned NumSlices = NumLanes / 2;
  localparam int unsigned CellSlots = 2 * CellsPerFrame;
  localparam int unsigned RowsPerGroup = 3;
  localparam int unsigned NumRowGroups = NumRows / RowsPerGroup;
  localparam int unsigned VertexWindow = 11;
  localparam int unsigned MinOrbitLen = 32;
  localparam int unsigned DefaultOrbitLen = 3564;
  localparam int unsigned DefaultRecoverCount = 16;
  localparam int unsigned MaxOutLatency = 264;

  // Pipeline depth from a launch to the first output word, in cycles at the ports. The
  // top refuses an OUT_LATENCY below it.
  localparam int unsigned PipelineDepth = 140;

  // Top-level I/O register stages, counted in the port latency
  localparam int unsigned InputRegStages = 1;
  localparam int unsigned OutputRegStages = 1;

  // Halo exchange. A link word reaches the receiver this many cycles after the input register,
  // the time an in-stream word takes from the neighbour's port.
  localparam int unsigned NumXchgDirs = 8;
  localparam int unsigned NumXchgStreams = 28;
  localparam int unsigned SideStreams = 6;
  localparam int unsigned XchgDelay = 2;

  // Field widths
  localparam int unsigned XingW = 12;
  localparam int unsigned SeqW = 16;
  localparam int unsigned PhaseW = 4;
  localparam int unsigned LaneW = 6;
  localparam int unsigned TowerEtW = 10;
  localparam int unsigned CellEW = 12;
  localparam int unsigned CellTW = 12;
  localparam int unsigned TCorrW = 13;
  localparam int unsigned OffsetW = 16;
  localparam int unsigned WalkW = 13;
  localparam int unsigned FlightW = 13;
  localparam int unsigned T0W = 16;
  localparam int unsigned VtxTimeW = 12;
  localparam int unsigned EventTimeW = T0W + 1;
  localparam int unsigned TSumW = 18;
  localparam int unsigned ZW = 12;
  localparam int unsigned ZBinW = 4;
  localparam int unsigned NumZEdges = 15;
  localparam int unsigned WeightW = 16;
  localparam int unsigned WtW = WeightW + TCorrW;
  localparam int unsigned Wt2W = WeightW + 2 * TCorrW - 1;
  localparam int unsigned TowS0W = 19;
  localparam int unsigned TowS1W = 32;
  localparam int unsigned TowS2W = 43;
  localparam int unsigned TowEW = 15;
  localparam int unsigned JetS0W = 22;
  localparam int unsigned JetS1W = 35;
  localparam int unsigned JetS2W = 46;
  localparam int unsigned JetEW = 18;
  localparam int unsigned JetEtW = 17;
  localparam int unsigned RhoW = TowerEtW;
  localparam int unsigned RowSumW = 15;
  localparam int unsigned JetTimeW = 18;
  localparam int unsigned SpreadW = 16;
  localparam int unsigned EtBinW = 4;
  localparam int unsigned NumEtEdges = 15;
  localparam int unsigned FracW = 9;
  localparam int unsigned OotFracW = 10;
  localparam int unsigned ThrW = 18;
  localparam int unsigned HtW = 21;
  localparam int unsigned SeedCountW = 7;
  localparam int unsigned JetCountW = 4;
  localparam int unsigned RowW = 5;
  localparam int unsigned ColW = 5;
  localparam int unsigned TowerIdxW = 4;
  localparam int unsigned DepthW = 3;
  localparam int unsigned RecoverW = 12;
  localparam int unsigned HistShiftW = 3;
  localparam int unsigned HistBins = 64;
  localparam int unsigned HistCountW = 24;
  localparam int unsigned LaneErrCountW = 16;
  localparam int unsigned SpyDepthDefault = 32;
  localparam int unsigned SpyLaneStride = 512;

  // Calibration servo. A pass takes slot 10 of the launches m = 5 to 516 of its orbit and is
  // over at m = 520, and without crossings it takes one channel every 11 cycles.
  localparam int unsigned ServoOrbitsW = 5;
  localparam int unsigned MaxServoOrbits = 16;
  localparam int unsigned ServoWinW = 12;
  localparam int unsigned ServoEMinW = CellEW;
  localparam int unsigned ServoStepW = 8;
  localparam int unsigned ServoDeadW = 8;
  localparam int unsigned ServoMinW = 13;
  localparam int unsigned ServoCountW = 12;
  localparam int unsigned ServoCountMax = (1 << ServoCountW) - 1;
  localparam int unsigned ServoChannels = 2 * TowersPerLane * DepthCells;
  localparam int unsigned ServoChannelW = $clog2(ServoChannels);
  localparam int unsigned ServoPassFirst = 5;
  localparam int unsigned ServoPassSlots = 2 * ServoChannels;
  localparam int unsigned ServoPassEnd = ServoPassFirst + ServoPassSlots + 3;
  localparam int unsigned ServoFreeSpacing = CyclesPerCrossing;
  localparam int unsigned ServoStatW = $clog2(NumChannels + 1);

  // Narrow-jet and tau shape
  localparam int unsigned CoreEW = 15;
  localparam int unsigned IsoFieldW = 6;
  localparam int unsigned NarrowFracW = 9;
  localparam int unsigned MaxNarrowFrac = 256;
  localparam int unsigned TauEtMinW = 15;
  localparam int unsigned TauEtMinReset = 32767;
  localparam int unsigned TauCoreW = 2;
  localparam int unsigned TauCoreReset = 1;
  localparam int unsigned TauIsoW = JetEtW;

  // Jets and candidates
  localparam int unsigned NumJets = 12;
  localparam int unsigned SlotsPerGroup = 16;
  localparam int unsigned FirstCandGroup = 1;
  localparam int unsigned CandGroups = 6;
  localparam int unsigned NumCandSlots = CandGroups * SlotsPerGroup;
  localparam int unsigned PairsPerCrossing = NumJets / 2;
  localparam int unsigned TagW = 7;
  localparam int unsigned JetsPerCycle = 2;
  localparam int unsigned OutLanes = 4;
  localparam int unsigned JetsPerOutLane = NumJets / OutLanes;

  // LUT geometry (entries per bank)
  localparam int unsigned OffsetEntries = NumChannels;
  localparam int unsigned OffsetSliceEntries = 2 * TowersPerLane * DepthCells;
  localparam int unsigned WalkEntries = 1024;
  localparam int unsigned PathEntries = NumRows * DepthCells * 16;
  localparam int unsigned PathSliceEntries = 4 * DepthCells * 16;
  localparam int unsigned WeightEntries = 4096;
  localparam int unsigned ThrEntries = NumRows * 16;
  localparam int unsigned TauIsoEntries = ThrEntries;
  localparam int unsigned LutIndexW = 16;

  // Error kinds of one lane frame
  typedef enum logic [2:0] {
    ErrCrc    = 3'd0,
    ErrCount  = 3'd1,
    ErrLength = 3'd2,
    ErrXing   = 3'd3,
    ErrWindow = 3'd4,
    ErrMissing = 3'd5
  } lane_err_e;
  localparam int unsigned NumErrKinds = 6;
  typedef logic [NumErrKinds-1:0] lane_err_t;

  typedef logic [NumLanes-1:0] lane_mask_t;

  // Exchange directions, in strap bit and stream order
  typedef enum logic [2:0] {
    DirPhiLo      = 3'd0,
    DirPhiHi      = 3'd1,
    DirEtaLo      = 3'd2,
    DirEtaHi      = 3'd3,
    DirEtaLoPhiLo = 3'd4,
    DirEtaLoPhiHi = 3'd5,
    DirEtaHiPhiLo = 3'd6,
    DirEtaHiPhiHi = 3'd7
  } xchg_dir_e;
  typedef logic [NumXchgDirs-1:0] halo_src_t;
  typedef logic [XingW-1:0] xing_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [TowerEtW-1:0] tower_et_t;
  typedef logic signed [TCorrW-1:0] tcorr_t;
  typedef logic [ZBinW-1:0] zbin_t;
  typedef logic signed [VtxTimeW-1:0] vtx_time_t;
  typedef logic signed [EventTimeW-1:0] event_time_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [ColW-1:0] col_t;

  // Upset protection. A table or count word is stored with five Hamming check bits and an
  // overall parity bit, so fields of up to 26 bits are corrected and double errors detected.
  localparam int unsigned SecdedHammingW = 5;
  localparam int unsigned SecdedCheckW = SecdedHammingW + 1;
  localparam int unsigned SecdedMaxDataW = 26;
  localparam int unsigned OffsetCodeW = OffsetW + SecdedCheckW;
  localparam int unsigned WalkCodeW = WalkW + SecdedCheckW;
  localparam int unsigned FlightCodeW = FlightW + SecdedCheckW;
  localparam int unsigned WeightCodeW = WeightW + SecdedCheckW;
  localparam int unsigned ThrCodeW = ThrW + SecdedCheckW;
  localparam int unsigned TauIsoCodeW = TauIsoW + SecdedCheckW;
  localparam int unsigned HistCodeW = HistCountW + SecdedCheckW;
  localparam int unsigned ServoCountCodeW = 2 * ServoCountW + SecdedCheckW;
  localparam int unsigned MemInitWords = 8192;
  localparam int unsigned MemInitAddrW = $clog2(MemInitWords);
  localparam int unsigned UpsetCountW = 7;
  localparam int unsigned UpsetCopyW = 6;
  localparam int unsigned UpsetAddrW = 13;
  localparam int unsigned UpsetStatW = 32;
  localparam int unsigned ScrubSpacing = CyclesPerCrossing;

  // Units that report table and count reads, in the order of their ports on control
  localparam int unsigned UpsetSources = 4;
  localparam int unsigned UpsetSrcTcorr = 0;
  localparam int unsigned UpsetSrcWeight = 1;
  localparam int unsigned UpsetSrcClassify = 2;
  localparam int unsigned UpsetSrcMonitor = 3;

  // Units with three-copy registers outside control, in the order of their ports on control
  localparam int unsigned TmrUnits = 6;
  localparam int unsigned TmrXchg = 0;
  localparam int unsigned TmrTcorr = 1;
  localparam int unsigned TmrWeight = 2;
  localparam int unsigned TmrClassify = 3;
  localparam int unsigned TmrOut = 4;
  localparam int unsigned TmrServo = 5;

  // Table numbers of UPSET_LOC
  typedef enum logic [3:0] {
    MemOffset = 4'd0,
    MemWalk = 4'd1,
    MemPath = 4'd2,
    MemWeight = 4'd3,
    MemThrDelayed = 4'd4,
    MemThrEarly = 4'd5,
    MemTauIso = 4'd6,
    MemHist = 4'd7,
    MemServoCount = 4'd8
  } upset_mem_e;

  // Reads of one unit in one cycle, already gated by UPSET_EN. found marks an uncorrectable
  // word seen by any read, the scrubber's included, and names the first by table, copy and
  // address.
  typedef struct packed {
    logic [UpsetCountW-1:0] corrected;
    logic [UpsetCountW-1:0] uncorrectable;
    logic found;
    upset_mem_e memory;
    logic [UpsetCopyW-1:0] copy;
    logic [UpsetAddrW-1:0] addr;
  } upset_report_t;

  // Memory initialization, one word address of every table and count RAM per cycle
  typedef struct packed {
    logic valid;
    logic [MemInitAddrW-1:0] addr;
  } mem_init_t;

  // Whether a crossing's cells used an uncorrectable word, weighting to the classifier once
  // per crossing
  typedef struct packed {
    logic valid;
    seq_t seq;
    logic upset;
  } xing_upset_t;

  // Check column of data bit i: the i-th integer from 3 up that is not a power of two
  function automatic logic [SecdedHammingW-1:0] secded_column(input int unsigned index);
    logic [SecdedHammingW-1:0] column;
    int unsigned seen;
    column = '0;
    seen   = 0;
    for (int unsigned value = 3; value < (1 << SecdedHammingW); value++) begin
      if ((value & (value - 1)) != 0) begin
        if (seen == index) column = SecdedHammingW'(value);
        seen++;
      end
    end
    return column;
  endfunction

  // Crossing context, stamped by the timer at launch and completed by the receiver
  typedef struct packed {
    xing_t xing;
    seq_t seq;
    logic [1:0] seq_mod3;
    logic bank;
    logic first;
    logic snap;
    lane_mask_t lane_mask;
    lane_err_t err;
    logic vtx_valid;
    zbin_t zbin;
    logic time_from_vtx;
    logic prev_used;
  } ctx_t;

  // Servo bits of a crossing. They ride beside the context from the servo to the receiver and
  // from there with the cells, so the units after time correction never see them.
  typedef struct packed {
    logic obank;
    logic mark;
    logic pass;
  } servo_ctx_t;

  // Banked physics parameters
  typedef enum logic [1:0] {
    Win3 = 2'd0,
    Win5 = 2'd1,
    Win7 = 2'd2,
    Win9 = 2'd3
  } win_e;

  typedef struct packed {
    win_e window;
    tower_et_t seed_thr;
    logic pu_en;
    logic signed [T0W-1:0] t0;
    logic [CellEW-1:0] e_min;
    logic [TCorrW-1:0] t_max;
    logic [FracW-1:0] frac_min;
    logic [HistShiftW-1:0] hist_shift;
    logic vtx_time_en;
    logic signed [T0W-1:0] vtx_t_offset;
    logic oot_en;
    logic [JetEtW-1:0] oot_thr;
    logic [OotFracW-1:0] oot_frac;
    logic [NumZEdges-1:0][ZW-1:0] z_edge;
    logic [NumEtEdges-1:0][JetEtW-1:0] et_edge;
  } cfg_t;

  // LUT access bus from control to the units
  typedef enum logic [3:0] {
    LutOffset = 4'd0,
    LutWalk = 4'd1,
    LutPath = 4'd2,
    LutWeight = 4'd3,
    LutThrDelayed = 4'd4,
    LutThrEarly = 4'd5,
    LutMon = 4'd6,
    LutHist = 4'd7,
    LutSpy = 4'd8,
    LutSpyVtx = 4'd9,
    LutSpyHealth = 4'd10,
    LutTauIso = 4'd11
  } lut_id_e;

  typedef enum logic [1:0] {
    BankSel0 = 2'd0,
    BankSel1 = 2'd1,
    BankSelBoth = 2'd2
  } bank_sel_e;

  typedef struct packed {
    logic valid;
    logic write;
    lut_id_e id;
    bank_sel_e bank;
    logic [LutIndexW-1:0] index;
    logic [31:0] wdata;
  } lut_req_t;

  typedef struct packed {
    logic ack;
    logic err;
    logic [31:0] rdata;
  } lut_rsp_t;

  // Calibration servo ports. An offset access is presented in the offset RAM's cycle and its
  // word returns a cycle later. A count read clears the word and returns it two cycles later.
  // Banked servo parameters, kept out of cfg_t because only the servo reads them
  typedef struct packed {
    logic [ServoOrbitsW-1:0] orbits;
    logic [ServoWinW-1:0] win;
    logic [ServoEMinW-1:0] emin;
    logic [ServoStepW-1:0] step;
    logic [ServoDeadW-1:0] dead;
    logic [ServoMinW-1:0] min_count;
  } servo_cfg_t;

  // Banked shape parameters, kept out of cfg_t because only the jet finder and the classifier
  // read them
  typedef struct packed {
    logic [TauCoreW-1:0] tau_core;
    logic [NarrowFracW-1:0] narrow_frac;
    logic [TauEtMinW-1:0] tau_et_min;
  } shape_cfg_t;

  typedef struct packed {
    logic [ServoWinW-1:0]  win;
    logic [ServoEMinW-1:0] emin;
  } servo_filter_t;

  typedef struct packed {
    logic en;
    logic we;
    logic bank;
    logic [ServoChannelW-1:0] channel;
    logic [OffsetW-1:0] wdata;
  } servo_offset_req_t;

  // A read of a clearing orbit takes no count, so an upset in it is not reported
  typedef struct packed {
    logic read;
    logic clear;
    logic [ServoChannelW-1:0] channel;
  } servo_count_req_t;

  typedef struct packed {
    logic [ServoCountW-1:0] high;
    logic [ServoCountW-1:0] low;
  } servo_count_t;

  typedef enum logic [2:0] {
    ServoIdle = 3'd0,
    ServoClearing = 3'd1,
    ServoAccumulating = 3'd2,
    ServoPass = 3'd3,
    ServoWaiting = 3'd4,
    ServoAbandoned = 3'd5
  } servo_phase_e;

  // Servo state as software and the APB checks see it, with the current launch applied
  typedef struct packed {
    logic owned;
    logic obank;
    logic frozen;
    logic release_run;
    servo_phase_e phase;
    logic [3:0] orbit;
    logic locked;
    logic pass_busy;
    logic [31:0] steps;
    logic [ServoStatW-1:0] up;
    logic [ServoStatW-1:0] down;
    logic [ServoStatW-1:0] low;
    logic [ServoStatW-1:0] clamped;
  } servo_view_t;

  // Lane health, saved and restored by the input spy
  typedef struct packed {
    lane_mask_t sticky;
    logic [NumLanes-1:0][RecoverW-1:0] count;
  } health_t;

  // Per-crossing flag events, output to the monitor
  typedef struct packed {
    logic err_flag;
    logic time_from_vtx;
    logic [JetCountW-1:0] n_prompt;
    logic [JetCountW-1:0] n_delayed;
    logic [JetCountW-1:0] n_early;
    logic [JetCountW-1:0] n_vetoed;
    logic [JetCountW-1:0] n_narrow;
    logic [JetCountW-1:0] n_tau;
    logic [JetCountW-1:0] n_narrow_delayed;
    logic upset;
  } flag_event_t;

  // Raw cell record as carried on a lane
  typedef struct packed {
    logic sat;
    logic [CellTW-1:0] time_raw;
    logic [CellEW-1:0] energy;
    logic [DepthW-1:0] depth;
    logic [TowerIdxW-1:0] tower;
  } cell_rec_t;

  // Receiver to time correction, one per slice and cycle
  typedef struct packed {
    logic valid;
    logic lane_odd;
    cell_rec_t rec;
    logic bank;
    logic obank;
    logic mark;
    zbin_t zbin;
    logic seq_par;
  } slice_cell_t;

  // Time correction to weighting and the monitor
  typedef struct packed {
    logic valid;
    logic lane_odd;
    logic [TowerIdxW-1:0] tower;
    logic [DepthW-1:0] depth;
    logic [CellEW-1:0] energy;
    logic sat;
    tcorr_t tcorr;
    logic bank;
    logic seq_par;
    logic upset;
  } corr_cell_t;

  // Weighting to the tower accumulator
  typedef struct packed {
    logic valid;
    logic lane_odd;
    logic [TowerIdxW-1:0] tower;
    logic [CellEW-1:0] energy;
    logic timed;
    logic [WeightW-1:0] w;
    logic signed [WtW-1:0] wt;
    logic [Wt2W-1:0] wt2;
    logic seq_par;
  } wcell_t;

  // Tower time moments
  typedef struct packed {
    logic [TowS0W-1:0] s0;
    logic signed [TowS1W-1:0] s1;
    logic [TowS2W-1:0] s2;
    logic [TowEW-1:0] e;
    logic [TowEW-1:0] e_timed;
  } tower_mom_t;

  // Window sums of the moments around one seed
  typedef struct packed {
    logic [JetS0W-1:0] s0;
    logic signed [JetS1W-1:0] s1;
    logic [JetS2W-1:0] s2;
    logic [JetEW-1:0] e;
    logic [JetEW-1:0] e_timed;
  } jet_mom_t;

  typedef logic [RowsPerGroup-1:0][NumCols-1:0][TowerEtW-1:0] et_rows_t;
  typedef tower_mom_t [RowsPerGroup-1:0][NumCols-1:0] mom_rows_t;

  // Jet finder candidate and sorter rank
  typedef struct packed {
    logic valid;
    logic [JetEtW-1:0] et;
    row_t eta;
    col_t phi;
    logic [JetEtW-1:0] e_prev;
    logic [CoreEW-1:0] e_core;
  } cand_t;

  typedef struct packed {
    logic valid;
    logic [TagW-1:0] tag;
    logic [JetEtW-1:0] et;
    row_t eta;
    col_t phi;
    logic [JetEtW-1:0] e_prev;
    logic [CoreEW-1:0] e_core;
  } rank_t;

  // Timed jet, jet timing to the classifier
  typedef struct packed {
    logic valid;
    logic [JetEtW-1:0] et;
    row_t eta;
    col_t phi;
    logic s0_pos;
    logic signed [JetTimeW-1:0] time_q;
    logic [SpreadW-1:0] spread;
    logic [JetEW-1:0] e;
    logic [JetEW-1:0] e_timed;
    logic [JetEtW-1:0] e_prev;
    logic [CoreEW-1:0] e_core;
  } tjet_t;

  // Flagged jet, classifier to the output
  typedef struct packed {
    logic valid;
    logic timed;
    logic prompt;
    logic delayed;
    logic early;
    logic vetoed;
    logic [EtBinW-1:0] et_bin;
    logic [JetEtW-1:0] et;
    row_t eta;
    col_t phi;
    logic signed [JetTimeW-1:0] time_q;
    logic [SpreadW-1:0] spread;
    logic [JetEtW-1:0] e_prev;
    logic narrow;
    logic tau;
    logic [IsoFieldW-1:0] e_iso;
  } fjet_t;

  typedef struct packed {
    logic [JetCountW-1:0] n_delayed;
    logic [JetCountW-1:0] n_early;
    logic [JetCountW-1:0] n_prompt;
    logic [JetCountW-1:0] n_vetoed;
    logic [JetCountW-1:0] n_narrow;
    logic [JetCountW-1:0] n_tau;
    logic [JetCountW-1:0] n_narrow_delayed;
    logic [HtW-1:0] ht_delayed;
    logic upset;
  } summary_t;

  // Output and lane framing
  localparam logic [7:0] CrcPoly = 8'h07;
  localparam logic [7:0] CrcInit = 8'hFF;
  localparam logic [31:0] BlockId = 32'h5453_4B31;

  function automatic logic [7:0] crc8_word(input logic [7:0] crc_in, input logic [31:0] word,
                                           input int unsigned nbits);
    logic [7:0] crc;
    crc = crc_in;
    for (int i = 31; i >= 0; i--) begin
      if (i < int'(nbits)) begin
        if (crc[7] ^ word[i]) crc = {crc[6:0], 1'b0} ^ CrcPoly;
        else crc = {crc[6:0], 1'b0};
      end
    end
    return crc;
  endfunction

  // Lane geometry, for elaboration-time indices only
  function automatic int unsigned lane_first_row(input int unsigned lane);
    return (lane / LaneBlockCols) * 4;
  endfunction

  function automatic int unsigned lane_first_col(input int unsigned lane);
    return (lane % LaneBlockCols) * 4;
  endfunction

  function automatic int unsigned tower_lane(input int unsigned row, input int unsigned col);
    return (row / 4) * LaneBlockCols + col / 4;
  endfunction

  function automatic int unsigned win_half(input win_e window);
    return int'(window) + 1;
  endfunction

  // Half width of the tau core, clipped to the window: C = 1, 3, 5, and 3 acts as 2
  function automatic logic [1:0] core_half(input logic [TauCoreW-1:0] tau_core, input win_e window);
    logic [1:0] half;
    half = (tau_core == 2'd3) ? 2'd2 : tau_core;
    return (window == Win3 && half > 2'd1) ? 2'd1 : half;
  endfunction

endpackage
