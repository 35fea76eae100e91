// Checks and bring-up shared by the top-level tests

#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "tests.h"

namespace tsk {

// Bring-up

BankSettings standard_settings();

// Set by with_servo, so that bring_up hands the offset table to the calibration servo
extern bool servo_at_bring_up;

// Reset, set the orbit length, load both banks and start the orbit
void bring_up(Env& env, uint32_t orbit_len, const Bank& bank, bool traffic = true);

// Directed tests load only the LUT entries that their cells use, found in a sample of events
void bring_up_directed(Env& env, uint32_t orbit_len, const Bank& bank,
                       const std::vector<Event>& sample);
void bring_up_directed(Env& env, uint32_t orbit_len, const Bank& bank);

Bank standard_bank(Env& env, const BankSettings& settings = standard_settings());

// Loads what differs in the next bank into the shadow bank and waits for the swap
void retune(Env& env, const Bank& next, int64_t limit);

// A register write that completes at a given cycle after a launch, returning that launch
int64_t write_at(Env& env, uint32_t addr, uint32_t data, int offset);

// An access whose first access cycle is the given cycle. The APB must be idle well before it.
std::shared_ptr<ApbTxn> access_at(Env& env, bool write, uint32_t address, uint32_t data,
                                  int64_t first, const std::string& what);

// Resync once every header of the last crossing is in, and take a new strap at the first bc0
// the block accepts
void finish_resync(Env& env, uint32_t strap);

// Towers, cells and output words

int lane_of(int row, int col);
int tower_of(int row, int col);
std::string hex_of(uint64_t value);
std::string at(int row, int col);

void clear_event(Event& ev);
void add_cell(Event& ev, const Bank& bank, int row, int col, uint32_t energy, int32_t t_true,
              bool saturated = false, int depth = 0);

struct SeenJet {
  bool valid, timed, prompt, delayed, early;
  int row, col;
  uint32_t et, bin, spread;
  int32_t time;
  bool vetoed;
  uint32_t e_prev;
  bool narrow, tau;
  uint32_t e_iso;  // saturated to 63
};

SeenJet seen_jet(const std::array<Frame, kOutLanes>& seen, int rank);

// Word 10 of the four output lanes
struct SeenSummary {
  uint32_t delayed, early, prompt, vetoed, ht, seeds;
  bool used;
  uint32_t narrow, tau, narrow_delayed, reserved;
};

SeenSummary seen_summary(const std::array<Frame, kOutLanes>& seen);

// The reported jet seeded at a tower, if any
bool find_jet(const std::array<Frame, kOutLanes>& seen, int row, int col, SeenJet& jet);

// Out-of-time veto and shape flags

using LaneMask = std::array<bool, kLanes>;

constexpr int32_t kLate = 300;  // true time of a delayed jet's cells, time LSB

// What a crossing's bank gives its E_prev and its flags, kept at its launch
struct VetoRegs {
  uint32_t window = 0, seed_thr = 0, pu_en = 0, oot_en = 0, oot_thr = 0, oot_frac = 0;
  std::vector<uint32_t> thr_delayed, thr_early;
  uint32_t tau_core = 1, narrow_frac = 0, tau_et_min = 32767;
  std::vector<uint32_t> tau_iso;
};

VetoRegs veto_regs(const Bank& b);

// Core half-width: TAU_CORE 3 acts as 2, and the core never reaches beyond the window
int core_half_of(uint32_t tau_core, int half);

struct Shape {
  uint32_t e_core = 0, e_iso = 0;
  bool narrow = false, tau = false;
};

// The shape flags of a jet of ET et whose E_core is e_core, from the rules
Shape shape_rule(uint32_t e_core, uint32_t et, uint32_t tau_iso_limit, uint32_t narrow_frac,
                 uint32_t tau_et_min);

// ET' of a crossing by the pile-up rule, 0 on its masked lanes
TowerMap corrected_map(const TowerMap& et, const LaneMask& masked, const VetoRegs& regs);

// Sum of a map over a window, leaving out the towers of the lanes in skip
uint32_t window_sum(const TowerMap& map, int row, int col, int half, const LaneMask& skip);

bool oot_cut(const VetoRegs& regs, uint32_t e_prev, uint32_t et);

// E_prev, the veto and the flags of every reported jet, and the summary word, from the
// specification. Each test records the towers it sends at every launch and hands over every
// frame in launch order.
class VetoCheck {
 public:
  explicit VetoCheck(Env& env) : env_(env) {}

  struct Counts {
    uint64_t frames = 0, used = 0, jets = 0, late = 0, vetoed = 0, nonzero = 0, wide = 0;
    uint64_t kept_thr = 0, kept_frac = 0, late_unused = 0, masked_now = 0, masked_before = 0;
    uint64_t untraced = 0, wrong = 0;
    uint64_t narrow = 0, tau = 0, narrow_delayed = 0, iso_saturated = 0, core_cut = 0;
  };
  Counts counts;
  // The shapes that the rules give the ranks of the last frame checked
  std::array<Shape, kMaxJets> last_shapes{};

  // From edit_event, after the test's own edits
  void launch(const Event& ev, uint32_t crossing) {
    Crossing& c = crossings_[env_.cycle];
    c = Crossing{};
    c.crossing = crossing;
    c.regs = veto_regs(env_.loaded[env_.gen_bank]);
    for (int row = 0; row < kRows; ++row)
      for (int col = 0; col < kCols; ++col) c.et[row][col] = ev.et[row][col] & 0x3FF;
    while (!crossings_.empty() && crossings_.begin()->first < env_.cycle - 11 * 200)
      crossings_.erase(crossings_.begin());
  }

  // A played-back crossing sees the towers of the captured one
  void replay(int64_t launch, int64_t source) {
    auto from = crossings_.find(source), to = crossings_.find(launch);
    if (from == crossings_.end() || to == crossings_.end()) {
      fail("no record of the captured launch " + std::to_string(source));
      return;
    }
    to->second.et = from->second.et;
  }

  const VetoRegs* regs(int64_t launch) const {
    auto found = crossings_.find(launch);
    return found == crossings_.end() ? nullptr : &found->second.regs;
  }

  // False for a frame of a launch that was not recorded
  bool frame(const OutFrame& expect, const std::array<Frame, kOutLanes>& seen);


  void print(const char* test) const;

 private:
  struct Crossing {
    uint32_t crossing = 0;
    VetoRegs regs;
    TowerMap et{}, corrected{};
    LaneMask masked{};
    bool framed = false;
  };

  static unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

  void fail(const std::string& text) {
    if (counts.wrong++ < 20) env_.check(false, text);
  }

  Env& env_;
  std::map<int64_t, Crossing> crossings_;
};

// Directed veto tests: towers without pile-up subtraction, so that ET' is ET, delayed jets
// of one cell at kLate and window sums placed in the crossing before
Bank veto_bank(Env& env, uint32_t window, uint32_t en, uint32_t thr, uint32_t frac);
void delayed_tower(Event& ev, const Bank& bank, int row, int col, uint32_t et);

// A sum laid over the towers of a window in raster order, at most 1023 each
void spread_sum(Event& ev, int row, int col, int half, uint32_t sum);

void finish_veto_test(Env& env, const VetoCheck& check, const char* name);

// Capture of one orbit and its playback while the live lanes carry other crossings, every frame
// checked by VetoCheck. The traffic is set up by the caller.
constexpr uint32_t kPlaybackOrbitLen = 32;

struct PlaybackRun {
  int capture_orbit = -1, played = -1;
  int compared = 0, differ = 0;
  std::vector<std::array<Frame, kOutLanes>> captured;  // frames of the captured orbit
};

PlaybackRun capture_and_play(Env& env, const BankSettings& settings, int orbits_before,
                             const char* name);

// Generator traffic with τ-like objects and broad jets, a fifth of them delayed, at the physics
// settings of tests.h
void tau_traffic(EventSettings& events);

// Calibration servo

void set_servo(Bank& bank, const ServoParams& p);
std::string params_text(const ServoParams& p);

// Offset errors that servo traffic draws, up to this many LSB either way
constexpr int kServoErrorRange = 40;

// Back-to-back APB bursts

// A register write, or any write ending with PSLVERR, completes in its first access cycle, and
// a register read, or any read ending with PSLVERR, one cycle later. A LUT, histogram or spy
// access takes two wait states or more.
enum class Wait { kRegister, kBounded, kHeld };

struct BurstAccess {
  bool write = false;
  uint32_t addr = 0, data = 0, strb = 0xF;
  bool error = false;
  Wait wait = Wait::kRegister;
  int64_t hold_end = 0;  // first cycle that is not held
  bool compare = false;
  uint32_t expect = 0, mask = ~0u;
  std::shared_ptr<ApbTxn> txn;
};

struct BurstStats {
  uint64_t accesses = 0, bursts = 0, errors = 0, waited = 0, held = 0;
  int64_t fewest_waits = INT64_MAX, most_waits = 0;
  int64_t held_low = INT64_MAX, held_high = INT64_MIN;  // completion relative to the hold end
};

// Field of a read-write location, as the register tables give it
uint32_t field_mask(uint32_t a);

// Accesses posted with no idle cycle between them, so that PSEL stays high from the first
// setup phase to the last completion
class Burst {
 public:
  Burst(Env& env, BurstStats& stats) : env_(env), stats_(stats) {}

  BurstAccess& read(uint32_t addr, uint32_t expect, uint32_t mask = ~0u) {
    BurstAccess& a = add(false, addr, 0, 0xF);
    a.compare = true;
    a.expect = expect;
    a.mask = mask;
    return a;
  }
  BurstAccess& read_any(uint32_t addr) { return add(false, addr, 0, 0xF); }
  BurstAccess& write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    return add(true, addr, data, strb);
  }
  BurstAccess& bad_read(uint32_t addr) {
    BurstAccess& a = add(false, addr, 0, 0xF);
    a.error = true;
    return a;
  }
  BurstAccess& bad_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    BurstAccess& a = add(true, addr, data, strb);
    a.error = true;
    return a;
  }
  BurstAccess& held_write(uint32_t addr, uint32_t data, int64_t hold_end) {
    BurstAccess& a = add(true, addr, data, 0xF);
    a.wait = Wait::kHeld;
    a.hold_end = hold_end;
    return a;
  }

  // Post every access, the first after first_idle idle cycles, and run until the last is done
  void run(const std::string& name, int first_idle = 0, int64_t limit = 20000);

  int64_t setup(size_t i) const { return steps[i].txn->setup; }
  int64_t end(size_t i) const { return steps[i].txn->end; }

  std::vector<BurstAccess> steps;
  int err4 = -1;  // ERR.4 ahead of the burst, -1 when unknown

 private:
  BurstAccess& add(bool write, uint32_t addr, uint32_t data, uint32_t strb);
  void check();

  Env& env_;
  BurstStats& stats_;
  std::string name_;
};

void print_stats(const char* test, const BurstStats& s);

// Run a burst whose first setup phase is edge 3, counting the first rising edge with rst_ni high
// as edge 1. ERR reads 0 after reset.
void run_from_edge_3(Env& env, Burst& b, const std::string& name);

// Arm a commit just after a crossing-0 launch and return the launch that will swap the banks
int64_t arm_commit(Env& env, BurstStats& stats, uint32_t status);

// Synchronize at ORBIT_LEN 32 and commit a bank swap, stopping one cycle after the swap,
// whose cycle is returned
int64_t swap_after_sync(Env& env, BurstStats& stats);

}  // namespace tsk
