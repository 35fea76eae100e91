// Transaction model of tsk_top, cycle-stepped at the ports
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <tuple>
#include <vector>

namespace tsk {

constexpr int kLanes = 36;
constexpr int kOutLanes = 4;
constexpr int kRows = 24;
constexpr int kCols = 24;
constexpr int kWords = 11;
constexpr int kMaxJets = 12;
constexpr int kStreams = 28;  // exchange streams each way
constexpr int kHaloDirs = 8;

constexpr int kOffsetEntries = 4608;
constexpr int kWalkEntries = 1024;
constexpr int kPathEntries = 3072;
constexpr int kWeightEntries = 4096;
constexpr int kThrEntries = 384;
constexpr int kTauIsoEntries = 384;

using Frame = std::array<uint32_t, kWords>;
using TowerMap = std::array<std::array<uint32_t, kCols>, kRows>;

// Address map
namespace addr {
constexpr uint32_t kId = 0x00000, kVersion = 0x00004, kCtrl = 0x00008, kStatus = 0x0000C;
constexpr uint32_t kErr = 0x00010, kIrqEn = 0x00014, kOrbitLen = 0x00018, kRecover = 0x0001C;
constexpr uint32_t kCrossing = 0x00020, kOrbit = 0x00024, kSticky0 = 0x00028, kSticky1 = 0x0002C;
constexpr uint32_t kOrbitLenActive = 0x00030;
constexpr uint32_t kServoCtrl = 0x00034, kServoStatus = 0x00038, kServoSteps = 0x0003C;
constexpr uint32_t kServoMoves = 0x00040, kServoSkips = 0x00044;
constexpr uint32_t kUpsetCtrl = 0x00048, kUpsetCorr = 0x0004C, kUpsetUncorr = 0x00050;
constexpr uint32_t kUpsetLoc = 0x00054, kUpsetVote = 0x00058;
constexpr uint32_t kWindow = 0x00100, kSeedThr = 0x00104, kPuEn = 0x00108, kT0 = 0x0010C;
constexpr uint32_t kEMin = 0x00110, kTMax = 0x00114, kFracMin = 0x00118, kHistShift = 0x0011C;
constexpr uint32_t kVtxTimeEn = 0x00120, kVtxTOffset = 0x00124;
constexpr uint32_t kOotEn = 0x00128, kOotThr = 0x0012C, kOotFrac = 0x00130;
constexpr uint32_t kTauCore = 0x00134, kNarrowFrac = 0x00138, kTauEtMin = 0x0013C;
constexpr uint32_t kZEdge = 0x00140, kEtEdge = 0x00180;
constexpr uint32_t kServoOrbits = 0x001C0, kServoWin = 0x001C4, kServoEmin = 0x001C8;
constexpr uint32_t kServoStep = 0x001CC, kServoDead = 0x001D0, kServoMin = 0x001D4;
constexpr uint32_t kOffset = 0x10000, kWalk = 0x18000, kPath = 0x1C000, kWeight = 0x20000;
constexpr uint32_t kThrDelayed = 0x24000, kThrEarly = 0x24800, kTauIso = 0x25000;
constexpr uint32_t kMonCtrl = 0x30000, kSnapOrbit = 0x30004, kSnapSkipped = 0x30008;
constexpr uint32_t kSnapCrossings = 0x3000C, kSnapPrompt = 0x30010, kSnapDelayed = 0x30014;
constexpr uint32_t kSnapEarly = 0x30018, kSnapErrXing = 0x3001C, kSnapVtxTime = 0x30020;
constexpr uint32_t kSnapVetoed = 0x30024, kSnapNarrow = 0x30028, kSnapTau = 0x3002C;
constexpr uint32_t kSnapNarrowDelayed = 0x30030, kSnapUpset = 0x30034;
constexpr uint32_t kSnapLaneErr = 0x30100;
constexpr uint32_t kHist = 0x40000;
constexpr uint32_t kSpyCtrl = 0x50000, kSpySticky0 = 0x50004, kSpySticky1 = 0x50008;
constexpr uint32_t kSpyData = 0x80000, kSpyVtx = 0xB0000;
}  // namespace addr

constexpr uint32_t kVersionValue = 0x00010006;

uint8_t crc8_bits(uint8_t crc, uint32_t value, int bits);
uint8_t frame_crc(const Frame& frame);
Frame seal_frame(Frame frame);  // writes the CRC into bits 31:24 of word 0

int64_t floor_div(__int128 num, __int128 den);
uint64_t isqrt_u128(unsigned __int128 value);
int32_t sign_extend(uint32_t value, int bits);

// SECDED code of the table and count RAM words: a field of width bits below five check bits
// and the parity bit on top
uint32_t secded_column(int bit);
uint32_t secded_encode(uint32_t field, int width);
enum class WordState : uint8_t { kClean, kCorrected, kUncorrectable, kUnknown };
struct WordRead {
  uint32_t field = 0;
  WordState state = WordState::kClean;
};
WordRead secded_decode(uint32_t word, int width);

// Tables and count RAMs, numbered as in UPSET_LOC
enum UpsetTable {
  kTableOffset,
  kTableWalk,
  kTablePath,
  kTableWeight,
  kTableThrDelayed,
  kTableThrEarly,
  kTableTauIso,
  kTableHist,
  kTableServoCount,
  kUpsetTables
};
constexpr int kLutTables = 7;  // the tables that LUT writes load
struct TableShape {
  const char* name;
  int field;   // field width
  int copies;
  int words;   // per copy, both banks
};
const TableShape& table_shape(int table);

// A stored word: table, copy and word address within the copy
struct WordPlace {
  int table = 0, copy = 0, addr = 0;
};
// Every copy of a LUT entry of a bank
std::vector<WordPlace> entry_places(int table, int bank, int entry);
// The bank and entry that a stored table word holds
void place_entry(const WordPlace& place, int& bank, int& entry);
// The copy that an APB read of an entry decodes
int apb_read_copy(int table, int entry);
// Table and entry of a LUT window address, false outside the windows
bool lut_address(uint32_t paddr, int& table, int& entry);
uint32_t upset_loc_value(const WordPlace& place);

// Window sums of one jet and the values derived from them
struct Moments {
  int64_t s0 = 0;
  int64_t s1 = 0;
  __int128 s2 = 0;
  int64_t e = 0;
  int64_t et = 0;
};
int32_t jet_time(const Moments& m);
uint32_t jet_spread(const Moments& m);

// Calibration servo: one channel's move from its count word (L in 11:0, H in 23:12)
struct ServoMove {
  int32_t offset = 0;  // the new offset
  int move = 0;        // +1, -1 or 0
  bool low = false;    // N below SERVO_MIN
  bool clamped = false;
};
ServoMove servo_decide(uint32_t counts, int32_t offset, uint32_t step, uint32_t dead,
                       uint32_t min);

// Servo state as SERVO_STATUS and the step counts give it
struct ServoState {
  bool owned = false;
  int obank = 0;
  bool frozen = false, release = false;
  int phase = 0;  // 0 idle, 1 clearing, 2 accumulating, 3 pass, 4 waiting, 5 abandoned
  int orbit = 0;
  uint32_t steps = 0, up = 0, down = 0, low = 0, clamped = 0;
};

// One configuration bank, fields kept as written (raw bits)
struct Bank {
  uint32_t window = 0, seed_thr = 0, pu_en = 0, t0 = 0, e_min = 0, t_max = 4096, frac_min = 0,
           hist_shift = 0, vtx_time_en = 0, vtx_t_offset = 0;
  uint32_t oot_en = 0, oot_thr = 0, oot_frac = 0;
  uint32_t servo_orbits = 1, servo_win = 64, servo_emin = 0, servo_step = 1, servo_dead = 0,
           servo_min = 1;
  uint32_t tau_core = 1, narrow_frac = 0, tau_et_min = 32767;
  std::array<uint32_t, 15> z_edge{};
  std::array<uint32_t, 15> et_edge{};
  std::vector<uint32_t> offset = std::vector<uint32_t>(kOffsetEntries, 0);
  std::vector<uint32_t> walk = std::vector<uint32_t>(kWalkEntries, 0);
  std::vector<uint32_t> path = std::vector<uint32_t>(kPathEntries, 0);
  std::vector<uint32_t> weight = std::vector<uint32_t>(kWeightEntries, 0);
  std::vector<uint32_t> thr_delayed = std::vector<uint32_t>(kThrEntries, 0);
  std::vector<uint32_t> thr_early = std::vector<uint32_t>(kThrEntries, 0);
  std::vector<uint32_t> tau_iso = std::vector<uint32_t>(kTauIsoEntries, 0);
  void reset_registers();
};

// A cell after correction, kept for the double-precision check
struct CellTrace {
  int row, col;
  int32_t t;
  uint32_t w;
  uint32_t e;
};

// A valid record of an unmasked lane whose saturation bit is clear, after time correction
struct CellTime {
  int lane, record, channel, row;
  uint32_t energy;
  int32_t t;
  bool counted;  // in the histograms and servo counts, not treated as saturated
  int bin;       // histogram bin
};

// A datapath read of an uncorrectable or unknown word, once per cell or jet and table
struct UsedWord {
  WordPlace place;
  bool jet = false;
};

// The stored tables as a crossing's reads find them. Without a reader the bank's fields are
// read as clean words.
class TableReader {
 public:
  virtual ~TableReader() = default;
  virtual WordRead read(const WordPlace& place) const = 0;
};
struct TableView {
  const TableReader* reader = nullptr;
  int bank = 0, obank = 0;
};

struct Jet {
  int row, col;
  uint32_t et;
  Moments m;
  int32_t time;
  uint32_t spread;
  uint32_t et_bin;
  uint32_t e_prev;
  bool timed, late, vetoed, delayed, early, prompt;
  uint32_t e_core, e_iso;
  uint32_t iso_limit;  // the TAU_ISO entry of the jet's ring and ET bin
  bool narrow, tau;
};

// Core half-width of a jet: TAU_CORE 0, 1, 2 give 0, 1, 2 and 3 acts as 2, never beyond the
// window's half-width
int core_half(uint32_t tau_core, int window_half);

// Everything one crossing's physics gives
struct Physics {
  TowerMap et{};
  TowerMap et_sub{};
  TowerMap prev{};  // previous-crossing map P, zero when it does not count
  bool prev_used = false;
  std::array<std::array<Moments, kCols>, kRows> tower{};
  std::vector<CellTrace> cells;
  std::vector<int> seeds;  // raster index
  std::vector<Jet> jets;   // reported, rank order
  uint32_t delayed = 0, vetoed = 0, early = 0, prompt = 0, ht = 0;
  uint32_t narrow = 0, tau = 0, narrow_delayed = 0;
  std::array<std::array<uint32_t, 64>, kRows> hist{};
  int half = 1;
  std::vector<CellTime> times;
  std::vector<UsedWord> bad;      // uncorrectable words used
  std::vector<UsedWord> unknown;  // words used that were never written since power-up
  bool upset = false;             // a table word used was uncorrectable
};

// Event time of a crossing from its bank and its taken vertex (Event time under Vertex)
struct EventTime {
  int32_t e = 0;
  bool from_vtx = false;
};
EventTime event_time(const Bank& bank, bool vtx_taken, bool t_valid, uint32_t t);

// previous is the ET' map of the crossing before, or null when it does not count
Physics run_physics(const Bank& bank, const std::array<bool, kLanes>& masked,
                    const std::array<Frame, kLanes>& frames, uint32_t zbin, int32_t event_time,
                    const TowerMap* previous = nullptr, const TableView& view = TableView{});
uint32_t z_bin(const Bank& bank, int32_t z);

// SPY_VTX entry of a taken vertex, or 0
uint32_t spy_vtx_entry(bool taken, uint32_t z, bool t_valid, uint32_t t);

// Halo exchange routing: the in-stream a lane takes under a strap (-1 for its link), and the
// lane an out-stream carries
int halo_source(int lane, uint32_t strap);
int out_stream_lane(int stream);

// Inputs sampled at one rising edge
struct PortsIn {
  bool rst_n = false;
  bool bc0 = false;
  uint64_t lane_valid = 0, lane_sof = 0;
  std::array<uint32_t, kLanes> lane_data{};
  bool vtx_valid = false;
  uint32_t vtx_crossing = 0, vtx_z = 0;
  bool vtx_t_valid = false;
  uint32_t vtx_t = 0;
  uint32_t halo_src = 0;
  uint32_t xchg_valid = 0, xchg_sof = 0;
  std::array<uint32_t, kStreams> xchg_data{};
  bool psel = false, penable = false, pwrite = false;
  uint32_t paddr = 0, pwdata = 0, pstrb = 0, pprot = 0;
};

// Out-streams as they stand between two edges
struct XchgOut {
  uint32_t valid = 0, sof = 0;
  std::array<uint32_t, kStreams> data{};
};

// APB outputs as the master samples them at that edge
struct ApbOut {
  uint32_t prdata = 0;
  bool pready = false, pslverr = false;
};

struct OutFrame {
  uint64_t seq;
  int64_t launch;
  uint32_t crossing;
  std::array<Frame, kOutLanes> words;
  Physics physics;
  bool vtx_taken = false;
  int32_t z = 0;
  bool vtx_t_valid = false;
  int32_t vtx_t = 0;
  EventTime time;
  std::array<bool, kLanes> masked{};
  std::array<uint32_t, kLanes> kinds{};
  uint32_t oot_en = 0, oot_thr = 0, oot_frac = 0;  // of the crossing's bank
  uint32_t tau_core = 0, narrow_frac = 0, tau_et_min = 0;
  int obank = 0;
  uint32_t orbit = 0;
  bool marked = false;  // counted by the servo
  // Header bit 14 is set once the reads are known to be reported, and may be either when
  // UPSET_EN changed while the crossing was in flight
  bool upset_settled = false, upset_either = false;
};

struct MonCounts {
  uint32_t crossings = 0, prompt = 0, delayed = 0, early = 0, errxing = 0, vtxtime = 0;
  uint32_t vetoed = 0, narrow = 0, tau = 0, narrow_delayed = 0;
  std::array<std::array<uint32_t, 6>, kLanes> lane_err{};
  std::array<std::array<uint32_t, 64>, kRows> hist{};
  uint32_t upset = 0, upset_either = 0;  // frames with the upset bit, and those that may have it
  // What each slice's histogram RAM holds of the sums, by slice, ring within its block row, bin
  std::array<std::array<std::array<uint32_t, 64>, 4>, 18> part{};
};

// A report of an upset: a counted read, a write-back, a found word or a vote difference, some
// time in cycles lo to hi
enum class ReportKind { kCorrected, kUncorrectable, kFound, kVote };
struct Report {
  ReportKind kind;
  int64_t lo, hi;
  WordPlace place;
  bool maybe = false;  // may not be reported at all
  bool settled = false;
};

// Range that a count register may read
struct CountRange {
  uint32_t min = 0, max = 0;
  bool exact() const { return min == max; }
};

// Registers whose value moves on its own, sampled once per cycle
struct Volatile {
  int64_t cycle = 0;
  uint32_t ctrl = 0, status = 0, err = 0, crossing = 0, orbit = 0, sticky0 = 0, sticky1 = 0,
           mon_ctrl = 0, spy_ctrl = 0;
  uint32_t err_dontcare = 0, status_dontcare = 0, mon_dontcare = 0, ctrl_dontcare = 0;
  bool irq = false;
  bool irq_dontcare = false;
};

class Model : public TableReader {
 public:
  Model(int out_latency, int spy_depth);

  // Readout of crossing N relative to T_N, in lane cycles. The receiver sees a link word two
  // port cycles after it arrives and an in-stream word as it arrives, so that an in-stream
  // word of port cycle c counts as a lane word of cycle c - 2.
  static constexpr int kReadout = 19;

  // Crossing number launched at the next edge given its bc0 input, or -1
  int peek_launch(const PortsIn& in) const;

  // One rising edge: inputs and the APB outputs sampled at it
  void step(const PortsIn& in, const ApbOut& apb);

  // APB outputs the model would give at the next edge, for running the harness on the model alone
  ApbOut respond(const PortsIn& in) const;
  bool irq() const { return (err_ & irq_en_) != 0; }

  // Called after step() for read checks that wait for later history
  void flush_checks(bool final_pass);

  // irq_o seen at a cycle agrees with the model near that cycle
  bool irq_near(int64_t at, bool value) const;

  std::deque<OutFrame> expected;  // frames in launch order, popped by the checker
  std::vector<std::string> errors;
  std::function<void(const std::string&)> on_error;

  int64_t cycle() const { return cycle_; }
  bool active() const { return active_; }
  uint32_t halo() const { return halo_; }
  bool synced() const { return state_ == State::kSync; }
  bool waiting() const { return state_ == State::kWait; }
  int64_t last_launch() const { return last_launch_; }
  uint32_t last_crossing() const { return last_crossing_; }
  uint32_t orbit_len_active() const { return orbit_len_active_; }
  int active_bank() const { return active_bank_; }
  bool commit_armed() const { return commit_armed_; }
  bool hold() const { return cycle_ >= hold_from_ && cycle_ < hold_until_; }
  int64_t hold_until() const { return hold_until_; }
  bool snapshot_held() const { return snap_held_; }
  uint64_t launches() const { return launch_count_; }
  const Bank& bank(int index) const { return banks_[index]; }
  uint32_t err() const { return err_; }
  uint32_t sticky_word(int word) const;
  int64_t drain_cycle() const;  // when the last launched crossing's frame has been sent
  int64_t last_x0_launch() const { return last_x0_launch_; }
  uint32_t out_latency() const { return latency_; }
  const std::map<uint32_t, MonCounts>& monitor() const { return mon_; }
  uint64_t apb_completed() const { return apb_completed_; }
  bool spy_running() const { return capturing() || playing(); }
  bool spy_capturing() const { return capturing(); }
  bool spy_playing() const { return playing(); }
  bool spy_lanes_held() const { return live_blocked_; }

  // Calibration servo
  const ServoState& servo() const { return servo_view_; }
  int offset_bank() const { return last_obank_; }
  uint32_t servo_count(int channel) const { return servo_counts_[channel]; }

  // Upset protection. The stored words are what the backdoor reads, and a test flips the same
  // bits here as in the block, between two edges.
  WordRead read(const WordPlace& place) const override;
  uint32_t stored_word(const WordPlace& place) const;
  bool word_known(const WordPlace& place) const;
  void flip_word(const WordPlace& place, uint32_t mask);
  // Every table word known to hold the zero code word, as after MEM_INIT, for model runs
  // without the block
  void clear_tables();
  // A word found at power-up, read through the backdoor
  void set_stored_word(const WordPlace& place, uint32_t word);
  // Count words: a histogram word of the orbit whose counts the slice's RAM holds, by the
  // word's ring, and a channel's servo count word
  void flip_hist_word(uint32_t orbit, int slice, int row, int bin, uint32_t mask);
  void flip_servo_count(int channel, uint32_t mask);
  // A three-copy register whose copies differ for one cycle from this one
  void note_vote(int64_t at);
  bool upset_en() const { return upset_en_; }
  bool mem_init_running() const { return mem_init_at_ >= 0 && cycle_ <= mem_init_at_ + 8192; }
  int64_t mem_init_end() const { return mem_init_at_ + 8192; }
  CountRange upset_corr(int64_t at) const { return corr_.range(at); }
  CountRange upset_uncorr(int64_t at) const { return uncorr_.range(at); }
  CountRange upset_vote(int64_t at) const { return vote_.range(at); }
  // Values UPSET_LOC may read; 0 among them while no word need have been found
  std::vector<uint32_t> upset_loc(int64_t at) const;
  // Scrubbers: 0 OFFSET, 1 WALK, 2 PATH, 3 WEIGHT, 4 the classifier's tables
  static constexpr int kScrubbers = 5;
  static int scrubber_of(int table) { return table < kTableThrDelayed ? table : 4; }
  int64_t scrub_start(int scrubber) const { return scrub_[scrubber].start; }
  // Write-back steps that the walk has taken so far, and whether the walk was ever unsure
  int scrub_writebacks(int scrubber) const { return scrub_[scrubber].writebacks; }
  bool scrub_unsure(int scrubber) const { return scrub_[scrubber].unsure; }
  // Datapath and APB reads of words never written since power-up
  uint64_t unknown_reads = 0;
  // Datapath reads of uncorrectable words, by table, and crossings whose reads used one
  std::array<uint64_t, kUpsetTables> bad_reads{};
  uint64_t upset_crossings = 0;

  // Errors seen by lane and kind, summed over all crossings
  std::array<std::array<uint64_t, 6>, kLanes> lane_kind_total{};
  uint64_t masked_lane_crossings = 0;

  // Spy memory as the model sees it
  std::vector<uint32_t> spy_data, spy_flags, spy_vtx;
  uint64_t spy_saved_sticky = 0;

 private:
  enum class State { kUnsync, kSync, kWait };

  struct LaneCross {
    int complete = 0;
    uint32_t kinds = 0;
    bool have = false;
    Frame frame{};
  };
  struct Cross {
    bool launched = false;
    int64_t launch = 0;
    uint32_t crossing = 0, orbit = 0;
    int bank = 0;
    bool vtx_taken = false;
    int32_t z = 0;
    bool vtx_t_valid = false;
    uint32_t vtx_t = 0;
    int obank = 0;
    bool marked = false;
    uint32_t servo_emin = 0, servo_win = 0;
    std::array<LaneCross, kLanes> lanes{};
  };
  struct Rx {
    bool open = false;
    uint64_t seq = 0;
    bool charged = false;
    int words = 0;
    Frame frame{};
    bool long_watch = false;
    uint64_t long_seq = 0;
    LaneCross before{};  // the lane's record of its crossing ahead of this frame's header
  };
  struct Access {
    bool active = false;
    int64_t setup = 0;
    bool write = false;
    uint32_t paddr = 0, pwdata = 0, pstrb = 0;
    int banks = 0;  // bit 0 bank 0, bit 1 bank 1
    bool held = false;
    int64_t held_until = 0;
    // Decoded in the first access cycle
    bool decoded = false;
    int kind = 0;
    bool error = false, volatile_reg = false;
    uint32_t rdata = 0;
    uint32_t care = ~0u;     // read bits the check compares
    bool unknown = false;    // offset entry left unknown by a reset during a pass
    bool error_unknown = false;  // a word never written, which may read as uncorrectable
    bool word_error = false;     // PSLVERR for an uncorrectable word, found by the owning unit
    int spy_waits = 0;           // wait states of a refusal that the spy gives at a run's start
    bool range = false;      // a count, compared with a range
    uint32_t rmin = 0, rmax = 0;
    std::vector<uint32_t> allowed;  // UPSET_LOC, one of these
    bool any_loc = false;
    std::vector<std::pair<WordPlace, WordState>> words;  // LUT-bus reads of protected words
    bool scrub_unsure = false;
  };
  struct ReadCheck {
    int64_t first;
    uint32_t paddr, value;
  };

  // Port state after the timer of one cycle, for the receiver two cycles later
  struct Tick {
    int64_t cycle = -1;
    State state = State::kUnsync;
    int64_t last_launch = -1000000;
    uint64_t seq = 0;
    uint32_t last_crossing = 0, next_crossing = 0;
    bool launched = false, capture = false, play = false, unblock = false, play_bit = false;
    uint32_t halo = 0;
    PortsIn in;
  };

  void reset_state();
  void launch(uint32_t crossing);
  void start_hold(int64_t shown_from);
  void receive_cycle(const Tick& tick, const PortsIn& in);
  void receive(int lane, bool sof, uint32_t data);
  void charge_error(uint64_t seq, int lane, int kind);
  void finish_frame(int lane);
  void readout(uint64_t seq);
  void apb_setup(const PortsIn& in);
  void apb_first();
  void apb_complete(const ApbOut& apb);
  int64_t completion(const Access& a) const;
  bool decode(uint32_t paddr, bool write, uint32_t pwdata, uint32_t pstrb, int64_t first,
              int& kind, bool& error, bool& volatile_reg, bool* word_error = nullptr,
              int* spy_waits = nullptr) const;
  int spy_start_waits(int64_t first, bool write) const;
  uint32_t read_register(uint32_t paddr) const;
  void write_register(uint32_t paddr, uint32_t data, int banks);
  void sample_volatile();
  void fail(const std::string& text);
  Cross& cross(uint64_t seq);

  const uint32_t latency_;
  const int spy_depth_;
  int64_t cycle_ = 0;
  int release_ = 0;
  bool active_ = false;
  uint32_t halo_ = 0;
  std::deque<Tick> ticks_;
  Tick now_;  // the receiver's cycle
  Tick next_tick_;

  State state_ = State::kUnsync;
  int64_t next_launch_ = -1;
  uint32_t next_crossing_ = 0;
  int64_t last_launch_ = -1000000;
  int64_t last_x0_launch_ = -1000000;
  uint32_t last_crossing_ = 0;
  uint32_t orbit_ = 0;
  bool any_orbit_ = false;
  uint64_t seq_ = 0;
  uint64_t launch_count_ = 0;

  uint32_t orbit_len_ = 3564, orbit_len_active_ = 3564, recover_ = 16;
  uint32_t irq_en_ = 0, err_ = 0;
  uint32_t err_events_ = 0;  // ERR bits set by an event in this cycle, which a write keeps
  void set_err(int bit) {
    err_ |= 1u << bit;
    err_events_ |= 1u << bit;
  }
  int active_bank_ = 0;
  bool commit_armed_ = false;
  int64_t hold_from_ = 0, hold_until_ = 0;
  std::array<Bank, 2> banks_;

  std::array<Rx, kLanes> rx_{};
  std::array<bool, kLanes> sticky_{};
  std::array<uint32_t, kLanes> recover_count_{};
  std::map<uint64_t, Cross> cross_;
  std::deque<std::pair<int64_t, uint64_t>> readouts_;

  // ET' of the last crossing read out, kept for the next one
  struct Kept {
    bool valid = false;
    int64_t launch = 0;
    TowerMap et_sub{};
  };
  Kept kept_;

  // Monitor
  std::map<uint32_t, MonCounts> mon_;
  bool snap_armed_ = false, snap_pending_ = false, snap_held_ = false;
  int64_t snap_held_at_ = 0, snap_taken_at_ = 0;
  uint32_t snap_orbit_ = 0, snap_skipped_ = 0;

  // Spy control
  uint32_t spy_ctrl_ = 0;
  int64_t capture_start_ = -1, play_start_ = -1;
  uint64_t capture_seq_ = ~uint64_t(0), play_seq_ = ~uint64_t(0);
  bool live_blocked_ = false;
  // PLAY in the playback's last lane cycle, and a SPY_CTRL write completed in this cycle
  bool hold_asked_ = false, spy_written_ = false;
  bool capture_taken_ = false, play_taken_ = false, unblock_pending_ = false;
  uint64_t play_port_seq_ = 0;
  std::array<bool, kLanes> wait_boundary_{};
  std::array<bool, kLanes> saved_sticky_{};
  std::array<uint32_t, kLanes> saved_count_{};
  int spy_cycles() const { return 11 * spy_depth_ + 8; }
  // Crossing 0 launch of the last capture and playback, and when ARM or PLAY clears
  int64_t capture_x0_ = -1, play_x0_ = -1;
  int64_t spy_x0_ = -1;  // the same for the last run of either kind, from its launch on
  int64_t capture_done_at_ = -1, play_done_at_ = -1;
  // STATUS.7 or STATUS.8 as held after the edge of cycle at, so that a read sees the bit from
  // T_0 + 4 to T_0 + 11·SPY_DEPTH + 10
  bool spy_flag(int64_t x0, int64_t at) const {
    return x0 >= 0 && at >= x0 + 3 && at <= x0 + spy_cycles() + 1;
  }
  // A read whose first access cycle is the one in which the snapshot becomes held sees it held
  bool snapshot_seen() const { return snap_held_ || (snap_pending_ && cycle_ >= snap_held_at_); }
  // The spy runs in the receiver's cycles, two behind the ports
  bool capturing() const {
    return capture_start_ >= 0 && cycle_ - 2 < capture_start_ + spy_cycles();
  }
  bool playing() const { return play_start_ >= 0 && cycle_ - 2 < play_start_ + spy_cycles(); }
  void spy_lanes(PortsIn& in);

  // Calibration servo
  enum class Servo {
    kIdle,
    kClearing,
    kAccumulating,
    kPassOrbit,  // the pass orbit before its m = 5
    kPass,
    kWaiting,    // pass done, swap due at a boundary
    kCopyWait,   // released, copy pass in the orbit from the next boundary
    kCopyOrbit,
    kCopy,
    kCopyDone,   // give-back due at a boundary
    kAbandoned,  // resync while owned
  };
  struct ServoParams {
    uint32_t orbits = 1, win = 64, emin = 0, step = 1, dead = 0, min = 1;
  };
  static constexpr int64_t kUnsyncCopyCycles = 512 * 11;

  void servo_launch(uint32_t crossing, uint64_t seq, bool capture_starts);
  void servo_boundary(uint64_t seq);
  void servo_start_step();
  void servo_pass(bool copy);
  void servo_swap();
  // set_last_obank also sets the offset bank that new launches stamp, pass marks the give-back
  // in the last cycle of an unsynchronized copy pass
  void servo_give_back(bool set_last_obank, bool pass);
  void servo_release();
  void servo_resync();
  void servo_tick();
  void servo_reset();
  void servo_count_cells(const Cross& c, const std::vector<CellTime>& cells);
  void refresh_servo_view();
  bool servo_owns() const;
  bool servo_pass_running() const;
  bool servo_blocks_sync(int64_t k) const;
  int servo_phase_code() const;
  uint32_t servo_status() const;
  static bool servo_access(uint32_t paddr);

  bool servo_en_ = false, servo_owned_ = false, servo_releasing_ = false, servo_frozen_ = false;
  int64_t servo_frozen_at_ = -1000000;  // launch of the capture that froze the servo
  int servo_obank_ = 0;
  int last_obank_ = 0;
  Servo servo_phase_ = Servo::kIdle;
  ServoParams servo_latched_;
  uint32_t servo_orbit_ = 0;
  uint64_t servo_base_seq_ = 0;  // boundary that starts the pass or copy orbit
  int64_t servo_release_at_ = 0;
  int64_t servo_copy_start_ = -1;  // copy pass while unsynchronized
  int64_t servo_giveback_at_ = -1;
  bool servo_giveback_pass_ = false;  // give-back in the last cycle of an unsynchronized copy
  int64_t servo_hold_at_ = -1;
  bool servo_was_playing_ = false;
  uint32_t servo_steps_ = 0, servo_moves_ = 0, servo_skips_ = 0;
  uint32_t pass_moves_ = 0, pass_skips_ = 0;  // of the pass waiting for its swap
  std::vector<uint32_t> servo_counts_ = std::vector<uint32_t>(kOffsetEntries, 0);
  std::array<std::vector<bool>, 2> offset_unknown_{std::vector<bool>(kOffsetEntries, false),
                                                   std::vector<bool>(kOffsetEntries, false)};
  ServoState servo_view_;

  // Upset protection
  struct Tally {
    uint64_t min = 0, max = 0;
    std::vector<Report> pending;
    CountRange range(int64_t at) const;
    void clear(int64_t at);
  };
  struct Scrub {
    bool running = false;
    int64_t start = 0;    // step j comes in cycles start + 11 (j - 1) + 1 to start + 11 j + 16
    int64_t slack = 0;    // cycles by which lost steps may have delayed the next step
    int64_t step = 1;     // next step
    int addr = 0;
    bool writing = false;  // the next step writes the held write-backs
    struct Held {
      WordPlace place;
      uint32_t word;
      bool cancelled = false, maybe = false;
    };
    std::vector<Held> held;
    int writebacks = 0;
    bool unsure = false;
    int64_t lo() const { return start + 11 * (step - 1) + 1; }
    int64_t hi() const { return start + 11 * step + 16 + slack; }
  };

  uint32_t& stored(const WordPlace& place) {
    return stored_[place.table][place.copy * table_shape(place.table).words + place.addr];
  }
  void write_word(const WordPlace& place, uint32_t word, bool known);
  void write_entry(int table, int bank, int entry, uint32_t field);
  void report(ReportKind kind, int64_t lo, int64_t hi, const WordPlace& place, bool maybe = false);
  int en_over(int64_t lo, int64_t hi) const;  // 0 never set, 1 always, 2 both
  void set_upset_en(bool on, int64_t from);
  void settle_reports();
  void settle_frames();
  void scrub_cycle();
  void scrub_step(Scrub& s, int index);
  void scrub_cancel(const WordPlace& place);
  void scrub_lost_step(int scrubber);
  void mem_init_cycle();
  bool scrub_may_have_read(const WordPlace& place, int64_t at) const;
  void upset_reset();
  void hist_increment(MonCounts& mon, uint32_t orbit, const CellTime& cell, int64_t launch);
  bool lut_read_error(uint32_t paddr) const;
  uint32_t snap_upset_either() const {
    auto found = mon_.find(snap_orbit_);
    return found == mon_.end() ? 0 : found->second.upset_either;
  }
  std::vector<std::pair<WordPlace, WordState>> lut_read_words(uint32_t paddr) const;

  std::array<std::vector<uint32_t>, kLutTables> stored_;
  std::array<std::vector<uint8_t>, kLutTables> known_;
  std::array<std::vector<int64_t>, kLutTables> changed_;  // cycle of the last write or flip
  bool upset_en_ = false;
  std::vector<std::pair<int64_t, bool>> en_history_;  // UPSET_EN from a cycle on
  Tally corr_, uncorr_, vote_;
  std::vector<Report> found_;  // found words since UPSET_LOC was last cleared
  int64_t loc_cleared_at_ = -1;
  int64_t mem_init_at_ = -1;  // completion of the MEM_INIT write
  int64_t mem_init_next_ = 0;
  bool reports_unknown_ = false;
  std::array<Scrub, kScrubbers> scrub_{};
  std::map<std::tuple<uint32_t, int, int, int>, uint32_t> hist_disturbed_;  // orbit, slice, row, bin
  std::map<int, uint32_t> servo_disturbed_;                                 // by channel

  Access access_;
  std::deque<Volatile> history_;
  std::vector<ReadCheck> read_checks_;
  uint64_t apb_completed_ = 0;
};

}  // namespace tsk
