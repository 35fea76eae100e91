// Jet finder types, stage counts and the pile-up reciprocal table
package tsk_jetfind_pkg;

  import tsk_pkg::*;

  // Datapath widths
  localparam int unsigned GroupW = $clog2(NumRowGroups);
  localparam int unsigned MaxHalf = 4;
  localparam int unsigned WindowHalfW = $clog2(MaxHalf + 1);
  localparam int unsigned RingCountW = $clog2(NumCols + 1);
  localparam int unsigned RingSumW = RowSumW;
  localparam int unsigned ReciprocalW = RingSumW + 1;
  localparam int unsigned ReciprocalShiftW = 3;
  localparam int unsigned ProductW = RingSumW + ReciprocalW;
  localparam int unsigned StripSumW = $clog2((2 * MaxHalf + 1) * ((1 << TowerEtW) - 1) + 1);
  localparam int unsigned SeedRankW = $clog2(CoreSize + 1);
  localparam int unsigned OrdinalW = $clog2(RowsPerGroup * CoreSize + 1);

  // Core plane, C = 1, 3 or 5
  localparam int unsigned CoreMaxHalf = 2;
  localparam int unsigned CoreHalfW = $clog2(CoreMaxHalf + 1);

  // Rows 3g-4 to 3g+6 around a center group g
  localparam int unsigned WindowRows = RowsPerGroup + 2 * MaxHalf;

  // Stages of each part, from its input to its registered output
  localparam int unsigned PileupStages = 6;
  localparam int unsigned StripStages = 2;
  localparam int unsigned CenterDelay = 2;
  localparam int unsigned SeedStages = 2;
  localparam int unsigned CompactStages = 2;
  localparam int unsigned JetfindDepth = PileupStages + StripStages + CenterDelay + SeedStages
      + CompactStages;
  localparam int unsigned JetfindLatency = JetfindDepth + FirstCandGroup;

  // One input beat as it moves down the pipeline
  typedef struct packed {
    logic valid;
    logic [GroupW-1:0] group;
    logic entry;
    win_e window;
    tower_et_t seed_thr;
    logic pu_en;
    logic [CoreHalfW-1:0] core_half;
  } beat_t;

  typedef logic [RowsPerGroup-1:0][CoreSize-1:0][StripSumW-1:0] strip_sum_t;
  typedef logic [RowsPerGroup-1:0][CoreSize-1:0][TowerEtW-1:0] strip_max_t;
  typedef logic [RowsPerGroup-1:0][CoreSize-1:0] seed_flags_t;
  typedef logic [RowsPerGroup-1:0][CoreSize-1:0][SeedRankW-1:0] seed_rank_t;
  typedef logic [RowsPerGroup-1:0][CoreSize-1:0][JetEtW-1:0] jet_et_t;
  typedef logic [RowsPerGroup-1:0][CoreSize-1:0][CoreEW-1:0] core_et_t;

  // Pile-up reciprocal
  typedef struct packed {
    logic [ReciprocalW-1:0] multiplier;
    logic [ReciprocalShiftW-1:0] shift;
  } reciprocal_t;

  typedef reciprocal_t [2**RingCountW-1:0] reciprocal_table_t;

  // With l = clog2(n) and m = ceil(2^(15+l) / n), floor(s * m / 2^(15+l)) equals
  // floor(s / n) for every 15-bit s, because the rounding error of m adds less than 1/n.
  function automatic reciprocal_t reciprocal_entry(input int unsigned n);
    reciprocal_t entry;
    longint unsigned scale;
    scale = longint'(1) << (RingSumW + $clog2(n));
    entry.multiplier = ReciprocalW'((scale + longint'(n) - 1) / longint'(n));
    entry.shift = ReciprocalShiftW'($clog2(n));
    return entry;
  endfunction

  // Counts of 0 and above 24 keep a zero entry
  function automatic reciprocal_table_t reciprocal_table();
    reciprocal_table_t table_out;
    table_out = '0;
    for (int unsigned n = 1; n <= NumCols; n++) begin
      table_out[n] = reciprocal_entry(n);
    end
    return table_out;
  endfunction

  localparam reciprocal_table_t ReciprocalTable = reciprocal_table();

  function automatic logic [TowerEtW-1:0] max_et(input logic [TowerEtW-1:0] a,
                                                 input logic [TowerEtW-1:0] b);
    return (a > b) ? a : b;
  endfunction

endpackage
