#include "tests.h"

#include <algorithm>
#include <array>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

namespace tsk {

namespace {

using namespace addr;

BankSettings standard_settings() { return BankSettings{}; }

// Set by with_servo, so that bring_up hands the offset table to the calibration servo
bool servo_at_bring_up = false;

// Reset, set the orbit length, load both banks and start the orbit
void bring_up(Env& env, uint32_t orbit_len, const Bank& bank, bool traffic = true) {
  env.reset();
  env.run(2);
  env.apb_write(kOrbitLen, orbit_len);
  env.load_bank(bank);
  env.traffic(traffic);
  env.bc0_at(env.cycle + 7);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
  if (servo_at_bring_up) env.apb_write(kServoCtrl, 1);
}

// Directed tests load only the LUT entries that their cells use, found in a sample of events
void bring_up_directed(Env& env, uint32_t orbit_len, const Bank& bank,
                       const std::vector<Event>& sample) {
  env.reset();
  env.run(2);
  env.apb_write(kOrbitLen, orbit_len);
  env.loaded[0] = env.loaded[1] = bank;
  env.load_bank_sparse(bank, sample);
  env.traffic(true);
  env.bc0_at(env.cycle + 7);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
}

void bring_up_directed(Env& env, uint32_t orbit_len, const Bank& bank) {
  env.loaded[0] = env.loaded[1] = bank;
  std::vector<Event> sample;
  for (uint32_t crossing = 0; crossing < 8; ++crossing) {
    Event ev{};
    env.edit_event(ev, crossing);
    sample.push_back(ev);
  }
  bring_up_directed(env, orbit_len, bank, sample);
}

Bank standard_bank(Env& env, const BankSettings& settings = standard_settings()) {
  Rng config(env.rng.bits());
  return make_bank(config, settings);
}

int lane_of(int row, int col) { return 6 * (row / 4) + col / 4; }
int tower_of(int row, int col) { return 4 * (row % 4) + col % 4; }

std::string hex_of(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

void clear_event(Event& ev) {
  for (auto& row : ev.et) row.fill(0);
  for (auto& cells : ev.cells) cells.clear();
  ev.count.fill(0);
  ev.vertex = false;
  ev.z = 0;
}

void add_cell(Event& ev, const Bank& bank, int row, int col, uint32_t energy, int32_t t_true,
              bool saturated = false, int depth = 0) {
  const int lane = lane_of(row, col), tower = tower_of(row, col);
  Event::Cell cell{lane, tower, depth, energy, 0, saturated};
  cell.raw = raw_time(bank, lane, tower, depth, energy, z_bin(bank, ev.vertex ? ev.z : 0), t_true);
  ev.cells[lane].push_back(cell);
  ev.count[lane] = uint32_t(ev.cells[lane].size());
}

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

SeenJet seen_jet(const std::array<Frame, kOutLanes>& seen, int rank) {
  const Frame& f = seen[rank / 3];
  const int j = rank % 3;
  const uint32_t j0 = f[1 + 3 * j], j1 = f[2 + 3 * j], j2 = f[3 + 3 * j];
  return {bool(j0 >> 31),       bool(j0 >> 30 & 1), bool(j0 >> 29 & 1), bool(j0 >> 28 & 1),
          bool(j0 >> 27 & 1),   int(j0 >> 22 & 31), int(j0 >> 17 & 31), j0 & 0x1FFFF,
          j1 >> 18 & 15,        j2 & 0xFFFF,        sign_extend(j1, 18), bool(j1 >> 31),
          (j1 >> 30 & 1) << 16 | j2 >> 16,          bool(j1 >> 29 & 1),
          bool(j1 >> 28 & 1),   j1 >> 22 & 63};
}

// Word 10 of the four output lanes
struct SeenSummary {
  uint32_t delayed, early, prompt, vetoed, ht, seeds;
  bool used;
  uint32_t narrow, tau, narrow_delayed, reserved;
};

SeenSummary seen_summary(const std::array<Frame, kOutLanes>& seen) {
  return {seen[0][10] >> 28 & 15, seen[0][10] >> 24 & 15, seen[3][10] >> 7 & 15,
          seen[3][10] >> 11 & 15, seen[0][10] & 0x1FFFFF, seen[3][10] & 0x7F,
          bool(seen[3][10] >> 15 & 1), seen[3][10] >> 16 & 15, seen[3][10] >> 20 & 15,
          seen[3][10] >> 24 & 15, seen[3][10] >> 28};
}

// The reported jet seeded at a tower, if any
bool find_jet(const std::array<Frame, kOutLanes>& seen, int row, int col, SeenJet& jet) {
  for (int rank = 0; rank < kMaxJets; ++rank) {
    jet = seen_jet(seen, rank);
    if (jet.valid && jet.row == row && jet.col == col) return true;
  }
  return false;
}

std::string at(int row, int col) { return std::to_string(row) + "," + std::to_string(col); }

// Out-of-time veto

using LaneMask = std::array<bool, kLanes>;

constexpr int32_t kLate = 300;  // true time of a delayed jet's cells, time LSB

// What a crossing's bank gives its E_prev and its flags, kept at its launch
struct VetoRegs {
  uint32_t window = 0, seed_thr = 0, pu_en = 0, oot_en = 0, oot_thr = 0, oot_frac = 0;
  std::vector<uint32_t> thr_delayed, thr_early;
  uint32_t tau_core = 1, narrow_frac = 0, tau_et_min = 32767;
  std::vector<uint32_t> tau_iso;
};

VetoRegs veto_regs(const Bank& b) {
  return {b.window & 3,        b.seed_thr & 0x3FF,      b.pu_en & 1,      b.oot_en & 1,
          b.oot_thr & 0x1FFFF, b.oot_frac & 0x3FF,      b.thr_delayed,    b.thr_early,
          b.tau_core & 3,      b.narrow_frac & 0x1FF,   b.tau_et_min & 0x7FFF, b.tau_iso};
}

// Core half-width: TAU_CORE 3 acts as 2, and the core never reaches beyond the window
int core_half_of(uint32_t tau_core, int half) { return std::min({int(tau_core & 3), 2, half}); }

struct Shape {
  uint32_t e_core = 0, e_iso = 0;
  bool narrow = false, tau = false;
};

// The shape flags of a jet of ET et whose E_core is e_core, from the rules
Shape shape_rule(uint32_t e_core, uint32_t et, uint32_t tau_iso_limit, uint32_t narrow_frac,
                 uint32_t tau_et_min) {
  Shape s;
  s.e_core = e_core;
  s.e_iso = et - e_core;
  s.narrow = uint64_t(256) * e_core >= uint64_t(narrow_frac) * et;
  s.tau = s.narrow && e_core >= tau_et_min && s.e_iso <= tau_iso_limit;
  return s;
}

// ET' of a crossing by the pile-up rule, 0 on its masked lanes
TowerMap corrected_map(const TowerMap& et, const LaneMask& masked, const VetoRegs& regs) {
  TowerMap out{};
  for (int row = 0; row < kRows; ++row) {
    uint64_t sum = 0, n = 0;
    for (int col = 0; col < kCols; ++col) {
      if (masked[lane_of(row, col)] || (et[row][col] & 0x3FF) >= regs.seed_thr) continue;
      sum += et[row][col] & 0x3FF;
      ++n;
    }
    const uint32_t rho = regs.pu_en && n > 0 ? uint32_t(sum / n) : 0;
    for (int col = 0; col < kCols; ++col) {
      const uint32_t v = masked[lane_of(row, col)] ? 0 : et[row][col] & 0x3FF;
      out[row][col] = v >= regs.seed_thr ? v : (v > rho ? v - rho : 0);
    }
  }
  return out;
}

// Sum of a map over a window, leaving out the towers of the lanes in skip
uint32_t window_sum(const TowerMap& map, int row, int col, int half, const LaneMask& skip) {
  uint32_t sum = 0;
  for (int r = std::max(0, row - half); r <= std::min(kRows - 1, row + half); ++r)
    for (int c = std::max(0, col - half); c <= std::min(kCols - 1, col + half); ++c)
      if (!skip[lane_of(r, c)]) sum += map[r][c];
  return sum;
}

bool oot_cut(const VetoRegs& regs, uint32_t e_prev, uint32_t et) {
  return e_prev >= regs.oot_thr && uint64_t(256) * e_prev >= uint64_t(regs.oot_frac) * et;
}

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
  bool frame(const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    auto found = crossings_.find(expect.launch);
    if (found == crossings_.end()) {
      ++counts.untraced;
      fail("frame of the launch at " + std::to_string(expect.launch) + " not traced");
      return false;
    }
    Crossing& now = found->second;
    now.masked = expect.masked;
    now.corrected = corrected_map(now.et, now.masked, now.regs);
    now.framed = true;
    ++counts.frames;

    // The launch before is always 11 cycles earlier unless this is crossing 0
    const bool used = now.crossing != 0;
    auto before = crossings_.find(expect.launch - 11);
    const bool known = before != crossings_.end() && before->second.framed;
    if (used && !known) {
      ++counts.untraced;
      fail("crossing " + std::to_string(now.crossing) + " launched at " +
           std::to_string(expect.launch) + " has no traced crossing before it");
      return true;
    }
    counts.used += used;
    const std::string where =
        "crossing " + std::to_string(now.crossing) + " launched at " + std::to_string(expect.launch);
    const SeenSummary summary = seen_summary(seen);
    if (summary.used != used)
      fail(where + ": previous crossing used " + std::to_string(summary.used) + ", expected " +
           std::to_string(used));

    const VetoRegs& regs = now.regs;
    const int half = int(regs.window) + 1;
    uint32_t delayed = 0, early = 0, prompt = 0, vetoed = 0, ht = 0;
    uint32_t narrow = 0, tau = 0, narrow_delayed = 0;
    last_shapes.fill(Shape{});
    for (int rank = 0; rank < kMaxJets; ++rank) {
      const SeenJet j = seen_jet(seen, rank);
      if (!j.valid) {
        // An empty rank carries nothing in J1
        if (seen[size_t(rank / 3)][size_t(2 + 3 * (rank % 3))] != 0)
          fail(where + ": empty rank " + std::to_string(rank) + " with J1 " +
               hex_of(seen[size_t(rank / 3)][size_t(2 + 3 * (rank % 3))]));
        continue;
      }
      ++counts.jets;
      uint32_t e_prev = 0;
      if (used) {
        const Crossing& b = before->second;
        e_prev = window_sum(b.corrected, j.row, j.col, half, now.masked);
        // Towers that a lane masked in one of the two crossings takes out of the window
        bool cut_now = false, cut_before = false;
        for (int row = std::max(0, j.row - half); row <= std::min(kRows - 1, j.row + half); ++row)
          for (int col = std::max(0, j.col - half); col <= std::min(kCols - 1, j.col + half);
               ++col) {
            const int lane = lane_of(row, col);
            cut_now |= now.masked[lane] && !b.masked[lane] && b.corrected[row][col] > 0;
            cut_before |= b.masked[lane] && !now.masked[lane] && b.et[row][col] > 0;
          }
        counts.masked_now += cut_now;
        counts.masked_before += cut_before;
      }
      const std::string jet_where = where + " jet " + std::to_string(rank) + " at " + at(j.row, j.col);
      if (j.e_prev != e_prev)
        fail(jet_where + ": E_prev " + std::to_string(j.e_prev) + ", expected " +
             std::to_string(e_prev));

      // Shape flags from the crossing's own ET' over the core and the window
      const LaneMask none{};
      const uint32_t et = window_sum(now.corrected, j.row, j.col, half, none);
      const uint32_t e_core = window_sum(now.corrected, j.row, j.col,
                                         core_half_of(regs.tau_core, half), none);
      const uint32_t limit = regs.tau_iso.at(size_t(16 * j.row) + j.bin) & 0x1FFFF;
      const Shape shape = shape_rule(e_core, et, limit, regs.narrow_frac, regs.tau_et_min);
      if (j.et != et || j.narrow != shape.narrow || j.tau != shape.tau ||
          j.e_iso != std::min<uint32_t>(shape.e_iso, 63))
        fail(jet_where + ": ET " + std::to_string(j.et) + " narrow " + std::to_string(j.narrow) +
             " tau " + std::to_string(j.tau) + " E_iso field " + std::to_string(j.e_iso) +
             ", expected ET " + std::to_string(et) + " E_core " + std::to_string(e_core) +
             " narrow " + std::to_string(shape.narrow) + " tau " + std::to_string(shape.tau) +
             " E_iso " + std::to_string(shape.e_iso) + " with TAU_CORE " +
             std::to_string(regs.tau_core) + " NARROW_FRAC " + std::to_string(regs.narrow_frac) +
             " TAU_ET_MIN " + std::to_string(regs.tau_et_min) + " TAU_ISO " +
             std::to_string(limit));
      counts.narrow += shape.narrow;
      counts.tau += shape.tau;
      counts.iso_saturated += shape.e_iso >= 63;
      counts.core_cut += e_core < et;
      last_shapes[rank] = shape;
      counts.nonzero += e_prev > 0;
      counts.wide += e_prev > 0xFFFF;

      const size_t entry = size_t(16 * j.row) + j.bin;
      const int32_t thr_delayed = sign_extend(regs.thr_delayed.at(entry), 18);
      const int32_t thr_early = sign_extend(regs.thr_early.at(entry), 18);
      const bool late = j.timed && j.time > thr_delayed;
      const bool cut = oot_cut(regs, e_prev, j.et);
      const bool want_vetoed = late && regs.oot_en && used && cut;
      const bool want_early = j.timed && !late && j.time < thr_early;
      const bool want_prompt = j.timed && !late && !want_early;
      if (j.vetoed != want_vetoed || j.delayed != (late && !want_vetoed) ||
          j.early != want_early || j.prompt != want_prompt)
        fail(jet_where + ": ET " + std::to_string(j.et) + " time " + std::to_string(j.time) +
             " E_prev " + std::to_string(e_prev) + " with OOT_EN " + std::to_string(regs.oot_en) +
             " OOT_THR " + std::to_string(regs.oot_thr) + " OOT_FRAC " + std::to_string(regs.oot_frac) +
             " gave vetoed " + std::to_string(j.vetoed) + " delayed " +
             std::to_string(j.delayed) + " early " + std::to_string(j.early) + " prompt " +
             std::to_string(j.prompt) + ", expected vetoed " + std::to_string(want_vetoed) +
             " late " + std::to_string(late));
      if (late) {
        ++counts.late;
        if (!used && regs.oot_en) ++counts.late_unused;
        if (used && regs.oot_en && e_prev < regs.oot_thr) ++counts.kept_thr;
        if (used && regs.oot_en && e_prev >= regs.oot_thr && !cut) ++counts.kept_frac;
      }
      counts.vetoed += want_vetoed;
      counts.narrow_delayed += shape.narrow && late && !want_vetoed;
      narrow += shape.narrow;
      tau += shape.tau;
      narrow_delayed += shape.narrow && late && !want_vetoed;
      vetoed += want_vetoed;
      delayed += late && !want_vetoed;
      early += want_early;
      prompt += want_prompt;
      if (late && !want_vetoed) ht += j.et;
    }
    if (summary.vetoed != vetoed || summary.delayed != delayed || summary.early != early ||
        summary.prompt != prompt || summary.ht != ht)
      fail(where + ": counts vetoed " + std::to_string(summary.vetoed) + " delayed " +
           std::to_string(summary.delayed) + " early " + std::to_string(summary.early) +
           " prompt " + std::to_string(summary.prompt) + " HT " + std::to_string(summary.ht) +
           ", expected " + std::to_string(vetoed) + ", " + std::to_string(delayed) + ", " +
           std::to_string(early) + ", " + std::to_string(prompt) + ", " + std::to_string(ht));
    if (summary.narrow != narrow || summary.tau != tau || summary.narrow_delayed != narrow_delayed ||
        summary.reserved != 0)
      fail(where + ": counts narrow " + std::to_string(summary.narrow) + " tau " +
           std::to_string(summary.tau) + " narrow and delayed " +
           std::to_string(summary.narrow_delayed) + " reserved " +
           std::to_string(summary.reserved) + ", expected " + std::to_string(narrow) + ", " +
           std::to_string(tau) + ", " + std::to_string(narrow_delayed) + ", 0");
    return true;
  }

  void print(const char* test) const {
    std::printf("%s: %llu frames (%llu with the previous crossing used), %llu jets, %llu late, "
                "%llu vetoed, kept by OOT_THR %llu and by OOT_FRAC %llu, %llu late on crossing 0 "
                "with OOT_EN set, E_prev non-zero on %llu and above 65,535 on %llu, windows cut "
                "by a lane masked in N %llu and in N-1 only %llu\n",
                test, ull(counts.frames), ull(counts.used), ull(counts.jets), ull(counts.late),
                ull(counts.vetoed), ull(counts.kept_thr), ull(counts.kept_frac),
                ull(counts.late_unused), ull(counts.nonzero), ull(counts.wide),
                ull(counts.masked_now), ull(counts.masked_before));
    std::printf("%s: %llu narrow, %llu tau, %llu narrow and delayed, %llu with E_iso of 63 or more, "
                "%llu with a core smaller than the window's sum\n",
                test, ull(counts.narrow), ull(counts.tau), ull(counts.narrow_delayed),
                ull(counts.iso_saturated), ull(counts.core_cut));
  }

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

// Calibration servo

enum ServoPhase {
  kServoIdle,
  kServoClearing,
  kServoAccumulating,
  kServoPass,
  kServoWaiting,
  kServoAbandoned
};

struct ServoStatus {
  bool owned = false, obank = false, frozen = false, release = false;
  int phase = 0, orbit = 0;
};

ServoStatus servo_status(uint32_t word) {
  ServoStatus s;
  s.owned = word & 1;
  s.obank = word >> 1 & 1;
  s.frozen = word >> 2 & 1;
  s.release = word >> 3 & 1;
  s.phase = int(word >> 4 & 7);
  s.orbit = int(word >> 8 & 15);
  return s;
}

std::string servo_text(const ServoStatus& s) {
  return "owned " + std::to_string(s.owned) + " obank " + std::to_string(s.obank) + " frozen " +
         std::to_string(s.frozen) + " release " + std::to_string(s.release) + " phase " +
         std::to_string(s.phase) + " orbit " + std::to_string(s.orbit);
}

ServoStatus read_servo(Env& env) { return servo_status(env.apb_read(kServoStatus, 0)); }

// SERVO_STATUS against the owner, phase and release bit that the test expects
ServoStatus expect_servo(Env& env, const std::string& where, bool owned, int phase,
                         bool release = false) {
  const ServoStatus s = read_servo(env);
  env.check(s.owned == owned && s.phase == phase && s.release == release,
            where + ": SERVO_STATUS " + servo_text(s) + ", expected owned " +
                std::to_string(owned) + " phase " + std::to_string(phase) + " release " +
                std::to_string(release));
  return s;
}

int active_bank_bit(Env& env) { return int(env.apb_read(kStatus, 0) >> 2 & 1); }

// R: the boundary after a pass comes R orbits after the start of its orbit
int pass_orbits(uint32_t orbit_len) { return int((520 + orbit_len - 1) / orbit_len); }

struct ServoParams {
  uint32_t orbits = 1, win = 64, emin = 0, step = 1, dead = 0, min = 1;
};

void set_servo(Bank& bank, const ServoParams& p) {
  bank.servo_orbits = p.orbits;
  bank.servo_win = p.win;
  bank.servo_emin = p.emin;
  bank.servo_step = p.step;
  bank.servo_dead = p.dead;
  bank.servo_min = p.min;
}

ServoParams servo_params(const Bank& bank) {
  return {bank.servo_orbits & 0x1F, bank.servo_win & 0xFFF, bank.servo_emin & 0xFFF,
          bank.servo_step & 0xFF,   bank.servo_dead & 0xFF, bank.servo_min & 0x1FFF};
}

std::string params_text(const ServoParams& p) {
  return "K " + std::to_string(p.orbits) + ", SERVO_WIN " + std::to_string(p.win) +
         ", SERVO_EMIN " + std::to_string(p.emin) + ", SERVO_STEP " + std::to_string(p.step) +
         ", SERVO_DEAD " + std::to_string(p.dead) + ", SERVO_MIN " + std::to_string(p.min);
}

int channel_of(int lane, int tower, int depth) { return 128 * lane + 8 * tower + depth; }

std::string channel_text(int channel) {
  return "channel " + std::to_string(channel) + " (lane " + std::to_string(channel / 128) +
         " tower " + std::to_string(channel / 8 % 16) + " depth " + std::to_string(channel % 8) +
         ")";
}

int32_t offset_of(const Bank& bank, int channel) {
  return sign_extend(bank.offset[size_t(channel)], 16);
}

struct ServoDecision {
  int32_t offset = 0;
  int move = 0;
  bool low = false, clamped = false;
};

ServoDecision servo_rule(uint32_t early, uint32_t late, int32_t offset, const ServoParams& p) {
  const int64_t n = int64_t(early) + late, d = int64_t(late) - early;
  ServoDecision r;
  r.low = n < int64_t(p.min);
  if (!r.low && 256 * d > int64_t(p.dead) * n) r.move = 1;
  if (!r.low && -256 * d > int64_t(p.dead) * n) r.move = -1;
  const int64_t sum = offset + int64_t(r.move) * p.step;
  r.offset = int32_t(std::clamp<int64_t>(sum, -32768, 32767));
  r.clamped = r.offset != sum;
  return r;
}

// An access whose first access cycle is the given cycle. The APB must be idle well before it.
std::shared_ptr<ApbTxn> access_at(Env& env, bool write, uint32_t address, uint32_t data,
                                  int64_t first, const std::string& what) {
  env.apb_wait();
  env.check(env.cycle <= first - 2, what + ": cycle " + std::to_string(first) + " already past");
  if (env.cycle < first - 2) env.run(first - 2 - env.cycle);
  auto t = env.apb_post(write, address, data, 0xF, 0);
  env.run_until([&] { return t->done; }, OUT_LATENCY + 200, what);
  env.check(t->setup == first - 1, what + ": setup phase in cycle " + std::to_string(t->setup) +
                                       ", expected " + std::to_string(first - 1));
  return t;
}

// Runs to the next launch of a crossing 0 and returns its cycle
int64_t next_boundary(Env& env, int64_t limit = 11 * 4096 + 400) {
  env.run(1);
  return env.wait_launch(0, limit);
}

// Offsets over APB: the active offset bank while the servo owns the table, else the shadow
// bank
std::vector<int32_t> read_offsets(Env& env, const std::vector<int>& channels) {
  std::vector<std::shared_ptr<ApbTxn>> reads;
  for (int channel : channels)
    reads.push_back(env.apb_post(false, kOffset + 4 * uint32_t(channel), 0, 0xF, 0));
  env.apb_wait();
  std::vector<int32_t> values;
  for (size_t i = 0; i < reads.size(); ++i) {
    env.check(!reads[i]->slverr,
              "offset read of " + channel_text(channels[i]) + " without PSLVERR");
    values.push_back(sign_extend(reads[i]->rdata, 16));
  }
  return values;
}

// The channels that the generator's sparse mode puts cells on, every stride-th of them
std::vector<int> sparse_channels(int stride) {
  std::vector<int> list;
  for (int lane = 0; lane < kLanes; ++lane)
    for (int tower = 0; tower < 16; ++tower)
      if ((16 * lane + tower) % stride == 0) list.push_back(channel_of(lane, tower, 0));
  return list;
}

// Directed cells at corrected times chosen by the test. The bench keeps its own account of
// the acquisition, the step schedule and the active offset of every channel, counts the cells
// of marked crossings by the rules of the specification and decides each step at its swap.
// It covers schedules without release, resync, reset or capture.
class ServoBench {
 public:
  struct Cell {
    int channel = 0;
    int32_t t = 0;  // corrected time, before saturation
    uint32_t energy = 1000;
    bool saturated = false;
    int32_t raw = -1;  // a raw time given instead of t
  };
  struct Step {
    ServoParams params;
    int start = 0;  // orbit of its first boundary
    std::map<int, std::array<uint32_t, 2>> counts;  // early and late, by channel
    uint32_t up = 0, down = 0, low = 0, clamped = 0;
    bool done = false;
    int pass() const { return start + int(params.orbits); }
  };

  ServoBench(Env& env, uint32_t orbit_len) : env_(env), orbit_len_(orbit_len) {}

  // Cells of a crossing: step is the last step started (-1 before the first), orbit its
  // accumulation orbit, or -1 when the crossing is not marked
  std::function<void(int step, int orbit, uint32_t crossing, std::vector<Cell>& cells)> plan;
  // Vertex of a crossing, before its cells are placed
  std::function<void(int step, uint32_t crossing, Event& ev)> shape;
  // Lanes that the test masks, by crossing
  std::function<bool(int lane, uint32_t crossing)> masked;

  void attach() {
    env_.edit_event = [this](Event& ev, uint32_t crossing) { launch(ev, crossing); };
  }

  // Events that hold every channel and energy of a list, for the directed load
  static std::vector<Event> sample(const std::vector<std::pair<int, uint32_t>>& uses) {
    std::vector<Event> events(1);
    for (const auto& [channel, energy] : uses) {
      const int lane = channel / 128;
      if (events.back().cells[size_t(lane)].size() == 5) events.emplace_back();
      events.back().cells[size_t(lane)].push_back(
          {lane, channel / 8 % 16, channel % 8, energy, 0, false});
    }
    return events;
  }

  // SERVO_CTRL.EN written with 1, completing in the given cycle
  void enabled(int64_t cycle) { enable_at_ = cycle; }

  int64_t launch_cycle(int orbit, int m) const {
    return x0_.at(0) + 11 * (int64_t(orbit_len_) * orbit + m);
  }
  int swap_orbit(const Step& s) const { return s.pass() + pass_orbits(orbit_len_); }
  const Step& last_done() const {
    for (auto it = steps.rbegin(); it != steps.rend(); ++it)
      if (it->done) return *it;
    return steps.at(0);
  }
  int done_steps() const {
    int n = 0;
    for (const Step& s : steps) n += s.done;
    return n;
  }

  int orbit = -1;     // boundaries seen, the first is orbit 0
  int acquired = -1;  // orbit of the acquisition
  std::vector<Step> steps;
  std::vector<int32_t> offset;  // active offset of every channel while owned

 private:
  void launch(Event& ev, uint32_t crossing) {
    const Bank& bank = env_.loaded[env_.gen_bank];
    if (crossing == 0) {
      ++orbit;
      x0_.push_back(env_.cycle);
      if (acquired < 0 && enable_at_ >= 0 && env_.cycle > enable_at_) {
        acquired = orbit;
        next_start_ = orbit + 1;
        offset.assign(kOffsetEntries, 0);
        for (int channel = 0; channel < kOffsetEntries; ++channel)
          offset[size_t(channel)] = offset_of(bank, channel);
      } else if (acquired >= 0 && orbit == next_start_) {
        if (!steps.empty()) decide(steps.back());
        Step s;
        s.params = servo_params(bank);
        s.start = orbit;
        steps.push_back(s);
        next_start_ = swap_orbit(s);
      }
    }
    Step* step = steps.empty() ? nullptr : &steps.back();
    const int orbit_in_step = step ? orbit - step->start : -1;
    const bool marked = step && orbit_in_step < int(step->params.orbits);

    clear_event(ev);
    if (shape) shape(int(steps.size()) - 1, crossing, ev);
    std::vector<Cell> cells;
    if (plan) plan(int(steps.size()) - 1, marked ? orbit_in_step : -1, crossing, cells);
    const bool from_vertex = (bank.vtx_time_en & 1) && ev.vertex && ev.vtx_t_valid;
    const int32_t event =
        from_vertex ? sign_extend(bank.vtx_t_offset, 16) + ev.vtx_t : sign_extend(bank.t0, 16);
    const uint32_t zbin = z_bin(bank, ev.vertex ? ev.z : 0);
    for (const Cell& c : cells) {
      const int lane = c.channel / 128, tower = c.channel / 8 % 16, depth = c.channel % 8;
      const int ring = 4 * (lane / 6) + tower / 4;
      const int32_t walk = sign_extend(bank.walk[c.energy >> 2], 13);
      const int32_t flight = int32_t(bank.path[size_t(128 * ring + 16 * depth) + zbin] & 0x1FFF);
      const int32_t now = acquired >= 0 ? offset[size_t(c.channel)] : offset_of(bank, c.channel);
      const int32_t raw = c.raw >= 0 ? c.raw : c.t + now + walk + event + flight;
      const int32_t t = std::clamp(raw - now - walk - event - flight, -4096, 4095);
      env_.check(raw >= 0 && raw <= 4095, "bench: " + channel_text(c.channel) + " needs raw time " +
                                              std::to_string(raw));
      auto& list = ev.cells[size_t(lane)];
      list.push_back({lane, tower, depth, c.energy, raw & 0xFFF, c.saturated});
      ev.count[size_t(lane)] = uint32_t(list.size());
      env_.check(list.size() <= 5, "bench: more than five cells on lane " + std::to_string(lane));
      if (marked && !(masked && masked(lane, crossing))) count(*step, c, t);
    }
  }

  static void count(Step& s, const Cell& c, int32_t t) {
    auto& n = s.counts[c.channel];
    if (c.saturated || c.energy < s.params.emin || n[0] >= 4095 || n[1] >= 4095) return;
    const int32_t win = int32_t(s.params.win);
    if (t >= -win && t < 0) ++n[0];
    if (t >= 0 && t < win) ++n[1];
  }

  void decide(Step& s) {
    s.low = s.params.min > 0 ? uint32_t(kOffsetEntries - s.counts.size()) : 0;
    for (const auto& [channel, n] : s.counts) {
      const ServoDecision d = servo_rule(n[0], n[1], offset[size_t(channel)], s.params);
      s.up += d.move > 0;
      s.down += d.move < 0;
      s.low += d.low;
      s.clamped += d.clamped;
      offset[size_t(channel)] = d.offset;
    }
    s.done = true;
  }

  Env& env_;
  uint32_t orbit_len_;
  int64_t enable_at_ = -1;
  int next_start_ = -1;
  std::vector<int64_t> x0_;
};

// SERVO_STEPS, SERVO_MOVES and SERVO_SKIPS against the bench's last completed step
void check_step_counts(Env& env, const ServoBench& bench, const std::string& where) {
  const ServoBench::Step& s = bench.last_done();
  const uint32_t steps = env.apb_read(kServoSteps, 0);
  const uint32_t moves = env.apb_read(kServoMoves, 0), skips = env.apb_read(kServoSkips, 0);
  env.check(steps == uint32_t(bench.done_steps()),
            where + ": SERVO_STEPS " + std::to_string(steps) + ", expected " +
                std::to_string(bench.done_steps()));
  env.check((moves & 0x1FFF) == s.up && (moves >> 16 & 0x1FFF) == s.down &&
                (skips & 0x1FFF) == s.low && (skips >> 16 & 0x1FFF) == s.clamped,
            where + ": SERVO_MOVES " + hex_of(moves) + " SERVO_SKIPS " + hex_of(skips) +
                ", expected " + std::to_string(s.up) + " up, " + std::to_string(s.down) +
                " down, " + std::to_string(s.low) + " below SERVO_MIN, " +
                std::to_string(s.clamped) + " clamped");
}

// Offsets read over APB while the servo owns the table, against the bench
void check_offsets(Env& env, const ServoBench& bench, const std::vector<int>& channels,
                   const std::string& where) {
  const std::vector<int32_t> seen = read_offsets(env, channels);
  for (size_t i = 0; i < channels.size(); ++i) {
    const int32_t want = bench.offset[size_t(channels[i])];
    env.check(seen[i] == want, where + ": " + channel_text(channels[i]) + " offset " +
                                   std::to_string(seen[i]) + ", expected " + std::to_string(want));
  }
}

// Cells of one channel in an orbit, early ones at t_early and late ones at t_late, spread over
// the crossings from the first on, per_crossing in each, the two kinds interleaved
void spread_cells(int channel, uint32_t early, uint32_t late, int32_t t_early, int32_t t_late,
                  int per_crossing, uint32_t crossing, std::vector<ServoBench::Cell>& cells,
                  uint32_t energy = 1000, bool saturated = false) {
  const uint32_t total = early + late;
  for (uint32_t k = uint32_t(per_crossing) * crossing;
       k < std::min(total, uint32_t(per_crossing) * (crossing + 1)); ++k) {
    const bool is_early = (uint64_t(k + 1) * early) / total > (uint64_t(k) * early) / total;
    cells.push_back({channel, is_early ? t_early : t_late, energy, saturated});
  }
}

// Generator traffic with offset errors for the servo, at K = 1, and the servo's settings
constexpr int kServoErrorRange = 40;

Bank servo_bank(Env& env, const ServoParams& params) {
  env.events.draw_channel_errors(env.rng, kServoErrorRange);
  Bank bank = standard_bank(env);
  set_servo(bank, params);
  return bank;
}

const ServoParams kTrafficServo{1, 64, 0, 2, 16, 4};


// Tests

void test_traffic(Env& env, int crossings) {
  bring_up(env, 700, standard_bank(env));
  const uint64_t start = env.model.launches();
  env.run_until([&] { return env.model.launches() - start >= uint64_t(crossings); },
                int64_t(crossings) * 11 + 100, "crossings");
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  env.check(env.frames_checked >= uint64_t(crossings), "every crossing gave a frame");
  env.check(env.delayed_seen > 0, "the generator gave delayed jets");
}

// The customer's first use case: every lane full, pile-up up to 200, checked crossing by crossing
void tau_traffic(EventSettings& events);

void test_accept(Env& env) {
  constexpr uint64_t kCrossings = 20000;
  constexpr int kPileupMax = 200;
  constexpr int kLatencyLimit = 264;
  const auto started = std::chrono::steady_clock::now();
  env.events.pileup = 0;
  env.events.pileup_max = kPileupMax;
  env.events.full_lanes = 1;
  env.events.oot_probability = 1;

  // Generator settings as drawn
  uint64_t generated = 0, all_full = 0, at_max = 0;
  int pileup_low = kPileupMax + 1, pileup_high = -1;
  std::map<int64_t, bool> vertex_time;  // by launch, a vertex sent with a valid time
  env.edit_event = [&](Event& ev, uint32_t) {
    ++generated;
    vertex_time[env.cycle] = ev.vertex && ev.vtx_t_valid;
    bool full = true;
    for (int lane = 0; lane < kLanes; ++lane)
      full = full && ev.count[lane] == 5 && ev.cells[lane].size() == 5;
    if (full) ++all_full;
    if (ev.pileup == kPileupMax) ++at_max;
    pileup_low = std::min(pileup_low, ev.pileup);
    pileup_high = std::max(pileup_high, ev.pileup);
  };

  // Frames of the generated crossings, in launch order
  uint64_t frames = 0, words = 0, words_wrong = 0, gaps = 0, from_vertex = 0, time_wrong = 0;
  int64_t previous = -1;
  uint64_t previous_seq = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    ++frames;
    const bool bit = seen[2][10] >> 15 & 1;
    from_vertex += bit;
    auto sent = vertex_time.find(expect.launch);
    if (sent == vertex_time.end() || sent->second != bit) ++time_wrong;
    for (int k = 0; k < kOutLanes; ++k)
      for (int i = 0; i < kWords; ++i) {
        ++words;
        if (seen[k][i] != expect.words[k][i]) ++words_wrong;
      }
    if (previous >= 0 && (expect.launch != previous + 11 || expect.seq != previous_seq + 1)) ++gaps;
    previous = expect.launch;
    previous_seq = expect.seq;
  };

  BankSettings settings;
  settings.vtx_time_en = 1;
  settings.oot_en = 1;
  settings.oot_thr = kOotPhysicsThr;
  settings.oot_frac = kOotPhysicsFrac;
  tau_traffic(env.events);
  settings.tau_core = kTauPhysicsCore;
  settings.narrow_frac = kTauPhysicsNarrowFrac;
  settings.tau_et_min = kTauPhysicsCoreMin;
  for (int bin = 0; bin < 16; ++bin) settings.tau_iso[size_t(bin)] = tau_physics_iso(bin);
  const ServoParams servo{1, 64, 0, 2, 16, 8};
  env.events.draw_channel_errors(env.rng, kServoErrorRange);
  Bank bank = standard_bank(env, settings);
  set_servo(bank, servo);
  bring_up(env, 700, bank);
  env.apb_write(kServoCtrl, 1, 0);
  const uint64_t start = env.model.launches();
  env.run_until([&] { return env.model.launches() - start >= kCrossings; },
                int64_t(kCrossings) * 11 + 100, "crossings");
  // Stopping off a launch cycle keeps the last generated crossing among the checked frames
  env.run(1);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();

  std::printf("accept: settings: %llu crossings generated, %llu with five cell records on all "
              "%d lanes, pile-up drawn per crossing from 0 to %d (seen %d to %d), %llu crossings "
              "at %d\n",
              static_cast<unsigned long long>(generated), static_cast<unsigned long long>(all_full),
              kLanes, kPileupMax, pileup_low, pileup_high, static_cast<unsigned long long>(at_max),
              kPileupMax);
  std::printf("accept: %llu frames checked of %llu crossings, %llu launch gaps, %llu words "
              "compared, %llu differ\n",
              static_cast<unsigned long long>(frames), static_cast<unsigned long long>(generated),
              static_cast<unsigned long long>(gaps), static_cast<unsigned long long>(words),
              static_cast<unsigned long long>(words_wrong));
  std::printf("accept: vertex time enabled, %llu crossings with the event time from the vertex, "
              "%llu with a bit that disagrees with the vertex sent (%.0f %% of the vertices "
              "without a time, %.0f %% of the crossings without a vertex)\n",
              static_cast<unsigned long long>(from_vertex),
              static_cast<unsigned long long>(time_wrong), 100 * env.events.vtx_t_missing,
              100 * env.events.vertex_missing);
  std::printf("accept: %llu jet times against the double-precision model, worst difference "
              "%.4f output LSB (limit 1), %llu jets, %llu delayed\n",
              static_cast<unsigned long long>(env.times_compared), env.worst_time_error,
              static_cast<unsigned long long>(env.jets_checked),
              static_cast<unsigned long long>(env.delayed_seen));
  std::printf("accept: leakage of %.2f of every jet into the next crossing, veto on with OOT_THR "
              "%u and OOT_FRAC %u, %llu jets vetoed, E_prev and the veto of %llu jets against the "
              "double-precision model\n",
              env.events.oot_fraction, settings.oot_thr, settings.oot_frac,
              static_cast<unsigned long long>(env.vetoed_seen),
              static_cast<unsigned long long>(env.e_prev_compared));
  std::string latencies;
  for (int64_t l : env.latencies) latencies += " " + std::to_string(l);
  std::printf("accept: tau-like objects and broad jets of ET %u to %u, one of each per crossing, "
              "%llu narrow and %llu tau jets\n",
              kTauPhysicsEtLow, kTauPhysicsEtHigh, static_cast<unsigned long long>(env.narrow_seen),
              static_cast<unsigned long long>(env.tau_seen));
  std::printf("accept: latency%s cycles over %llu frames (limit %d)\n", latencies.c_str(),
              static_cast<unsigned long long>(env.frames_checked), kLatencyLimit);
  const uint32_t steps = env.apb_read(kServoSteps, 0), moves = env.apb_read(kServoMoves, 0);
  std::printf("accept: servo on with %s, offset errors uniform within +-%d LSB, %u steps "
              "completed, the last with %u up and %u down moves\n",
              params_text(servo).c_str(), kServoErrorRange, steps, moves & 0x1FFF,
              moves >> 16 & 0x1FFF);
  std::printf("accept: run time %.0f s for %lld cycles\n", seconds,
              static_cast<long long>(env.cycle));

  // Acceptance
  env.check(generated >= kCrossings, "at least 20,000 crossings generated");
  env.check(all_full == generated, "five cell records on every lane of every crossing");
  env.check(at_max > 0 && pileup_high == kPileupMax, "crossings at the largest pile-up");
  env.check(frames == generated && gaps == 0, "one frame for every crossing, back to back");
  env.check(words_wrong == 0, "every output word equals the model's");
  env.check(from_vertex > 0 && time_wrong == 0,
            "the event time from the vertex exactly on the crossings sent a vertex with a time");
  env.check(env.times_compared > 0 && env.worst_time_error <= 1.0,
            "every jet time within 1 output LSB of the double-precision model");
  env.check(env.latencies.size() == 1 && *env.latencies.begin() <= kLatencyLimit,
            "one latency of at most 264 cycles on every crossing");
  env.check(env.delayed_seen > 0, "the generator gave delayed jets");
  env.check(env.vetoed_seen > 0, "jets made by leakage vetoed");
  env.check(env.tau_seen > 0 && env.narrow_seen > env.tau_seen, "narrow and tau jets");
  env.check(steps > 0, "servo steps completed");
}

// Prompt jets from collisions spread by 200 ps, first on T0 and then on a detector's 30 ps
// collision time. Pile-up is off and the cells are timed to 20 ps, so a jet's time error is
// about 10 ps. The RMS about the true time should then fall from about 200 ps to
// sqrt(30^2 + 10^2) = 32 ps, a factor of 6.3. We require a factor of 4, which a jet error of
// up to 40 ps would still pass, while an event time that misses the collision, takes a
// neighbouring crossing's or has the wrong sign gives a factor of 1 or less.
void test_vtx_time_physics(Env& env) {
  constexpr uint64_t kCrossings = 1500;
  constexpr double kSpread = 20;      // time LSB, 200 ps
  constexpr double kResolution = 3;   // 30 ps
  constexpr double kMinFactor = 4;
  constexpr double kPicoseconds = 10.0 / 16;  // per output time LSB
  env.events.t_rms = kSpread;
  env.events.vtx_t_rms = kResolution;
  env.events.pileup = 0;
  env.events.delayed_fraction = 0;
  env.events.vertex_missing = 0;
  env.events.vtx_t_missing = 0;
  env.events.cell_sigma = 2;
  env.events.cell_sigma_energy = 0;

  struct Truth {
    bool enabled;
    double collision;
  };
  std::map<int64_t, Truth> truth;  // by launch
  env.edit_event = [&](Event& ev, uint32_t) {
    truth[env.cycle] = {env.loaded[env.gen_bank].vtx_time_en != 0, ev.collision};
  };
  struct Sum {
    uint64_t jets = 0, frames = 0, flagged = 0, prompt = 0;
    double sum = 0, squares = 0;
  };
  std::array<Sum, 2> sums;
  uint64_t untraced = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    auto found = truth.find(expect.launch);
    if (found == truth.end()) {
      ++untraced;
      return;
    }
    Sum& s = sums[found->second.enabled];
    ++s.frames;
    s.flagged += seen[2][10] >> 15 & 1;
    // Every generated jet is prompt, so its true time after the collision is 0
    for (int rank = 0; rank < kMaxJets; ++rank) {
      const SeenJet jet = seen_jet(seen, rank);
      if (!jet.valid || !jet.timed) continue;
      const double error = jet.time * kPicoseconds;
      ++s.jets;
      s.prompt += jet.prompt;
      s.sum += error;
      s.squares += error * error;
    }
  };

  BankSettings settings;
  Bank bank = standard_bank(env, settings);
  bring_up(env, 200, bank);
  const uint64_t start = env.model.launches();
  env.run_until([&] { return env.model.launches() - start >= kCrossings; },
                int64_t(kCrossings) * 11 + 100, "crossings on T0");

  // The other bank with vertex time, from the next orbit
  const int shadow = env.model.active_bank() ^ 1;
  env.apb_write(kVtxTimeEn, 1);
  env.loaded[shadow].vtx_time_en = 1;
  env.apb_write(kCtrl, 1);
  env.run_until([&] { return env.model.active_bank() == shadow; }, 11 * 220, "swap");
  const uint64_t middle = env.model.launches();
  env.run_until([&] { return env.model.launches() - middle >= kCrossings; },
                int64_t(kCrossings) * 11 + 100, "crossings on the vertex time");
  env.run(1);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);

  std::array<double, 2> rms{}, mean{};
  for (int half = 0; half < 2; ++half) {
    const Sum& s = sums[half];
    if (s.jets == 0) continue;
    rms[half] = std::sqrt(s.squares / s.jets);
    mean[half] = s.sum / s.jets;
    std::printf("vtx_time_physics: VTX_TIME_EN %d: %llu frames, %llu with the event time from the "
                "vertex, %llu timed jets (%llu prompt), mean %.1f ps, RMS %.1f ps about the true "
                "time\n",
                half, static_cast<unsigned long long>(s.frames),
                static_cast<unsigned long long>(s.flagged), static_cast<unsigned long long>(s.jets),
                static_cast<unsigned long long>(s.prompt), mean[half], rms[half]);
  }
  std::printf("vtx_time_physics: collision spread %.0f ps, detector resolution %.0f ps, RMS falls "
              "by a factor of %.2f (at least %.0f required)\n",
              10 * kSpread, 10 * kResolution, rms[1] > 0 ? rms[0] / rms[1] : 0.0, kMinFactor);

  env.check(untraced == 0, "every frame traced to its generated crossing");
  env.check(sums[0].frames >= kCrossings && sums[1].frames >= kCrossings,
            "both halves ran their crossings");
  env.check(sums[0].flagged == 0 && sums[1].flagged == sums[1].frames,
            "the event-time bit clear on T0 and set on every crossing with vertex time");
  env.check(sums[0].jets >= 1000 && sums[1].jets >= 1000, "1,000 timed jets in each half");
  // Over 1,500 crossings the RMS of a 200 ps spread lies within a few percent of it
  env.check(rms[0] >= 0.75 * 10 * kSpread, "the collision spread reaches the jet times on T0");
  env.check(rms[1] > 0 && rms[0] >= kMinFactor * rms[1],
            "the vertex time cuts the RMS of the prompt-jet times by the required factor");
}

void test_plateau(Env& env) {
  BankSettings s;
  s.window = 0;
  s.pu_en = 0;
  s.seed_thr = 10;
  Bank bank = standard_bank(env, s);
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    const int base = 6 + int(crossing % 3);
    for (int r = base; r < base + 2; ++r)
      for (int c = 8; c < 11; ++c) ev.et[r][c] = 100;
    ev.et[15][15] = ev.et[15][16] = 200;
    add_cell(ev, env.loaded[env.gen_bank], base, 9, 400, 30);
  };
  int checked = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    const int base = 6 + int(expect.crossing % 3);
    const SeenJet a = seen_jet(seen, 0), b = seen_jet(seen, 1), c = seen_jet(seen, 2);
    // The comparison rule puts the seed on the plateau's first tower
    env.check(a.valid && a.row == base && a.col == 8 && a.et == 400,
              "plateau seed at " + at(base, 8) + ", seen " + at(a.row, a.col));
    env.check(b.valid && b.row == 15 && b.col == 15 && b.et == 400,
              "pair seed at 15,15, seen " + at(b.row, b.col));
    env.check(!c.valid, "two seeds only");
    ++checked;
  };
  bring_up_directed(env, 200, bank);
  env.run(11 * 30);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  env.check(checked >= 25, "plateau frames seen");
}

void test_s0_zero(Env& env) {
  BankSettings s;
  s.pu_en = 0;
  Bank bank = standard_bank(env, s);
  env.edit_event = [&](Event& ev, uint32_t) {
    clear_event(ev);
    ev.et[8][8] = 300;
    add_cell(ev, env.loaded[env.gen_bank], 8, 8, 900, 40, true);
    add_cell(ev, env.loaded[env.gen_bank], 8, 9, 2, 40);  // under E_MIN
    ev.et[14][14] = 200;
  };
  env.on_frame = [&](const OutFrame&, const std::array<Frame, kOutLanes>& seen) {
    const SeenJet a = seen_jet(seen, 0), b = seen_jet(seen, 1);
    env.check(a.valid && !a.timed && a.time == 0 && a.spread == 0 && !a.prompt,
              "saturated-only jet untimed with time 0");
    env.check(b.valid && !b.timed && b.time == 0 && b.spread == 0, "cell-less jet untimed");
  };
  bring_up_directed(env, 200, bank);
  env.run(11 * 20);
}

void test_single_cell(Env& env) {
  BankSettings s;
  s.pu_en = 0;
  s.curve = WeightCurve::kFlat;
  Bank bank = standard_bank(env, s);
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    const Bank& b = env.loaded[env.gen_bank];
    ev.et[6][6] = 300;
    add_cell(ev, b, 6, 6, 800, 1234 + int(crossing % 5));
    ev.et[14][14] = 200;
    add_cell(ev, b, 14, 14, 500, 1000, false, 1);
    add_cell(ev, b, 14, 14, 600, 1000, false, 2);
    add_cell(ev, b, 14, 15, 700, 1001, false, 3);
  };
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    const SeenJet a = seen_jet(seen, 0), b = seen_jet(seen, 1);
    const int32_t t = 16 * (1234 + int(expect.crossing % 5));
    env.check(a.valid && a.timed && a.time == t && a.spread == 0,
              "single cell jet time " + std::to_string(a.time) + " expected " + std::to_string(t));
    env.check(b.valid && b.time == 16005 && b.spread == 7,
              "three cells at 1000, 1000, 1001 give " + std::to_string(b.time) + " spread " +
                  std::to_string(b.spread));
  };
  bring_up_directed(env, 200, bank);
  env.run(11 * 20);
}

void test_saturated_cell(Env& env) {
  BankSettings s;
  s.pu_en = 0;
  s.frac_min = 64;
  Bank bank = standard_bank(env, s);
  env.edit_event = [&](Event& ev, uint32_t) {
    clear_event(ev);
    const Bank& b = env.loaded[env.gen_bank];
    ev.et[6][6] = 300;
    add_cell(ev, b, 6, 6, 100, 50);
    add_cell(ev, b, 6, 7, 1000, 50, true);
    ev.et[14][14] = 200;
    add_cell(ev, b, 14, 14, 1000, 50);
    add_cell(ev, b, 14, 15, 100, 50, true);
    add_cell(ev, b, 14, 13, 4095, 50, true);
  };
  env.on_frame = [&](const OutFrame&, const std::array<Frame, kOutLanes>& seen) {
    const SeenJet a = seen_jet(seen, 0), b = seen_jet(seen, 1);
    env.check(a.valid && !a.timed, "saturated energy keeps the jet below FRAC_MIN");
    env.check(b.valid && !b.timed && b.time == 16 * 50, "second jet time from its one timed cell");
  };
  bring_up_directed(env, 200, bank);
  env.run(11 * 20);
}

void test_time_range(Env& env) {
  BankSettings s;
  s.pu_en = 0;
  s.t_max = 8191;
  s.thr_delayed = 131071;
  s.thr_early = -131072;
  Bank bank = standard_bank(env, s);
  bank.offset[128 * lane_of(6, 6) + 8 * tower_of(6, 6)] = 0x7FFF;
  bank.offset[128 * lane_of(14, 14) + 8 * tower_of(14, 14)] = 0x8000;
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    const Bank& b = env.loaded[env.gen_bank];
    ev.et[6][6] = 300;
    add_cell(ev, b, 6, 6, 800, 0);
    ev.cells[lane_of(6, 6)].back().raw = int32_t(crossing % 4);
    ev.et[14][14] = 200;
    add_cell(ev, b, 14, 14, 800, 0);
    ev.cells[lane_of(14, 14)].back().raw = 4095 - int32_t(crossing % 4);
  };
  env.on_frame = [&](const OutFrame&, const std::array<Frame, kOutLanes>& seen) {
    const SeenJet a = seen_jet(seen, 0), b = seen_jet(seen, 1);
    env.check(a.valid && a.time == -65536, "time at -4096 LSB gives -65536, seen " +
                                               std::to_string(a.time));
    env.check(b.valid && b.time == 65520, "time at 4095 LSB gives 65520, seen " +
                                              std::to_string(b.time));
    env.check(a.prompt && b.prompt, "extreme thresholds leave both jets prompt");
  };
  bring_up_directed(env, 200, bank);
  env.run(11 * 20);
}

void test_thirteen_seeds(Env& env) {
  BankSettings s;
  s.window = 0;
  s.pu_en = 0;
  s.seed_thr = 10;
  Bank bank = standard_bank(env, s);
  env.edit_event = [&](Event& ev, uint32_t) {
    clear_event(ev);
    const Bank& b = env.loaded[env.gen_bank];
    for (int i = 0; i < 16; ++i) {
      const int row = 4 + 3 * (i / 6), col = 4 + 3 * (i % 6);
      uint32_t et = 600 - 20 * i;
      if (i == 6) et = 600 - 20 * 5;  // tie with seed 5, later in raster order
      ev.et[row][col] = et;
      add_cell(ev, b, row, col, 800, i == 12 ? 300 : 0);
    }
  };
  env.on_frame = [&](const OutFrame&, const std::array<Frame, kOutLanes>& seen) {
    env.check((seen[0][0] >> 17 & 15) == 12, "twelve jets reported");
    env.check((seen[3][10] & 0x7F) == 16, "sixteen seeds found");
    env.check((seen[0][10] >> 28) == 0 && (seen[0][10] & 0x1FFFFF) == 0,
              "the delayed jet ranked 13th is not counted");
    const SeenJet r5 = seen_jet(seen, 5), r6 = seen_jet(seen, 6);
    env.check(r5.row == 4 + 3 * (5 / 6) && r5.col == 4 + 3 * 5 && r6.row == 7 && r6.col == 4,
              "equal jet ET ranks by raster index");
  };
  bring_up_directed(env, 200, bank);
  env.run(11 * 20);
}

void test_window_lane_error(Env& env) {
  BankSettings s;
  s.window = 1;
  Bank bank = standard_bank(env, s);
  bring_up(env, 40, bank);
  env.wait_launch(5);
  env.apb_write(kWindow, 3);
  Bank next = env.loaded[env.model.active_bank()];
  next.window = 3;
  env.loaded[env.model.active_bank() ^ 1] = next;
  env.apb_write(kCtrl, 1);
  const int old_bank = env.model.active_bank();
  env.edit_frame = [&](LaneFrame& f) {
    if ((f.crossing == 39 || f.crossing == 0) && f.lane == 4) f.words[0] ^= 1u << 24;
  };
  int seen_last = 0, seen_first = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    const uint32_t bank_bit = seen[0][0] >> 16 & 1;
    if (expect.crossing == 39 && !seen_last) {
      ++seen_last;
      env.check(bank_bit == uint32_t(old_bank), "last crossing of the old orbit on the old bank");
      env.check(expect.physics.half == 2, "old window for the last crossing");
      env.check(seen[0][0] >> 23 & 1, "lane error flagged on the last crossing");
    }
    if (expect.crossing == 0 && seen_last && !seen_first) {
      ++seen_first;
      env.check(bank_bit != uint32_t(old_bank), "first crossing of the new orbit on the new bank");
      env.check(seen[0][0] >> 23 & 1, "lane error flagged on the first crossing");
    }
  };
  env.run(11 * 90);
  env.check(seen_last && seen_first, "both boundary crossings seen");
}

void test_orbit_len(Env& env, uint32_t len) {
  bring_up(env, len, standard_bank(env));
  env.check(env.apb_read(kOrbitLenActive) == len, "ORBIT_LEN_ACTIVE");
  uint32_t firsts = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (expect.crossing == 0 && (seen[0][0] >> 15 & 1)) ++firsts;
  };
  const uint64_t start = env.model.launches();
  env.run_until([&] { return env.model.launches() - start >= 4 * len + 5; }, 11 * (4 * len + 8),
                "four orbits");
  for (int i = 0; i < 6; ++i) {
    env.apb_read(kCrossing);
    env.apb_read(kOrbit);
  }
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  env.check(firsts >= 4, "first-crossing flag on every orbit");
}

void test_core_rows(Env& env) {
  BankSettings s;
  s.window = 0;
  s.pu_en = 0;
  s.seed_thr = 20;
  Bank bank = standard_bank(env, s);
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    const Bank& b = env.loaded[env.gen_bank];
    for (int r = 0; r < 4; ++r)
      for (int c = 0; c < kCols; ++c) ev.et[r][c] = 5 + (r * 7 + c) % 9;
    const uint32_t step = crossing % 4;
    ev.et[4][6] = 300 + 10 * step;
    ev.et[5][12] = 310 - 10 * step;
    ev.et[4][18] = 250;
    ev.et[5][9] = 200;
    add_cell(ev, b, 4, 6, 900, 20);
    add_cell(ev, b, 5, 12, 900, -20);
    add_cell(ev, b, 4, 18, 900, 200);
  };
  env.on_frame = [&](const OutFrame&, const std::array<Frame, kOutLanes>& seen) {
    std::set<std::pair<int, int>> got;
    for (int rank = 0; rank < 4; ++rank) {
      const SeenJet j = seen_jet(seen, rank);
      if (j.valid) got.insert({j.row, j.col});
    }
    const std::set<std::pair<int, int>> want{{4, 6}, {5, 12}, {4, 18}, {5, 9}};
    env.check(got == want, "seeds in rows 4 and 5 at 4,6 5,12 4,18 5,9");
  };
  bring_up_directed(env, 200, bank);
  env.run(11 * 40);
}

void test_load_then_traffic(Env& env) {
  env.reset();
  env.run(2);
  Bank bank = standard_bank(env);
  env.apb_write(kOrbitLen, 300);
  env.load_bank(bank);
  env.check(env.apb_read(kWeight + 4 * 1000) == bank.weight[1000], "weight read back");
  env.check(env.apb_read(kStatus) == 0, "not synchronized before bc0");
  env.traffic(true);
  bool first = false;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (!first) {
      first = true;
      env.check(expect.crossing == 0 && (seen[0][0] & 0xFFF) == 0 && (seen[0][0] >> 15 & 1),
                "first frame is crossing 0");
    }
  };
  env.bc0_at(env.cycle + 3);
  env.run(11 * 200);
  env.check(first, "first crossing's frame seen");
}

void test_bc0_first_cycle(Env& env) {
  // A pulse at edge 1 or 2 is lost
  env.reset();
  env.bc0_at(env.cycle + 1);
  env.run(1);
  env.bc0_at(env.cycle + 1);
  env.run(20);
  env.check(!env.model.synced(), "bc0 at edges 1 and 2 lost");
  env.check(env.apb_read(kStatus) == 0, "STATUS.SYNC low after a lost bc0");
  Bank bank = standard_bank(env);
  env.load_bank(bank);

  env.reset();
  env.traffic(true);
  env.bc0_at(env.cycle + 3);
  env.run(3);
  env.check(env.model.synced() && env.model.last_launch() == env.cycle, "synchronized at edge 3");
  env.run(11 * 100);
  env.check(env.frames_checked > 50, "frames after the earliest bc0");
}

void test_apb_first_cycle(Env& env) {
  env.reset();
  auto id = env.apb_post(false, kId, 0, 0xF, 2);
  env.run(3);
  env.check(id->setup == env.cycle, "read setup phase at edge 3");
  env.run(1);
  env.check(!id->done, "first read not done in its first access cycle");
  env.run(1);
  env.check(id->done && id->end == env.cycle && id->rdata == 0x54534B31 && !id->slverr,
            "first read served with one wait state");

  env.reset();
  auto w = env.apb_post(true, kIrqEn, 0x3F, 0xF, 2);
  env.run(3);
  env.check(w->setup == env.cycle, "write setup phase at edge 3");
  env.run(1);
  env.check(w->done && w->end == env.cycle && !w->slverr,
            "first write served in its first access cycle");
  env.check(env.apb_read(kIrqEn) == 0x3F, "first write landed");
}

void test_lane_errors(Env& env) {
  for (int lane = 0; lane < kLanes; ++lane) env.skew[lane] = env.rng.uniform(0, 6);
  env.skew[3] = 2;
  env.skew[5] = 0;
  bring_up(env, 300, standard_bank(env));
  auto header = [](Frame f, uint32_t word0) {
    f[0] = word0;
    return seal_frame(f);
  };
  env.edit_frame = [&](LaneFrame& f) {
    const uint32_t n = f.crossing;
    if (f.lane == 0 && (n == 10 || n == 70)) f.words[0] ^= 0x01000000;
    if (f.lane == 1 && n == 12) f.words = header(f.words, (f.words[0] & ~0x7000u) | 0x6000);
    if (f.lane == 2 && n == 14) f.length = 7;
    if (f.lane == 3 && n == 16) f.length = 12;
    if (f.lane == 3 && n > 16) f.skew = 3;
    if (f.lane == 4 && n == 18) f.words = header(f.words, (f.words[0] & ~0xFFFu) | (n + 5));
    if (f.lane == 5 && n == 20) f.skew = 9;
    if (f.lane == 6 && n >= 22 && n <= 24) f.send = false;
    if (f.lane == 9 && n == 26) f.words[7] ^= 0x40;
    if (f.lane == 12 && n == 28) f.words[0] ^= 0x00008000;  // reserved bit without a new CRC
    if (f.lane == 13 && n == 30) f.words = header(f.words, f.words[0] | 0x00FF8000);
  };
  env.on_launch = [&](int64_t, uint32_t crossing) {
    if (crossing == 32) env.lanes.stuck[7] = Stuck::kGarbage;
    if (crossing == 32) env.lanes.stuck[8] = Stuck::kLow;
    if (crossing == 45) env.lanes.stuck[7] = Stuck::kNone;
    if (crossing == 45) env.lanes.stuck[8] = Stuck::kNone;
  };
  env.skew[7] = 3;
  env.wait_launch(40);
  env.apb_read(kSticky0);
  env.apb_read(kErr);
  env.wait_launch(68);
  env.apb_read(kSticky0);
  env.apb_write(kErr, 0xFF);
  env.apb_write(kRecover, 5);
  env.wait_launch(100);
  env.run(30);
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0, "every lane recovered");
  for (int kind = 0; kind < 6; ++kind) {
    uint64_t total = 0;
    for (int lane = 0; lane < kLanes; ++lane) total += env.model.lane_kind_total[lane][kind];
    env.check(total > 0, "error kind " + std::to_string(kind) + " exercised");
  }
  env.run(11 * 20);
}

void test_skew(Env& env) {
  for (int lane = 0; lane < kLanes; ++lane) env.skew[lane] = lane % 9;
  env.skew[33] = 9;
  env.skew[34] = 10;
  env.skew[35] = 11;
  bring_up(env, 500, standard_bank(env));
  std::array<int, kLanes> current{}, pause{};
  for (int lane = 0; lane < kLanes; ++lane) current[lane] = env.skew[lane];
  env.edit_frame = [&](LaneFrame& f) {
    if (f.lane >= 33) return;
    int& s = current[f.lane];
    s += pause[f.lane];
    pause[f.lane] = 0;
    f.skew = s;
    if (s < 8 && env.rng.chance(0.15)) {
      pause[f.lane] = env.rng.uniform(1, 8 - s);
      f.pauses.assign(kWords, 0);
      f.pauses[env.rng.uniform(0, 9)] = pause[f.lane];
    }
  };
  uint64_t frames = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    ++frames;
    env.check((seen[2][10] & 0xE) == 0xE, "lanes 33 to 35 masked");
    if (expect.seq > 2)
      env.check(seen[1][10] == 0 && (seen[2][10] & 1) == 0, "lanes with skew 0 to 8 used");
  };
  env.run(11 * 300);
  env.check(frames > 250, "frames seen");
}

void test_stuck_orbit(Env& env) {
  for (int lane = 0; lane < kLanes; ++lane) env.skew[lane] = env.rng.uniform(0, 7);
  bring_up(env, 40, standard_bank(env));
  env.on_launch = [&](int64_t, uint32_t) {
    const uint64_t n = env.model.launches();
    if (n == 20) env.lanes.stuck[10] = Stuck::kGarbage;
    if (n == 25) env.lanes.stuck[11] = Stuck::kLow;
    if (n == 85) env.lanes.stuck[10] = Stuck::kNone;
    if (n == 90) env.lanes.stuck[11] = Stuck::kNone;
  };
  env.run(11 * 60);
  env.check(env.apb_read(kSticky0) == 0xC00, "stuck lanes sticky");
  env.run(11 * 80);
  env.check(env.apb_read(kSticky0) == 0, "stuck lanes recovered");
}

void test_commit_sweep(Env& env) {
  env.events.oot_probability = 0.5;
  VetoCheck check(env);
  env.edit_event = [&](Event& ev, uint32_t crossing) { check.launch(ev, crossing); };
  bring_up(env, 48, standard_bank(env));
  env.edit_vertex = [&](int64_t, uint32_t crossing, int64_t&, uint32_t&, uint32_t& z) {
    z = uint32_t(-150 + 20 * int(crossing % 16)) & 0xFFF;
    return true;
  };
  // Vertex times at both ends of their range, and some vertices without a time
  env.edit_vertex_time = [&](int64_t, uint32_t crossing, bool& t_valid, uint32_t& t) {
    t_valid = crossing % 5 != 4;
    if (crossing % 3 == 0) t = 0x7FF;
    if (crossing % 3 == 1) t = 0x800;
  };
  std::map<int64_t, bool> enabled;  // VTX_TIME_EN of each crossing's bank, by launch
  env.on_launch = [&](int64_t launch, uint32_t) {
    enabled[launch] = env.loaded[env.gen_bank].vtx_time_en & 1;
  };
  std::array<uint64_t, 2> frames{}, from_vertex{}, vetoed{};  // by VTX_TIME_EN, vetoed by OOT_EN
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (check.frame(expect, seen)) vetoed[check.regs(expect.launch)->oot_en] += seen_summary(seen).vetoed;
    auto found = enabled.find(expect.launch);
    if (found == enabled.end()) return;
    ++frames[found->second];
    from_vertex[found->second] += seen[2][10] >> 15 & 1;
  };
  struct Step {
    uint32_t window;
    WeightCurve curve;
    bool extremes;
    uint32_t vtx_time_en, oot_en;
  };
  const Step steps[] = {
      {0, WeightCurve::kEnergy, false, 1, 1},        {1, WeightCurve::kEnergySquared, false, 0, 0},
      {2, WeightCurve::kInverseVariance, true, 1, 1}, {3, WeightCurve::kFlat, false, 1, 0},
      {0, WeightCurve::kInverseVariance, true, 1, 1}, {2, WeightCurve::kEnergy, false, 0, 1},
  };
  int swaps = 0;
  for (const Step& st : steps) {
    Bank b = env.loaded[env.model.active_bank()];
    b.window = st.window;
    b.vtx_time_en = st.vtx_time_en;
    b.oot_en = st.oot_en;
    fill_weight(b, st.curve);
    if (st.extremes) {
      // The two extreme steps take opposite ends
      const bool high = swaps / 2 % 2;
      b.seed_thr = high ? 1023 : 0;
      b.t_max = high ? 0 : 8191;
      b.e_min = high ? 4095 : 0;
      b.frac_min = high ? 256 : 0;
      b.vtx_t_offset = high ? 0x7FFF : 0x8000;
      b.oot_thr = high ? 0x1FFFF : 0;
      b.oot_frac = high ? 0x3FF : 0;
      for (int i = 0; i < 15; ++i) {
        b.et_edge[i] = high ? 0x1FFFF : 0;
        b.z_edge[i] = high ? 0x800 : 0x7FF;
      }
      for (int i = 0; i < kThrEntries; ++i) {
        b.thr_delayed[i] = high ? 0x1FFFF : 0x20000;
        b.thr_early[i] = high ? 0x20000 : 0x1FFFF;
      }
      b.hist_shift = 7;
    } else {
      Bank fresh = standard_bank(env);
      b.seed_thr = fresh.seed_thr;
      b.t_max = fresh.t_max;
      b.e_min = fresh.e_min;
      b.frac_min = fresh.frac_min;
      b.et_edge = fresh.et_edge;
      b.z_edge = fresh.z_edge;
      b.thr_delayed = fresh.thr_delayed;
      b.thr_early = fresh.thr_early;
      b.hist_shift = swaps % 8;
      b.vtx_t_offset = uint32_t(1250 + 400 * (swaps % 3 - 1)) & 0xFFFF;
      b.oot_thr = kOotPhysicsThr + 20 * uint32_t(swaps);
      b.oot_frac = kOotPhysicsFrac - 32 * uint32_t(swaps);
    }
    env.load_changes(b);
    env.check(env.apb_read(kWindow) == st.window, "shadow WINDOW read back");
    env.check(env.apb_read(kVtxTimeEn) == st.vtx_time_en, "shadow VTX_TIME_EN read back");
    env.check(env.apb_read(kVtxTOffset) == b.vtx_t_offset, "shadow VTX_T_OFFSET read back");
    env.check(env.apb_read(kOotEn) == st.oot_en && env.apb_read(kOotThr) == b.oot_thr &&
                  env.apb_read(kOotFrac) == b.oot_frac,
              "shadow OOT_EN, OOT_THR and OOT_FRAC read back");
    env.apb_write(kCtrl, 1);
    env.check((env.apb_read(kStatus) & 2) != 0, "STATUS.COMMIT while armed");
    const int before = env.model.active_bank();
    env.run_until([&] { return env.model.active_bank() != before; }, 11 * 60, "swap");
    ++swaps;
    env.check(env.model.last_crossing() == 0, "swap on an orbit boundary");
    // Banked writes now wait for the old bank's crossings
    auto held = env.apb_post(true, kSeedThr, b.seed_thr, 0xF, 0);
    auto held_offset = env.apb_post(true, kVtxTOffset, b.vtx_t_offset, 0xF, 0);
    auto held_frac = env.apb_post(true, kOotFrac, b.oot_frac, 0xF, 0);
    env.apb_read(kStatus);
    env.run_until([&] { return held->done && held_offset->done && held_frac->done; },
                  OUT_LATENCY + 200, "held writes");
    env.check(held->end >= env.model.hold_until() - 2, "banked write held until the old bank drains");
    env.check(held_offset->end >= env.model.hold_until() - 2,
              "VTX_T_OFFSET write held until the old bank drains");
    env.check(held_frac->end >= env.model.hold_until() - 2,
              "OOT_FRAC write held until the old bank drains");
    Bank& old = env.loaded[env.model.active_bank() ^ 1];
    old.seed_thr = b.seed_thr;
    old.vtx_t_offset = b.vtx_t_offset;
    old.oot_frac = b.oot_frac;
    env.run(11 * 50);
  }
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  std::printf("commit_sweep: %llu frames with VTX_TIME_EN set, %llu of them with the event time "
              "from the vertex, %llu frames with it clear\n",
              static_cast<unsigned long long>(frames[1]),
              static_cast<unsigned long long>(from_vertex[1]),
              static_cast<unsigned long long>(frames[0]));
  env.check(from_vertex[1] > 0 && from_vertex[0] == 0,
            "the event time from the vertex on banks with VTX_TIME_EN set only");
  check.print("commit_sweep");
  std::printf("commit_sweep: %llu vetoed jets on banks with OOT_EN set, %llu on the others\n",
              static_cast<unsigned long long>(vetoed[1]),
              static_cast<unsigned long long>(vetoed[0]));
  env.check(vetoed[1] > 0 && vetoed[0] == 0, "vetoes on banks with OOT_EN set only");
}

void test_reset_mid_traffic(Env& env) {
  Bank bank = standard_bank(env);
  bring_up(env, 300, bank);
  env.run(11 * 100 + env.rng.uniform(0, 10));
  env.reset(4);
  env.run(OUT_LATENCY + 40);
  env.check(env.apb_read(kStatus) == 0, "not synchronized after reset");
  env.check(env.apb_read(kWindow) == 0 && env.apb_read(kTMax) == 4096, "registers back to reset");
  // Entry 72 (lane 0, tower 9, depth 0) is one that the sparse load writes
  env.check(env.apb_read(kOffset + 4 * 72) == bank.offset[72], "LUT contents kept");
  env.apb_write(kOrbitLen, 300);
  env.load_bank(bank, true, false);
  env.traffic(true);
  env.bc0_at(env.cycle + 5);
  env.run(11 * 100);
  env.check(env.frames_checked > 150, "frames before and after the reset");
}

void test_monitor(Env& env) {
  bring_up(env, 64, standard_bank(env));
  env.edit_frame = [&](LaneFrame& f) {
    if (f.lane == 2 && f.crossing % 7 == 3) f.words[0] ^= 0x01000000;
    if (f.lane == 20 && f.crossing % 13 == 5) f.send = false;
  };
  env.apb_read(kSnapCrossings, 1);
  env.apb_read(kHist + 4 * 10, 1);
  env.apb_write(kIrqEn, 0x3F);
  env.run(11 * 70);

  for (int round = 0; round < 2; ++round) {
    if (round == 0)
      env.apb_write(kMonCtrl, 1);
    else
      env.apb_write(kMonCtrl, 3);  // release and a new request in one write
    env.run_until([&] { return (env.apb_read(kStatus) >> 6 & 1) != 0; }, 11 * 200, "snapshot held");
    env.check(env.apb_read(kErr) & 4, "ERR.2 with the snapshot");
    for (uint32_t a = kSnapOrbit; a <= kSnapVetoed; a += 4) env.apb_read(a, 0);
    for (int lane = 0; lane < kLanes; ++lane)
      for (int kind = 0; kind < 6; ++kind) env.apb_read(kSnapLaneErr + 4 * (8 * lane + kind), 0);
    for (int i = 0; i < 64 * kRows; ++i) env.apb_read(kHist + 4 * i, 0);
    env.apb_read(kSnapLaneErr + 4 * 6, 1);
    env.apb_write(kErr, 4);
    env.run(11 * 64 * 2);
    env.apb_read(kSnapSkipped, 0);
    env.apb_read(kMonCtrl);
  }
  env.apb_write(kMonCtrl, 2);
  env.apb_read(kSnapOrbit, 1);
}

void test_resync(Env& env) {
  bring_up(env, 50, standard_bank(env));
  env.phantom_traffic = true;
  env.wait_launch(10);
  env.bc0_at(env.cycle + 5);
  env.run(20);
  env.check(env.apb_read(kErr) & 1, "misplaced bc0 sets ERR.BC0");
  env.apb_write(kErr, 1);
  for (int round = 0; round < 2; ++round) {
    env.wait_launch(20);
    env.run(7);
    auto resync = env.apb_post(true, kCtrl, 2, 0xF, 0);
    env.run(2);
    env.check(resync->done && env.model.waiting(), "resync taken");
    env.check(env.apb_read(kCtrl) == 2, "CTRL.RESYNC reads 1 while waiting");
    env.bc0_at(env.cycle + 100);  // ignored while waiting
    const int64_t ready = std::max(env.model.drain_cycle(), env.model.last_x0_launch() + 352);
    env.run(ready - env.cycle - 30);
    env.phantom_traffic = false;
    env.run(20);
    env.bc0_at(ready + 3 + round * 7);
    env.run_until([&] { return env.model.synced(); }, 200, "resynchronization");
    env.phantom_traffic = true;
    env.apb_read(kOrbit);
    env.apb_read(kCrossing);
    env.run(11 * 60);
  }
  env.check((env.apb_read(kErr) & 1) == 0, "no BC0 error from bc0 while waiting");
}

void test_apb_access(Env& env) {
  // A register access or any access ending with PSLVERR: a write completes in its first access
  // cycle and a read one cycle later
  auto timed = [&](bool write, uint32_t a, uint32_t d, bool error, uint32_t strb = 0xF) {
    auto t = env.apb_post(write, a, d, strb, -1);
    const std::string what = std::string(write ? "write " : "read ") + hex_of(a);
    env.run_until([&] { return t->done; }, 100, what);
    const int64_t waits = t->end - t->setup - 1;
    env.check(t->slverr == error, what + ": pslverr " + std::to_string(t->slverr));
    env.check(waits == (write ? 0 : 1), what + ": " + std::to_string(waits) + " wait states");
    return t->rdata;
  };

  env.reset();
  env.run(2);
  env.check(timed(false, kId, 0, false) == 0x54534B31, "ID");
  env.check(timed(false, kVersion, 0, false) == kVersionValue, "VERSION");
  env.check(timed(false, kOrbitLen, 0, false) == 3564 && timed(false, kRecover, 0, false) == 16,
            "reset values");
  env.check(timed(false, kTMax, 0, false) == 4096, "T_MAX reset value");
  timed(true, kIrqEn, 0x10, false);
  timed(true, kId, 1, true);
  timed(true, kStatus, 1, true);
  timed(true, kOrbitLen, 31, true);
  timed(true, kOrbitLen, 0x1020, false);
  env.check(timed(false, kOrbitLen, 0, false) == 32, "ORBIT_LEN field only");
  timed(true, kRecover, 0, true);
  timed(true, kRecover, 0x1000, true);
  timed(true, kFracMin, 257, true);
  timed(true, kFracMin, 256, false);
  timed(true, kSeedThr, 5, true, 0x7);
  timed(true, kOffset, 5, true, 0xE);
  timed(false, 0x48, 0, true);
  timed(false, 0x2, 0, true);
  timed(false, 0x17C, 0, true);
  timed(false, 0x1D8, 0, true);
  timed(false, 0x1BC, 0, true);
  timed(false, kOffset + 4 * kOffsetEntries, 0, true);
  timed(false, kThrEarly + 4 * kThrEntries, 0, true);
  timed(true, kWalk + 2, 0, true);
  timed(false, kSnapOrbit, 0, true);
  timed(false, kHist, 0, true);
  timed(true, kSnapOrbit, 0, true);
  timed(false, 0xFFFFC, 0, true);
  timed(true, kSpyCtrl, 3, true);
  env.check(timed(false, kErr, 0, false) & 0x10, "ERR.4 after PSLVERR");
  env.run(30);
  timed(true, kErr, 0x10, false);
  timed(true, kIrqEn, 0, false);

  // Back-to-back and spaced LUT and register traffic. A LUT access sends its request at the
  // end of its first access cycle, so it takes at least two wait states.
  Rng local(env.rng.bits());
  std::vector<std::pair<uint32_t, uint32_t>> written;
  std::vector<std::shared_ptr<ApbTxn>> posted;
  for (int i = 0; i < 400; ++i) {
    uint32_t a = 0, d = local.bits();
    switch (local.uniform(0, 6)) {
      case 0: a = kOffset + 4 * local.uniform(0, kOffsetEntries - 1); break;
      case 1: a = kWalk + 4 * local.uniform(0, kWalkEntries - 1); break;
      case 2: a = kPath + 4 * local.uniform(0, kPathEntries - 1); break;
      case 3: a = kWeight + 4 * local.uniform(0, kWeightEntries - 1); break;
      case 4: a = kThrDelayed + 4 * local.uniform(0, kThrEntries - 1); break;
      case 5: a = kThrEarly + 4 * local.uniform(0, kThrEntries - 1); break;
      default: a = kZEdge + 4 * local.uniform(0, 14); break;
    }
    posted.push_back(env.apb_post(true, a, d, 0xF, local.chance(0.5) ? 0 : local.uniform(1, 5)));
    written.push_back({a, d});
    if (local.chance(0.3))
      posted.push_back(env.apb_post(false, a, 0, 0xF, local.chance(0.5) ? 0 : 3));
  }
  env.apb_wait();
  for (auto& [a, d] : written) posted.push_back(env.apb_post(false, a, 0, 0xF, 0));
  env.apb_wait();
  int64_t fewest = INT64_MAX, most = 0;
  for (const auto& t : posted) {
    const int64_t waits = t->end - t->setup - 1;
    const std::string what = std::string(t->write ? "write " : "read ") + hex_of(t->addr);
    if (t->addr >= kOffset) {
      fewest = std::min(fewest, waits);
      most = std::max(most, waits);
      env.check(waits >= 2 && t->end - t->setup <= 32,
                what + ": " + std::to_string(waits) + " wait states");
    } else {
      env.check(waits == (t->write ? 0 : 1), what + ": " + std::to_string(waits) + " wait states");
    }
  }
  std::printf("apb_access: %zu accesses, LUT accesses with %lld to %lld wait states\n",
              posted.size(), static_cast<long long>(fewest), static_cast<long long>(most));
}

void test_spy(Env& env) {
  env.skew.fill(0);
  env.lanes.quiet_idle = true;
  env.edit_vertex = [&](int64_t launch, uint32_t, int64_t& cycle, uint32_t&, uint32_t&) {
    cycle = launch + env.rng.uniform(0, 7);
    return env.rng.chance(0.8);
  };
  bring_up(env, 40, standard_bank(env));
  env.edit_frame = [&](LaneFrame& f) {
    if (f.lane == 9 && f.crossing == 38) f.words[0] ^= 0x01000000;
  };
  env.run(11 * 30);
  env.apb_read(kSpyCtrl, 0);
  env.apb_write(kSpyCtrl, 1);
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 11 * 200, "capture done");
  env.run(40);
  env.check(env.apb_read(kErr) >> 5 & 1, "ERR.5 after the capture");
  env.apb_read(kSpySticky0, 0);
  env.apb_read(kSpySticky1, 0);
  const int words = 11 * SPY_DEPTH + 8;
  for (int n = 0; n < SPY_DEPTH; ++n) env.apb_read(kSpyVtx + 4 * n, 0);
  for (int lane : {0, 9, 35})
    for (int i = 0; i < words; ++i) {
      env.apb_post(false, kSpyData + 8 * (512 * lane + i), 0, 0xF, 0);
      env.apb_post(false, kSpyData + 8 * (512 * lane + i) + 4, 0, 0xF, 0);
    }
  for (int n = 0; n < 300; ++n) {
    const int lane = env.rng.uniform(0, kLanes - 1), i = env.rng.uniform(0, words - 1);
    env.apb_post(false, kSpyData + 8 * (512 * lane + i) + 4 * env.rng.uniform(0, 1));
  }
  env.apb_wait();

  // Edit one recorded frame so that the playback differs from the capture
  Frame f;
  const int lane = 14, start = 11 * 3;
  for (int i = 0; i < kWords; ++i) f[i] = env.model.spy_data[512 * lane + start + i];
  f[1] ^= 0x3FF;
  f = seal_frame(f);
  env.apb_write(kSpyData + 8 * (512 * lane + start), f[0]);
  env.apb_write(kSpyData + 8 * (512 * lane + start + 1), f[1]);
  env.apb_write(kSpyVtx + 4 * 5, 0x1000 | 0x7D0);

  env.apb_write(kSpyCtrl, 2);
  std::printf("PLAY written at cycle %lld\n", static_cast<long long>(env.cycle));
  env.run_until([&] { return env.model.spy_running(); }, 11 * 100, "playback start");
  std::printf("playback from cycle %lld\n", static_cast<long long>(env.cycle));
  env.run(50);
  env.apb_read(kSpyData, 1);
  env.check(env.apb_read(kStatus) >> 8 & 1, "STATUS.8 while playing");
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 11 * 200, "playback done");
  env.run(11 * 10);
  env.apb_write(kSpyCtrl, 0);
  env.run(11 * 60);
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0, "live lanes recovered");
}

// Snapshot requests placed around the first-of-orbit launch, where the cell, lane error and
// flag streams cross the orbit boundary at different cycles
void test_snapshot_boundary(Env& env, const std::vector<int>& offsets) {
  constexpr uint32_t kOrbitLen = 32;
  constexpr int64_t kOrbitCycles = 11 * kOrbitLen;
  int64_t orbit = -1;
  int64_t last_x0 = -1;
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    if (crossing != 0) return;
    ++orbit;
    last_x0 = launch;
  };

  // Lane errors whose counts change from orbit to orbit
  env.edit_frame = [&](LaneFrame& f) {
    const int64_t frame_orbit = orbit + (f.crossing == 0 ? 1 : 0);
    if (f.lane == 2 && (f.crossing == 0 || f.crossing == kOrbitLen - 1)) f.words[0] ^= 1u << 24;
    if (f.lane == 20 && f.crossing >= 1 && f.crossing <= uint32_t(frame_orbit % 4)) f.send = false;
    if (f.lane == 33 && f.crossing == kOrbitLen - 2 && frame_orbit % 2) f.words[0] ^= 1u << 25;
  };
  bring_up(env, kOrbitLen, standard_bank(env));
  env.run(kOrbitCycles * 2);

  // Completion cycle of the SNAP_REQ write relative to the crossing-0 launch
  for (const int offset : offsets) {
    env.apb_wait();
    int64_t boundary = last_x0;
    while (boundary + offset - 2 <= env.cycle) boundary += kOrbitCycles;
    env.run(boundary + offset - 2 - env.cycle);
    auto request = env.apb_post(true, kMonCtrl, 1, 0xF, 0);
    env.run_until([&] { return request->done; }, 50, "snapshot request");
    const std::string where = "request at launch " + std::string(offset < 0 ? "" : "+") +
                              std::to_string(offset) + ": ";
    env.check(request->end == boundary + offset && !request->slverr,
              where + "SNAP_REQ write ended at " + std::to_string(request->end));
    // The request is taken at the first crossing-0 launch after the write
    const uint32_t expect_orbit = uint32_t(orbit);
    env.apb_read(kMonCtrl, 0);

    env.run_until([&] { return env.model.snapshot_held(); }, 2 * kOrbitCycles + OUT_LATENCY + 40,
                  "snapshot held");
    env.check(env.apb_read(kStatus) >> 6 & 1, where + "STATUS.6 with the snapshot held");

    // The orbit must differ from the one before it, or a mixed snapshot would go unseen
    const auto& mon = env.model.monitor();
    auto now = mon.find(expect_orbit), before = mon.find(expect_orbit - 1);
    if (now != mon.end() && before != mon.end()) {
      const MonCounts &a = now->second, &b = before->second;
      env.check(a.hist != b.hist, where + "histograms differ from the previous orbit");
      env.check(a.prompt != b.prompt || a.delayed != b.delayed || a.early != b.early,
                where + "flag counts differ from the previous orbit");
      env.check(a.lane_err != b.lane_err, where + "lane errors differ from the previous orbit");
    } else {
      env.check(false, where + "model holds the previous orbit's counts");
    }

    env.check(env.apb_read(kSnapOrbit, 0) == expect_orbit,
              where + "SNAP_ORBIT is the orbit current at the request");
    env.check(env.apb_read(kSnapSkipped, 0) == 0, where + "SNAP_SKIPPED 0 when read at once");
    env.check(env.apb_read(kSnapCrossings, 0) == kOrbitLen, where + "SNAP_CROSSINGS whole orbit");

    // Every snapshot word, compared with the model as each read ends
    std::vector<std::shared_ptr<ApbTxn>> counters, lane_errors, hist;
    for (uint32_t a = kSnapPrompt; a <= kSnapVetoed; a += 4)
      counters.push_back(env.apb_post(false, a, 0, 0xF, 0));
    for (int lane = 0; lane < kLanes; ++lane)
      for (int kind = 0; kind < 6; ++kind)
        lane_errors.push_back(env.apb_post(false, kSnapLaneErr + 4 * (8 * lane + kind), 0, 0xF, 0));
    for (int i = 0; i < 64 * kRows; ++i)
      hist.push_back(env.apb_post(false, kHist + 4 * i, 0, 0xF, 0));
    env.apb_wait();
    uint64_t flags = 0, errors = 0, cells = 0;
    bool slverr = false;
    for (size_t i = 0; i < 3; ++i) flags += counters[i]->rdata;
    for (auto& t : lane_errors) errors += t->rdata;
    for (auto& t : hist) cells += t->rdata;
    for (auto* group : {&counters, &lane_errors, &hist})
      for (auto& t : *group) slverr |= t->slverr;
    env.check(!slverr, where + "no PSLVERR while the snapshot is held");
    env.check(flags > 0 && errors > 0 && cells > 0,
              where + "flag counts, lane errors and histograms all non-zero");

    env.apb_write(kMonCtrl, 2);
    env.apb_read(kSnapOrbit, 1);
  }
}

// Lane health saved by a capture across the crossing-0 boundary and loaded by playback
void test_health_boundary(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  constexpr int64_t kOrbitCycles = 11 * kOrbitLen;
  // Lane roles: late error at the boundary, recovering lanes, cut live frames, spoiled live lane
  constexpr int kLate = 9, kRecovering = 4, kAlmost = 27, kCutError = 15, kCutClean = 21,
                kLive = 30;
  env.skew.fill(0);
  env.skew[kLate] = env.skew[kCutError] = env.skew[kCutClean] = 8;
  env.lanes.quiet_idle = true;
  env.edit_vertex = [&](int64_t launch, uint32_t, int64_t& cycle, uint32_t&, uint32_t&) {
    cycle = launch + env.rng.uniform(0, 7);
    return env.rng.chance(0.8);
  };

  enum class Stage { kLive, kCapture, kPlay, kPlayCut };
  Stage stage = Stage::kLive;
  bool spoil_live = false;
  int64_t capture_launch = -1;
  std::vector<int64_t> play_launches;
  std::map<int64_t, std::array<Frame, kOutLanes>> seen_frames;

  auto crc_error = [](LaneFrame& f) { f.words[0] ^= 1u << 24; };
  env.edit_frame = [&](LaneFrame& f) {
    const uint32_t n = f.crossing;
    switch (stage) {
      case Stage::kCapture:
        if (f.lane == kRecovering && n == 20) crc_error(f);
        if (f.lane == kAlmost && n == 16) crc_error(f);
        if (f.lane == kLate && n == kOrbitLen - 1) crc_error(f);
        break;
      case Stage::kPlay:
        if (n == kOrbitLen - 1 && env.skew[f.lane] == 8) f.send = false;
        break;
      case Stage::kPlayCut:
        if (n == kOrbitLen - 1 && f.lane == kLate) f.send = false;
        if (n == kOrbitLen - 1 && f.lane == kCutError) crc_error(f);
        if (n == 0 && f.lane == kLive) crc_error(f);
        break;
      default:
        break;
    }
    if (spoil_live && f.lane == kLive) crc_error(f);
  };
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    if (crossing == 2) spoil_live = false;
    if (crossing != 0) return;
    if (stage == Stage::kCapture) capture_launch = launch;
    if (stage == Stage::kPlay || stage == Stage::kPlayCut) play_launches.push_back(launch);
    spoil_live = stage == Stage::kPlayCut;
    stage = Stage::kLive;
  };
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    seen_frames[expect.launch] = seen;
  };

  bring_up(env, kOrbitLen, standard_bank(env));
  env.run(kOrbitCycles * 2);

  // Capture, armed early in the orbit whose last crossing fails late on lane kLate
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 1);
  stage = Stage::kCapture;
  env.run_until([&] { return capture_launch >= 0; }, 2 * kOrbitCycles, "capture start");
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles, "capture done");
  env.check(env.apb_read(kErr) >> 5 & 1, "ERR.5 after the capture");
  const uint32_t saved = (1u << kLate) | (1u << kRecovering) | (1u << kAlmost);
  env.check(env.apb_read(kSpySticky0, 0) == saved,
            "SPY_STICKY0 holds the health after the readout of the last crossing");
  env.check(env.apb_read(kSpySticky1, 0) == 0, "SPY_STICKY1 clear");
  env.run_until([&] { return env.cycle > capture_launch + kOrbitCycles + OUT_LATENCY + 20; },
                2 * kOrbitCycles + OUT_LATENCY, "capture orbit frames");

  // Masks of the capture orbit follow from the saved counts and RECOVER_COUNT 16
  for (uint32_t n = 0; n < kOrbitLen; ++n) {
    auto found = seen_frames.find(capture_launch + 11 * n);
    if (found == seen_frames.end()) {
      env.check(false, "capture frame of crossing " + std::to_string(n) + " seen");
      continue;
    }
    const uint32_t mask = found->second[1][10];
    const uint32_t expect = (n < 16 ? 1u << kLate : 0) | (n < 5 ? 1u << kRecovering : 0) |
                            (n < 1 ? 1u << kAlmost : 0);
    env.check(mask == expect, "capture crossing " + std::to_string(n) + " lane mask " +
                                  std::to_string(mask) + ", expected " + std::to_string(expect));
  }

  // Two playbacks: one after a clean boundary, one with live frames cut by the switch
  for (const Stage play : {Stage::kPlay, Stage::kPlayCut}) {
    const std::string name = play == Stage::kPlay ? "playback" : "playback with cut frames";
    const size_t index = play_launches.size();
    env.wait_launch(1);
    env.apb_write(kSpyCtrl, 2);
    stage = play;
    env.run_until([&] { return play_launches.size() > index; }, 2 * kOrbitCycles, name + " start");
    const int64_t start = play_launches[index];

    // kCutError must never be sticky, whatever the live lane did at the switch
    env.run(25);
    env.check((env.apb_read(kSticky0) >> kCutError & 1) == 0, name + ": cut lane not sticky");
    env.run(11 * 4);
    env.check((env.apb_read(kSticky0) >> kCutError & 1) == 0, name + ": cut lane not sticky later");

    env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles, name + " done");
    env.run_until([&] { return env.cycle > start + kOrbitCycles + OUT_LATENCY + 20; },
                  2 * kOrbitCycles + OUT_LATENCY, name + " frames");
    for (uint32_t n = 0; n < kOrbitLen; ++n) {
      auto live = seen_frames.find(capture_launch + 11 * n);
      auto again = seen_frames.find(start + 11 * n);
      if (live == seen_frames.end() || again == seen_frames.end()) {
        env.check(false, name + ": frames of crossing " + std::to_string(n) + " seen");
        continue;
      }
      for (int k = 0; k < kOutLanes; ++k)
        for (int i = 0; i < kWords; ++i)
          env.check(live->second[k][i] == again->second[k][i],
                    name + ": crossing " + std::to_string(n) + " lane " + std::to_string(k) +
                        " word " + std::to_string(i) + " differs from the capture");
    }

    // Back to live lanes, which recover after RECOVER_COUNT clean crossings
    env.apb_write(kSpyCtrl, 0);
    env.run(11 * 40);
    env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0,
              name + ": live lanes recovered");
  }
}

// Live headers after the last arrival window before the switch to playback, which must
// leave nothing in crossing 0
void test_playback_late_header(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  constexpr int64_t kOrbitCycles = 11 * kOrbitLen;
  constexpr uint32_t kLast = kOrbitLen - 1;

  // Last live frame of a lane, by header cycle after T_{-1} and header contents
  struct Cut {
    int lane;
    int skew;
    int number;  // crossing number in the header, -1 as generated
    bool count_error;
  };
  const Cut cuts[] = {
      {3, 9, -1, false},  {17, 10, -1, false}, {22, 9, 0, false},
      {34, 10, 0, true},  {28, 8, 30, false},
  };
  constexpr uint32_t kLate0 = (1u << 3) | (1u << 17) | (1u << 22);
  constexpr uint32_t kLate1 = 1u << (34 - 32);
  constexpr uint32_t kCut0 = kLate0 | (1u << 28);

  enum class Stage { kLive, kControl, kCapture, kCut };
  Stage stage = Stage::kLive;
  int64_t control_start = -1, capture_start = -1, play_start = -1;
  std::map<int64_t, std::array<Frame, kOutLanes>> seen_frames;

  env.skew.fill(0);
  env.lanes.quiet_idle = true;
  env.edit_vertex = [&](int64_t launch, uint32_t, int64_t& cycle, uint32_t&, uint32_t&) {
    cycle = launch + env.rng.uniform(0, 7);
    return env.rng.chance(0.8);
  };
  env.edit_frame = [&](LaneFrame& f) {
    if ((stage != Stage::kControl && stage != Stage::kCut) || f.crossing != kLast) return;
    for (const Cut& cut : cuts) {
      if (cut.lane != f.lane) continue;
      f.skew = cut.skew;
      if (cut.number >= 0) f.words[0] = (f.words[0] & ~0xFFFu) | uint32_t(cut.number);
      if (cut.count_error) f.words[0] = (f.words[0] & ~0x7000u) | 0x6000u;
      f.words = seal_frame(f.words);
    }
  };
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    if (crossing != 0) return;
    if (stage == Stage::kControl) control_start = launch;
    if (stage == Stage::kCapture) capture_start = launch;
    if (stage == Stage::kCut) play_start = launch;
    stage = Stage::kLive;
  };
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    seen_frames[expect.launch] = seen;
  };
  auto frame_at = [&](int64_t launch, const std::string& what) {
    auto found = seen_frames.find(launch);
    env.check(found != seen_frames.end(), what + " frame seen");
    return found == seen_frames.end() ? nullptr : &found->second;
  };
  auto kinds_of = [](const std::array<Frame, kOutLanes>& f) { return f[2][10] >> 4 & 0x3F; };
  auto hex = [](uint32_t v) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%x", v);
    return std::string(text);
  };

  bring_up(env, kOrbitLen, standard_bank(env));
  env.run(kOrbitCycles * 2);

  // Live control, where the late headers charge crossing 0
  env.wait_launch(1);
  stage = Stage::kControl;
  env.run_until([&] { return control_start >= 0; }, 2 * kOrbitCycles, "control orbit");
  env.run_until([&] { return env.cycle > control_start + OUT_LATENCY + 20; }, OUT_LATENCY + 40,
                "control frame");
  if (auto* f = frame_at(control_start, "live crossing 0")) {
    const uint32_t kinds = kinds_of(*f);
    env.check((kinds >> 4 & 1) && (kinds >> 3 & 1) && (kinds >> 1 & 1),
              "live crossing 0 carries the window, crossing and count errors, kinds " + hex(kinds));
    env.check(((*f)[1][10] & kLate0) == kLate0 && ((*f)[2][10] & kLate1) == kLate1,
              "late lanes masked in live crossing 0");
  }

  // Capture of a clean orbit
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 1);
  stage = Stage::kCapture;
  env.run_until([&] { return capture_start >= 0; }, 2 * kOrbitCycles, "capture start");
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles, "capture done");
  env.check(env.apb_read(kSpySticky0, 0) == 0 && env.apb_read(kSpySticky1, 0) == 0,
            "capture saved clean health");

  // Playback after an orbit whose last live frames are cut by the switch
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 2);
  stage = Stage::kCut;
  env.apb_write(kErr, 0x3F);
  env.run_until([&] { return play_start >= 0; }, 2 * kOrbitCycles, "playback start");

  // ERR.1 from the last live crossing is cleared within 11 cycles of showing, ahead of the
  // readout of crossing 0, so that ERR.1 later on can only come from the playback
  env.run(7);
  bool live_error = false;
  for (int i = 0; i < 30 && !live_error; ++i) {
    auto read = env.apb_post(false, kErr, 0, 0xF, 0);
    env.run_until([&] { return read->done; }, 50, "ERR read");
    live_error = read->rdata >> 1 & 1;
  }
  env.check(live_error, "ERR.1 from the missing frames of the last live crossing");
  auto clear = env.apb_post(true, kErr, 2, 0xF, 0);
  env.run_until([&] { return clear->done; }, 50, "ERR.1 clear");

  // Error and sticky state once crossing 0 is read out
  env.run_until([&] { return env.cycle > play_start + 11 * 8 + 20; }, 11 * 12,
                "playback crossing 8");
  env.check((env.apb_read(kErr) >> 1 & 1) == 0, "no lane error from crossing 0 of the playback");
  const uint32_t sticky0 = env.apb_read(kSticky0), sticky1 = env.apb_read(kSticky1);
  env.check(sticky0 == 0 && sticky1 == 0, "loaded health leaves no lane sticky, LANE_STICKY0 " +
                                              hex(sticky0) + " LANE_STICKY1 " + hex(sticky1));

  // Monitor counts of the playback orbit
  env.apb_write(kMonCtrl, 1);
  env.run_until([&] { return (env.apb_read(kStatus) >> 6 & 1) != 0; },
                2 * kOrbitCycles + OUT_LATENCY + 40, "snapshot held");
  env.check(env.apb_read(kSnapCrossings, 0) == kOrbitLen, "snapshot of the whole playback orbit");
  env.check(env.apb_read(kSnapErrXing, 0) == 0, "no playback crossing with the error flag");
  for (const Cut& cut : cuts)
    for (int kind = 0; kind < 6; ++kind) {
      const uint32_t count = env.apb_read(kSnapLaneErr + 4 * (8 * cut.lane + kind), 0);
      env.check(count == 0, "playback orbit lane " + std::to_string(cut.lane) + " error kind " +
                                std::to_string(kind) + " count " + std::to_string(count));
    }
  env.apb_write(kMonCtrl, 2);

  // The last live crossing misses the cut frames, with no other error kind
  if (auto* f = frame_at(play_start - 11, "last live crossing")) {
    env.check((*f)[1][10] == kCut0 && ((*f)[2][10] & 0xF) == kLate1,
              "cut lanes masked in the last live crossing, seen " + hex((*f)[1][10]) + " " +
                  hex((*f)[2][10] & 0xF));
    env.check(kinds_of(*f) == 1u << 5, "the last live crossing sees missing frames only, kinds " +
                                           hex(kinds_of(*f)));
  }

  // Crossing 0 of the playback carries nothing of the cut frames
  env.run_until([&] { return env.cycle > play_start + kOrbitCycles + OUT_LATENCY + 20; },
                2 * kOrbitCycles + OUT_LATENCY, "playback frames");
  if (auto* f = frame_at(play_start, "playback crossing 0")) {
    env.check((*f)[1][10] == 0 && ((*f)[2][10] & 0xF) == 0 && ((*f)[0][0] >> 23 & 1) == 0,
              "no lane masked in playback crossing 0, seen " + hex((*f)[1][10]) + " " +
                  hex((*f)[2][10] & 0xF));
    env.check(kinds_of(*f) == 0, "no error kind in playback crossing 0, seen " + hex(kinds_of(*f)));
  }
  for (uint32_t n = 0; n < kOrbitLen; ++n) {
    auto live = seen_frames.find(capture_start + 11 * n);
    auto again = seen_frames.find(play_start + 11 * n);
    if (live == seen_frames.end() || again == seen_frames.end()) {
      env.check(false, "frames of crossing " + std::to_string(n) + " seen");
      continue;
    }
    for (int k = 0; k < kOutLanes; ++k)
      for (int i = 0; i < kWords; ++i)
        env.check(live->second[k][i] == again->second[k][i],
                  "playback crossing " + std::to_string(n) + " lane " + std::to_string(k) +
                      " word " + std::to_string(i) + " differs from the capture");
  }

  // Back to live lanes
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles, "playback done");
  env.apb_write(kSpyCtrl, 0);
  env.run(11 * 40);
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0, "live lanes recovered");
}

// Halo exchange

uint64_t lane_mask_of(const std::array<Frame, kOutLanes>& seen) {
  return seen[1][10] | uint64_t(seen[2][10] & 0xF) << 32;
}

uint32_t kinds_of_frame(const std::array<Frame, kOutLanes>& seen) {
  return seen[2][10] >> 4 & 0x3F;
}

uint64_t lane_bits(std::initializer_list<int> lanes) {
  uint64_t bits = 0;
  for (int lane : lanes) bits |= uint64_t(1) << lane;
  return bits;
}

// A register write that completes at a given cycle after a launch, returning that launch
int64_t write_at(Env& env, uint32_t addr, uint32_t data, int offset) {
  env.apb_wait();
  int64_t launch = env.model.last_launch();
  while (launch + offset - 2 <= env.cycle) launch += 11;
  env.run(launch + offset - 2 - env.cycle);
  auto write = env.apb_post(true, addr, data, 0xF, 0);
  env.run_until([&] { return write->done; }, 50, "register write");
  env.check(write->end == launch + offset && !write->slverr,
            "write of " + hex_of(addr) + " ends at launch + " + std::to_string(offset));
  return launch;
}

// Resync once every header of the last crossing is in, and take a new strap at the first bc0
// the block accepts
void finish_resync(Env& env, uint32_t strap) {
  const int64_t ready = std::max(env.model.drain_cycle(), env.model.last_x0_launch() + 352);
  if (ready > env.cycle) env.run(ready - env.cycle);
  env.halo_src = strap;
  env.bc0_at(env.cycle + 3);
  env.run_until([&] { return env.model.synced(); }, 100, "resynchronization");
}

void resync_with(Env& env, uint32_t strap) {
  write_at(env, kCtrl, 2, 10);
  finish_resync(env, strap);
}

void test_halo_source(Env& env) {
  const uint32_t straps[] = {0x01, 0x02, 0x04, 0x08, 0x10, 0x20, 0x40,
                             0x80, 0xFF, 0x0F, 0x0C, 0x05, 0x3A, 0x00};
  uint32_t strap_now = 0;
  int64_t since = INT64_MAX;
  uint64_t clean = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (expect.launch < since) return;
    ++clean;
    const uint64_t mask = lane_mask_of(seen);
    const uint32_t kinds = kinds_of_frame(seen);
    env.check(mask == 0 && kinds == 0 && !(seen[0][0] >> 23 & 1),
              "strap " + hex_of(strap_now) + " crossing " + std::to_string(expect.crossing) +
                  ": mask " + hex_of(mask) + " kinds " + hex_of(kinds) + ", expected none");
  };

  bool first = true;
  for (const uint32_t strap : straps) {
    const uint64_t before = clean;
    strap_now = strap;
    if (first) {
      env.halo_src = strap;
      bring_up(env, 64, standard_bank(env));
      first = false;
    } else {
      resync_with(env, strap);
    }
    since = env.cycle;
    env.run(11 * 40 + OUT_LATENCY);
    const uint32_t status = env.apb_read(kStatus);
    env.check((status & 1) && (status >> 16 & 0xFF) == strap,
              "STATUS " + hex_of(status) + " shows the strap " + hex_of(strap));

    int streams = 0;
    for (int lane = 0; lane < kLanes; ++lane) streams += halo_source(lane, strap) >= 0;
    std::string corners;
    for (int lane : {0, 5, 30, 35}) {
      const int stream = halo_source(lane, strap);
      corners += " " + std::to_string(lane) + ":" +
                 (stream < 0 ? std::string("link") : "stream " + std::to_string(stream));
    }
    std::printf("halo_source: strap 0x%02x, %d lanes from in-streams, corners%s, %llu clean "
                "crossings\n",
                strap, streams, corners.c_str(), static_cast<unsigned long long>(clean - before));
    env.check(clean - before >= 40, "crossings checked under strap " + hex_of(strap));
  }
}

void test_halo_forward(Env& env) {
  bool inject = false;
  Rng noise(env.rng.bits());
  const uint64_t all_lanes = (uint64_t(1) << kLanes) - 1;
  env.edit_inputs = [&](PortsIn& in) {
    if (!inject) return;
    in.lane_valid = (uint64_t(noise.bits()) << 32 | noise.bits()) & all_lanes;
    in.lane_sof = (uint64_t(noise.bits()) << 32 | noise.bits()) & all_lanes;
    for (uint32_t& word : in.lane_data) word = noise.bits();
    in.halo_src = noise.bits() & 0xFF;
  };
  auto reset_with_words = [&](int low) {
    inject = true;
    env.set_reset(true);
    env.run(low);
    env.set_reset(false);
    env.run(30);
    inject = false;
  };
  Bank bank = standard_bank(env);
  // No header in the last cycles of a crossing, where the writes of PLAY and RESYNC land
  for (int lane = 0; lane < kLanes; ++lane) env.skew[lane] = env.rng.uniform(1, 7);

  // Reset, release and the unsynchronized block, with random words on every lane
  env.halo_src = 0xFF;
  reset_with_words(6);
  env.apb_write(kOrbitLen, 40);
  env.load_bank(bank);
  env.traffic(true);
  env.bc0_at(env.cycle + 4);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
  env.run(11 * 30);

  // Capture and playback under traffic
  env.apb_write(kSpyCtrl, 1);
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 11 * 200, "capture done");
  env.apb_write(kSpyCtrl, 2);
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 11 * 200, "playback done");
  write_at(env, kSpyCtrl, 0, 10);
  env.run(11 * 10);

  // Resync, with random words while the block waits
  write_at(env, kCtrl, 2, 10);
  env.run(40);
  inject = true;
  env.run(150);
  inject = false;
  finish_resync(env, 0x00);
  env.run(11 * 30);

  // Reset in mid-traffic at a random phase
  env.run(env.rng.uniform(0, 10));
  reset_with_words(3);
  env.apb_write(kOrbitLen, 40);
  env.load_bank(bank, true, false);
  env.halo_src = 0x3C;
  env.bc0_at(env.cycle + 4);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
  env.run(11 * 30);

  const char* names[] = {"reset", "release", "first", "unsynchronized", "synchronized",
                         "resync wait", "capture", "playback"};
  for (int state = 0; state < kXchgStates; ++state) {
    std::printf("halo_forward: %s: %llu cycles checked\n", names[state],
                static_cast<unsigned long long>(env.xchg_checked[state]));
    env.check(env.xchg_checked[state] > 0,
              std::string("out-streams checked with lane words offered: ") + names[state]);
  }
  std::printf("halo_forward: %llu valid out-stream words compared\n",
              static_cast<unsigned long long>(env.xchg_words));
}

void test_halo_skew(Env& env) {
  const int skews[] = {0, 8, 9, 10};
  const int links[4][2] = {{7, 8}, {9, 10}, {14, 15}, {21, 22}};
  const int exchanged[4][2] = {{1, 6}, {2, 11}, {3, 30}, {31, 35}};
  for (int lane = 0; lane < kLanes; ++lane) env.skew[lane] = env.rng.uniform(1, 7);
  uint64_t late = 0;
  for (int i = 0; i < 4; ++i)
    for (int j = 0; j < 2; ++j) {
      env.skew[links[i][j]] = env.skew[exchanged[i][j]] = skews[i];
      if (skews[i] > 8) late |= lane_bits({links[i][j], exchanged[i][j]});
    }
  env.halo_src = 0xFF;
  uint64_t frames = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    ++frames;
    const uint64_t mask = lane_mask_of(seen);
    const uint32_t kinds = kinds_of_frame(seen);
    // Late headers are charged to the next crossing, so the first one misses them
    const uint32_t want = expect.seq == 0 ? 1u << 5 : (1u << 3) | (1u << 4);
    env.check(mask == late, "crossing " + std::to_string(expect.crossing) + " mask " +
                                hex_of(mask) + ", expected skew 9 and 10 lanes " + hex_of(late));
    env.check(kinds == want, "crossing " + std::to_string(expect.crossing) + " kinds " +
                                 hex_of(kinds) + ", expected " + hex_of(want));
  };
  bring_up(env, 100, standard_bank(env));
  env.run(11 * 150);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  env.check(frames >= 140, "frames seen");
}

void test_halo_lane_errors(Env& env) {
  constexpr int kCrc = 2, kCount = 35, kGarbage = 18, kLow = 33;
  const int garbage_stream = halo_source(kGarbage, 0xFF), low_stream = halo_source(kLow, 0xFF);
  env.skew[kGarbage] = env.skew[kLow] = 4;
  env.halo_src = 0xFF;
  env.edit_frame = [&](LaneFrame& f) {
    if (f.lane == kCrc && f.crossing == 10) f.words[0] ^= 1u << 24;
    if (f.lane == kCount && f.crossing == 40) f.words = seal_frame([&] {
      Frame w = f.words;
      w[0] |= 6u << 12;
      return w;
    }());
  };
  env.on_launch = [&](int64_t, uint32_t crossing) {
    if (crossing == 70) env.streams.stuck[garbage_stream] = Stuck::kGarbage;
    if (crossing == 80) env.streams.stuck[garbage_stream] = Stuck::kNone;
    if (crossing == 100) env.streams.stuck[low_stream] = Stuck::kLow;
    if (crossing == 110) env.streams.stuck[low_stream] = Stuck::kNone;
  };

  // A bad crossing masks its lane for that crossing and RECOVER_COUNT clean ones after it
  uint64_t frames = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    ++frames;
    const uint32_t n = expect.crossing;
    uint64_t want = 0;
    if (n >= 10 && n <= 26) want |= lane_bits({kCrc});
    if (n >= 40 && n <= 56) want |= lane_bits({kCount});
    if (n >= 69 && n <= 95) want |= lane_bits({kGarbage});
    if (n >= 99 && n <= 125) want |= lane_bits({kLow});
    const uint64_t mask = lane_mask_of(seen);
    const uint32_t kinds = kinds_of_frame(seen);
    const std::string where = "crossing " + std::to_string(n) + ": ";
    env.check(mask == want, where + "mask " + hex_of(mask) + ", expected " + hex_of(want));
    env.check((seen[0][0] >> 23 & 1) == (want != 0), where + "error flag");
    const bool bad = n == 10 || n == 40 || (n >= 69 && n <= 79) || (n >= 99 && n <= 109);
    if (!bad) env.check(kinds == 0, where + "kinds " + hex_of(kinds) + " on a clean crossing");
    if (n == 10) env.check(kinds == 1u << 0, where + "CRC error only, kinds " + hex_of(kinds));
    if (n == 40) env.check(kinds == 1u << 1, where + "count error only, kinds " + hex_of(kinds));
    if ((n >= 70 && n <= 79) || (n >= 100 && n <= 109))
      env.check(kinds == 1u << 5, where + "missing frame only, kinds " + hex_of(kinds));
  };

  bring_up(env, 300, standard_bank(env));
  env.wait_launch(75);
  env.check(env.apb_read(kSticky0) == lane_bits({kGarbage}), "garbage stream lane sticky alone");
  env.wait_launch(105);
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == lane_bits({kLow}) >> 32,
            "silent stream lane sticky alone");
  env.wait_launch(150);
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0, "every lane recovered");
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  env.check(frames >= 150, "frames seen");
}

void test_halo_neighbour_reset(Env& env) {
  const uint32_t phi_high = 0x3Fu << 6;
  const uint64_t lanes = lane_bits({5, 11, 17, 23, 29, 35});
  for (int lane = 0; lane < kLanes; ++lane)
    if (lanes >> lane & 1) env.skew[lane] = 3;
  env.halo_src = 0x0F;
  int64_t cut_at = INT64_MAX, resume_at = INT64_MAX;
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    if (crossing == 30) cut_at = launch + 3 + 2 + 5;
    if (crossing == 60) resume_at = launch + 3 + 2 + 4;
  };
  // The φ+ neighbour goes into reset in the middle of frame 30 and is back in frame 60
  uint64_t silent = 0;
  env.edit_inputs = [&](PortsIn& in) {
    if (env.cycle < cut_at || env.cycle >= resume_at) return;
    in.xchg_valid &= ~phi_high;
    in.xchg_sof &= ~phi_high;
    ++silent;
  };
  uint64_t frames = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    ++frames;
    const uint32_t n = expect.crossing;
    const uint64_t want = n >= 30 && n <= 76 ? lanes : 0;
    const uint32_t kinds = kinds_of_frame(seen);
    const uint32_t want_kinds = n >= 30 && n <= 60 ? 1u << 5 : 0;
    const std::string where = "crossing " + std::to_string(n) + ": ";
    env.check(lane_mask_of(seen) == want,
              where + "mask " + hex_of(lane_mask_of(seen)) + ", expected " + hex_of(want));
    env.check(kinds == want_kinds, where + "kinds " + hex_of(kinds) + ", expected " +
                                       hex_of(want_kinds));
  };
  bring_up(env, 200, standard_bank(env));
  env.wait_launch(100);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  std::printf("halo_neighbour_reset: in-streams 6 to 11 silent for %llu cycles\n",
              static_cast<unsigned long long>(silent));
  env.check(silent > 300, "neighbour silent across crossings 30 to 60");
  env.check(frames >= 100, "frames seen");
}

void test_halo_strap_change(Env& env) {
  auto strap_of = [](uint32_t status) { return status >> 16 & 0xFF; };

  // The resync completes at launch + 5. The last crossing still takes the headers of lanes at
  // skew 6 to 8, which arrive after it, so every frame stays clean
  uint64_t late = 0;
  for (int lane = 0; lane < kLanes; ++lane)
    if (env.skew[lane] > 5) late |= uint64_t(1) << lane;
  int64_t last = INT64_MAX;
  uint64_t frames = 0;
  int last_seen = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    ++frames;
    const uint64_t mask = lane_mask_of(seen);
    const uint32_t kinds = kinds_of_frame(seen);
    const std::string where = "crossing " + std::to_string(expect.crossing) + " launched at " +
                              std::to_string(expect.launch) + ": mask " + hex_of(mask) +
                              " kinds " + hex_of(kinds);
    if (expect.launch == last) ++last_seen;
    env.check(mask == 0 && kinds == 0,
              where + ", expected clean, with the headers after the resync on lanes " +
                  hex_of(late) + " taken by the last crossing");
  };

  // The pins change on both sides of the synchronizing bc0, and STATUS.HALO_SRC moves with SYNC
  auto sync_with = [&](uint32_t before, uint32_t at, uint32_t after, uint32_t old) {
    env.halo_src = before;
    const int64_t bc0 = env.cycle + 12;
    env.bc0_at(bc0);
    std::vector<std::shared_ptr<ApbTxn>> reads;
    for (int i = 0; i < 12; ++i) reads.push_back(env.apb_post(false, kStatus, 0, 0xF, 0));
    while (env.cycle < bc0 - 1) env.step();
    env.halo_src = at;
    env.step();
    env.halo_src = after;
    env.check(env.model.synced(), "synchronized at the bc0 of cycle " + std::to_string(bc0));
    env.apb_wait();
    int unsynced = 0, synced = 0;
    for (auto& read : reads) {
      const bool sync = read->rdata & 1;
      ++(sync ? synced : unsynced);
      env.check(strap_of(read->rdata) == (sync ? at : old),
                "STATUS read at " + std::to_string(read->end) + " is " + hex_of(read->rdata));
    }
    env.check(unsynced > 0 && synced > 0, "STATUS read on both sides of the synchronization");
  };

  env.halo_src = 0x5A;
  env.reset();
  env.run(2);
  env.check(env.apb_read(kStatus) == 0, "HALO_SRC 0 from reset with the pins at 0x5a");
  env.apb_write(kOrbitLen, 64);
  env.load_bank(standard_bank(env));
  env.traffic(true);
  sync_with(0x33, 0x0F, 0xF0, 0);
  env.run(11 * 40);
  env.check(strap_of(env.apb_read(kStatus)) == 0x0F, "strap 0x0f kept with the pins at 0xf0");

  last = write_at(env, kCtrl, 2, 5);
  env.run(20);
  const uint32_t waiting = env.apb_read(kStatus);
  env.check((waiting & 9) == 8 && strap_of(waiting) == 0x0F,
            "strap kept while waiting after a resync, STATUS " + hex_of(waiting));
  const int64_t ready = std::max(env.model.drain_cycle(), env.model.last_x0_launch() + 352);
  env.run(ready - env.cycle - 10);
  sync_with(0x0F, 0xF0, 0x00, 0x0F);
  env.run(11 * 40);
  env.check(strap_of(env.apb_read(kStatus)) == 0xF0, "strap 0xf0 after the resync");
  env.check(late != 0, "lanes at skew 6 to 8");
  env.check(last_seen == 1, "frame of the last crossing before the resync seen");
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0, "no lane sticky");

  env.halo_src = 0xA5;
  env.run(11 * 5);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  env.reset();
  env.run(2);
  env.check(env.apb_read(kStatus) == 0, "reset returns the strap to 0");
  env.check(frames >= 70, "frames seen under both straps");
}

void test_halo_playback(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  constexpr int64_t kOrbitCycles = 11 * kOrbitLen;
  constexpr int kProbe = 30;
  for (int lane = 0; lane < kLanes; ++lane)
    env.skew[lane] = halo_source(lane, 0xFF) >= 0 ? 8 : env.rng.uniform(2, 8);
  env.skew[7] = env.skew[20] = 0;
  env.skew[9] = 1;
  env.lanes.quiet_idle = env.streams.quiet_idle = true;
  env.halo_src = 0xFF;
  env.edit_vertex = [&](int64_t launch, uint32_t, int64_t& cycle, uint32_t&, uint32_t&) {
    cycle = launch + env.rng.uniform(0, 7);
    return env.rng.chance(0.8);
  };

  enum class Stage { kLive, kCapture, kPlay };
  Stage stage = Stage::kLive;
  int64_t capture_start = -1, play_start = -1;
  Frame probe{};
  uint64_t spoiled = 0;
  std::map<int64_t, std::array<Frame, kOutLanes>> seen_frames;
  env.edit_frame = [&](LaneFrame& f) {
    if (stage == Stage::kCapture && f.crossing == 0) {
      capture_start = f.launch;
      if (f.lane == kProbe) probe = f.words;
    }
    if (stage == Stage::kPlay && f.crossing == 0) play_start = f.launch;
    // Live in-streams of the playback orbit carry CRC errors that the playback must hide
    if (play_start >= 0 && f.launch < play_start + kOrbitCycles && f.stream >= 0) {
      f.words[0] ^= 1u << 24;
      ++spoiled;
    }
  };
  env.on_launch = [&](int64_t, uint32_t crossing) {
    if (crossing == 0) stage = Stage::kLive;
  };
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    seen_frames[expect.launch] = seen;
  };

  bring_up(env, kOrbitLen, standard_bank(env));
  env.run(kOrbitCycles * 2);

  // Capture
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 1);
  stage = Stage::kCapture;
  env.run_until([&] { return capture_start >= 0; }, 2 * kOrbitCycles, "capture start");
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles, "capture done");

  // The probe lane's in-stream header came at T_0 + 10 and is recorded as word 8
  const uint32_t base = kSpyData + 8 * (512 * kProbe);
  const uint32_t flags7 = env.apb_read(base + 8 * 7 + 4, 0);
  const uint32_t flags8 = env.apb_read(base + 8 * 8 + 4, 0);
  const uint32_t word8 = env.apb_read(base + 8 * 8, 0), word9 = env.apb_read(base + 8 * 9, 0);
  env.check(flags7 == 1 && flags8 == 3 && word8 == probe[0] && word9 == probe[1],
            "lane 30 header recorded at word 8 after the last word of the frame before: flags " +
                hex_of(flags7) + " " + hex_of(flags8) + " words " + hex_of(word8) + " " +
                hex_of(word9) + ", expected header " + hex_of(probe[0]));
  env.run_until([&] { return env.cycle > capture_start + kOrbitCycles + OUT_LATENCY + 20; },
                2 * kOrbitCycles + OUT_LATENCY, "capture orbit frames");

  // Playback over live in-streams with errors
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 2);
  stage = Stage::kPlay;
  env.run_until([&] { return play_start >= 0; }, 2 * kOrbitCycles, "playback start");
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles, "playback done");
  env.run_until([&] { return env.cycle > play_start + kOrbitCycles + OUT_LATENCY + 20; },
                2 * kOrbitCycles + OUT_LATENCY, "playback frames");

  int differ = 0, compared = 0;
  for (uint32_t n = 0; n < kOrbitLen; ++n) {
    auto live = seen_frames.find(capture_start + 11 * n);
    auto again = seen_frames.find(play_start + 11 * n);
    if (live == seen_frames.end() || again == seen_frames.end()) {
      env.check(false, "frames of crossing " + std::to_string(n) + " seen");
      continue;
    }
    env.check(lane_mask_of(live->second) == 0, "capture crossing " + std::to_string(n) + " clean");
    ++compared;
    for (int k = 0; k < kOutLanes; ++k)
      for (int i = 0; i < kWords; ++i) differ += live->second[k][i] != again->second[k][i];
  }
  std::printf("halo_playback: %d crossings compared, %d words differ, %llu live in-stream frames "
              "spoiled under the playback\n",
              compared, differ, static_cast<unsigned long long>(spoiled));
  env.check(compared == int(kOrbitLen) && differ == 0, "playback output equals the capture's");
  env.check(spoiled >= 20 * kOrbitLen, "live in-streams carried errors during the playback");

  // Back to live lanes with PLAY cleared at launch + 1. Lanes at skew 0 miss that crossing and
  // recover one crossing after the rest, and a header at skew 1 comes with the write and counts
  const int64_t live = write_at(env, kSpyCtrl, 0, 1);
  uint64_t early = 0;
  for (int lane = 0; lane < kLanes; ++lane)
    if (env.skew[lane] < 1) early |= uint64_t(1) << lane;
  env.run_until([&] { return env.cycle > live + 11 * 16 + OUT_LATENCY + 20; },
                11 * 16 + OUT_LATENCY + 40, "frames after the return to live lanes");
  if (auto found = seen_frames.find(live); found != seen_frames.end())
    env.check(kinds_of_frame(found->second) == 1u << 5,
              "first live crossing misses the frames that began before PLAY was cleared, kinds " +
                  hex_of(kinds_of_frame(found->second)));
  else
    env.check(false, "first live crossing seen");
  if (auto found = seen_frames.find(live + 11 * 16); found != seen_frames.end())
    env.check(lane_mask_of(found->second) == early,
              "lanes at skew 0 still masked 16 crossings later, mask " +
                  hex_of(lane_mask_of(found->second)) + ", expected " + hex_of(early));
  else
    env.check(false, "live crossing 16 seen");
  env.run(11 * 4);
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0, "live lanes recovered");
}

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

bool in_table(uint32_t a, uint32_t base, uint32_t entries) {
  return a >= base && a < base + 4 * entries && !(a & 3);
}

bool is_register(uint32_t a) {
  if (a & 3) return false;
  return a <= kServoSkips || (a >= kWindow && a <= kTauEtMin) || in_table(a, kZEdge, 15) ||
         in_table(a, kEtEdge, 15) || (a >= kServoOrbits && a <= kServoMin) || a == kMonCtrl ||
         a == kSnapOrbit || a == kSnapSkipped || a == kSpyCtrl;
}

// Field of a read-write location, as the register tables give it
uint32_t field_mask(uint32_t a) {
  switch (a) {
    case kIrqEn:
      return 0x7F;
    case kServoCtrl:
      return 0x1;
    case kOrbitLen:
    case kRecover:
      return 0xFFF;
    default:
      break;
  }
  for (const auto& r : kBankedRegisters)
    if (r.addr == a) return r.mask;
  if (in_table(a, kZEdge, 15)) return 0xFFF;
  if (in_table(a, kEtEdge, 15)) return 0x1FFFF;
  if (in_table(a, kOffset, kOffsetEntries) || in_table(a, kWeight, kWeightEntries)) return 0xFFFF;
  if (in_table(a, kWalk, kWalkEntries) || in_table(a, kPath, kPathEntries)) return 0x1FFF;
  if (in_table(a, kThrDelayed, kThrEntries) || in_table(a, kThrEarly, kThrEntries)) return 0x3FFFF;
  if (in_table(a, kTauIso, kTauIsoEntries)) return 0x1FFFF;
  if (a >= kSpyData && a < kSpyVtx) return (a & 4) ? 0x3 : 0xFFFFFFFF;
  if (a >= kSpyVtx) return 0x3FFFFFF;
  return 0;
}

// A random entry of the LUT at base. After a sparse load only the entries of the sparse mode
// hold known values, so a sparse draw takes one of those.
uint32_t random_entry(Rng& rng, uint32_t base, uint32_t entries, bool sparse = false) {
  static const std::vector<uint32_t> known = [] {
    std::vector<uint32_t> list = lut_entries(true);
    std::sort(list.begin(), list.end());
    return list;
  }();
  if (!sparse) return base + 4 * rng.uniform(0, int(entries) - 1);
  const auto first = std::lower_bound(known.begin(), known.end(), base);
  const auto last = std::lower_bound(first, known.end(), base + 4 * entries);
  return *(first + rng.uniform(0, int(last - first) - 1));
}

// A random location of a banked table, one of the six LUTs or one of the edge registers
uint32_t random_banked(Rng& rng, bool lut, bool sparse = false) {
  switch (rng.uniform(0, lut ? 5 : 7)) {
    case 0: return random_entry(rng, kOffset, kOffsetEntries, sparse);
    case 1: return random_entry(rng, kWalk, kWalkEntries, sparse);
    case 2: return random_entry(rng, kPath, kPathEntries, sparse);
    case 3: return random_entry(rng, kWeight, kWeightEntries, sparse);
    case 4: return random_entry(rng, kThrDelayed, kThrEntries, sparse);
    case 5: return random_entry(rng, kThrEarly, kThrEntries, sparse);
    case 6: return kZEdge + 4 * rng.uniform(0, 14);
    default: return kEtEdge + 4 * rng.uniform(0, 14);
  }
}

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
  void run(const std::string& name, int first_idle = 0, int64_t limit = 20000) {
    name_ = name;
    env_.check(env_.apb.idle(), name_ + ": APB queue empty before the burst");
    for (size_t i = 0; i < steps.size(); ++i)
      steps[i].txn = env_.apb_post(steps[i].write, steps[i].addr, steps[i].data, steps[i].strb,
                                   i == 0 ? first_idle : 0);
    const auto last = steps.back().txn;
    env_.run_until([&] { return last->done; }, limit, name_);
    check();
  }

  int64_t setup(size_t i) const { return steps[i].txn->setup; }
  int64_t end(size_t i) const { return steps[i].txn->end; }

  std::vector<BurstAccess> steps;
  int err4 = -1;  // ERR.4 ahead of the burst, -1 when unknown

 private:
  BurstAccess& add(bool write, uint32_t addr, uint32_t data, uint32_t strb) {
    BurstAccess a;
    a.write = write;
    a.addr = addr;
    a.data = data;
    a.strb = strb;
    a.wait = is_register(addr) ? Wait::kRegister : Wait::kBounded;
    steps.push_back(a);
    return steps.back();
  }

  void check() {
    ++stats_.bursts;
    int err4 = this->err4;
    for (size_t i = 0; i < steps.size(); ++i) {
      const BurstAccess& s = steps[i];
      const ApbTxn& t = *s.txn;
      char text[96];
      std::snprintf(text, sizeof text, "%s: access %zu (%s %05x)", name_.c_str(), i,
                    s.write ? "write" : "read", s.addr);
      const std::string what = text;
      if (!t.done) {
        env_.check(false, what + " did not complete");
        return;
      }
      ++stats_.accesses;
      if (i > 0 && t.setup != steps[i - 1].txn->end + 1)
        env_.check(false, what + ": setup phase in cycle " + std::to_string(t.setup) +
                              ", the previous access completed in cycle " +
                              std::to_string(steps[i - 1].txn->end));
      const int64_t waits = t.end - t.setup - 1;
      if (s.error || s.wait == Wait::kRegister) {
        const int64_t expect = s.write ? 0 : 1;
        if (waits != expect)
          env_.check(false, what + ": " + std::to_string(waits) + " wait states, expected " +
                                std::to_string(expect));
      } else if (s.wait == Wait::kBounded) {
        ++stats_.waited;
        stats_.fewest_waits = std::min(stats_.fewest_waits, waits);
        stats_.most_waits = std::max(stats_.most_waits, waits);
        env_.check(waits >= 2, what + ": " + std::to_string(waits) + " wait states, fewer than 2");
        env_.check(t.end - t.setup <= 32,
                   what + ": completed " + std::to_string(t.end - t.setup) +
                       " cycles after its setup phase, more than 32");
      } else {
        // The hold end counts as the first access cycle of a held write
        ++stats_.held;
        const int64_t late = t.end - s.hold_end;
        stats_.held_low = std::min(stats_.held_low, late);
        stats_.held_high = std::max(stats_.held_high, late);
        if (is_register(s.addr))
          env_.check(late == 0, what + ": held register write completed in cycle " +
                                    std::to_string(t.end) + ", the hold ends in cycle " +
                                    std::to_string(s.hold_end));
        else
          env_.check(late >= 2 && late <= 32,
                     what + ": held write completed " + std::to_string(late) +
                         " cycles after the hold end, expected 2 to 32");
      }
      env_.check(t.slverr == s.error,
                 what + ": pslverr " + std::to_string(t.slverr) + ", expected " +
                     std::to_string(s.error));
      if (t.slverr) ++stats_.errors;
      if (!s.write && t.slverr) env_.check(t.rdata == 0, what + ": errored read returned data");
      if (s.compare && !t.slverr && ((t.rdata ^ s.expect) & s.mask))
        env_.check(false, what + ": read " + hex_of(t.rdata) + ", expected " + hex_of(s.expect) +
                              " under mask " + hex_of(s.mask));
      if (!s.write && s.addr == kErr && !t.slverr && err4 >= 0)
        env_.check(int(t.rdata >> 4 & 1) == err4,
                   what + ": ERR.4 reads " + std::to_string(t.rdata >> 4 & 1) + ", expected " +
                       std::to_string(err4));
      if (t.slverr)
        err4 = 1;
      else if (s.write && s.addr == kErr && (s.data & 0x10))
        err4 = 0;
    }
  }

  Env& env_;
  BurstStats& stats_;
  std::string name_;
};

void print_stats(const char* test, const BurstStats& s) {
  std::printf("%s: %llu accesses in %llu bursts, %llu with PSLVERR, %llu waited (%lld to %lld "
              "wait states)",
              test, static_cast<unsigned long long>(s.accesses),
              static_cast<unsigned long long>(s.bursts), static_cast<unsigned long long>(s.errors),
              static_cast<unsigned long long>(s.waited),
              static_cast<long long>(s.waited ? s.fewest_waits : 0),
              static_cast<long long>(s.most_waits));
  if (s.held)
    std::printf(", %llu held, completed %lld to %lld cycles after the hold end",
                static_cast<unsigned long long>(s.held), static_cast<long long>(s.held_low),
                static_cast<long long>(s.held_high));
  std::printf("\n");
}

// Run a burst whose first setup phase is edge 3, counting the first rising edge with rst_ni high
// as edge 1. ERR reads 0 after reset.
void run_from_edge_3(Env& env, Burst& b, const std::string& name) {
  const int64_t edge_3 = env.cycle + 3;
  b.err4 = 0;
  b.run(name, 2);
  env.check(b.setup(0) == edge_3, name + ": first setup phase in cycle " +
                                      std::to_string(b.setup(0)) + ", edge 3 is cycle " +
                                      std::to_string(edge_3));
}

// Arm a commit just after a crossing-0 launch and return the launch that will swap the banks
int64_t arm_commit(Env& env, BurstStats& stats, uint32_t status) {
  env.run_until([&] { return env.model.last_x0_launch() == env.model.cycle(); },
                11 * int64_t(env.model.orbit_len_active()) + OUT_LATENCY + 20, "crossing 0");
  const int64_t swap = env.model.last_x0_launch() + 11 * int64_t(env.model.orbit_len_active());
  Burst b(env, stats);
  b.write(kCtrl, 1);
  b.read(kCtrl, 1, 1);
  b.read(kStatus, status | 0x2, 0x1F);
  b.run("commit");
  return swap;
}

// Synchronize at ORBIT_LEN 32 and commit a bank swap, stopping one cycle after the swap,
// whose cycle is returned
int64_t swap_after_sync(Env& env, BurstStats& stats) {
  env.run(2);
  env.apb_write(kOrbitLen, 32);
  env.bc0_at(env.cycle + 5);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
  const int64_t swap = arm_commit(env, stats, 0x1);
  env.run(swap + 1 - env.cycle);
  return swap;
}

void test_apb_back_to_back(Env& env) {
  BurstStats stats;
  Rng local(env.rng.bits());
  bring_up(env, 32, standard_bank(env));
  env.run(11 * 40);
  auto shadow = [&]() -> Bank& { return env.loaded[env.model.active_bank() ^ 1]; };
  const bool sparse = env.events.sparse_luts;

  // Plain registers
  {
    Burst b(env, stats);
    b.write(kErr, 0x10);
    b.read(kId, 0x54534B31);
    b.write(kIrqEn, 0xFFFFFFD5);
    b.read(kIrqEn, 0x55);
    b.write(kRecover, 20);
    b.read(kOrbitLen, 32);
    b.read(kRecover, 20);
    b.read(kVersion, kVersionValue);
    b.read_any(kErr);
    b.write(kOrbitLen, 40);
    b.write(kIrqEn, 0);
    b.read(kOrbitLen, 40);
    b.read(kOrbitLenActive, 32);
    b.read(kStatus, 1, 0x1F);
    b.write(kOrbitLen, 32);
    b.write(kRecover, 16);
    b.read(kIrqEn, 0);
    b.run("plain registers");
  }

  // PSLVERR next to good accesses
  {
    Burst b(env, stats);
    const uint32_t walk = random_entry(local, kWalk, kWalkEntries, sparse);
    b.write(kErr, 0x10);
    b.bad_read(0x48);
    b.read(kId, 0x54534B31);
    b.read_any(kErr);
    b.write(kErr, 0x10);
    b.read_any(kErr);
    b.write(kIrqEn, 0x3);
    b.bad_write(kId, 1);
    b.read(kIrqEn, 0x3);
    b.bad_write(kIrqEn, 0x7, 0x7);
    b.read(kIrqEn, 0x3);
    b.write(kErr, 0x10);
    b.bad_write(kErr, 0x10, 0x3);
    b.read_any(kErr);
    b.write(kErr, 0x10);
    b.bad_read(0x2);
    b.bad_write(kFracMin, 257);
    b.read(kFracMin, shadow().frac_min);
    b.bad_read(kOffset + 4 * kOffsetEntries);
    b.read(walk, shadow().walk[(walk - kWalk) / 4]);
    b.bad_read(kSnapOrbit);
    b.write(kSeedThr, 5);
    b.read(kSeedThr, 5);
    b.bad_write(kOrbitLen, 31);
    b.read(kOrbitLen, 32);
    b.bad_write(kSeedThr, 6, 0xE);
    b.read(kSeedThr, 5);
    b.bad_read(kThrEarly + 4 * kThrEntries);
    b.read_any(kErr);
    b.bad_write(kRecover, 0);
    b.write(kErr, 0x10);
    b.read(kRecover, 16);
    b.read_any(kErr);
    b.bad_read(0xFFFFC);
    b.bad_write(kSpyCtrl, 3);
    b.read(kSpyCtrl, 0);
    b.bad_read(kHist + 4 * 5);
    b.read_any(kErr);
    b.write(kErr, 0x10);
    b.run("PSLVERR next to good accesses");
    shadow().seed_thr = 5;
  }

  // Banked registers and LUT entries in random order, with reads of locations just written
  for (int round = 0; round < 30; ++round) {
    Burst b(env, stats);
    std::map<uint32_t, uint32_t> written;
    std::vector<uint32_t> addresses;
    for (int i = 0; i < 12; ++i) {
      uint32_t a = 0;
      if (!addresses.empty() && local.chance(0.4))
        a = addresses[local.uniform(0, int(addresses.size()) - 1)];
      else
        a = random_banked(local, local.chance(0.7), sparse);
      addresses.push_back(a);
      if (local.chance(0.5)) {
        const uint32_t d = local.bits();
        b.write(a, d);
        written[a] = d & field_mask(a);
      } else {
        auto hit = written.find(a);
        b.read(a, hit != written.end() ? hit->second : *bank_field(shadow(), a));
      }
    }
    b.run("banked round " + std::to_string(round));
    for (auto& [a, d] : written) *bank_field(shadow(), a) = d;
  }

  // Swaps, without traffic, so that a write that meets a swap cannot change a crossing's physics.
  // Bank p is active at first and q is the shadow bank.
  env.traffic(false);
  env.run(11 * 3);
  const uint32_t seed_thr = 0x155, t0 = 0x8123, walk_early = 0x0AAA, walk_held = 0x1555;
  const uint32_t walk = random_entry(local, kWalk, kWalkEntries, sparse);
  const uint32_t walk_index = (walk - kWalk) / 4;
  const uint32_t p = uint32_t(env.model.active_bank()), q = p ^ 1;
  Bank& bank_p = env.loaded[p];
  Bank& bank_q = env.loaded[q];

  // First swap: a SEED_THR write that completes in the swap cycle goes to q, then a held T0
  // write goes to p. The ID read ahead of it ends two cycles after its setup phase.
  int64_t swap = arm_commit(env, stats, 0x1 | p << 2);
  {
    env.run(swap - 5 - env.cycle);
    Burst b(env, stats);
    b.read(kId, 0x54534B31);
    b.write(kSeedThr, seed_thr);
    b.read(kStatus, 0x11 | q << 2, 0x1F);
    b.read(kSeedThr, bank_p.seed_thr);
    b.read(kT0, bank_p.t0);
    b.write(kIrqEn, 0x10);
    b.read(walk, bank_p.walk[walk_index]);
    b.held_write(kT0, t0, swap + OUT_LATENCY);
    b.read(kT0, t0);
    b.read(kStatus, 0x01 | q << 2, 0x1F);
    b.read(kSeedThr, bank_p.seed_thr);
    b.read(kIrqEn, 0x10);
    b.write(kIrqEn, 0);
    b.run("first swap", 0, OUT_LATENCY + 400);
    env.check(b.setup(1) == swap - 1 && b.end(1) == swap,
              "SEED_THR write completes in the swap cycle " + std::to_string(swap));
    bank_q.seed_thr = seed_thr;
    bank_p.t0 = t0;
  }

  // Second swap: a WALK write accepted in the cycle before it goes to p, then a held one to q
  swap = arm_commit(env, stats, 0x1 | q << 2);
  {
    env.run(swap - 5 - env.cycle);
    Burst b(env, stats);
    b.read(kId, 0x54534B31);
    b.write(walk, walk_early);
    b.read(walk, bank_q.walk[walk_index]);
    b.read(kStatus, 0x11 | p << 2, 0x1F);
    b.read(kSeedThr, seed_thr);
    b.held_write(walk, walk_held, swap + OUT_LATENCY);
    b.read(walk, walk_held);
    b.read(kStatus, 0x01 | p << 2, 0x1F);
    b.run("second swap", 0, OUT_LATENCY + 400);
    env.check(b.setup(1) == swap - 1, "WALK write accepted in the cycle before the swap");
    bank_p.walk[walk_index] = walk_early;
    bank_q.walk[walk_index] = walk_held;
  }

  // Third swap brings p back as the shadow bank. A T0 read whose first access cycle is the swap
  // cycle still returns q, and the next one returns p.
  swap = arm_commit(env, stats, 0x1 | p << 2);
  {
    env.check(bank_q.t0 != t0, "T0 differs between the banks");
    env.run(swap - 4 - env.cycle);
    Burst b(env, stats);
    b.write(kIrqEn, 0);
    b.read(kT0, bank_q.t0);
    b.read(kT0, t0);
    b.read(kStatus, 0x11 | q << 2, 0x1F);
    b.read(walk, walk_early);
    b.read(kSeedThr, bank_p.seed_thr);
    b.run("third swap", 0, OUT_LATENCY + 400);
    env.check(b.setup(1) + 1 == swap, "T0 read with its first access cycle in the swap cycle " +
                                          std::to_string(swap));
  }

  // Traffic again, on the bank the swaps left active
  env.traffic(true);
  env.run(OUT_LATENCY + 11 * 20);
  for (int round = 0; round < 10; ++round) {
    Burst b(env, stats);
    b.write(kErr, 0x10);
    for (int i = 0; i < 8; ++i) {
      const uint32_t a = random_banked(local, true);
      const uint32_t d = local.bits();
      b.write(a, d);
      b.read(a, d & field_mask(a));
      *bank_field(shadow(), a) = d & field_mask(a);
      if (local.chance(0.3)) b.bad_read(a + 2);
      if (local.chance(0.3)) b.read_any(kErr);
    }
    b.read_any(kErr);
    b.run("traffic round " + std::to_string(round));
  }
  print_stats("apb_back_to_back", stats);
}

void test_apb_after_reset(Env& env) {
  BurstStats stats;
  Rng local(env.rng.bits());
  const uint32_t offset = kOffset + 4 * local.uniform(0, kOffsetEntries - 1);
  const uint32_t weight = kWeight + 4 * local.uniform(0, kWeightEntries - 1);
  const uint32_t offset_value = local.bits() & 0xFFFF, weight_value = local.bits() & 0xFFFF;

  env.reset();
  {
    Burst b(env, stats);
    b.read(kId, 0x54534B31);
    b.write(kIrqEn, 0x2A);
    b.read(kIrqEn, 0x2A);
    b.read(kStatus, 0);
    b.read(kTMax, 4096);
    b.write(offset, offset_value);
    b.read(offset, offset_value);
    b.bad_read(0x48);
    b.read_any(kErr);
    b.write(kErr, 0x10);
    b.read_any(kErr);
    run_from_edge_3(env, b, "read at edge 3");
  }

  env.reset(1);
  {
    Burst b(env, stats);
    b.write(kIrqEn, 0x15);
    b.read(kIrqEn, 0x15);
    b.read(kOrbitLen, 3564);
    b.read(offset, offset_value);
    run_from_edge_3(env, b, "register write at edge 3");
  }

  env.reset(3);
  {
    Burst b(env, stats);
    b.write(kTMax, 100);
    b.read(kTMax, 100);
    b.read(kSeedThr, 0);
    b.read(kIrqEn, 0);
    run_from_edge_3(env, b, "banked write at edge 3");
  }

  env.reset();
  {
    Burst b(env, stats);
    b.write(weight, weight_value);
    b.read(weight, weight_value);
    b.read(offset, offset_value);
    b.read(kTMax, 4096);
    run_from_edge_3(env, b, "LUT write at edge 3");
  }

  env.reset();
  {
    Burst b(env, stats);
    b.read(offset, offset_value);
    b.read(weight, weight_value);
    run_from_edge_3(env, b, "LUT read at edge 3");
  }

  env.reset();
  {
    Burst b(env, stats);
    b.bad_write(kId, 1);
    b.read_any(kErr);
    b.read(kId, 0x54534B31);
    run_from_edge_3(env, b, "PSLVERR at edge 3");
  }

  // Reset falling between the setup edge and the access edge
  for (uint32_t a : {uint32_t(kIrqEn), offset}) {
    env.apb_write(kIrqEn, 0x3F);
    auto cut = env.apb_post(a == kIrqEn, a, 0x3F, 0xF, 0);
    env.run_until([&] { return cut->setup != 0; }, 20, "setup phase");
    env.reset(2);
    Burst b(env, stats);
    b.read(kIrqEn, 0);
    b.read(offset, offset_value);
    run_from_edge_3(env, b, "after reset in the access phase of " + hex_of(a));
  }

  // Reset in the wait states of a LUT read, after its request has left
  {
    auto read = env.apb_post(false, offset, 0, 0xF, 0);
    env.run_until([&] { return read->setup != 0; }, 20, "setup phase");
    env.run(2);
    env.check(!read->done, "LUT read still waiting one cycle after its first access cycle");
    env.reset(2);
  }
  {
    Burst b(env, stats);
    b.read(offset, offset_value);
    b.write(offset, offset_value ^ 1);
    b.read(offset, offset_value ^ 1);
    b.write(offset, offset_value);
    run_from_edge_3(env, b, "after reset in the wait states of a LUT read");
  }

  // Reset during held writes, the first at a random point of the hold and the second just
  // before its end
  const uint32_t other = (offset_value ^ 0x5A5A) & 0xFFFF;
  for (int round = 0; round < 2; ++round) {
    const int64_t swap = swap_after_sync(env, stats);
    const uint32_t a = round == 0 ? offset : uint32_t(kSeedThr);
    auto held = env.apb_post(true, a, other, 0xF, 0);
    const int64_t fall =
        round == 0 ? swap + local.uniform(20, OUT_LATENCY - 20) : swap + OUT_LATENCY - 2;
    env.run(fall - env.cycle);
    env.check(held->setup == swap + 2 && !held->done,
              "write to " + hex_of(a) + " held when reset falls in cycle " + std::to_string(fall));
    env.reset(round == 0 ? 4 : 1);
    Burst b(env, stats);
    b.read(offset, offset_value);
    b.read(kSeedThr, 0);
    b.read(kStatus, 0);
    b.write(a, other);
    b.read(a, other & field_mask(a));
    b.read(kOrbitLen, 3564);
    run_from_edge_3(env, b, "after reset in a held write to " + hex_of(a));
    env.apb_write(offset, offset_value);
  }
  print_stats("apb_after_reset", stats);
}

void test_apb_write_read(Env& env) {
  BurstStats stats;
  Rng local(env.rng.bits());
  auto value_for = [&](uint32_t a) -> uint32_t {
    switch (a) {
      case kOrbitLen:
        return uint32_t(local.uniform(32, 4095));
      case kRecover:
        return uint32_t(local.uniform(1, 4095));
      case kFracMin:
        return uint32_t(local.uniform(0, 256));
      case kServoOrbits:
        return uint32_t(local.uniform(1, 16));
      case kServoWin:
        return uint32_t(local.uniform(1, 4095));
      case kServoStep:
        return uint32_t(local.uniform(1, 255));
      default:
        return local.bits();
    }
  };

  // Every read-write register, the first, last and four random entries of each LUT, and spy
  // memory words
  std::vector<uint32_t> addresses = {kIrqEn, kOrbitLen, kRecover, kWindow,  kSeedThr, kPuEn,
                                     kT0,    kEMin,     kTMax,    kFracMin, kHistShift,
                                     kVtxTimeEn, kVtxTOffset, kServoOrbits, kServoWin,
                                     kServoEmin, kServoStep, kServoDead, kServoMin};
  for (int i = 0; i < 15; ++i) {
    addresses.push_back(kZEdge + 4 * i);
    addresses.push_back(kEtEdge + 4 * i);
  }
  const std::pair<uint32_t, int> tables[] = {
      {kOffset, kOffsetEntries}, {kWalk, kWalkEntries},       {kPath, kPathEntries},
      {kWeight, kWeightEntries}, {kThrDelayed, kThrEntries}, {kThrEarly, kThrEntries}};
  for (const auto& [base, entries] : tables) {
    addresses.push_back(base);
    addresses.push_back(base + 4 * (entries - 1));
    for (int i = 0; i < 4; ++i) addresses.push_back(base + 4 * local.uniform(1, entries - 2));
  }
  for (int i = 0; i < 2; ++i) {
    const uint32_t word = kSpyData + 8 * (512 * local.uniform(0, kLanes - 1) +
                                          local.uniform(0, 11 * SPY_DEPTH + 7));
    addresses.push_back(word);
    addresses.push_back(word + 4);
    addresses.push_back(kSpyVtx + 4 * local.uniform(0, SPY_DEPTH - 1));
  }

  auto pairs = [&](const std::string& name) {
    for (int pass = 0; pass < 2; ++pass) {
      for (size_t i = addresses.size(); i > 1; --i)
        std::swap(addresses[i - 1], addresses[local.uniform(0, int(i) - 1)]);
      Burst b(env, stats);
      for (uint32_t a : addresses) {
        uint32_t d = value_for(a);
        if (local.chance(0.25)) {
          b.write(a, d);
          d = value_for(a);
        }
        b.write(a, d);
        b.read(a, d & field_mask(a));
        if (local.chance(0.25)) b.read(a, d & field_mask(a));
      }
      b.run(name + " pass " + std::to_string(pass), 0, 60000);
    }
  };

  // Before synchronization, writes go to both banks
  env.reset();
  env.run(2);
  pairs("not synchronized");

  // Synchronized with traffic, writes and reads address the shadow bank while the datapath reads
  // the active one
  bring_up(env, 32, standard_bank(env));
  env.run(11 * 40);
  pairs("synchronized");
  print_stats("apb_write_read", stats);
}

// Vertex time

// Registers of a crossing's bank that decide its event time and z bin, kept at its launch
struct EventRegs {
  bool en = false;
  int32_t offset = 0, t0 = 0;
  std::array<int32_t, 15> z_edge{};
};

EventRegs event_regs(const Bank& bank) {
  EventRegs regs;
  regs.en = bank.vtx_time_en & 1;
  regs.offset = sign_extend(bank.vtx_t_offset, 16);
  regs.t0 = sign_extend(bank.t0, 16);
  for (int i = 0; i < 15; ++i) regs.z_edge[i] = sign_extend(bank.z_edge[i], 12);
  return regs;
}

// What the specification gives a crossing from the vertex it took, if any
struct VertexOutcome {
  bool taken = false, from_vtx = false;
  int32_t z = 0, e = 0;
  uint32_t zbin = 0;
};

VertexOutcome vertex_outcome(const EventRegs& regs, const VertexWord* word) {
  VertexOutcome o;
  o.taken = word != nullptr;
  o.z = word ? sign_extend(word->z, 12) : 0;
  o.from_vtx = regs.en && word && word->t_valid;
  o.e = o.from_vtx ? regs.offset + sign_extend(word->t, 12) : regs.t0;
  for (int32_t edge : regs.z_edge) o.zbin += edge <= o.z ? 1 : 0;
  return o;
}

// The first word for the crossing in its window, T_N to T_N + 10
const VertexWord* first_vertex(const std::map<int64_t, VertexWord>& sent, int64_t launch,
                               uint32_t crossing) {
  for (auto it = sent.lower_bound(launch); it != sent.end() && it->first <= launch + 10; ++it)
    if ((it->second.crossing & 0xFFF) == crossing) return &it->second;
  return nullptr;
}

uint32_t spy_entry_of(const VertexWord* word) {
  if (!word) return 0;
  uint32_t entry = (word->z & 0xFFF) | 1u << 12;
  if (word->t_valid) entry |= (word->t & 0xFFF) << 13 | 1u << 25;
  return entry;
}

VertexWord word_of_entry(uint32_t entry) {
  return {0, entry & 0xFFF, bool(entry >> 25 & 1), entry >> 13 & 0xFFF};
}

// Cells alone in their jets' windows, so that each jet time is 16 times the cell's corrected
// time. They rank in this order.
struct LoneCell {
  int row, col, depth;
  uint32_t et, energy;
};
constexpr LoneCell kLoneCells[] = {
    {6, 6, 0, 300, 800}, {10, 17, 2, 250, 1000}, {14, 14, 1, 200, 1200}};
constexpr int kLoneJets = 3;
using LoneRaw = std::array<int32_t, kLoneJets>;

BankSettings lone_settings() {
  BankSettings s;
  s.window = 0;
  s.pu_en = 0;
  s.seed_thr = 10;
  s.curve = WeightCurve::kFlat;
  s.t_max = 8191;
  s.frac_min = 0;
  s.thr_delayed = 131071;
  s.thr_early = -131072;
  s.vtx_time_en = 1;
  s.vtx_t_offset = 700;
  return s;
}

void lone_event(Event& ev, const LoneRaw& raw) {
  clear_event(ev);
  for (int rank = 0; rank < kLoneJets; ++rank) {
    const LoneCell& c = kLoneCells[rank];
    const int lane = lane_of(c.row, c.col);
    ev.et[c.row][c.col] = c.et;
    ev.cells[lane].push_back({lane, tower_of(c.row, c.col), c.depth, c.energy, raw[rank], false});
    ev.count[lane] = uint32_t(ev.cells[lane].size());
  }
}

int32_t corrected_time(const Bank& bank, const LoneCell& c, int32_t raw, uint32_t zbin,
                       int32_t e) {
  const int channel = 128 * lane_of(c.row, c.col) + 8 * tower_of(c.row, c.col) + c.depth;
  const int64_t offset = sign_extend(bank.offset[channel], 16);
  const int64_t walk = sign_extend(bank.walk[c.energy >> 2], 13);
  const int64_t flight = bank.path[128 * c.row + 16 * c.depth + zbin] & 0x1FFF;
  return int32_t(std::clamp<int64_t>(raw - offset - walk - e - flight, -4096, 4095));
}

// Word 10 of output lane 2 against the outcome, and with jets, the lone cells' jet times
bool check_vertex_fields(Env& env, const std::string& where,
                         const std::array<Frame, kOutLanes>& seen, const VertexOutcome& o,
                         const Bank* luts = nullptr, const LoneRaw* raw = nullptr) {
  const uint32_t word = seen[2][10];
  bool ok = (word >> 10 & 1) == uint32_t(o.taken) && (word >> 11 & 15) == o.zbin &&
            (word >> 15 & 1) == uint32_t(o.from_vtx);
  env.check(ok, where + ": word 10 of lane 2 " + hex_of(word) + ", expected vertex taken " +
                    std::to_string(o.taken) + " z bin " + std::to_string(o.zbin) +
                    " event time from vertex " + std::to_string(o.from_vtx));
  if (!luts || !raw) return ok;
  for (int rank = 0; rank < kLoneJets; ++rank) {
    const LoneCell& c = kLoneCells[rank];
    const int32_t t = corrected_time(*luts, c, (*raw)[rank], o.zbin, o.e);
    const SeenJet jet = seen_jet(seen, rank);
    const bool good = jet.valid && jet.row == c.row && jet.col == c.col && jet.time == 16 * t;
    env.check(good, where + ": jet " + std::to_string(rank) + " at " + at(jet.row, jet.col) +
                        " time " + std::to_string(jet.time) + ", expected " + at(c.row, c.col) +
                        " time " + std::to_string(16 * t) + " from E " + std::to_string(o.e));
    ok = ok && good;
  }
  return ok;
}

// Loads what differs in the next bank into the shadow bank and waits for the swap
void retune(Env& env, const Bank& next, int64_t limit) {
  env.load_changes(next);
  env.apb_write(kCtrl, 1);
  const int before = env.model.active_bank();
  env.run_until([&] { return env.model.active_bank() != before; }, limit, "swap");
}

// Every fallback to T0 in one run, on banks with VTX_TIME_EN set and clear. Each crossing's
// vertex bits, z bin and jet times must follow the first word for it in its window.
void test_vtx_time_fallback(Env& env) {
  constexpr uint32_t kOrbitLen = 64;
  constexpr int kCases = 8;
  const char* names[kCases] = {"no vertex",
                               "vertex without a time",
                               "vertex with a time",
                               "vertices for the crossings before and after only",
                               "a vertex without a time, then one with",
                               "a vertex with a time, then one with another",
                               "a vertex for another crossing with a time, then one without",
                               "a vertex with a time, then one without"};
  Bank bank = standard_bank(env, lone_settings());
  auto raw_of = [](uint32_t crossing) {
    return LoneRaw{2300 + 7 * int32_t(crossing % 5), 2340, 2380 - 5 * int32_t(crossing % 3)};
  };
  struct Launch {
    uint32_t crossing;
    int kind;
    EventRegs regs;
  };
  std::map<int64_t, Launch> launches;
  std::map<int64_t, VertexWord> sent;
  int64_t count = 0;

  env.edit_event = [&](Event& ev, uint32_t crossing) { lone_event(ev, raw_of(crossing)); };
  env.edit_vertex = [](int64_t, uint32_t, int64_t&, uint32_t&, uint32_t&) { return false; };
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    const int kind = int(crossing % kCases);
    const int64_t n = count++;
    // Two words apart in z bin and time, at offsets that move from crossing to crossing
    const uint32_t z[2] = {uint32_t(-150 + 23 * int(n % 13)) & 0xFFF,
                           uint32_t(-150 + 23 * int((n + 5) % 13)) & 0xFFF};
    const uint32_t t[2] = {uint32_t(-400 + 97 * int(7 * n % 11)) & 0xFFF,
                           uint32_t(-400 + 97 * int((7 * n + 3) % 11)) & 0xFFF};
    const int64_t first = launch + n % 6, second = first + 1 + n % 4;
    auto put = [&](int64_t cycle, uint32_t number, int i, bool t_valid) {
      const VertexWord word{number & 0xFFF, z[i], t_valid, t[i]};
      env.vertex.at[cycle] = word;
      sent[cycle] = word;
    };
    switch (kind) {
      case 1:
        put(first, crossing, 0, false);
        break;
      case 2:
        put(first, crossing, 0, true);
        break;
      case 3:
        put(launch, crossing - 1, 0, true);
        put(launch + 10, crossing + 1, 1, true);
        break;
      case 4:
        put(first, crossing, 0, false);
        put(second, crossing, 1, true);
        break;
      case 5:
        put(first, crossing, 0, true);
        put(second, crossing, 1, true);
        break;
      case 6:
        put(first, crossing ^ 0x800, 1, true);
        put(second, crossing, 0, false);
        break;
      case 7:
        put(first, crossing, 0, true);
        put(second, crossing, 1, false);
        break;
      default:
        break;
    }
    launches[launch] = {crossing, kind, event_regs(env.loaded[env.gen_bank])};
  };

  std::array<std::array<int, 2>, kCases> checked{};
  std::array<int, kCases> wrong{};
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    auto found = launches.find(expect.launch);
    if (found == launches.end()) {
      env.check(false, "frame of the launch at " + std::to_string(expect.launch) + " traced");
      return;
    }
    const Launch& l = found->second;
    const VertexWord* word = first_vertex(sent, expect.launch, l.crossing);
    const VertexOutcome o = vertex_outcome(l.regs, word);
    // The outcome each case is meant to give, as a check on the stimulus
    const bool want_taken = l.kind != 0 && l.kind != 3;
    const bool want_time = l.regs.en && (l.kind == 2 || l.kind == 5 || l.kind == 7);
    env.check(o.taken == want_taken && o.from_vtx == want_time,
              "crossing " + std::to_string(l.crossing) + " stimulus gives its case");
    const LoneRaw raw = raw_of(l.crossing);
    const bool ok = check_vertex_fields(
        env, "crossing " + std::to_string(l.crossing) + " (" + names[l.kind] + ", VTX_TIME_EN " +
                 std::to_string(l.regs.en) + ")",
        seen, o, &bank, &raw);
    ++checked[l.kind][l.regs.en];
    if (!ok) ++wrong[l.kind];
  };

  bring_up_directed(env, kOrbitLen, bank);
  const int64_t orbit = 11 * kOrbitLen;
  env.run(3 * orbit);

  // The feature off, then on again with another offset and T0
  Bank off = bank;
  off.vtx_time_en = 0;
  retune(env, off, 2 * orbit);
  env.run(2 * orbit);
  Bank again = bank;
  again.vtx_t_offset = uint32_t(-300) & 0xFFFF;
  again.t0 = uint32_t(-200) & 0xFFFF;
  retune(env, again, 2 * orbit);
  env.run(2 * orbit);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);

  for (int kind = 0; kind < kCases; ++kind) {
    std::printf("vtx_time_fallback: %s: %d crossings with VTX_TIME_EN set, %d with it clear, %d "
                "wrong\n",
                names[kind], checked[kind][1], checked[kind][0], wrong[kind]);
    env.check(checked[kind][1] >= 30 && checked[kind][0] >= 10,
              std::string("crossings checked: ") + names[kind]);
  }
}

// A different vertex time in every cycle, with vtx_valid_i high in one cycle per crossing that
// moves over the window and the cycles just outside it. A time or valid bit taken one cycle off
// changes the crossing's jet times or event-time bit.
void test_vtx_time_window(Env& env) {
  constexpr uint32_t kOrbitLen = 64;
  constexpr int kOffsets = 13;  // launch - 1 to launch + 11
  Bank bank = standard_bank(env, lone_settings());
  const LoneRaw raw{2600, 2650, 2700};
  auto time_at = [](int64_t cycle) { return uint32_t(int32_t(cycle * 37 % 1024) - 300) & 0xFFF; };
  auto z_at = [](int64_t cycle) { return uint32_t(int32_t(cycle * 53 % 300) - 150) & 0xFFF; };
  struct Launch {
    uint32_t crossing;
    int offset;
    EventRegs regs;
  };
  std::map<int64_t, Launch> launches;
  std::map<int64_t, VertexWord> sent;
  int64_t count = 0;
  uint32_t window_crossing = 0;
  bool idle_t_valid = true;
  // Idle cycles carry the crossing of their window, and t_valid high or low by group
  auto group_of = [](int64_t n) { return int(n / kOffsets % 3); };
  auto put = [&](int64_t cycle, uint32_t crossing, int64_t n) {
    const VertexWord word{crossing, z_at(cycle), group_of(n) != 1, time_at(cycle)};
    env.vertex.at[cycle] = word;
    sent[cycle] = word;
  };

  env.edit_event = [&](Event& ev, uint32_t) { lone_event(ev, raw); };
  env.edit_vertex = [](int64_t, uint32_t, int64_t&, uint32_t&, uint32_t&) { return false; };
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    const int64_t n = count++;
    const int offset = int(n % kOffsets) - 1;
    if (offset >= 0) put(launch + offset, crossing, n);
    // The next crossing's word one cycle ahead of its window
    if ((n + 1) % kOffsets == 0) put(launch + 10, (crossing + 1) % kOrbitLen, n + 1);
    window_crossing = crossing;
    idle_t_valid = group_of(n) != 2;
    launches[launch] = {crossing, offset, event_regs(env.loaded[env.gen_bank])};
  };
  env.edit_inputs = [&](PortsIn& in) {
    in.vtx_t = time_at(env.cycle);
    if (in.vtx_valid) return;
    in.vtx_crossing = window_crossing;
    in.vtx_z = z_at(env.cycle);
    in.vtx_t_valid = idle_t_valid;
  };

  std::array<std::array<int, 2>, kOffsets> checked{};
  int wrong = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    auto found = launches.find(expect.launch);
    if (found == launches.end()) {
      env.check(false, "frame of the launch at " + std::to_string(expect.launch) + " traced");
      return;
    }
    const Launch& l = found->second;
    const VertexWord* word = first_vertex(sent, expect.launch, l.crossing);
    const VertexOutcome o = vertex_outcome(l.regs, word);
    env.check(o.taken == (l.offset >= 0 && l.offset <= 10),
              "crossing " + std::to_string(l.crossing) + " stimulus gives its case");
    const bool ok = check_vertex_fields(env,
                                        "crossing " + std::to_string(l.crossing) +
                                            " with its vertex at launch " +
                                            (l.offset < 0 ? "" : "+") + std::to_string(l.offset),
                                        seen, o, &bank, &raw);
    ++checked[l.offset + 1][o.from_vtx];
    if (!ok) ++wrong;
  };

  bring_up_directed(env, kOrbitLen, bank);
  env.run(11 * kOrbitLen * 5);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);

  for (int i = 0; i < kOffsets; ++i) {
    std::printf("vtx_time_window: vertex at launch %+d: %d crossings with the event time from the "
                "vertex, %d without\n",
                i - 1, checked[i][1], checked[i][0]);
    const bool inside = i >= 1 && i <= 11;
    env.check(inside ? checked[i][1] >= 10 && checked[i][0] >= 4 : checked[i][0] >= 10,
              "crossings checked with the vertex at launch " + std::to_string(i - 1));
  }
  env.check(wrong == 0, "every crossing took the time of its own vertex word");
}

// Event times at both ends of their range, and T0 at both ends with the feature off. Every jet
// time must be the saturated one, never a wrapped one.
void test_vtx_time_extremes(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  constexpr int kKinds = 6;
  const uint32_t times[kKinds] = {0x7FF, 0x800, uint32_t(-25) & 0xFFF, 0, 0x7FF, 0};
  const char* kinds[kKinds] = {"time 2047", "time -2048", "time -25", "time 0",
                               "time 2047 not valid", "no vertex"};
  BankSettings s = lone_settings();
  Bank bank = standard_bank(env, s);
  // Offset, walk and flight 0 for the two cells at the ends of the raw time range, and the
  // specification's example of 20, 5 and 300 for the one in the middle
  const LoneCell &low = kLoneCells[0], &middle = kLoneCells[1], &high = kLoneCells[2];
  for (const LoneCell* c : {&low, &high}) {
    bank.offset[128 * lane_of(c->row, c->col) + 8 * tower_of(c->row, c->col) + c->depth] = 0;
    bank.walk[c->energy >> 2] = 0;
    for (int zbin = 0; zbin < 16; ++zbin) bank.path[128 * c->row + 16 * c->depth + zbin] = 0;
  }
  bank.offset[128 * lane_of(middle.row, middle.col) + 8 * tower_of(middle.row, middle.col) +
              middle.depth] = 20;
  bank.walk[middle.energy >> 2] = 5;
  for (int zbin = 0; zbin < 16; ++zbin)
    bank.path[128 * middle.row + 16 * middle.depth + zbin] = 300;
  auto raw_of = [](uint32_t crossing) {
    const int32_t edge = crossing % 2 ? 4095 : 0;
    return LoneRaw{edge, 1000, 4095 - edge};
  };

  struct Launch {
    uint32_t crossing;
    EventRegs regs;
  };
  std::map<int64_t, Launch> launches;
  std::map<int64_t, VertexWord> sent;
  env.edit_event = [&](Event& ev, uint32_t crossing) { lone_event(ev, raw_of(crossing)); };
  env.edit_vertex = [](int64_t, uint32_t, int64_t&, uint32_t&, uint32_t&) { return false; };
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    const int kind = int(crossing % kKinds);
    if (kind != 5) {
      const VertexWord word{crossing, uint32_t(40 * int(crossing % 7) - 120) & 0xFFF, kind != 4,
                            times[kind]};
      const int64_t cycle = launch + crossing % 11;
      env.vertex.at[cycle] = word;
      sent[cycle] = word;
    }
    launches[launch] = {crossing, event_regs(env.loaded[env.gen_bank])};
  };

  // Named cases, counted where the frame was right
  int e_top = 0, e_bottom = 0, e_middle = 0, t0_top = 0, t0_bottom = 0, checked = 0, wrong = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    auto found = launches.find(expect.launch);
    if (found == launches.end()) {
      env.check(false, "frame of the launch at " + std::to_string(expect.launch) + " traced");
      return;
    }
    const Launch& l = found->second;
    const VertexOutcome o = vertex_outcome(l.regs, first_vertex(sent, expect.launch, l.crossing));
    const LoneRaw raw = raw_of(l.crossing);
    const int kind = int(l.crossing % kKinds);
    const bool ok = check_vertex_fields(
        env, "crossing " + std::to_string(l.crossing) + " (" + kinds[kind] + ", VTX_TIME_EN " +
                 std::to_string(l.regs.en) + " VTX_T_OFFSET " + std::to_string(l.regs.offset) +
                 " T0 " + std::to_string(l.regs.t0) + ")",
        seen, o, &bank, &raw);
    ++checked;
    if (!ok) {
      ++wrong;
      return;
    }
    // The specification's examples, where a 16-bit event time would have wrapped
    for (const int rank : {0, 2}) {
      const int32_t time = seen_jet(seen, rank).time;
      if (o.e == 34814 && raw[rank] == 4095 && time == -65536) ++e_top;
      if (o.e == -34816 && raw[rank] == 0 && time == 65520) ++e_bottom;
      if (!l.regs.en && o.e == 32767 && time == -65536) ++t0_top;
      if (!l.regs.en && o.e == -32768 && time == 65520) ++t0_bottom;
    }
    if (o.e == 75 && seen_jet(seen, 1).time == 16 * 600) ++e_middle;
  };

  bring_up_directed(env, kOrbitLen, bank);
  struct Setting {
    uint32_t en;
    int32_t offset, t0;
  };
  const Setting settings[] = {{1, 32767, 0},      {1, -32768, 0},      {1, 100, -500},
                              {0, 32767, 32767},  {0, -32768, -32768}, {1, -32768, 32767},
                              {1, 32767, -32768}};
  const int64_t orbit = 11 * kOrbitLen;
  for (const Setting& setting : settings) {
    Bank next = bank;
    next.vtx_time_en = setting.en;
    next.vtx_t_offset = uint32_t(setting.offset) & 0xFFFF;
    next.t0 = uint32_t(setting.t0) & 0xFFFF;
    retune(env, next, 3 * orbit);
    env.run(2 * orbit);
  }
  env.traffic(false);
  env.run(OUT_LATENCY + 40);

  std::printf("vtx_time_extremes: %d crossings checked, %d wrong; E 34,814 with raw time 4,095: "
              "%d, E -34,816 with raw time 0: %d, E 75 on the example cell: %d, T0 32,767 and "
              "-32,768 with the feature off: %d and %d\n",
              checked, wrong, e_top, e_bottom, e_middle, t0_top, t0_bottom);
  env.check(checked >= 7 * 2 * int(kOrbitLen), "crossings checked on every setting");
  env.check(e_top >= 3 && e_bottom >= 3 && e_middle >= 3 && t0_top >= 3 && t0_bottom >= 3,
            "each example of the specification seen and right");
}

// VTX_TIME_EN changed at the same orbit boundary as a lane error and a window size. The crossings
// on both sides must show their own bank, window, error flag and event-time bit.
void test_vtx_time_boundary(Env& env) {
  constexpr uint32_t kOrbitLen = 40;
  BankSettings s;
  s.window = 1;
  Bank bank = standard_bank(env, s);
  struct Launch {
    bool vertex, t_valid;
    int bank;
    EventRegs regs;
    uint32_t window;
  };
  std::map<int64_t, Launch> launches;
  std::map<int64_t, int64_t> boundaries;  // first launch on a new bank, to the launch before it
  int last_bank = -1;
  int64_t last_launch = -1;
  env.edit_frame = [&](LaneFrame& f) {
    if ((f.crossing == kOrbitLen - 1 || f.crossing == 0) && f.lane == 4) f.words[0] ^= 1u << 24;
  };
  // Vertices with a time around every boundary, as drawn elsewhere
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    if (crossing + 2 >= kOrbitLen || crossing <= 1) ev.vertex = ev.vtx_t_valid = true;
    const Bank& b = env.loaded[env.gen_bank];
    launches[env.cycle] = {ev.vertex, ev.vtx_t_valid, env.gen_bank, event_regs(b), b.window};
  };
  env.on_launch = [&](int64_t launch, uint32_t) {
    if (last_bank >= 0 && env.gen_bank != last_bank) boundaries[launch] = last_launch;
    last_bank = env.gen_bank;
    last_launch = launch;
  };
  int before_checked = 0, after_checked = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    auto found = launches.find(expect.launch);
    if (found == launches.end()) {
      env.check(false, "frame of the launch at " + std::to_string(expect.launch) + " traced");
      return;
    }
    const Launch& l = found->second;
    const bool from_vtx = l.regs.en && l.vertex && l.t_valid;
    const std::string where = "crossing " + std::to_string(expect.crossing) + " on bank " +
                              std::to_string(l.bank) + " with VTX_TIME_EN " +
                              std::to_string(l.regs.en);
    env.check((seen[2][10] >> 15 & 1) == uint32_t(from_vtx) &&
                  (seen[2][10] >> 10 & 1) == uint32_t(l.vertex),
              where + ": vertex taken and event time from vertex bits " +
                  hex_of(seen[2][10] >> 10 & 0x21) + ", expected vertex " +
                  std::to_string(l.vertex) + " time " + std::to_string(from_vtx));
    const bool first = boundaries.count(expect.launch) > 0;
    bool last = false;
    for (const auto& [after, before] : boundaries) last = last || before == expect.launch;
    if (!first && !last) return;
    env.check((seen[0][0] >> 16 & 1) == uint32_t(l.bank), where + ": bank bit");
    env.check(expect.physics.half == int(l.window) + 1, where + ": window of its own bank");
    env.check(seen[0][0] >> 23 & 1, where + ": lane error flagged");
    env.check(l.vertex && l.t_valid, where + ": a vertex with a time was sent");
    ++(first ? after_checked : before_checked);
  };

  bring_up(env, kOrbitLen, bank);
  struct Round {
    uint32_t window, en;
    int32_t offset;
  };
  const Round rounds[] = {{3, 1, 1250}, {1, 0, 1250}, {2, 1, 900}, {0, 0, -900}};
  for (const Round& round : rounds) {
    env.wait_launch(5);
    const int active = env.model.active_bank();
    Bank next = env.loaded[active];
    next.window = round.window;
    next.vtx_time_en = round.en;
    next.vtx_t_offset = uint32_t(round.offset) & 0xFFFF;
    env.loaded[active ^ 1] = next;
    env.apb_write(kWindow, round.window);
    env.apb_write(kVtxTimeEn, round.en);
    env.apb_write(kVtxTOffset, next.vtx_t_offset);
    env.apb_write(kCtrl, 1);
    env.run_until([&] { return env.model.active_bank() != active; }, 11 * 2 * kOrbitLen, "swap");
    env.run(11 * 20);
  }
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  std::printf("vtx_time_boundary: %zu swaps, %d last crossings of the old bank and %d first "
              "crossings of the new one checked\n",
              boundaries.size(), before_checked, after_checked);
  env.check(boundaries.size() == 4 && before_checked == 4 && after_checked == 4,
            "every boundary seen from both sides");
}

// Spy capture of each kind of vertex, its playback, and SNAP_VTXTIME against our own count,
// also over the hold after a playback
void test_vtx_time_spy(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  constexpr int64_t kOrbitCycles = 11 * kOrbitLen;
  static_assert(kOrbitLen == SPY_DEPTH, "one orbit fills the spy");
  env.skew.fill(0);
  env.lanes.quiet_idle = true;
  Bank bank = standard_bank(env, lone_settings());
  auto raw_of = [](uint32_t crossing) {
    return LoneRaw{2200 + 3 * int32_t(crossing), 2500 - 2 * int32_t(crossing), 2400};
  };

  // Crossing 0 never has a vertex, so none lies in the last cycles of a playback. The kinds
  // move with the orbit, and every orbit loses a different one of its vertex times.
  enum Kind { kNone, kNoTime, kTime, kWrong };
  const char* kind_names[] = {"no vertex", "vertex without a time", "vertex with a time",
                              "vertex for the next crossing"};
  int orbit = -1;
  auto kind_of = [](int orb, uint32_t n) {
    if (n == 0) return kNone;
    const Kind kind = Kind((n + uint32_t(orb)) % 4);
    return kind == kTime && n % 7 == uint32_t(orb) % 7 ? kNoTime : kind;
  };

  enum class Source { kLive, kPlayed, kHold, kRecovering };
  struct Launch {
    int orbit;
    uint32_t crossing;
    Source source;
    EventRegs regs;
    uint32_t entry;  // the played entry
  };
  std::map<int64_t, Launch> launches;
  std::map<int64_t, VertexWord> sent;
  std::vector<uint32_t> spy(SPY_DEPTH, 0);  // our copy of SPY_VTX
  bool arm = false, play = false, hold = false, recovering = false;
  int capture_orbit = -1, play_orbit = -1;
  std::vector<int> play_orbits;

  env.edit_event = [&](Event& ev, uint32_t crossing) { lone_event(ev, raw_of(crossing)); };
  env.edit_vertex = [](int64_t, uint32_t, int64_t&, uint32_t&, uint32_t&) { return false; };
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    if (crossing == 0) {
      ++orbit;
      if (play_orbit >= 0) hold = true;
      play_orbit = -1;
      if (arm) capture_orbit = orbit;
      if (play) {
        play_orbit = orbit;
        play_orbits.push_back(orbit);
      }
      arm = play = false;
    }
    const int64_t n = launch / 11;
    const uint32_t z = uint32_t(-130 + 17 * int((n + orbit) % 16)) & 0xFFF;
    const uint32_t t = uint32_t(-500 + 61 * int((3 * n + orbit) % 17)) & 0xFFF;
    const int64_t cycle = launch + 1 + (crossing + uint32_t(orbit)) % 10;
    auto put = [&](uint32_t number, bool t_valid) {
      const VertexWord word{number, z, t_valid, t};
      env.vertex.at[cycle] = word;
      sent[cycle] = word;
    };
    switch (kind_of(orbit, crossing)) {
      case kNoTime:
        put(crossing, false);
        break;
      case kTime:
        put(crossing, true);
        break;
      case kWrong:
        put((crossing + 1) % kOrbitLen, true);
        break;
      default:
        break;
    }
    Launch l{orbit, crossing, Source::kLive, event_regs(env.loaded[env.gen_bank]), 0};
    if (play_orbit == orbit) {
      l.source = Source::kPlayed;
      l.entry = spy[crossing];
    } else if (hold) {
      l.source = Source::kHold;
    } else if (recovering) {
      l.source = Source::kRecovering;
    }
    launches[launch] = l;
  };

  auto outcome_of = [&](int64_t launch, const Launch& l) {
    if (l.source != Source::kPlayed)
      return vertex_outcome(l.regs, first_vertex(sent, launch, l.crossing));
    const VertexWord word = word_of_entry(l.entry);
    return vertex_outcome(l.regs, l.entry >> 12 & 1 ? &word : nullptr);
  };
  std::map<int64_t, std::array<Frame, kOutLanes>> seen_frames;
  int hold_checked = 0, played_checked = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    seen_frames[expect.launch] = seen;
    auto found = launches.find(expect.launch);
    if (found == launches.end()) {
      env.check(false, "frame of the launch at " + std::to_string(expect.launch) + " traced");
      return;
    }
    const Launch& l = found->second;
    const VertexOutcome o = outcome_of(expect.launch, l);
    const std::string where = "orbit " + std::to_string(l.orbit) + " crossing " +
                              std::to_string(l.crossing) +
                              (l.source == Source::kPlayed ? " played back"
                               : l.source == Source::kHold ? " in the hold"
                                                           : "");
    const LoneRaw raw = raw_of(l.crossing);
    const bool clean = l.source == Source::kLive || l.source == Source::kPlayed;
    check_vertex_fields(env, where, seen, o, clean ? &bank : nullptr, clean ? &raw : nullptr);
    if (l.source == Source::kHold) {
      env.check(seen[0][0] >> 23 & 1, where + ": error flag with every lane missing");
      ++hold_checked;
    }
    if (l.source == Source::kPlayed) ++played_checked;
  };

  // Our count of an orbit's crossings with the event time from the vertex, and with the error
  // flag, or -1 where the flag is not ours to say
  auto expected_counts = [&](int orb, uint32_t& vtxtime, int& errxing) {
    vtxtime = 0;
    errxing = 0;
    uint32_t crossings = 0;
    for (const auto& [launch, l] : launches) {
      if (l.orbit != orb) continue;
      ++crossings;
      vtxtime += outcome_of(launch, l).from_vtx;
      if (l.source == Source::kHold) ++errxing;
      if (l.source == Source::kRecovering) errxing = -1000;
    }
    if (crossings != kOrbitLen || errxing < 0) errxing = -1;
  };

  // A snapshot of the orbit under way, read in full against our counts
  std::vector<int> snapshot_orbits;
  auto snapshot = [&](const std::string& what) {
    env.apb_write(kMonCtrl, 1);
    env.run_until([&] { return (env.apb_read(kStatus) >> 6 & 1) != 0; },
                  2 * kOrbitCycles + OUT_LATENCY + 40, what + " snapshot held");
    const uint32_t snap = env.apb_read(kSnapOrbit, 0);
    const uint32_t crossings = env.apb_read(kSnapCrossings, 0);
    const uint32_t errxing = env.apb_read(kSnapErrXing, 0);
    const uint32_t vtxtime = env.apb_read(kSnapVtxTime, 0);
    env.apb_write(kMonCtrl, 2);
    uint32_t want_vtxtime = 0;
    int want_errxing = 0;
    expected_counts(int(snap), want_vtxtime, want_errxing);
    std::printf("vtx_time_spy: %s: snapshot of orbit %u, %u crossings, SNAP_ERRXING %u "
                "(expected %d), SNAP_VTXTIME %u (expected %u)\n",
                what.c_str(), snap, crossings, errxing, want_errxing, vtxtime, want_vtxtime);
    env.check(crossings == kOrbitLen, what + ": SNAP_CROSSINGS");
    env.check(vtxtime == want_vtxtime, what + ": SNAP_VTXTIME " + std::to_string(vtxtime) +
                                           ", expected " + std::to_string(want_vtxtime));
    env.check(want_errxing >= 0 && errxing == uint32_t(want_errxing),
              what + ": SNAP_ERRXING " + std::to_string(errxing) + ", expected " +
                  std::to_string(want_errxing));
    snapshot_orbits.push_back(int(snap));
    return int(snap);
  };
  auto wait_orbit = [&](int wanted, const std::string& what) {
    env.run_until([&] { return orbit >= wanted; }, 3 * kOrbitCycles, what);
  };
  auto compare_orbits = [&](int live, int again, const std::string& what) {
    int differ = 0, compared = 0;
    for (uint32_t n = 0; n < kOrbitLen; ++n) {
      const std::array<Frame, kOutLanes>*a = nullptr, *b = nullptr;
      for (const auto& [launch, l] : launches) {
        if (l.crossing != n) continue;
        auto frame = seen_frames.find(launch);
        if (frame == seen_frames.end()) continue;
        if (l.orbit == live) a = &frame->second;
        if (l.orbit == again) b = &frame->second;
      }
      if (!a || !b) {
        env.check(false, what + ": frames of crossing " + std::to_string(n) + " seen");
        continue;
      }
      ++compared;
      for (int k = 0; k < kOutLanes; ++k)
        for (int i = 0; i < kWords; ++i) differ += (*a)[k][i] != (*b)[k][i];
    }
    std::printf("vtx_time_spy: %s: %d crossings compared, %d words differ\n", what.c_str(),
                compared, differ);
    env.check(compared == int(kOrbitLen) && differ == 0, what + ": output equals the capture's");
  };

  bring_up_directed(env, kOrbitLen, bank);
  env.run(2 * kOrbitCycles);

  // Capture, with a snapshot of its orbit
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 1);
  arm = true;
  wait_orbit(orbit + 1, "capture start");
  const int captured = capture_orbit;
  env.check(snapshot("capture") == captured, "snapshot of the capture orbit");
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles, "capture done");

  // SPY_VTX of every crossing, against the vertex it took
  std::array<int, 4> kinds_read{};
  for (uint32_t n = 0; n < SPY_DEPTH; ++n) {
    int64_t launch = -1;
    for (const auto& [at_launch, l] : launches)
      if (l.orbit == captured && l.crossing == n) launch = at_launch;
    const uint32_t want = spy_entry_of(first_vertex(sent, launch, n));
    const uint32_t entry = env.apb_read(kSpyVtx + 4 * n, 0);
    const Kind kind = kind_of(captured, n);
    env.check(entry == want, "SPY_VTX of crossing " + std::to_string(n) + " (" +
                                 kind_names[kind] + ") " + hex_of(entry) + ", expected " +
                                 hex_of(want));
    spy[n] = want;
    ++kinds_read[kind];
  }
  for (int kind = 0; kind < 4; ++kind)
    env.check(kinds_read[kind] >= 5, std::string("captured crossings with ") + kind_names[kind]);

  // Playback, then a whole orbit of the hold after it with live vertices
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 2);
  play = true;
  wait_orbit(orbit + 1, "playback start");
  const int played = play_orbits.back();
  env.check(snapshot("playback") == played, "snapshot of the playback orbit");
  wait_orbit(played + 1, "hold");
  if (env.cycle - env.model.last_x0_launch() > kOrbitCycles - 40) wait_orbit(played + 2, "hold");
  const int held = snapshot("hold after the playback");
  env.check(held > played, "snapshot of an orbit of the hold");
  env.run_until([&] { return env.cycle > env.model.last_x0_launch() + OUT_LATENCY + 20; },
                kOrbitCycles, "hold frames");
  write_at(env, kSpyCtrl, 0, 1);
  hold = false;
  recovering = true;
  env.run(11 * 40);
  recovering = false;
  compare_orbits(captured, played, "playback");

  // A second playback from edited entries: a new time, the taken bit cleared under a time, the
  // valid bit cleared under a time, both ends of the time range, and a time added
  for (uint32_t n = 1; n < SPY_DEPTH; ++n) {
    const uint32_t z = (uint32_t(-140 + 9 * int(n)) & 0xFFF) | 1u << 12;
    const uint32_t t = (uint32_t(-700 + 45 * int(n)) & 0xFFF) << 13;
    switch (n % 6) {
      case 0:
        spy[n] = z | t | 1u << 25;
        break;
      case 1:
        spy[n] = (z & 0xFFF) | t | 1u << 25;
        break;
      case 2:
        spy[n] = z | t;
        break;
      case 3:
        spy[n] = z | 0x7FFu << 13 | 1u << 25;
        break;
      case 4:
        spy[n] = z | 0x800u << 13 | 1u << 25;
        break;
      default:
        break;
    }
    env.apb_write(kSpyVtx + 4 * n, spy[n]);
  }
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 2);
  play = true;
  wait_orbit(orbit + 1, "second playback start");
  const int edited = play_orbits.back();
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles, "playback done");
  env.run_until([&] { return env.cycle > env.model.last_x0_launch() + OUT_LATENCY + 20; },
                2 * kOrbitCycles, "edited playback frames");
  write_at(env, kSpyCtrl, 0, 1);
  hold = false;
  recovering = true;
  env.run(11 * 40);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);

  std::printf("vtx_time_spy: capture orbit %d, playbacks in orbits %d and %d, %d played-back "
              "crossings and %d crossings of the hold checked\n",
              captured, played, edited, played_checked, hold_checked);
  env.check(played_checked == 2 * int(kOrbitLen) && hold_checked >= int(kOrbitLen),
            "played-back crossings and crossings of the hold checked");
}

// A vertex before synchronization and reset under traffic with vertex times on. Crossing 0 must
// ignore a vertex sent before it exists, and no crossing may take its time from the vertex
// while the parameters hold their reset values.
void test_vtx_time_reset(Env& env) {
  BankSettings s;
  s.vtx_time_en = 1;
  Bank bank = standard_bank(env, s);
  int phase = 0;
  bool suppress = false, own_first = false;
  struct Launch {
    int phase;
    uint32_t crossing;
    bool vertex, t_valid, en;
  };
  std::map<int64_t, Launch> launches;
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    if (suppress && crossing == 0) ev.vertex = false;
    launches[env.cycle] = {phase, crossing, ev.vertex, ev.vertex && ev.vtx_t_valid,
                           bool(env.loaded[env.gen_bank].vtx_time_en & 1)};
    if (own_first) launches[env.cycle].vertex = launches[env.cycle].t_valid = true;
    suppress = own_first = false;
  };
  std::array<int, 3> frames{}, from_vertex{};
  std::array<int64_t, 3> first_launch{-1, -1, -1};
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    auto found = launches.find(expect.launch);
    if (found == launches.end()) {
      env.check(false, "frame of the launch at " + std::to_string(expect.launch) + " traced");
      return;
    }
    const Launch& l = found->second;
    const bool want = l.en && l.vertex && l.t_valid;
    const uint32_t word = seen[2][10];
    env.check((word >> 10 & 1) == uint32_t(l.vertex) && (word >> 15 & 1) == uint32_t(want),
              "phase " + std::to_string(l.phase) + " crossing " + std::to_string(l.crossing) +
                  ": vertex taken and event time from vertex bits " + hex_of(word >> 10 & 0x21) +
                  ", expected vertex " + std::to_string(l.vertex) + " time " +
                  std::to_string(want));
    if (first_launch[l.phase] < 0) {
      first_launch[l.phase] = expect.launch;
      env.check(l.crossing == 0, "first frame of phase " + std::to_string(l.phase) +
                                     " is crossing 0");
    }
    ++frames[l.phase];
    from_vertex[l.phase] += want;
  };

  // Vertex times on, then reset at a random phase of a crossing
  bring_up(env, 300, bank);
  env.run(11 * 90 + env.rng.uniform(0, 10));
  env.reset(4);

  // Synchronized at edge 3 with a vertex for crossing 0 in that cycle, which is taken. Both
  // parameters are back at 0, so no crossing takes its time from the vertex.
  phase = 1;
  suppress = own_first = true;
  env.vertex.at[env.cycle + 3] = {0, 0x123, true, 0x456};
  env.bc0_at(env.cycle + 3);
  env.run(3);
  env.check(env.model.synced(), "synchronized at edge 3");
  env.check(env.apb_read(kVtxTimeEn) == 0 && env.apb_read(kVtxTOffset) == 0,
            "VTX_TIME_EN and VTX_T_OFFSET back to 0 after reset");
  env.run(11 * 70 + env.rng.uniform(0, 10));
  env.reset(4);

  // Vertices for crossing 0 from the first edge after reset, before synchronization, are
  // ignored. The registers are loaded ahead of bc0_i, with vertex time on.
  phase = 2;
  suppress = true;
  for (int edge = 1; edge <= 6; ++edge)
    env.vertex.at[env.cycle + edge] = {0, uint32_t(30 * edge) & 0xFFF, true,
                                       uint32_t(-100 * edge) & 0xFFF};
  env.run(2);
  env.apb_write(kOrbitLen, 300);
  env.load_bank(bank, true, false);
  env.check(env.apb_read(kVtxTimeEn) == 1, "VTX_TIME_EN loaded before synchronization");
  env.bc0_at(env.cycle + 5);
  env.run(11 * 60);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);

  std::printf("vtx_time_reset: frames with the event time from the vertex, of all frames: %d of "
              "%d before the first reset, %d of %d after it, %d of %d after the second\n",
              from_vertex[0], frames[0], from_vertex[1], frames[1], from_vertex[2], frames[2]);
  env.check(frames[0] >= 50 && frames[1] >= 30 && frames[2] >= 50, "frames in every phase");
  env.check(from_vertex[0] > 0 && from_vertex[1] == 0 && from_vertex[2] > 0,
            "the event time from the vertex only while VTX_TIME_EN is set");
}


// Directed veto tests: towers without pile-up subtraction, so that ET' is ET, delayed jets
// of one cell at kLate and window sums placed in the crossing before
Bank veto_bank(Env& env, uint32_t window, uint32_t en, uint32_t thr, uint32_t frac) {
  BankSettings s;
  s.window = window;
  s.pu_en = 0;
  s.seed_thr = 10;
  s.curve = WeightCurve::kFlat;
  s.t_max = 8191;
  s.frac_min = 0;
  Bank bank = standard_bank(env, s);
  bank.oot_en = en;
  bank.oot_thr = thr;
  bank.oot_frac = frac;
  return bank;
}

void delayed_tower(Event& ev, const Bank& bank, int row, int col, uint32_t et) {
  ev.et[row][col] = et;
  add_cell(ev, bank, row, col, 800, kLate);
}

// A sum laid over the towers of a window in raster order, at most 1023 each
void spread_sum(Event& ev, int row, int col, int half, uint32_t sum) {
  for (int r = row - half; r <= row + half; ++r)
    for (int c = col - half; c <= col + half; ++c) {
      const uint32_t part = std::min<uint32_t>(sum, 1023);
      ev.et[r][c] = part;
      sum -= part;
    }
}

// The veto registers of the shadow bank, then a swap at the next orbit boundary
void retune_veto(Env& env, uint32_t window, uint32_t en, uint32_t thr, uint32_t frac,
                 uint32_t orbit_len) {
  Bank next = env.loaded[env.model.active_bank()];
  next.window = window;
  next.oot_en = en;
  next.oot_thr = thr;
  next.oot_frac = frac;
  retune(env, next, 11 * 2 * int64_t(orbit_len) + 40);
}

void finish_veto_test(Env& env, const VetoCheck& check, const char* name) {
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  check.print(name);
  env.check(check.counts.frames > 0 && check.counts.untraced == 0, "every frame traced");
}

// E_prev exactly at OOT_THR vetoes and one below does not
void test_oot_thr_boundary(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  const uint32_t thresholds[] = {300, 1, 9207};
  VetoCheck check(env);
  // The even crossing before each delayed jet puts OOT_THR or one less in its window, in turn
  auto previous_sum = [](uint32_t thr, uint32_t even) { return thr - (even / 2) % 2; };
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    const Bank& b = env.loaded[env.gen_bank];
    if (crossing % 2)
      delayed_tower(ev, b, 10, 10, 400);
    else
      spread_sum(ev, 10, 10, 1, previous_sum(b.oot_thr, crossing));
    check.launch(ev, crossing);
  };
  std::map<uint32_t, std::array<int, 2>> seen_at;  // by OOT_THR: vetoed at it, kept below it
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (!check.frame(expect, seen) || expect.crossing % 2 == 0) return;
    const uint32_t thr = check.regs(expect.launch)->oot_thr;
    const uint32_t want = previous_sum(thr, expect.crossing - 1);
    SeenJet j;
    const bool found = find_jet(seen, 10, 10, j);
    const std::string where = "crossing " + std::to_string(expect.crossing) + " with OOT_THR " +
                              std::to_string(thr);
    env.check(found && j.e_prev == want, where + ": jet at 10,10 with E_prev " +
                                             std::to_string(j.e_prev) + ", expected " +
                                             std::to_string(want));
    if (!found) return;
    if (want == thr) {
      env.check(j.vetoed && !j.delayed, where + ": vetoed at E_prev = OOT_THR");
      seen_at[thr][0] += j.vetoed;
    } else {
      env.check(j.delayed && !j.vetoed, where + ": kept one below OOT_THR");
      seen_at[thr][1] += j.delayed;
    }
  };

  bring_up_directed(env, kOrbitLen, veto_bank(env, 0, 1, thresholds[0], 0));
  env.run(11 * 2 * kOrbitLen);
  for (size_t i = 1; i < std::size(thresholds); ++i) {
    retune_veto(env, 0, 1, thresholds[i], 0, kOrbitLen);
    env.run(11 * 2 * kOrbitLen);
  }
  finish_veto_test(env, check, "oot_thr_boundary");
  for (uint32_t thr : thresholds) {
    std::printf("oot_thr_boundary: OOT_THR %u: %d jets vetoed at it, %d kept one below\n", thr,
                seen_at[thr][0], seen_at[thr][1]);
    env.check(seen_at[thr][0] >= 8 && seen_at[thr][1] >= 8,
              "OOT_THR " + std::to_string(thr) + " met from both sides");
  }
}

// 256·E_prev = OOT_FRAC·ET vetoes and one count of E_prev less does not, and the
// specification's example with ET 300 and E_prev 90
void test_oot_frac_boundary(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  struct Round {
    uint32_t thr, frac, et, e_prev;
  };
  const Round rounds[] = {{0, 100, 512, 200}, {0, 1023, 768, 3069}, {50, 76, 300, 90},
                          {50, 77, 300, 90}};
  auto round_of = [&](uint32_t frac) {
    for (const Round& r : rounds)
      if (r.frac == frac) return r;
    return rounds[0];
  };
  // Rounds that sit on the boundary alternate with one count less
  auto previous_sum = [&](const Round& r, uint32_t even) {
    const bool exact = uint64_t(256) * r.e_prev == uint64_t(r.frac) * r.et;
    return exact ? r.e_prev - (even / 2) % 2 : r.e_prev;
  };
  VetoCheck check(env);
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    const Bank& b = env.loaded[env.gen_bank];
    const Round r = round_of(b.oot_frac);
    if (crossing % 2)
      delayed_tower(ev, b, 10, 10, r.et);
    else
      spread_sum(ev, 10, 10, 1, previous_sum(r, crossing));
    check.launch(ev, crossing);
  };
  std::map<uint32_t, std::array<int, 2>> seen_at;  // by OOT_FRAC: vetoed, kept
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (!check.frame(expect, seen) || expect.crossing % 2 == 0) return;
    const Round r = round_of(check.regs(expect.launch)->oot_frac);
    const uint32_t want = previous_sum(r, expect.crossing - 1);
    const bool veto = uint64_t(256) * want >= uint64_t(r.frac) * r.et;
    SeenJet j;
    const bool found = find_jet(seen, 10, 10, j);
    const std::string where = "crossing " + std::to_string(expect.crossing) + " with OOT_FRAC " +
                              std::to_string(r.frac) + ", ET " + std::to_string(r.et) +
                              ", E_prev " + std::to_string(want);
    env.check(found && j.et == r.et && j.e_prev == want,
              where + ": jet seen with ET " + std::to_string(j.et) + " E_prev " +
                  std::to_string(j.e_prev));
    if (!found) return;
    env.check(j.vetoed == veto && j.delayed == !veto,
              where + (veto ? ": vetoed" : ": kept as delayed"));
    ++seen_at[r.frac][veto ? 0 : 1];
  };

  bring_up_directed(env, kOrbitLen, veto_bank(env, 0, 1, rounds[0].thr, rounds[0].frac));
  env.run(11 * 2 * kOrbitLen);
  for (size_t i = 1; i < std::size(rounds); ++i) {
    retune_veto(env, 0, 1, rounds[i].thr, rounds[i].frac, kOrbitLen);
    env.run(11 * 2 * kOrbitLen);
  }
  finish_veto_test(env, check, "oot_frac_boundary");
  for (const Round& r : rounds) {
    std::printf("oot_frac_boundary: OOT_THR %u OOT_FRAC %u ET %u E_prev %u: %d vetoed, %d kept\n",
                r.thr, r.frac, r.et, r.e_prev, seen_at[r.frac][0], seen_at[r.frac][1]);
  }
  env.check(seen_at[100][0] >= 8 && seen_at[100][1] >= 8 && seen_at[1023][0] >= 8 &&
                seen_at[1023][1] >= 8,
            "the fraction boundary met from both sides at OOT_FRAC 100 and 1,023");
  env.check(seen_at[76][0] >= 8 && seen_at[76][1] == 0 && seen_at[77][1] >= 8 &&
                seen_at[77][0] == 0,
            "the specification's example vetoed at OOT_FRAC 76 and kept at 77");
}

// OOT_THR and OOT_FRAC at 0 and at their largest values, on four jets whose windows of 9 hold
// nothing, 400 or 399 against an ET of 100, and 81 full towers
void test_oot_extremes(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  struct Jet {
    int row, col;
    uint32_t et, e_prev;
  };
  const Jet jets[] = {{6, 6, 100, 0}, {6, 15, 100, 400}, {15, 6, 100, 399}, {15, 15, 1023, 82863}};
  struct Round {
    uint32_t thr, frac;
  };
  const Round rounds[] = {{0, 0}, {131071, 0}, {0, 1023}, {131071, 1023}};
  VetoCheck check(env);
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    const Bank& b = env.loaded[env.gen_bank];
    for (const Jet& j : jets) {
      if (crossing % 2)
        delayed_tower(ev, b, j.row, j.col, j.et);
      else
        spread_sum(ev, j.row, j.col, 4, j.e_prev);
    }
    check.launch(ev, crossing);
  };
  std::map<std::pair<uint32_t, uint32_t>, std::array<int, 4>> vetoed, checked;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (!check.frame(expect, seen) || expect.crossing % 2 == 0) return;
    const VetoRegs& regs = *check.regs(expect.launch);
    for (int i = 0; i < 4; ++i) {
      const Jet& want = jets[i];
      const bool veto = oot_cut(regs, want.e_prev, want.et);
      SeenJet j;
      const bool found = find_jet(seen, want.row, want.col, j);
      env.check(found && j.e_prev == want.e_prev && j.vetoed == veto && j.delayed == !veto,
                "crossing " + std::to_string(expect.crossing) + " OOT_THR " +
                    std::to_string(regs.oot_thr) + " OOT_FRAC " + std::to_string(regs.oot_frac) +
                    ": jet at " + at(want.row, want.col) + " E_prev " + std::to_string(j.e_prev) +
                    " vetoed " + std::to_string(j.vetoed) + ", expected E_prev " +
                    std::to_string(want.e_prev) + " vetoed " + std::to_string(veto));
      ++checked[{regs.oot_thr, regs.oot_frac}][i];
      vetoed[{regs.oot_thr, regs.oot_frac}][i] += found && j.vetoed;
    }
  };

  bring_up_directed(env, kOrbitLen, veto_bank(env, 3, 1, 0, 0));
  env.run(11 * 2 * kOrbitLen);
  for (size_t i = 1; i < std::size(rounds); ++i) {
    // The largest values, written with every bit set
    const int shadow = env.model.active_bank() ^ 1;
    Bank next = env.loaded[env.model.active_bank()];
    next.oot_thr = rounds[i].thr;
    next.oot_frac = rounds[i].frac;
    env.loaded[shadow] = next;
    env.apb_write(kOotThr, rounds[i].thr ? 0xFFFFFFFF : 0, 0);
    env.apb_write(kOotFrac, rounds[i].frac ? 0xFFFFFFFF : 0, 0);
    env.check(env.apb_read(kOotThr) == rounds[i].thr && env.apb_read(kOotFrac) == rounds[i].frac,
              "OOT_THR and OOT_FRAC read back as their fields");
    env.apb_write(kCtrl, 1);
    const int before = env.model.active_bank();
    env.run_until([&] { return env.model.active_bank() != before; }, 11 * 2 * kOrbitLen, "swap");
    env.run(11 * 2 * kOrbitLen);
  }
  finish_veto_test(env, check, "oot_extremes");
  for (const Round& r : rounds) {
    const auto& v = vetoed[{r.thr, r.frac}];
    const auto& n = checked[{r.thr, r.frac}];
    std::printf("oot_extremes: OOT_THR %u OOT_FRAC %u: vetoed %d/%d with E_prev 0, %d/%d with "
                "400, %d/%d with 399, %d/%d with 82,863\n",
                r.thr, r.frac, v[0], n[0], v[1], n[1], v[2], n[2], v[3], n[3]);
    env.check(n[0] >= 8, "OOT_THR " + std::to_string(r.thr) + " OOT_FRAC " +
                             std::to_string(r.frac) + " checked");
  }
}

// With OOT_EN clear and both thresholds at 0 no jet is vetoed, while E_prev is still reported.
// The same crossings then run with OOT_EN set, and again clear.
void test_oot_disabled(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  VetoCheck check(env);
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    const Bank& b = env.loaded[env.gen_bank];
    if (crossing % 2) {
      delayed_tower(ev, b, 10, 10, 400);
      delayed_tower(ev, b, 16, 16, 300);
    } else {
      ev.et[9][12] = 200;
      ev.et[12][8] = 100 + crossing;
    }
    check.launch(ev, crossing);
  };
  std::array<int, 2> vetoed{}, delayed{}, reported{};  // by OOT_EN
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (!check.frame(expect, seen) || expect.crossing % 2 == 0) return;
    const bool en = check.regs(expect.launch)->oot_en;
    const uint32_t want = 300 + expect.crossing - 1;
    SeenJet near, far;
    const bool found = find_jet(seen, 10, 10, near) && find_jet(seen, 16, 16, far);
    env.check(found && near.e_prev == want && far.e_prev == 0,
              "crossing " + std::to_string(expect.crossing) + ": E_prev " +
                  std::to_string(near.e_prev) + " and " + std::to_string(far.e_prev) +
                  ", expected " + std::to_string(want) + " and 0");
    if (!found) return;
    vetoed[en] += near.vetoed + far.vetoed;
    delayed[en] += near.delayed + far.delayed;
    reported[en] += near.e_prev == want;
    env.check(seen_summary(seen).used, "previous crossing used");
  };

  bring_up_directed(env, kOrbitLen, veto_bank(env, 1, 0, 0, 0));
  env.check(env.apb_read(kOotEn) == 0, "OOT_EN clear");
  env.run(11 * 2 * kOrbitLen);
  retune_veto(env, 1, 1, 0, 0, kOrbitLen);
  env.run(11 * 2 * kOrbitLen);
  retune_veto(env, 1, 0, 0, 0, kOrbitLen);
  env.run(11 * 2 * kOrbitLen);
  finish_veto_test(env, check, "oot_disabled");
  std::printf("oot_disabled: OOT_EN 0: %d delayed, %d vetoed, E_prev reported on %d; OOT_EN 1: "
              "%d delayed, %d vetoed\n",
              delayed[0], vetoed[0], reported[0], delayed[1], vetoed[1]);
  env.check(vetoed[0] == 0 && delayed[0] >= 60 && reported[0] >= 30,
            "no veto with OOT_EN clear, and E_prev reported");
  env.check(delayed[1] == 0 && vetoed[1] >= 30, "every late jet vetoed with OOT_EN set");
}

// A 9 × 9 window of full towers before a delayed jet: E_prev 82,863 in all 17 bits, against
// thresholds above 65,535
void test_oot_full_window(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  constexpr uint32_t kFull = 81 * 1023;
  const uint32_t thresholds[] = {70000, kFull, kFull + 1, 65536};
  VetoCheck check(env);
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    const Bank& b = env.loaded[env.gen_bank];
    if (crossing % 2)
      delayed_tower(ev, b, 12, 12, 500);
    else
      spread_sum(ev, 12, 12, 4, kFull);
    check.launch(ev, crossing);
  };
  std::map<uint32_t, std::array<int, 2>> outcome;  // by OOT_THR: vetoed, kept
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (!check.frame(expect, seen) || expect.crossing % 2 == 0) return;
    const uint32_t thr = check.regs(expect.launch)->oot_thr;
    SeenJet j;
    const bool found = find_jet(seen, 12, 12, j);
    const int rank = [&] {
      for (int r = 0; r < kMaxJets; ++r)
        if (seen_jet(seen, r).row == 12 && seen_jet(seen, r).col == 12) return r;
      return 0;
    }();
    const Frame& f = seen[rank / 3];
    const uint32_t j1 = f[2 + 3 * (rank % 3)], j2 = f[3 + 3 * (rank % 3)];
    const std::string where = "crossing " + std::to_string(expect.crossing) + " OOT_THR " +
                              std::to_string(thr);
    env.check(found && (j1 >> 30 & 1) && (j2 >> 16) == (kFull & 0xFFFF),
              where + ": J1 " + hex_of(j1) + " J2 " + hex_of(j2) + ", expected E_prev bit 16 set "
                      "and bits 15:0 " + hex_of(kFull & 0xFFFF));
    if (!found) return;
    const bool veto = kFull >= thr;
    env.check(j.vetoed == veto && j.delayed == !veto, where + (veto ? ": vetoed" : ": kept"));
    ++outcome[thr][veto ? 0 : 1];
  };

  bring_up_directed(env, kOrbitLen, veto_bank(env, 3, 1, thresholds[0], 0));
  env.check(env.apb_read(kOotThr) == thresholds[0], "OOT_THR above 65,535 read back");
  env.run(11 * 2 * kOrbitLen);
  for (size_t i = 1; i < std::size(thresholds); ++i) {
    retune_veto(env, 3, 1, thresholds[i], 0, kOrbitLen);
    env.run(11 * 2 * kOrbitLen);
  }
  finish_veto_test(env, check, "oot_full_window");
  for (uint32_t thr : thresholds) {
    std::printf("oot_full_window: OOT_THR %u: %d vetoed, %d kept\n", thr, outcome[thr][0],
                outcome[thr][1]);
    env.check(outcome[thr][0] + outcome[thr][1] >= 16, "crossings at OOT_THR " +
                                                           std::to_string(thr));
  }
  env.check(check.counts.wide >= 60, "E_prev above 65,535 on many jets");
}

// A delayed jet on every odd crossing, with the towers of the even crossing before in its
// window. CRC errors mask one lane of that window from time to time, in N or in N-1, and the
// jet's E_prev is checked against OOT_THR 250 in all four cases.
struct LaneMaskCase {
  const char* name;
  int lane;
  uint32_t crc_crossing;  // crossing modulo 8 whose frame on the lane fails its CRC
  uint32_t recover;       // RECOVER_COUNT
  int row, col;           // the delayed jet
  std::array<std::array<uint32_t, 3>, 2> before;  // row, column and ET in crossing N-1
  uint32_t e_prev_good, e_prev_masked;
  bool in_previous;  // the test aims at the lane masked in N-1 only, else in N only
};

void run_oot_mask(Env& env, const LaneMaskCase& test) {
  constexpr uint32_t kOrbitLen = 64;
  constexpr uint32_t kThr = 250;
  const std::string lane = "lane " + std::to_string(test.lane);
  VetoCheck check(env);
  env.edit_frame = [&](LaneFrame& f) {
    if (f.lane == test.lane && f.crossing % 8 == test.crc_crossing) f.words[0] ^= 1u << 24;
  };
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    const Bank& b = env.loaded[env.gen_bank];
    if (crossing % 2) {
      delayed_tower(ev, b, test.row, test.col, 400);
    } else {
      for (const auto& [row, col, et] : test.before) ev.et[row][col] = et;
    }
    check.launch(ev, crossing);
  };
  std::map<int64_t, bool> masked;
  std::array<int, 4> cases{};  // lane masked in: neither, N only, N-1 only, both
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    check.frame(expect, seen);
    masked[expect.launch] = expect.masked[test.lane];
    if (expect.crossing % 2 == 0) return;
    auto before = masked.find(expect.launch - 11);
    if (before == masked.end()) return;
    const bool now = expect.masked[test.lane];
    const uint32_t want = now || before->second ? test.e_prev_masked : test.e_prev_good;
    SeenJet j;
    const bool found = find_jet(seen, test.row, test.col, j);
    const bool veto = want >= kThr;
    env.check(found && j.e_prev == want && j.vetoed == veto && j.delayed == !veto,
              "crossing " + std::to_string(expect.crossing) + " " + lane + " masked " +
                  std::to_string(now) + " before " + std::to_string(before->second) +
                  ": E_prev " + std::to_string(j.e_prev) + " vetoed " + std::to_string(j.vetoed) +
                  ", expected E_prev " + std::to_string(want) + (veto ? " vetoed" : " kept"));
    ++cases[(now ? 1 : 0) + (before->second ? 2 : 0)];
  };

  bring_up_directed(env, kOrbitLen, veto_bank(env, 0, 1, kThr, 0));
  env.apb_write(kRecover, test.recover);
  env.run(11 * 3 * kOrbitLen);
  finish_veto_test(env, check, test.name);
  std::printf("%s: delayed jets with %s masked in neither crossing %d, in N only %d, in N-1 only "
              "%d, in both %d\n",
              test.name, lane.c_str(), cases[0], cases[1], cases[2], cases[3]);
  const int kept = cases[test.in_previous ? 2 : 1];
  env.check(kept >= 15 && cases[0] >= 30, "jets kept with " + lane + " masked in " +
                                              (test.in_previous ? "N-1 only" : "N only") +
                                              ", and vetoed with it good");
  if (test.in_previous)
    env.check(check.counts.masked_before >= 15, "windows cut by a lane masked in N-1 only");
  else
    env.check(check.counts.masked_now >= 15, "windows cut by a lane masked in N");
}

// The specification's example: crossing N−1 leaves 200 at 10,11 (lane 14) and 100 at 10,12
// (lane 15), and the delayed jet of crossing N at 11,11 gets E_prev 300, or 200 with lane 15
// masked. OOT_THR 250 tells the two apart. A CRC error masks lane 15 for crossings c to c + 2
// (RECOVER_COUNT 2), so that crossing c + 3 uses it again after a crossing that had it masked.
void test_oot_mask_previous(Env& env) {
  run_oot_mask(env, {"oot_mask_previous", 15, 2, 2, 11, 11, {{{10, 11, 200}, {10, 12, 100}}},
                     300, 200, true});
}

// The window of a genuine delayed jet at 11,12 (lane 15) reaches 300 of the crossing before
// at 10,11 (lane 14), which fails its CRC in crossing N. Only 40 at 10,13 remains, so the jet
// is kept, while with lane 14 good it is vetoed.
void test_oot_mask_current(Env& env) {
  run_oot_mask(env, {"oot_mask_current", 14, 5, 1, 11, 12, {{{10, 11, 300}, {10, 13, 40}}}, 340,
                     40, false});
}

// Both thresholds at 0 veto every late jet of a crossing that uses the crossing before, and
// none on a crossing 0. Every crossing is full of energy: 600 on every tower and a delayed
// jet of 1023 at 10,10. Crossing 0 is met at the orbit wrap and as the first crossing after
// the first synchronization, after a reset under traffic and after a resync.
void test_oot_first_crossings(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  enum Phase { kWrap, kSync, kReset, kResync, kPhases };
  const char* names[kPhases] = {"orbit wrap", "first synchronization", "reset", "resync"};
  VetoCheck check(env);
  Phase next = kSync;
  std::map<int64_t, Phase> phase_of;
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    for (auto& row : ev.et) row.fill(600);
    delayed_tower(ev, env.loaded[env.gen_bank], 10, 10, 1023);
    check.launch(ev, crossing);
  };
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    phase_of[launch] = crossing == 0 ? next : kWrap;
    next = kWrap;
  };
  std::array<int, kPhases> zero{}, one{};
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (!check.frame(expect, seen) || expect.crossing > 1) return;
    const Phase phase = phase_of[expect.launch];
    const SeenSummary summary = seen_summary(seen);
    SeenJet j;
    const bool found = find_jet(seen, 10, 10, j);
    const std::string where = "crossing " + std::to_string(expect.crossing) + " after the " +
                              names[phase] + ", launched at " + std::to_string(expect.launch);
    if (expect.crossing == 0) {
      env.check(found && j.e_prev == 0 && j.delayed && !j.vetoed && !summary.used &&
                    summary.vetoed == 0,
                where + ": E_prev " + std::to_string(j.e_prev) + " vetoed " +
                    std::to_string(j.vetoed) + " previous crossing used " +
                    std::to_string(summary.used) + ", expected 0, 0 and 0");
      ++zero[phase];
    } else {
      env.check(found && j.e_prev == 1023 + 8 * 600 && j.vetoed && summary.used,
                where + ": E_prev " + std::to_string(j.e_prev) + " vetoed " +
                    std::to_string(j.vetoed) + ", expected 5,823 and vetoed");
      ++one[phase_of[expect.launch - 11]];
    }
  };

  Bank bank = veto_bank(env, 0, 1, 0, 0);
  bring_up_directed(env, kOrbitLen, bank);
  env.run(11 * 3 * kOrbitLen + env.rng.uniform(0, 11 * kOrbitLen));

  // Reset under traffic, the veto loaded again before bc0_i
  env.reset(4);
  env.run(2);
  env.apb_write(addr::kOrbitLen, kOrbitLen);
  env.load_bank(bank, true, false);
  env.check(env.apb_read(kOotEn) == 1 && env.apb_read(kOotThr) == 0 && env.apb_read(kOotFrac) == 0,
            "veto loaded before synchronization");
  next = kReset;
  env.bc0_at(env.cycle + 5);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization after reset");
  env.run(11 * 2 * kOrbitLen + env.rng.uniform(0, 11 * kOrbitLen));

  // Resync in the middle of an orbit
  write_at(env, kCtrl, 2, 10);
  next = kResync;
  finish_resync(env, 0);
  env.run(11 * 2 * kOrbitLen);
  finish_veto_test(env, check, "oot_first_crossings");
  for (int p = 0; p < kPhases; ++p)
    std::printf("oot_first_crossings: %s: %d crossings 0 and %d crossings 1 checked\n", names[p],
                zero[p], one[p]);
  env.check(zero[kWrap] >= 5 && one[kWrap] >= 5, "crossings 0 and 1 at the orbit wrap");
  for (int p = kSync; p < kPhases; ++p)
    env.check(zero[p] == 1 && one[p] == 1, std::string("crossings 0 and 1 after the ") + names[p]);
  env.check(check.counts.late_unused >= 8, "late jets on crossing 0 with OOT_EN set");
}

// OOT_EN, both thresholds and the window changed at the same orbit boundary as a CRC error on
// lane 4 in the last and first crossings, four times, under generator traffic with leakage.
// Every crossing from the last two of an orbit to the second of the next carries a delayed
// jet of its own, and with both thresholds at 0 every late jet of a crossing after the first
// is vetoed when its bank sets OOT_EN.
void test_oot_boundary_change(Env& env) {
  constexpr uint32_t kOrbitLen = 40;
  VetoCheck check(env);
  env.edit_frame = [&](LaneFrame& f) {
    if ((f.crossing == kOrbitLen - 1 || f.crossing == 0) && f.lane == 4) f.words[0] ^= 1u << 24;
  };
  // The lanes of the largest window around the jet lose their cells, so that its time is its
  // own cell's
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    if (crossing + 2 >= kOrbitLen || crossing <= 1) {
      for (int row = 8; row <= 16; row += 4)
        for (int col = 8; col <= 16; col += 4) {
          ev.cells[lane_of(row, col)].clear();
          ev.count[lane_of(row, col)] = 0;
        }
      delayed_tower(ev, env.loaded[env.gen_bank], 12, 12, 1000);
    }
    check.launch(ev, crossing);
  };
  std::map<int64_t, int> bank_at;
  std::map<int64_t, int64_t> boundaries;  // first launch on a new bank, to the launch before it
  env.on_launch = [&](int64_t launch, uint32_t) {
    if (!bank_at.empty() && bank_at.rbegin()->second != env.gen_bank)
      boundaries[launch] = bank_at.rbegin()->first;
    bank_at[launch] = env.gen_bank;
  };
  int first_checked = 0, last_checked = 0;
  std::array<int, 2> vetoed{}, late{};  // by OOT_EN
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (!check.frame(expect, seen)) return;
    const VetoRegs& regs = *check.regs(expect.launch);
    const SeenSummary summary = seen_summary(seen);
    for (int rank = 0; rank < kMaxJets; ++rank) {
      const SeenJet j = seen_jet(seen, rank);
      late[regs.oot_en] += j.valid && (j.delayed || j.vetoed);
      vetoed[regs.oot_en] += j.valid && j.vetoed;
    }
    const bool first = boundaries.count(expect.launch) > 0;
    bool last = false;
    for (const auto& [after, before] : boundaries) last = last || before == expect.launch;
    if (!first && !last) return;
    const std::string where = std::string(first ? "first" : "last") + " crossing of bank " +
                              std::to_string(bank_at[expect.launch]) + " (" +
                              std::to_string(expect.crossing) + ")";
    env.check((seen[0][0] >> 16 & 1) == uint32_t(bank_at[expect.launch]), where + ": bank bit");
    env.check(expect.physics.half == int(regs.window) + 1, where + ": window of its own bank");
    env.check(seen[0][0] >> 23 & 1, where + ": lane error flagged");
    env.check(summary.used == !first, where + ": previous crossing used only on the last");
    SeenJet j;
    const bool found = find_jet(seen, 12, 12, j);
    env.check(found && (j.delayed || j.vetoed), where + ": its delayed jet reported");
    if (found)
      env.check(j.vetoed == (!first && regs.oot_en),
                where + ": vetoed " + std::to_string(j.vetoed) + " with OOT_EN " +
                    std::to_string(regs.oot_en));
    ++(first ? first_checked : last_checked);
  };

  BankSettings s;
  s.window = 1;
  Bank bank = standard_bank(env, s);
  bank.oot_en = 1;
  env.events.oot_probability = 1;
  bring_up(env, kOrbitLen, bank);
  struct Round {
    uint32_t window, en;
  };
  const Round rounds[] = {{3, 0}, {2, 1}, {0, 0}, {1, 1}};
  for (const Round& round : rounds) {
    env.wait_launch(5);
    retune_veto(env, round.window, round.en, 0, 0, kOrbitLen);
    env.run(11 * 20);
  }
  finish_veto_test(env, check, "oot_boundary_change");
  std::printf("oot_boundary_change: %zu swaps, %d last and %d first crossings checked; late jets "
              "%d with OOT_EN clear (%d vetoed) and %d with it set (%d vetoed)\n",
              boundaries.size(), last_checked, first_checked, late[0], vetoed[0], late[1],
              vetoed[1]);
  env.check(boundaries.size() == 4 && first_checked == 4 && last_checked == 4,
            "every boundary seen from both sides");
  env.check(vetoed[0] == 0 && vetoed[1] > 0, "vetoes on the banks with OOT_EN set only");
}

// Generator traffic with leakage into every crossing and the veto at the physics settings
BankSettings oot_settings() {
  BankSettings s;
  s.oot_en = 1;
  s.oot_thr = kOotPhysicsThr;
  s.oot_frac = kOotPhysicsFrac;
  return s;
}

// Capture of an orbit with leakage and the veto on, and its playback while the live lanes
// carry other crossings. The played orbit must give every output word of the captured one.
void test_oot_playback(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  static_assert(kOrbitLen == SPY_DEPTH, "one orbit fills the spy");
  env.skew.fill(0);
  env.lanes.quiet_idle = true;
  env.events.oot_probability = 1;
  VetoCheck check(env);
  int orbit = -1, capture_orbit = -1, play_orbit = -1;
  bool arm = false, play = false;
  std::map<std::pair<int, uint32_t>, int64_t> launch_of;  // by orbit and crossing
  std::map<int64_t, std::array<Frame, kOutLanes>> frames;
  env.edit_event = [&](Event& ev, uint32_t crossing) { check.launch(ev, crossing); };
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    if (crossing == 0) {
      ++orbit;
      play_orbit = play ? orbit : -1;
      if (arm) capture_orbit = orbit;
      arm = play = false;
    }
    launch_of[{orbit, crossing}] = launch;
    if (play_orbit == orbit) check.replay(launch, launch_of[{capture_orbit, crossing}]);
  };
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    check.frame(expect, seen);
    frames[expect.launch] = seen;
  };

  bring_up(env, kOrbitLen, standard_bank(env, oot_settings()));
  env.run(11 * 2 * kOrbitLen);
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 1);
  arm = true;
  env.run_until([&] { return capture_orbit >= 0; }, 11 * 2 * kOrbitLen, "capture start");
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 11 * 3 * kOrbitLen, "capture done");
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 2);
  play = true;
  env.run_until([&] { return play_orbit >= 0; }, 11 * 2 * kOrbitLen, "playback start");
  const int played = play_orbit;
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 11 * 3 * kOrbitLen, "playback done");
  env.run(OUT_LATENCY + 40);
  write_at(env, kSpyCtrl, 0, 1);
  env.run(11 * 40);
  finish_veto_test(env, check, "oot_playback");

  int compared = 0, differ = 0;
  uint32_t vetoed = 0, with_e_prev = 0;
  for (uint32_t n = 0; n < kOrbitLen; ++n) {
    auto a = frames.find(launch_of[{capture_orbit, n}]), b = frames.find(launch_of[{played, n}]);
    if (a == frames.end() || b == frames.end()) {
      env.check(false, "frames of crossing " + std::to_string(n) + " in both orbits");
      continue;
    }
    ++compared;
    for (int k = 0; k < kOutLanes; ++k)
      for (int i = 0; i < kWords; ++i) differ += a->second[k][i] != b->second[k][i];
    vetoed += seen_summary(a->second).vetoed;
    for (int rank = 0; rank < kMaxJets; ++rank) with_e_prev += seen_jet(a->second, rank).e_prev > 0;
  }
  std::printf("oot_playback: capture in orbit %d, playback in orbit %d: %d crossings compared, %d "
              "words differ; the capture has %u vetoed jets and %u jets with E_prev\n",
              capture_orbit, played, compared, differ, vetoed, with_e_prev);
  env.check(compared == int(kOrbitLen) && differ == 0, "the playback gives the capture's output");
  env.check(vetoed >= 3 && with_e_prev >= 20, "vetoes and E_prev in the captured orbit");
}

// SNAP_VETOED against the vetoed jets of the orbit's frames, held over two orbit boundaries,
// released, taken again, and 0 for an orbit on a bank with OOT_EN clear
void test_oot_snapshot(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  constexpr int64_t kOrbitCycles = 11 * kOrbitLen;
  env.events.oot_probability = 1;
  VetoCheck check(env);
  int orbit = -1;
  std::map<int64_t, int> orbit_of;
  std::map<int, uint32_t> vetoed_in, delayed_in;
  env.edit_event = [&](Event& ev, uint32_t crossing) { check.launch(ev, crossing); };
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    if (crossing == 0) ++orbit;
    orbit_of[launch] = orbit;
  };
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    check.frame(expect, seen);
    const SeenSummary summary = seen_summary(seen);
    vetoed_in[orbit_of[expect.launch]] += summary.vetoed;
    delayed_in[orbit_of[expect.launch]] += summary.delayed;
  };

  struct Snapshot {
    uint32_t orbit, vetoed, delayed;
  };
  auto take = [&](const std::string& what) {
    env.apb_write(kMonCtrl, 1);
    env.run_until([&] { return (env.apb_read(kStatus) >> 6 & 1) != 0; },
                  2 * kOrbitCycles + OUT_LATENCY + 40, what + " snapshot held");
    env.run(20);
    Snapshot s{env.apb_read(kSnapOrbit, 0), env.apb_read(kSnapVetoed, 0),
               env.apb_read(kSnapDelayed, 0)};
    std::printf("oot_snapshot: %s: orbit %u, SNAP_VETOED %u (frames %u), SNAP_DELAYED %u (frames "
                "%u)\n",
                what.c_str(), s.orbit, s.vetoed, vetoed_in[int(s.orbit)], s.delayed,
                delayed_in[int(s.orbit)]);
    env.check(s.vetoed == vetoed_in[int(s.orbit)] && s.delayed == delayed_in[int(s.orbit)],
              what + ": SNAP_VETOED and SNAP_DELAYED are the orbit's vetoed and delayed jets");
    return s;
  };

  bring_up(env, kOrbitLen, standard_bank(env, oot_settings()));
  env.apb_read(kSnapVetoed, 1);
  env.run(2 * kOrbitCycles);
  const Snapshot first = take("first");
  env.check(first.vetoed > 0, "vetoed jets in the first snapshot");

  // Held over two boundaries
  env.run(2 * kOrbitCycles + 50);
  const uint32_t held = env.apb_read(kSnapVetoed, 0);
  env.check(held == first.vetoed && env.apb_read(kSnapOrbit, 0) == first.orbit,
            "SNAP_VETOED and SNAP_ORBIT unchanged while held");
  env.check(env.apb_read(kSnapSkipped, 0) >= 2, "SNAP_SKIPPED counts the boundaries passed");
  int differing = 0;
  for (int o = int(first.orbit) + 1; o <= orbit - 1; ++o) differing += vetoed_in[o] != first.vetoed;
  std::printf("oot_snapshot: %d of the orbits passed while held had another vetoed count\n",
              differing);

  // Released, then a later orbit
  env.apb_write(kMonCtrl, 2);
  env.apb_read(kSnapVetoed, 1);
  const Snapshot second = take("second");
  env.check(second.orbit > first.orbit + 2, "the second snapshot is of a later orbit");
  env.apb_write(kMonCtrl, 2);

  // A whole orbit on a bank with OOT_EN clear
  retune_veto(env, 1, 0, kOotPhysicsThr, kOotPhysicsFrac, kOrbitLen);
  const Snapshot off = take("OOT_EN clear");
  env.check(off.vetoed == 0 && off.delayed > 0, "no vetoed jet with OOT_EN clear");
  env.apb_write(kMonCtrl, 2);
  finish_veto_test(env, check, "oot_snapshot");
}

// Reset under traffic with the veto on. The veto is loaded again before bc0_i, and after a
// second reset the block runs from its reset values, with OOT_EN clear and E_prev reported.
void test_oot_reset_traffic(Env& env) {
  env.events.oot_probability = 1;
  const Bank bank = standard_bank(env, oot_settings());
  VetoCheck check(env);
  int phase = 0;
  std::map<int64_t, int> phase_of;
  std::array<uint64_t, 3> frames{}, vetoed{}, with_e_prev{};
  std::array<bool, 3> first_seen{};
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    check.launch(ev, crossing);
    phase_of[env.cycle] = phase;
  };
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    check.frame(expect, seen);
    const int p = phase_of[expect.launch];
    if (!first_seen[p]) {
      first_seen[p] = true;
      env.check(expect.crossing == 0 && !seen_summary(seen).used,
                "first frame of phase " + std::to_string(p) + " is crossing 0 with no previous");
    }
    ++frames[p];
    vetoed[p] += seen_summary(seen).vetoed;
    for (int rank = 0; rank < kMaxJets; ++rank) with_e_prev[p] += seen_jet(seen, rank).e_prev > 0;
  };

  bring_up(env, 300, bank);
  env.run(11 * 90 + env.rng.uniform(0, 10));
  env.reset(4);
  env.run(2);
  env.check(env.apb_read(kOotEn) == 0 && env.apb_read(kOotThr) == 0 && env.apb_read(kOotFrac) == 0,
            "veto registers back to 0 after reset");
  env.apb_write(kOrbitLen, 300);
  env.load_bank(bank, true, false);
  phase = 1;
  env.bc0_at(env.cycle + 5);
  env.run(11 * 90 + env.rng.uniform(0, 10));
  env.reset(4);
  phase = 2;
  env.bc0_at(env.cycle + 3);
  env.run(11 * 60);
  finish_veto_test(env, check, "oot_reset_traffic");
  for (int p = 0; p < 3; ++p)
    std::printf("oot_reset_traffic: phase %d: %llu frames, %llu vetoed jets, %llu jets with "
                "E_prev\n",
                p, static_cast<unsigned long long>(frames[p]),
                static_cast<unsigned long long>(vetoed[p]),
                static_cast<unsigned long long>(with_e_prev[p]));
  env.check(frames[0] >= 60 && frames[1] >= 60 && frames[2] >= 40, "frames in every phase");
  env.check(vetoed[0] > 0 && vetoed[1] > 0 && vetoed[2] == 0 && with_e_prev[2] > 0,
            "vetoes with the veto loaded, none from the reset values, E_prev in every phase");
}

// Accesses to the veto registers and SNAP_VETOED whose setup phase is edge 3 after reset
void test_oot_apb_after_reset(Env& env) {
  BurstStats stats;

  env.reset();
  {
    Burst b(env, stats);
    b.read(kOotEn, 0);
    b.read(kOotThr, 0);
    b.read(kOotFrac, 0);
    b.write(kOotThr, 0x1FFFF);
    b.read(kOotThr, 0x1FFFF);
    run_from_edge_3(env, b, "OOT_EN read at edge 3");
  }

  env.reset(1);
  {
    Burst b(env, stats);
    b.write(kOotEn, 0xFFFFFFFF);
    b.read(kOotEn, 1);
    b.read(kOotThr, 0);
    b.read(kVersion, kVersionValue);
    run_from_edge_3(env, b, "OOT_EN write at edge 3");
  }

  env.reset(3);
  {
    Burst b(env, stats);
    b.write(kOotThr, 0xFFFE2345);
    b.read(kOotThr, 0x02345);
    b.write(kOotFrac, 1023);
    b.read(kOotFrac, 1023);
    b.read(kOotEn, 0);
    run_from_edge_3(env, b, "OOT_THR write at edge 3");
  }

  env.reset();
  {
    Burst b(env, stats);
    b.write(kOotFrac, 0xFFFFFD55);
    b.read(kOotFrac, 0x155);
    b.read(kOotThr, 0);
    run_from_edge_3(env, b, "OOT_FRAC write at edge 3");
  }

  env.reset();
  {
    Burst b(env, stats);
    b.bad_read(kSnapVetoed);
    b.read_any(kErr);
    b.bad_write(kSnapVetoed, 1);
    b.read(kOotFrac, 0);
    run_from_edge_3(env, b, "SNAP_VETOED read at edge 3");
  }

  env.reset();
  {
    Burst b(env, stats);
    b.bad_write(kSnapVetoed, 0);
    b.read_any(kErr);
    b.read(kOotEn, 0);
    run_from_edge_3(env, b, "SNAP_VETOED write at edge 3");
  }

  // Reset falling between the setup and access edges of a write to each register
  for (uint32_t a : {uint32_t(kOotEn), uint32_t(kOotThr), uint32_t(kOotFrac)}) {
    env.apb_write(a, field_mask(a));
    auto cut = env.apb_post(true, a, 1, 0xF, 0);
    env.run_until([&] { return cut->setup != 0; }, 20, "setup phase");
    env.reset(2);
    Burst b(env, stats);
    b.read(a, 0);
    b.write(a, field_mask(a));
    b.read(a, field_mask(a));
    run_from_edge_3(env, b, "after reset in the access phase of a write to " + hex_of(a));
  }

  // Reset during a held write to OOT_THR, which must not land
  const int64_t swap = swap_after_sync(env, stats);
  auto held = env.apb_post(true, kOotThr, 0x15555, 0xF, 0);
  env.run(swap + OUT_LATENCY / 2 - env.cycle);
  env.check(held->setup == swap + 2 && !held->done, "write to OOT_THR held after the swap");
  env.reset(3);
  {
    Burst b(env, stats);
    b.read(kOotThr, 0);
    b.read(kStatus, 0);
    b.write(kOotThr, 0x0AAAA);
    b.read(kOotThr, 0x0AAAA);
    run_from_edge_3(env, b, "after reset in a held write to OOT_THR");
  }
  print_stats("oot_apb_after_reset", stats);
}

// The same crossings with the veto off and on. Every crossing takes leakage from the one
// before, the last of each orbit is empty as the abort gap is, and half the crossings carry a
// genuine delayed jet. The thresholds are set in tests.h from the leakage model alone.
void test_oot_veto_physics(Env& env) {
  constexpr uint32_t kOrbitLen = 64;
  constexpr int kOrbits = 20;  // per half
  constexpr double kMinVetoed = 0.90, kMinKept = 0.95;
  env.events.oot_probability = 1;
  env.events.delayed_fraction = 0.5;
  env.empty_crossing = [](uint32_t crossing) { return crossing == kOrbitLen - 1; };
  BankSettings settings = oot_settings();
  settings.oot_en = 0;
  const Bank bank = standard_bank(env, settings);
  const int distance = 2 * (int(settings.window) + 1) + 1;  // W

  // Half 0 records its events and half 1 sends them again, orbit for orbit
  int running = -1, starting = 0, orbit = 0;
  std::map<std::pair<int, uint32_t>, Event> recorded;
  struct Launch {
    int half, orbit;
    uint32_t crossing;
  };
  std::map<int64_t, Launch> launches;
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    if (crossing == 0) {
      ++orbit;
      if (running >= 0 && orbit >= kOrbits) running = -1;
      if (starting >= 0 && int(env.loaded[env.gen_bank].oot_en) == starting) {
        running = starting;
        starting = -1;
        orbit = 0;
      }
    }
    if (running < 0) return;
    if (running == 0)
      recorded[{orbit, crossing}] = ev;
    else
      ev = recorded.at({orbit, crossing});
    launches[env.cycle] = {running, orbit, crossing};
  };
  std::map<std::tuple<int, int, uint32_t>, std::array<Frame, kOutLanes>> frames;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    auto found = launches.find(expect.launch);
    if (found == launches.end()) return;
    const Launch& l = found->second;
    frames[{l.half, l.orbit, l.crossing}] = seen;
  };

  bring_up(env, kOrbitLen, bank);
  env.run_until([&] { return running == 0; }, 11 * 2 * kOrbitLen, "veto-off half");
  env.run_until([&] { return running < 0; }, 11 * (kOrbits + 1) * int64_t(kOrbitLen),
                "end of the veto-off half");
  starting = 1;
  retune_veto(env, settings.window, 1, settings.oot_thr, settings.oot_frac, kOrbitLen);
  env.run_until([&] { return running == 1; }, 11 * 2 * kOrbitLen, "veto-on half");
  env.run_until([&] { return running < 0; }, 11 * (kOrbits + 1) * int64_t(kOrbitLen),
                "end of the veto-on half");
  env.traffic(false);
  env.run(OUT_LATENCY + 40);

  // Jets late with the veto off: made by leakage when a leakage jet of the crossing lies within
  // one tower of the seed and no collision jet within W, and genuine when a delayed collision
  // jet lies within one tower and no jet of the crossing before within W
  auto chebyshev = [](int row, int col, const Event::JetTruth& j) {
    return std::max(std::abs(row - j.row), std::abs(col - j.col));
  };
  uint64_t pairs = 0, differ = 0, vetoed_off = 0, leak = 0, leak_vetoed = 0, genuine = 0,
           genuine_kept = 0, other_late = 0;
  std::vector<double> leak_ratio, genuine_ratio;
  std::vector<uint32_t> genuine_e_prev;
  for (const auto& [key, off] : frames) {
    const auto& [h, o, crossing] = key;
    if (h != 0) continue;
    auto on = frames.find({1, o, crossing});
    if (on == frames.end()) continue;
    ++pairs;
    const Event& ev = recorded.at({o, crossing});
    for (int rank = 0; rank < kMaxJets; ++rank) {
      const SeenJet a = seen_jet(off, rank), b = seen_jet(on->second, rank);
      if (!a.valid) continue;
      if (a.row != b.row || a.col != b.col || a.et != b.et || a.e_prev != b.e_prev ||
          a.time != b.time) {
        ++differ;
        continue;
      }
      vetoed_off += a.vetoed;
      if (!a.delayed) continue;
      bool near_leak = false, near_genuine = false, far_from_collision = true,
           far_from_previous = true;
      for (const Event::JetTruth& j : ev.jets) {
        const int d = chebyshev(a.row, a.col, j);
        if (j.leakage) {
          near_leak |= d <= 1;
        } else {
          near_genuine |= d <= 1 && j.delay > 0;
          far_from_collision &= d >= distance;
        }
      }
      for (const Event::JetTruth& j : ev.previous_jets)
        far_from_previous &= chebyshev(a.row, a.col, j) >= distance;
      const double ratio = a.et ? double(a.e_prev) / a.et : 0;
      if (near_leak && far_from_collision) {
        ++leak;
        leak_vetoed += b.vetoed;
        leak_ratio.push_back(ratio);
      } else if (near_genuine && far_from_previous) {
        ++genuine;
        genuine_kept += b.delayed;
        genuine_ratio.push_back(ratio);
        genuine_e_prev.push_back(a.e_prev);
      } else {
        ++other_late;
      }
    }
  }
  auto median = [](auto values) {
    if (values.empty()) return 0.0;
    std::sort(values.begin(), values.end());
    return double(values[values.size() / 2]);
  };
  const double vetoed_share = leak ? double(leak_vetoed) / leak : 0;
  const double kept_share = genuine ? double(genuine_kept) / genuine : 0;
  std::printf("oot_veto_physics: settings: OOT_THR %u, OOT_FRAC %u (E_prev >= %.2f ET), window "
              "%d, SEED_THR %u, pile-up %d, leakage of %.2f of every jet of the crossing before "
              "into every crossing, late by %d to %d LSB, %.0f %% of crossings with a genuine "
              "delayed jet, ORBIT_LEN %u with the last crossing empty, %d orbits per half\n",
              settings.oot_thr, settings.oot_frac, settings.oot_frac / 256.0, distance,
              settings.seed_thr, env.events.pileup, env.events.oot_fraction,
              env.events.oot_delay_min, env.events.oot_delay_max,
              100 * env.events.delayed_fraction, kOrbitLen, kOrbits);
  std::printf("oot_veto_physics: %llu crossings run twice, %llu jets differ between the halves, "
              "%llu other late jets\n",
              static_cast<unsigned long long>(pairs), static_cast<unsigned long long>(differ),
              static_cast<unsigned long long>(other_late));
  std::printf("oot_veto_physics: delayed jets made by leakage: %llu, vetoed %llu (%.1f %%, at "
              "least %.0f %% required), median E_prev / ET %.2f\n",
              static_cast<unsigned long long>(leak), static_cast<unsigned long long>(leak_vetoed),
              100 * vetoed_share, 100 * kMinVetoed, median(leak_ratio));
  std::printf("oot_veto_physics: genuine delayed jets at least W from the jets of the crossing "
              "before: %llu, kept %llu (%.1f %%, at least %.0f %% required), median E_prev %.0f, "
              "median E_prev / ET %.2f\n",
              static_cast<unsigned long long>(genuine),
              static_cast<unsigned long long>(genuine_kept), 100 * kept_share, 100 * kMinKept,
              median(genuine_e_prev), median(genuine_ratio));

  env.check(pairs >= uint64_t(kOrbits - 1) * kOrbitLen, "crossings of both halves paired");
  env.check(differ == 0, "the same jets in both halves");
  env.check(vetoed_off == 0, "no veto with OOT_EN clear");
  env.check(leak >= 200 && genuine >= 100, "enough jets of both kinds");
  env.check(vetoed_share >= kMinVetoed, "the veto removes the delayed jets made by leakage");
  env.check(kept_share >= kMinKept, "genuine delayed jets keep their flag");
}

// Narrow-jet and τ classifier

void set_shape(Bank& bank, uint32_t tau_core, uint32_t narrow_frac, uint32_t tau_et_min,
               uint32_t tau_iso) {
  bank.tau_core = tau_core;
  bank.narrow_frac = narrow_frac;
  bank.tau_et_min = tau_et_min;
  std::fill(bank.tau_iso.begin(), bank.tau_iso.end(), tau_iso);
}

// Directed shape tests: towers without pile-up subtraction, so that ET' is ET, and a uniform
// isolation table
Bank shape_bank(Env& env, uint32_t window, uint32_t tau_core, uint32_t narrow_frac,
                uint32_t tau_et_min, uint32_t tau_iso) {
  Bank bank = veto_bank(env, window, 0, 0, 0);
  set_shape(bank, tau_core, narrow_frac, tau_et_min, tau_iso);
  return bank;
}

void retune_shape(Env& env, uint32_t window, uint32_t tau_core, uint32_t narrow_frac,
                  uint32_t tau_et_min, uint32_t tau_iso, uint32_t orbit_len) {
  Bank next = env.loaded[env.model.active_bank()];
  next.window = window;
  set_shape(next, tau_core, narrow_frac, tau_et_min, tau_iso);
  retune(env, next, 11 * 2 * int64_t(orbit_len) + 40);
}

// A jet whose seed holds peak, with core_sum in its core (the seed included) and iso_sum in the
// rest of its window, laid over the towers in raster order, every one below the peak
bool shaped_jet(Event& ev, int row, int col, int core, int half, uint32_t peak,
                uint32_t core_sum, uint32_t iso_sum) {
  ev.et[row][col] = peak;
  uint32_t left_core = core_sum - peak, left_iso = iso_sum;
  for (int r = row - half; r <= row + half; ++r)
    for (int c = col - half; c <= col + half; ++c) {
      if (r == row && c == col) continue;
      const bool in_core = std::abs(r - row) <= core && std::abs(c - col) <= core;
      uint32_t& left = in_core ? left_core : left_iso;
      const uint32_t part = std::min(left, peak - 1);
      ev.et[r][c] = part;
      left -= part;
    }
  return left_core == 0 && left_iso == 0;
}

// The shape of a jet the test placed, from the rules, against what the frame carries
void check_shape(Env& env, const std::string& where, const SeenJet& j, const Shape& want) {
  env.check(j.narrow == want.narrow && j.tau == want.tau &&
                j.e_iso == std::min<uint32_t>(want.e_iso, 63),
            where + ": narrow " + std::to_string(j.narrow) + " tau " + std::to_string(j.tau) +
                " E_iso field " + std::to_string(j.e_iso) + ", expected narrow " +
                std::to_string(want.narrow) + " tau " + std::to_string(want.tau) + " E_iso " +
                std::to_string(want.e_iso) + " from E_core " + std::to_string(want.e_core));
}

void finish_shape_test(Env& env, const VetoCheck& check, const char* name) {
  finish_veto_test(env, check, name);
}

// Both rule boundaries and one past them, TAU_ET_MIN at the boundary and one below, NARROW_FRAC
// of 0 and 256, E_iso of 62 to 64 and far above, a plateau with a core of one tower, and
// TAU_CORE 3, on nine jets five towers apart (W = 5) in three of every four crossings
struct ShapeJet {
  uint32_t peak, core, iso;
};

struct ShapeRound {
  const char* what;
  uint32_t tau_core, narrow_frac, tau_et_min, tau_iso;
  std::vector<ShapeJet> jets;  // at the slots in order
  bool plateau;                // the last slot holds plateaus instead
};

void test_tau_rules(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  constexpr int kHalf = 2;
  const std::array<std::pair<int, int>, 9> slots = {
      {{5, 5}, {5, 11}, {5, 17}, {11, 5}, {11, 11}, {11, 17}, {17, 5}, {17, 11}, {17, 17}}};
  const std::vector<ShapeRound> rounds = {
      {"NARROW_FRAC 192, TAU_ET_MIN 300, TAU_ISO 100", 1, 192, 300, 100,
       {{200, 300, 100}, {200, 299, 101}, {200, 310, 100}, {200, 310, 101}, {200, 299, 50},
        {200, 300, 50}, {400, 700, 63}, {400, 700, 64}, {400, 700, 62}},
       false},
      {"NARROW_FRAC 0, TAU_ET_MIN 0, TAU_ISO 63", 1, 0, 0, 63,
       {{100, 100, 1000}, {400, 500, 62}, {400, 500, 63}, {400, 500, 64}, {1023, 1023, 0},
        {20, 20, 300}},
       false},
      {"NARROW_FRAC 256 at the reset TAU_ET_MIN", 1, 256, 32767, 0,
       {{400, 500, 0}, {400, 500, 1}, {600, 600, 0}, {300, 2000, 0}, {300, 2000, 1}}, false},
      {"TAU_CORE 0 with a plateau, NARROW_FRAC 85", 0, 85, 300, 1023,
       {{300, 300, 0}, {300, 300, 600}, {300, 300, 604}, {299, 299, 600}}, true},
      {"TAU_CORE 3 with W = 5, NARROW_FRAC 256, TAU_ET_MIN 1, TAU_ISO 0", 3, 256, 1, 0,
       {{500, 3000, 0}, {100, 1200, 0}, {1023, 25551, 0}}, false},
  };
  auto round_of = [&](const Bank& b) -> const ShapeRound* {
    for (const ShapeRound& r : rounds)
      if (b.tau_core == r.tau_core && b.narrow_frac == r.narrow_frac &&
          b.tau_et_min == r.tau_et_min)
        return &r;
    return nullptr;
  };
  VetoCheck check(env);
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    const Bank& b = env.loaded[env.gen_bank];
    const ShapeRound* round = round_of(b);
    if (round && crossing % 4 != 3) {
      const int core = core_half_of(b.tau_core, kHalf);
      for (size_t i = 0; i < round->jets.size(); ++i) {
        const ShapeJet& s = round->jets[i];
        const bool fits =
            shaped_jet(ev, slots[i].first, slots[i].second, core, kHalf, s.peak, s.core, s.iso);
        if (!fits) env.check(false, std::string(round->what) + ": jet " + std::to_string(i) +
                                        " does not fit its window");
      }
      if (round->plateau) {
        // Three equal towers in a row, and a square of four
        const auto [r, c] = slots[8];
        ev.et[r][c - 1] = ev.et[r][c] = ev.et[r][c + 1] = 300;
        const auto [r2, c2] = slots[7];
        ev.et[r2][c2] = ev.et[r2][c2 + 1] = ev.et[r2 + 1][c2] = ev.et[r2 + 1][c2 + 1] = 300;
      }
    }
    check.launch(ev, crossing);
  };
  std::map<std::string, int> checked;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (!check.frame(expect, seen)) return;
    const VetoRegs& regs = *check.regs(expect.launch);
    Bank b;
    b.tau_core = regs.tau_core;
    b.narrow_frac = regs.narrow_frac;
    b.tau_et_min = regs.tau_et_min;
    const ShapeRound* round = round_of(b);
    const std::string crossing = " crossing " + std::to_string(expect.crossing);
    int jets = 0;
    for (int rank = 0; rank < kMaxJets; ++rank) jets += seen_jet(seen, rank).valid;
    if (!round || expect.crossing % 4 == 3) {
      env.check(jets == 0 || round == nullptr, "no jet in an empty crossing" + crossing);
      return;
    }
    const int core = core_half_of(regs.tau_core, kHalf);
    int placed = 0;
    for (size_t i = 0; i < round->jets.size(); ++i) {
      const ShapeJet& s = round->jets[i];
      const auto [row, col] = slots[i];
      const uint32_t et = s.core + s.iso;
      const Shape want = shape_rule(s.core, et, regs.tau_iso[size_t(16 * row)], regs.narrow_frac,
                                    regs.tau_et_min);
      SeenJet j;
      const std::string where = std::string(round->what) + crossing + " jet at " + at(row, col);
      if (!find_jet(seen, row, col, j)) {
        env.check(false, where + ": not reported");
        continue;
      }
      ++placed;
      env.check(j.et == et, where + ": ET " + std::to_string(j.et) + ", expected " +
                                std::to_string(et));
      check_shape(env, where, j, want);
      ++checked[std::string(round->what) + (want.narrow ? " narrow" : " wide") +
                (want.tau ? " tau" : "")];
    }
    if (round->plateau) {
      // The seed is the plateau's first tower in raster order, and a core of one tower holds
      // one of its towers
      const auto [r, c] = slots[8];
      const auto [r2, c2] = slots[7];
      SeenJet j;
      const std::string where = std::string(round->what) + crossing;
      if (find_jet(seen, r, c - 1, j))
        check_shape(env, where + " row plateau", j,
                    shape_rule(300, 900, regs.tau_iso[size_t(16 * r)], regs.narrow_frac,
                               regs.tau_et_min));
      else
        env.check(false, where + ": row plateau not seeded at its first tower " + at(r, c - 1));
      if (find_jet(seen, r2, c2, j))
        check_shape(env, where + " square plateau", j,
                    shape_rule(300, 1200, regs.tau_iso[size_t(16 * r2)], regs.narrow_frac,
                               regs.tau_et_min));
      else
        env.check(false, where + ": square plateau not seeded at its first tower " + at(r2, c2));
      ++checked[std::string(round->what) + " plateaus"];
      placed += 2;
    }
    env.check(jets == placed, std::string(round->what) + crossing + ": " + std::to_string(jets) +
                                  " jets reported, " + std::to_string(placed) + " placed");
  };

  const ShapeRound& first = rounds[0];
  bring_up_directed(env, kOrbitLen,
                    shape_bank(env, 1, first.tau_core, first.narrow_frac, first.tau_et_min,
                               first.tau_iso));
  env.run(11 * 2 * kOrbitLen);
  for (size_t i = 1; i < rounds.size(); ++i) {
    const ShapeRound& r = rounds[i];
    retune_shape(env, 1, r.tau_core, r.narrow_frac, r.tau_et_min, r.tau_iso, kOrbitLen);
    env.run(11 * kOrbitLen + 20);
  }
  finish_shape_test(env, check, "tau_rules");
  for (const auto& [what, n] : checked) std::printf("tau_rules: %s: %d jets checked\n", what.c_str(), n);
  // Every kind of jet of every round
  const std::vector<std::string> kinds = {
      "NARROW_FRAC 192, TAU_ET_MIN 300, TAU_ISO 100 narrow tau",
      "NARROW_FRAC 192, TAU_ET_MIN 300, TAU_ISO 100 narrow",
      "NARROW_FRAC 192, TAU_ET_MIN 300, TAU_ISO 100 wide",
      "NARROW_FRAC 0, TAU_ET_MIN 0, TAU_ISO 63 narrow tau",
      "NARROW_FRAC 0, TAU_ET_MIN 0, TAU_ISO 63 narrow",
      "NARROW_FRAC 256 at the reset TAU_ET_MIN narrow",
      "NARROW_FRAC 256 at the reset TAU_ET_MIN wide",
      "TAU_CORE 0 with a plateau, NARROW_FRAC 85 narrow tau",
      "TAU_CORE 0 with a plateau, NARROW_FRAC 85 wide",
      "TAU_CORE 0 with a plateau, NARROW_FRAC 85 plateaus",
      "TAU_CORE 3 with W = 5, NARROW_FRAC 256, TAU_ET_MIN 1, TAU_ISO 0 narrow tau"};
  for (const std::string& kind : kinds)
    env.check(checked[kind] >= 8, kind + ": met in 8 crossings or more");
}

// A single tower of ET 1 with SEED_THR 0 and NARROW_FRAC 256 is a jet of ET 1 and E_iso 0,
// narrow, and τ with TAU_ET_MIN 1 and a table of 0. Every other rank, and every rank of the
// empty crossings between, is zero in all three words.
void test_tau_single_tower(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  VetoCheck check(env);
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    if (crossing % 2 == 0) ev.et[10][13] = 1;
    check.launch(ev, crossing);
  };
  int single = 0, empty = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (!check.frame(expect, seen)) return;
    const std::string where = "crossing " + std::to_string(expect.crossing);
    const bool one = expect.crossing % 2 == 0;
    const SeenSummary summary = seen_summary(seen);
    if (one) {
      const SeenJet j = seen_jet(seen, 0);
      env.check(j.valid && j.row == 10 && j.col == 13 && j.et == 1 && j.narrow && j.tau &&
                    j.e_iso == 0,
                where + ": rank 0 is the tower at 10,13 with ET 1, narrow and tau, E_iso 0, seen " +
                    at(j.row, j.col) + " ET " + std::to_string(j.et) + " narrow " +
                    std::to_string(j.narrow) + " tau " + std::to_string(j.tau) + " E_iso " +
                    std::to_string(j.e_iso));
      ++single;
    } else {
      ++empty;
    }
    env.check(summary.narrow == uint32_t(one) && summary.tau == uint32_t(one) &&
                  summary.narrow_delayed == 0,
              where + ": narrow and tau counts " + std::to_string(summary.narrow) + " and " +
                  std::to_string(summary.tau));
    for (int rank = one ? 1 : 0; rank < kMaxJets; ++rank)
      for (int word = 0; word < 3; ++word)
        env.check(seen[size_t(rank / 3)][size_t(1 + 3 * (rank % 3) + word)] == 0,
                  where + ": empty rank " + std::to_string(rank) + " word J" +
                      std::to_string(word) + " not zero");
  };
  Bank bank = shape_bank(env, 0, 1, 256, 1, 0);
  bank.seed_thr = 0;
  bring_up_directed(env, kOrbitLen, bank);
  env.run(11 * 2 * kOrbitLen);
  finish_shape_test(env, check, "tau_single_tower");
  std::printf("tau_single_tower: %d crossings with the single tower, %d empty\n", single, empty);
  env.check(single >= 20 && empty >= 20, "both kinds of crossing checked");
}

// Generator traffic with τ-like objects on registers written everywhere except the three shape
// registers, and on every LUT but TAU_ISO. With TAU_ET_MIN at its reset value no jet may be τ,
// whatever the unloaded table holds, and with NARROW_FRAC at 0 every jet is narrow.
void test_tau_reset_value(Env& env) {
  env.events.tau_rate = 1.5;
  env.events.tau_delayed_fraction = 0.3;
  VetoCheck check(env);
  env.edit_event = [&](Event& ev, uint32_t crossing) { check.launch(ev, crossing); };
  uint64_t jets = 0, narrow = 0, tau = 0, counted_tau = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (!check.frame(expect, seen)) return;
    for (int rank = 0; rank < kMaxJets; ++rank) {
      const SeenJet j = seen_jet(seen, rank);
      jets += j.valid;
      narrow += j.valid && j.narrow;
      tau += j.tau;
    }
    counted_tau += seen_summary(seen).tau;
  };

  env.reset();
  env.run(2);
  env.check(env.apb_read(kTauCore, 0) == 1 && env.apb_read(kNarrowFrac, 0) == 0 &&
                env.apb_read(kTauEtMin, 0) == 32767,
            "TAU_CORE 1, NARROW_FRAC 0 and TAU_ET_MIN 32767 after reset");
  env.apb_write(kOrbitLen, 64);
  const Bank bank = standard_bank(env);
  std::vector<uint32_t> addresses;
  for (uint32_t a : bank_registers())
    if (a != kTauCore && a != kNarrowFrac && a != kTauEtMin) addresses.push_back(a);
  for (uint32_t a : lut_entries(true))
    if (a < kTauIso || a >= kTauIso + 4 * kTauIsoEntries) addresses.push_back(a);
  env.load(bank, addresses);
  env.traffic(true);
  env.bc0_at(env.cycle + 7);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
  env.run(11 * 400);
  finish_shape_test(env, check, "tau_reset_value");
  std::printf("tau_reset_value: %llu jets, %llu narrow, %llu tau, %llu counted tau\n",
              static_cast<unsigned long long>(jets), static_cast<unsigned long long>(narrow),
              static_cast<unsigned long long>(tau), static_cast<unsigned long long>(counted_tau));
  env.check(jets >= 300, "jets reported");
  env.check(narrow == jets && tau == 0 && counted_tau == 0,
            "every jet narrow and none tau at the reset values");
}

// Every TAU_CORE against every window size, on four jets whose seeds lie on the four edges of
// the core region, so that their cores reach into the halo. Each jet falls off ring by ring to
// distance 4. Lane 1, which holds halo towers of the upper jet's core, fails its CRC in
// crossing 2 of every orbit, so that it is masked in crossings 2 to 18 (RECOVER_COUNT 16).
constexpr uint32_t kRings[5] = {500, 40, 20, 10, 5};

void ring_jet(Event& ev, int row, int col) {
  for (int r = std::max(0, row - 4); r <= std::min(kRows - 1, row + 4); ++r)
    for (int c = std::max(0, col - 4); c <= std::min(kCols - 1, col + 4); ++c)
      ev.et[r][c] = kRings[std::max(std::abs(r - row), std::abs(c - col))];
}

void test_tau_core_window(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  constexpr int kMaskedLane = 1;
  const std::array<std::pair<int, int>, 4> seeds = {{{4, 8}, {19, 15}, {13, 4}, {10, 19}}};
  VetoCheck check(env);
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    for (const auto& [row, col] : seeds) ring_jet(ev, row, col);
    check.launch(ev, crossing);
  };
  env.edit_frame = [&](LaneFrame& f) {
    if (f.crossing == 2 && f.lane == kMaskedLane) f.words[0] ^= 1u << 24;
  };
  std::map<std::pair<uint32_t, uint32_t>, int> combos;  // by WINDOW and TAU_CORE
  int masked_checked = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (!check.frame(expect, seen)) return;
    const VetoRegs& regs = *check.regs(expect.launch);
    const int half = int(regs.window) + 1, core = core_half_of(regs.tau_core, half);
    LaneMask skip{};
    skip[kMaskedLane] = expect.crossing >= 2 && expect.crossing <= 18;
    const std::string where = "WINDOW " + std::to_string(regs.window) + " TAU_CORE " +
                              std::to_string(regs.tau_core) + " crossing " +
                              std::to_string(expect.crossing);
    env.check(expect.masked[kMaskedLane] == skip[kMaskedLane],
              where + ": lane 1 masked exactly in crossings 2 to 18");
    bool cut = false;
    for (const auto& [row, col] : seeds) {
      uint32_t et = 0, e_core = 0;
      for (int r = std::max(0, row - half); r <= std::min(kRows - 1, row + half); ++r)
        for (int c = std::max(0, col - half); c <= std::min(kCols - 1, col + half); ++c) {
          if (skip[lane_of(r, c)]) continue;
          const int d = std::max(std::abs(r - row), std::abs(c - col));
          et += kRings[d];
          if (d <= core) e_core += kRings[d];
          cut |= d <= core && lane_of(r, c) == kMaskedLane;
        }
      SeenJet j;
      if (!find_jet(seen, row, col, j)) {
        env.check(false, where + ": no jet at " + at(row, col));
        continue;
      }
      env.check(j.et == et, where + " jet at " + at(row, col) + ": ET " + std::to_string(j.et) +
                                ", expected " + std::to_string(et));
      check_shape(env, where + " jet at " + at(row, col), j,
                  shape_rule(e_core, et, regs.tau_iso[size_t(16 * row + j.bin)],
                             regs.narrow_frac, regs.tau_et_min));
    }
    ++combos[{regs.window, regs.tau_core}];
    masked_checked += cut;
  };

  bring_up_directed(env, kOrbitLen, shape_bank(env, 0, 0, 200, 0, 150));
  env.run(11 * kOrbitLen);
  for (uint32_t window = 0; window < 4; ++window)
    for (uint32_t tau_core = 0; tau_core < 4; ++tau_core) {
      if (window == 0 && tau_core == 0) continue;
      retune_shape(env, window, tau_core, 200, 0, 150, kOrbitLen);
      env.run(11 * kOrbitLen);
    }
  finish_shape_test(env, check, "tau_core_window");
  for (const auto& [key, n] : combos)
    std::printf("tau_core_window: WINDOW %u TAU_CORE %u: %d crossings\n", key.first, key.second,
                n);
  std::printf("tau_core_window: %d crossings with a masked lane inside the upper jet's core\n",
              masked_checked);
  env.check(combos.size() == 16, "every TAU_CORE against every window");
  for (const auto& [key, n] : combos) env.check(n >= 16, "a whole orbit of every combination");
  env.check(masked_checked >= 40, "a masked lane inside a core");
}

// A narrow jet that is vetoed is counted as narrow but not as narrow and delayed. A delayed
// single tower at 10,10 comes on odd crossings, and the even crossing before puts 150 in its
// window (vetoed at OOT_THR 100) or nothing (kept), in turn.
void test_tau_veto(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  VetoCheck check(env);
  auto vetoing = [](uint32_t even) { return (even / 2) % 2 == 0; };
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    const Bank& b = env.loaded[env.gen_bank];
    if (crossing % 2)
      delayed_tower(ev, b, 10, 10, 400);
    else if (vetoing(crossing))
      spread_sum(ev, 10, 10, 1, 150);
    check.launch(ev, crossing);
  };
  std::array<int, 2> seen_kind{};  // kept, vetoed
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (!check.frame(expect, seen) || expect.crossing % 2 == 0) return;
    const bool vetoed = vetoing(expect.crossing - 1);
    const std::string where = "crossing " + std::to_string(expect.crossing);
    SeenJet j;
    if (!find_jet(seen, 10, 10, j)) {
      env.check(false, where + ": no jet at 10,10");
      return;
    }
    const SeenSummary summary = seen_summary(seen);
    env.check(j.narrow && j.vetoed == vetoed && j.delayed == !vetoed,
              where + ": narrow " + std::to_string(j.narrow) + " vetoed " +
                  std::to_string(j.vetoed) + " delayed " + std::to_string(j.delayed) +
                  ", expected narrow and " + (vetoed ? "vetoed" : "delayed"));
    env.check(summary.narrow == 1 && summary.narrow_delayed == uint32_t(!vetoed),
              where + ": narrow count " + std::to_string(summary.narrow) +
                  " and narrow-and-delayed count " + std::to_string(summary.narrow_delayed));
    ++seen_kind[vetoed];
  };
  Bank bank = veto_bank(env, 0, 1, 100, 0);
  set_shape(bank, 1, 256, 32767, 0);
  bring_up_directed(env, kOrbitLen, bank);
  env.run(11 * 3 * kOrbitLen);
  finish_shape_test(env, check, "tau_veto");
  std::printf("tau_veto: %d narrow delayed jets kept, %d vetoed\n", seen_kind[0], seen_kind[1]);
  env.check(seen_kind[0] >= 16 && seen_kind[1] >= 16, "narrow jets kept and vetoed");
}

// Generator traffic with τ-like objects and broad jets, a fifth of them delayed, at the physics
// settings of tests.h
void tau_traffic(EventSettings& events) {
  events.tau_rate = 1.0;
  events.broad_rate = 1.0;
  events.tau_et_min = events.broad_et_min = int(kTauPhysicsEtLow);
  events.tau_et_max = events.broad_et_max = int(kTauPhysicsEtHigh);
  events.tau_delayed_fraction = 0.3;
  events.broad_delayed_fraction = 0.2;
}

BankSettings tau_settings() {
  BankSettings s;
  s.window = kTauPhysicsWindow;
  s.tau_core = kTauPhysicsCore;
  s.narrow_frac = kTauPhysicsNarrowFrac;
  s.tau_et_min = kTauPhysicsCoreMin;
  for (int bin = 0; bin < 16; ++bin) s.tau_iso[size_t(bin)] = tau_physics_iso(bin);
  s.tau_iso_ring_step = 0;
  return s;
}

// τ-like objects and broad jets of the same ET range with pile-up, at W = 9 and C = 3. Objects
// count when their seed lies at least W from every other generated object and a reported jet
// is seeded within one tower of it.
void test_tau_physics(Env& env, int crossings, const char* name) {
  constexpr uint32_t kOrbitLen = 100;
  constexpr double kMinTau = 0.90, kMaxBroad = 0.10, kMinDelayed = 0.90;
  tau_traffic(env.events);
  env.events.prompt_jets = 0;
  env.events.delayed_fraction = 0;
  env.events.delay_min = kTauPhysicsDelayMin;
  env.events.delay_max = kTauPhysicsDelayMax;
  BankSettings settings = tau_settings();
  settings.seed_thr = kTauPhysicsSeedThr;
  settings.thr_delayed = kTauPhysicsThrDelayed;
  const int distance = 2 * int(settings.window) + 3;  // W
  VetoCheck check(env);
  std::map<int64_t, std::vector<Event::JetTruth>> truth;
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    check.launch(ev, crossing);
    truth[env.cycle] = ev.jets;
  };
  uint64_t taus = 0, taus_flagged = 0, broads = 0, broads_flagged = 0, delayed = 0,
           delayed_counted = 0, unreported = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    check.frame(expect, seen);
    auto found = truth.find(expect.launch);
    if (found == truth.end()) return;
    const std::vector<Event::JetTruth>& jets = found->second;
    for (size_t i = 0; i < jets.size(); ++i) {
      const Event::JetTruth& o = jets[i];
      if (o.kind == Event::Kind::kJet) continue;
      if (o.et < kTauPhysicsEtLow || o.et > kTauPhysicsEtHigh) continue;
      bool isolated = true;
      for (size_t k = 0; k < jets.size(); ++k)
        isolated &= k == i || std::max(std::abs(jets[k].row - o.row),
                                       std::abs(jets[k].col - o.col)) >= distance;
      if (!isolated) continue;
      SeenJet j{};
      bool reported = false;
      for (int rank = 0; rank < kMaxJets && !reported; ++rank) {
        j = seen_jet(seen, rank);
        reported = j.valid && std::abs(j.row - o.row) <= 1 && std::abs(j.col - o.col) <= 1;
      }
      if (!reported) {
        ++unreported;
        continue;
      }
      if (o.kind == Event::Kind::kTau) {
        ++taus;
        taus_flagged += j.tau;
        if (o.delayed) {
          ++delayed;
          delayed_counted += j.narrow && j.delayed;
        }
      } else {
        ++broads;
        broads_flagged += j.tau;
      }
    }
    truth.erase(truth.begin(), found);
  };

  bring_up(env, kOrbitLen, standard_bank(env, settings));
  env.run(11 * int64_t(crossings));
  finish_shape_test(env, check, name);
  const double tau_rate = taus ? double(taus_flagged) / taus : 0;
  const double broad_rate = broads ? double(broads_flagged) / broads : 0;
  const double delayed_rate = delayed ? double(delayed_counted) / delayed : 0;
  std::printf("%s: settings: WINDOW %u (W = %d), TAU_CORE %u (C = %d), NARROW_FRAC %u (E_core >= "
              "%.2f ET), TAU_ET_MIN %u, TAU_ISO by ET bin",
              name, settings.window, distance, settings.tau_core, 2 * int(settings.tau_core) + 1,
              settings.narrow_frac, settings.narrow_frac / 256.0, settings.tau_et_min);
  for (int bin = 0; bin < 16; ++bin) std::printf(" %u", tau_physics_iso(bin));
  std::printf(", SEED_THR %u, THR_DELAYED %d less 10 per bin, objects of ET %u to %u, pile-up "
              "%d, %.1f tau-like and %.1f broad objects per crossing, %.0f %% of the tau-like "
              "delayed by %d to %d time LSB, %d crossings\n",
              settings.seed_thr, settings.thr_delayed, kTauPhysicsEtLow, kTauPhysicsEtHigh,
              env.events.pileup, env.events.tau_rate, env.events.broad_rate,
              100 * env.events.tau_delayed_fraction, env.events.delay_min, env.events.delay_max,
              crossings);
  std::printf("%s: isolated tau-like objects reported: %llu, flagged tau %llu (%.1f %%, at least "
              "%.0f %% required)\n",
              name, static_cast<unsigned long long>(taus),
              static_cast<unsigned long long>(taus_flagged), 100 * tau_rate, 100 * kMinTau);
  std::printf("%s: isolated broad jets reported: %llu, flagged tau %llu (%.1f %%, at most %.0f %% "
              "allowed)\n",
              name, static_cast<unsigned long long>(broads),
              static_cast<unsigned long long>(broads_flagged), 100 * broad_rate, 100 * kMaxBroad);
  std::printf("%s: isolated delayed tau-like objects reported: %llu, counted narrow and delayed "
              "%llu (%.1f %%, at least %.0f %% required); %llu isolated objects not reported\n",
              name, static_cast<unsigned long long>(delayed),
              static_cast<unsigned long long>(delayed_counted), 100 * delayed_rate,
              100 * kMinDelayed, static_cast<unsigned long long>(unreported));
  env.check(taus >= 200 && broads >= 200 && delayed >= 50, "enough isolated objects of each kind");
  env.check(tau_rate >= kMinTau, "tau-like objects flagged tau");
  env.check(broad_rate <= kMaxBroad, "broad jets seldom flagged tau");
  env.check(delayed_rate >= kMinDelayed, "delayed tau-like objects counted narrow and delayed");
}

// Capture of an orbit with τ-like objects and its playback while the live lanes carry other
// crossings. The played orbit must give every output word of the captured one.
void test_tau_playback(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  static_assert(kOrbitLen == SPY_DEPTH, "one orbit fills the spy");
  env.skew.fill(0);
  env.lanes.quiet_idle = true;
  tau_traffic(env.events);
  VetoCheck check(env);
  int orbit = -1, capture_orbit = -1, play_orbit = -1;
  bool arm = false, play = false;
  std::map<std::pair<int, uint32_t>, int64_t> launch_of;
  std::map<int64_t, std::array<Frame, kOutLanes>> frames;
  env.edit_event = [&](Event& ev, uint32_t crossing) { check.launch(ev, crossing); };
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    if (crossing == 0) {
      ++orbit;
      play_orbit = play ? orbit : -1;
      if (arm) capture_orbit = orbit;
      arm = play = false;
    }
    launch_of[{orbit, crossing}] = launch;
    if (play_orbit == orbit) check.replay(launch, launch_of[{capture_orbit, crossing}]);
  };
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    check.frame(expect, seen);
    frames[expect.launch] = seen;
  };

  bring_up(env, kOrbitLen, standard_bank(env, tau_settings()));
  env.run(11 * kOrbitLen);
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 1);
  arm = true;
  env.run_until([&] { return capture_orbit >= 0; }, 11 * 2 * kOrbitLen, "capture start");
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 11 * 3 * kOrbitLen, "capture done");
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 2);
  play = true;
  env.run_until([&] { return play_orbit >= 0; }, 11 * 2 * kOrbitLen, "playback start");
  const int played = play_orbit;
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 11 * 3 * kOrbitLen, "playback done");
  env.run(OUT_LATENCY + 40);
  write_at(env, kSpyCtrl, 0, 1);
  env.run(11 * 40);
  finish_shape_test(env, check, "tau_playback");

  int compared = 0, differ = 0;
  uint32_t tau = 0, narrow_delayed = 0;
  for (uint32_t n = 0; n < kOrbitLen; ++n) {
    auto a = frames.find(launch_of[{capture_orbit, n}]), b = frames.find(launch_of[{played, n}]);
    if (a == frames.end() || b == frames.end()) {
      env.check(false, "frames of crossing " + std::to_string(n) + " in both orbits");
      continue;
    }
    ++compared;
    for (int k = 0; k < kOutLanes; ++k)
      for (int i = 0; i < kWords; ++i) differ += a->second[k][i] != b->second[k][i];
    tau += seen_summary(a->second).tau;
    narrow_delayed += seen_summary(a->second).narrow_delayed;
  }
  std::printf("tau_playback: capture in orbit %d, playback in orbit %d: %d crossings compared, %d "
              "words differ; the capture has %u tau jets and %u narrow delayed jets\n",
              capture_orbit, played, compared, differ, tau, narrow_delayed);
  env.check(compared == int(kOrbitLen) && differ == 0, "the playback gives the capture's output");
  env.check(tau >= 10 && narrow_delayed >= 2, "tau and narrow delayed jets in the captured orbit");
}

// SNAP_NARROW, SNAP_TAU and SNAP_NARROWDLY against the jets of the orbit's frames, held over two
// orbit boundaries, released, taken again, and SNAP_TAU 0 for an orbit on a bank whose
// TAU_ET_MIN is back at 32,767
void test_tau_snapshot(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  constexpr int64_t kOrbitCycles = 11 * kOrbitLen;
  tau_traffic(env.events);
  VetoCheck check(env);
  int orbit = -1;
  std::map<int64_t, int> orbit_of;
  std::map<int, std::array<uint32_t, 3>> in_orbit;
  env.edit_event = [&](Event& ev, uint32_t crossing) { check.launch(ev, crossing); };
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    if (crossing == 0) ++orbit;
    orbit_of[launch] = orbit;
  };
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    check.frame(expect, seen);
    const SeenSummary summary = seen_summary(seen);
    auto& counts = in_orbit[orbit_of[expect.launch]];
    counts[0] += summary.narrow;
    counts[1] += summary.tau;
    counts[2] += summary.narrow_delayed;
  };
  struct Snapshot {
    uint32_t orbit;
    std::array<uint32_t, 3> counts;
  };
  auto take = [&](const std::string& what) {
    env.apb_write(kMonCtrl, 1);
    env.run_until([&] { return (env.apb_read(kStatus) >> 6 & 1) != 0; },
                  2 * kOrbitCycles + OUT_LATENCY + 40, what + " snapshot held");
    env.run(20);
    Snapshot s{env.apb_read(kSnapOrbit, 0),
               {env.apb_read(kSnapNarrow, 0), env.apb_read(kSnapTau, 0),
                env.apb_read(kSnapNarrowDelayed, 0)}};
    const auto& frames = in_orbit[int(s.orbit)];
    std::printf("tau_snapshot: %s: orbit %u, SNAP_NARROW %u (frames %u), SNAP_TAU %u (frames %u), "
                "SNAP_NARROWDLY %u (frames %u)\n",
                what.c_str(), s.orbit, s.counts[0], frames[0], s.counts[1], frames[1],
                s.counts[2], frames[2]);
    env.check(s.counts == frames, what + ": the snapshot counts are the orbit's");
    return s;
  };

  bring_up(env, kOrbitLen, standard_bank(env, tau_settings()));
  env.apb_read(kSnapTau, 1);
  env.run(2 * kOrbitCycles);
  const Snapshot first = take("first");
  env.check(first.counts[0] > 0 && first.counts[1] > 0 && first.counts[2] > 0,
            "narrow, tau and narrow delayed jets in the first snapshot");

  env.run(2 * kOrbitCycles + 50);
  env.check(env.apb_read(kSnapNarrow, 0) == first.counts[0] &&
                env.apb_read(kSnapTau, 0) == first.counts[1] &&
                env.apb_read(kSnapNarrowDelayed, 0) == first.counts[2] &&
                env.apb_read(kSnapOrbit, 0) == first.orbit,
            "the three counts unchanged while held");
  env.check(env.apb_read(kSnapSkipped, 0) >= 2, "SNAP_SKIPPED counts the boundaries passed");

  env.apb_write(kMonCtrl, 2);
  env.apb_read(kSnapNarrowDelayed, 1);
  const Snapshot second = take("second");
  env.check(second.orbit > first.orbit + 2, "the second snapshot is of a later orbit");
  env.apb_write(kMonCtrl, 2);

  Bank next = env.loaded[env.model.active_bank()];
  next.tau_et_min = 32767;
  retune(env, next, 11 * 2 * kOrbitLen + 40);
  const Snapshot off = take("TAU_ET_MIN 32767");
  env.check(off.counts[1] == 0 && off.counts[0] > 0, "no tau jet with TAU_ET_MIN at 32,767");
  env.apb_write(kMonCtrl, 2);
  finish_shape_test(env, check, "tau_snapshot");
}

// Six commits under generator traffic, each with a new TAU_CORE, NARROW_FRAC and TAU_ET_MIN and
// a whole new TAU_ISO table, written into the shadow bank while crossings run and read back
// entry by entry before the commit, so that both banks take three whole tables. After each swap
// a TAU_ISO write and a TAU_CORE write wait for the old bank's crossings. NARROW_FRAC above 256
// ends with PSLVERR.
void test_tau_retune(Env& env) {
  constexpr uint32_t kOrbitLen = 48;
  tau_traffic(env.events);
  VetoCheck check(env);
  env.edit_event = [&](Event& ev, uint32_t crossing) { check.launch(ev, crossing); };
  std::map<uint32_t, uint64_t> tau_by_min;  // tau jets by TAU_ET_MIN of their bank
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (check.frame(expect, seen)) tau_by_min[check.regs(expect.launch)->tau_et_min] += seen_summary(seen).tau;
  };
  struct Step {
    uint32_t tau_core, narrow_frac, tau_et_min;
    int table;  // 0 random, 1 all at the field's top, 2 all 0
  };
  // NARROW_FRAC 256 needs E_iso 0, which pile-up in a window of 9 x 9 never leaves, so the step
  // that lets every core through (TAU_ET_MIN 0) takes NARROW_FRAC 0 to show τ jets
  const Step steps[] = {{1, 0, 0, 0},       {3, 0, 32767, 1}, {2, 192, 40, 0},
                        {1, 128, 25575, 1}, {0, 256, 60, 2},  {3, 100, 1, 0}};
  Rng local(env.rng.bits());
  bring_up(env, kOrbitLen, standard_bank(env, tau_settings()));
  for (const Step& st : steps) {
    Bank b = env.loaded[env.model.active_bank()];
    b.tau_core = st.tau_core;
    b.narrow_frac = st.narrow_frac;
    b.tau_et_min = st.tau_et_min;
    for (uint32_t& entry : b.tau_iso)
      entry = st.table == 1 ? 0x1FFFF : st.table == 2 ? 0 : local.bits() % 160;
    env.load_changes(b);
    std::vector<std::shared_ptr<ApbTxn>> reads;
    for (int i = 0; i < kTauIsoEntries; ++i)
      reads.push_back(env.apb_post(false, kTauIso + 4 * uint32_t(i), 0, 0xF, 0));
    env.apb_wait();
    int wrong = 0;
    for (int i = 0; i < kTauIsoEntries; ++i)
      wrong += reads[size_t(i)]->slverr || reads[size_t(i)]->rdata != b.tau_iso[size_t(i)];
    env.check(wrong == 0, std::to_string(wrong) + " TAU_ISO entries of the shadow bank read back wrong");
    env.check(env.apb_read(kTauCore, 0) == st.tau_core &&
                  env.apb_read(kNarrowFrac, 0) == st.narrow_frac &&
                  env.apb_read(kTauEtMin, 0) == st.tau_et_min,
              "shadow TAU_CORE, NARROW_FRAC and TAU_ET_MIN read back");
    env.apb_write(kNarrowFrac, 257 + (local.bits() % 255), 1);
    env.apb_write(kNarrowFrac, 0xFFFFFFFF, 1);
    env.check(env.apb_read(kNarrowFrac, 0) == st.narrow_frac, "NARROW_FRAC kept after PSLVERR");
    env.apb_write(kCtrl, 1);
    const int before = env.model.active_bank();
    env.run_until([&] { return env.model.active_bank() != before; }, 11 * 60, "swap");

    // The old bank takes the new values once its crossings have drained
    const uint32_t entry = local.bits() % kTauIsoEntries;
    auto held_lut = env.apb_post(true, kTauIso + 4 * entry, b.tau_iso[entry], 0xF, 0);
    auto held_core = env.apb_post(true, kTauCore, st.tau_core, 0xF, 0);
    env.run_until([&] { return held_lut->done && held_core->done; }, OUT_LATENCY + 200,
                  "held writes");
    env.check(held_lut->end >= env.model.hold_until() - 2 && held_core->end >= env.model.hold_until() - 2,
              "TAU_ISO and TAU_CORE writes held until the old bank drains");
    Bank& old = env.loaded[env.model.active_bank() ^ 1];
    old.tau_iso[entry] = b.tau_iso[entry];
    old.tau_core = st.tau_core;
    env.run(11 * kOrbitLen);
  }
  finish_shape_test(env, check, "tau_retune");
  for (const auto& [min, n] : tau_by_min)
    std::printf("tau_retune: %llu tau jets on the bank with TAU_ET_MIN %u\n",
                static_cast<unsigned long long>(n), min);
  env.check(tau_by_min[32767] == 0 && tau_by_min[25575] == 0 && tau_by_min[0] > 0 &&
                tau_by_min[40] > 0,
            "tau jets only where TAU_ET_MIN lets them");
}

// TAU_CORE and the window changed at the same orbit boundary as a CRC error on lane 4 in the
// last and first crossings, four times, under generator traffic. A ring jet at 4,17, whose core
// reaches the halo towers of lane 4, comes in the last two and first two crossings of every
// orbit. On the first and last crossings lane 4 is masked, and its towers count in neither
// E_core nor the jet ET.
void test_tau_boundary_change(Env& env) {
  constexpr uint32_t kOrbitLen = 40;
  constexpr int kRow = 4, kCol = 17, kLane = 4;
  tau_traffic(env.events);
  VetoCheck check(env);
  env.edit_frame = [&](LaneFrame& f) {
    if ((f.crossing == kOrbitLen - 1 || f.crossing == 0) && f.lane == kLane) f.words[0] ^= 1u << 24;
  };
  std::map<int64_t, TowerMap> towers;
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    if (crossing + 2 >= kOrbitLen || crossing <= 1) {
      for (int r = 0; r <= kRow + 4; ++r)
        for (int c = kCol - 4; c <= std::min(kCols - 1, kCol + 4); ++c) ev.et[r][c] = 0;
      ring_jet(ev, kRow, kCol);
      towers[env.cycle] = ev.et;
    }
    check.launch(ev, crossing);
  };
  std::map<int64_t, int> bank_at;
  std::map<int64_t, int64_t> boundaries;
  env.on_launch = [&](int64_t launch, uint32_t) {
    if (!bank_at.empty() && bank_at.rbegin()->second != env.gen_bank)
      boundaries[launch] = bank_at.rbegin()->first;
    bank_at[launch] = env.gen_bank;
  };
  int first_checked = 0, last_checked = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (!check.frame(expect, seen)) return;
    const VetoRegs& regs = *check.regs(expect.launch);
    const bool first = boundaries.count(expect.launch) > 0;
    bool last = false;
    for (const auto& [after, before] : boundaries) last = last || before == expect.launch;
    if (!first && !last) return;
    const std::string where = std::string(first ? "first" : "last") + " crossing of bank " +
                              std::to_string(bank_at[expect.launch]);
    env.check((seen[0][0] >> 16 & 1) == uint32_t(bank_at[expect.launch]), where + ": bank bit");
    env.check(expect.physics.half == int(regs.window) + 1, where + ": window of its own bank");
    env.check(seen[0][0] >> 23 & 1, where + ": lane error flagged");
    auto map = towers.find(expect.launch);
    if (map == towers.end()) {
      env.check(false, where + ": ring jet not placed");
      return;
    }
    LaneMask masked{};
    masked[kLane] = true;
    const TowerMap corrected = corrected_map(map->second, masked, regs);
    const int half = int(regs.window) + 1, core = core_half_of(regs.tau_core, half);
    const uint32_t et = window_sum(corrected, kRow, kCol, half, masked);
    const uint32_t e_core = window_sum(corrected, kRow, kCol, core, masked);
    SeenJet j;
    if (!find_jet(seen, kRow, kCol, j)) {
      env.check(false, where + ": no jet at " + at(kRow, kCol));
      return;
    }
    env.check(j.et == et, where + ": ET " + std::to_string(j.et) + ", expected " +
                              std::to_string(et) + " without lane 4");
    check_shape(env, where + " jet at " + at(kRow, kCol), j,
                shape_rule(e_core, et, regs.tau_iso[size_t(16 * kRow + j.bin)], regs.narrow_frac,
                           regs.tau_et_min));
    ++(first ? first_checked : last_checked);
  };

  BankSettings s = tau_settings();
  s.window = 1;
  bring_up(env, kOrbitLen, standard_bank(env, s));
  struct Round {
    uint32_t window, tau_core;
  };
  const Round rounds[] = {{3, 0}, {0, 2}, {2, 3}, {1, 1}};
  for (const Round& round : rounds) {
    env.wait_launch(5);
    Bank next = env.loaded[env.model.active_bank()];
    next.window = round.window;
    next.tau_core = round.tau_core;
    retune(env, next, 11 * 2 * kOrbitLen + 40);
    env.run(11 * 20);
  }
  finish_shape_test(env, check, "tau_boundary_change");
  std::printf("tau_boundary_change: %zu swaps, %d last and %d first crossings checked\n",
              boundaries.size(), last_checked, first_checked);
  env.check(boundaries.size() == 4 && first_checked == 4 && last_checked == 4,
            "every boundary seen from both sides");
}

// Reset under traffic with the shape flags on, and accesses to the shape registers and the
// TAU_ISO table from edge 3 after it. The bank is loaded again before bc0_i. After a second
// reset the block runs from the reset values: every jet narrow, none tau.
void test_tau_reset_traffic(Env& env) {
  tau_traffic(env.events);
  const Bank bank = standard_bank(env, tau_settings());
  VetoCheck check(env);
  int phase = 0;
  std::map<int64_t, int> phase_of;
  std::array<uint64_t, 3> frames{}, tau{}, jets{}, narrow{};
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    check.launch(ev, crossing);
    phase_of[env.cycle] = phase;
  };
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    check.frame(expect, seen);
    const int p = phase_of[expect.launch];
    ++frames[size_t(p)];
    tau[size_t(p)] += seen_summary(seen).tau;
    narrow[size_t(p)] += seen_summary(seen).narrow;
    for (int rank = 0; rank < kMaxJets; ++rank) jets[size_t(p)] += seen_jet(seen, rank).valid;
  };
  BurstStats stats;

  bring_up(env, 300, bank);
  env.run(11 * 90 + env.rng.uniform(0, 10));
  env.reset(4);
  {
    const uint32_t entry = 16 * 9 + 3;
    Burst b(env, stats);
    b.write(kTauIso + 4 * entry, bank.tau_iso[entry]);
    b.read(kTauIso + 4 * entry, bank.tau_iso[entry]);
    b.read(kTauCore, 1);
    b.read(kNarrowFrac, 0);
    b.read(kTauEtMin, 32767);
    b.bad_read(kSnapTau);
    b.bad_write(kNarrowFrac, 257);
    b.read(kNarrowFrac, 0);
    run_from_edge_3(env, b, "TAU_ISO write at edge 3 after a reset under traffic");
  }
  env.apb_write(kOrbitLen, 300);
  env.load_bank(bank, true, false);
  phase = 1;
  env.bc0_at(env.cycle + 5);
  env.run(11 * 90 + env.rng.uniform(0, 10));
  env.reset(4);
  {
    Burst b(env, stats);
    b.read(kTauEtMin, 32767);
    b.write(kTauEtMin, 0xFFFF8000 | 32767);
    b.read(kTauEtMin, 32767);
    b.read(kTauCore, 1);
    run_from_edge_3(env, b, "TAU_ET_MIN read at edge 3 after a second reset");
  }
  phase = 2;
  env.bc0_at(env.cycle + 3);
  env.run(11 * 60);
  finish_shape_test(env, check, "tau_reset_traffic");
  for (int p = 0; p < 3; ++p)
    std::printf("tau_reset_traffic: phase %d: %llu frames, %llu jets, %llu narrow, %llu tau\n", p,
                static_cast<unsigned long long>(frames[size_t(p)]),
                static_cast<unsigned long long>(jets[size_t(p)]),
                static_cast<unsigned long long>(narrow[size_t(p)]),
                static_cast<unsigned long long>(tau[size_t(p)]));
  env.check(frames[0] >= 60 && frames[1] >= 60 && frames[2] >= 40, "frames in every phase");
  env.check(tau[0] > 0 && tau[1] > 0 && tau[2] == 0 && narrow[2] == jets[2] && jets[2] > 0,
            "tau jets with the bank loaded, none from the reset values, every jet narrow then");
  print_stats("tau_reset_traffic", stats);
}

// The servo registers from edge 3 after reset, their value checks, and an enable written before
// the first bc0_i, which hands the table over at the synchronizing crossing 0
void test_servo_after_reset(Env& env) {
  BurstStats stats;
  env.reset();
  {
    Burst b(env, stats);
    b.read(kServoCtrl, 0);
    b.read(kServoStatus, 0);
    b.read(kServoSteps, 0);
    b.read(kServoMoves, 0);
    b.read(kServoSkips, 0);
    b.read(kServoOrbits, 1);
    b.read(kServoWin, 64);
    b.read(kServoEmin, 0);
    b.read(kServoStep, 1);
    b.read(kServoDead, 0);
    b.read(kServoMin, 1);
    b.read(kVersion, kVersionValue);
    b.read(kErr, 0);
    run_from_edge_3(env, b, "servo registers read at edge 3");
  }

  // The value checks apply to the field
  env.reset(2);
  {
    Burst b(env, stats);
    b.write(kServoOrbits, 16);
    b.read(kServoOrbits, 16);
    b.bad_write(kServoOrbits, 0);
    b.bad_write(kServoOrbits, 17);
    b.bad_write(kServoOrbits, 0xFFFFFFE0);
    b.read(kServoOrbits, 16);
    b.write(kServoOrbits, 0xFFFFFFE1);
    b.read(kServoOrbits, 1);
    b.read_any(kErr);
    b.bad_write(kServoWin, 0);
    b.bad_write(kServoWin, 0x7000);
    b.write(kServoWin, 0xFFFFFFFF);
    b.read(kServoWin, 4095);
    b.bad_write(kServoStep, 0);
    b.bad_write(kServoStep, 0x300);
    b.write(kServoStep, 0xFFFFFFFF);
    b.read(kServoStep, 255);
    b.write(kServoEmin, 0xFFFFFFFF);
    b.read(kServoEmin, 4095);
    b.write(kServoDead, 0xFFFFFFFF);
    b.read(kServoDead, 255);
    b.write(kServoMin, 0xFFFFFFFF);
    b.read(kServoMin, 8191);
    b.write(kServoMin, 0);
    b.read(kServoMin, 0);
    b.bad_write(kServoStatus, 1);
    b.bad_write(kServoSteps, 1);
    b.bad_write(kServoMoves, 1);
    b.bad_write(kServoSkips, 1);
    b.bad_write(kServoCtrl, 1, 0x7);
    b.read(kServoCtrl, 0);
    b.write(kServoCtrl, 0xFFFFFFFE);
    b.read(kServoCtrl, 0);
    b.write(kServoCtrl, 0xFFFFFFFF);
    b.read(kServoCtrl, 1);
    b.read(kServoStatus, 0);
    b.read_any(kErr);
    b.write(kOrbitLen, 32);
    run_from_edge_3(env, b, "servo registers written at edge 3");
  }

  // EN set before synchronization: the synchronizing crossing 0 is the acquisition
  env.bc0_at(env.cycle + 4);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
  env.run(2);
  const ServoStatus taken = expect_servo(env, "synchronized with EN set", true, kServoClearing);
  env.check(!taken.obank, "offset bank 0 at the first acquisition after reset");
  next_boundary(env);
  env.run(2);
  expect_servo(env, "first orbit of the first step", true, kServoAccumulating);

  // A reset in the accumulation orbit clears every servo register again
  env.run(11 * 10);
  env.reset(3);
  {
    Burst b(env, stats);
    b.read(kServoStatus, 0);
    b.read(kServoCtrl, 0);
    b.read(kServoOrbits, 1);
    b.read(kServoWin, 64);
    b.read(kServoStep, 1);
    b.read(kServoMin, 1);
    b.read(kServoSteps, 0);
    run_from_edge_3(env, b, "servo registers at edge 3 after a reset while owned");
  }
  print_stats("servo_after_reset", stats);
}

// Decision and filter boundaries. Each case puts its cells on a lane of its own, the same
// every orbit, so the one accumulation orbit of K = 1 gives the counts below.
struct BoundaryCase {
  const char* name;
  int lane, tower, depth;
  uint32_t early, late;  // cells per orbit
  int32_t t_early, t_late;
  uint32_t energy;
  bool saturated;
  int per_crossing;
  int move;
};

// SERVO_WIN 100, SERVO_EMIN 480, SERVO_DEAD 64 and SERVO_MIN 20
constexpr BoundaryCase kBoundaryCases[] = {
    {"256 D equal to SERVO_DEAD N, late", 1, 3, 0, 15, 25, -30, 30, 1000, false, 2, 0},
    {"256 D equal to SERVO_DEAD N, early", 2, 6, 1, 25, 15, -30, 30, 1000, false, 2, 0},
    {"one past the dead band, late", 3, 9, 2, 14, 25, -30, 30, 1000, false, 2, 1},
    {"one past the dead band, early", 4, 12, 3, 25, 14, -30, 30, 1000, false, 2, -1},
    {"N at SERVO_MIN - 1", 5, 15, 4, 0, 19, -30, 30, 1000, false, 1, 0},
    {"N at SERVO_MIN", 6, 1, 5, 0, 20, -30, 30, 1000, false, 1, 1},
    {"N at SERVO_MIN, early", 7, 4, 6, 20, 0, -30, 30, 1000, false, 1, -1},
    {"t at -SERVO_WIN", 8, 7, 7, 20, 0, -100, 0, 1000, false, 1, -1},
    {"t at SERVO_WIN", 9, 10, 0, 0, 20, 0, 100, 1000, false, 1, 0},
    {"t at -1", 10, 13, 1, 20, 0, -1, 0, 1000, false, 1, -1},
    {"t at 0", 11, 0, 2, 0, 20, 0, 0, 1000, false, 1, 1},
    {"t at -SERVO_WIN - 1", 12, 2, 3, 20, 0, -101, 0, 1000, false, 1, 0},
    {"t at SERVO_WIN - 1", 13, 5, 4, 0, 20, 0, 99, 1000, false, 1, 1},
    {"E at SERVO_EMIN - 1", 14, 8, 5, 0, 20, 0, 30, 479, false, 1, 0},
    {"E at SERVO_EMIN", 15, 11, 6, 0, 20, 0, 30, 480, false, 1, 1},
    {"saturated cells", 16, 14, 7, 0, 20, 0, 30, 1000, true, 1, 0},
    {"five records of one channel in a crossing", 17, 3, 0, 10, 30, -30, 30, 1000, false, 5, 1},
    {"channel 0", 0, 0, 0, 0, 20, -30, 30, 1000, false, 1, 1},
    {"channel 4607", 35, 15, 7, 20, 0, -30, 30, 1000, false, 1, -1},
};

// Offsets at both ends of the range with SERVO_STEP 255. Even crossings take their event
// time from a vertex (VTX_T_OFFSET 32,767) and odd ones T0 (-32,768), so that a cell of a
// channel with an extreme offset can still correct into the window.
struct ClampCase {
  const char* name;
  int lane;
  int32_t offset;
  bool vertex;
  int32_t t, raw;
  int move;
  bool clamped;
};

constexpr ClampCase kClampCases[] = {
    {"32,700 moving up", 21, 32700, false, 50, -1, 1, true},
    {"-32,600 moving down", 22, -32600, true, -50, -1, -1, true},
    {"32,512 moving up to 32,767", 23, 32512, false, 50, -1, 1, false},
    {"32,513 moving up", 24, 32513, false, 50, -1, 1, true},
    {"32,767 moving down", 25, 32767, false, -50, -1, -1, false},
    {"-32,768 moving up", 26, -32768, true, 50, -1, 1, false},
    {"-32,513 moving down to -32,768", 27, -32513, true, -50, -1, -1, false},
    {"-32,514 moving down", 28, -32514, true, -50, -1, -1, true},
    {"time saturated at -4,096", 29, 32767, true, 0, 2000, 0, false},
    {"time saturated at 4,095", 30, -32768, false, 0, 100, 0, false},
};

constexpr int kMaskedLane = 20;

int boundary_channel(const BoundaryCase& c) { return channel_of(c.lane, c.tower, c.depth); }
int clamp_channel(const ClampCase& c) { return channel_of(c.lane, c.lane % 16, c.lane % 8); }

// Two steps at ORBIT_LEN 32 and K = 1: the boundary cases, then the clamp with a commit at the
// servo swap between them. The acquisition takes a commit at the same boundary, owned offset
// reads and writes are placed around the start and end of both passes, and a lane is masked
// for five crossings of every orbit.
void test_servo_boundaries(Env& env) {
  constexpr uint32_t kLen = 32;
  const ServoParams first{1, 100, 480, 3, 64, 20};
  const ServoParams second{1, 4095, 0, 255, 0, 1};
  const int masked_channel = channel_of(kMaskedLane, 9, 1);
  const int committed = boundary_channel(kBoundaryCases[5]);

  ServoBench bench(env, kLen);
  bench.plan = [&](int step, int, uint32_t crossing, std::vector<ServoBench::Cell>& cells) {
    if (step <= 0) {
      for (const BoundaryCase& c : kBoundaryCases)
        spread_cells(boundary_channel(c), c.early, c.late, c.t_early, c.t_late, c.per_crossing,
                     crossing, cells, c.energy, c.saturated);
      // Five early cells in each masked crossing, one late cell in every other
      const bool masked = crossing >= 3 && crossing <= 7;
      for (int i = 0; i < (masked ? 5 : 1); ++i)
        cells.push_back({masked_channel, masked ? -30 : 30});
      return;
    }
    if (step == 1)
      for (const ClampCase& c : kClampCases)
        if (c.vertex == (crossing % 2 == 0))
          cells.push_back({clamp_channel(c), c.t, 1000, false, c.raw});
  };
  bench.shape = [](int step, uint32_t crossing, Event& ev) {
    if (step < 1 || crossing % 2) return;
    ev.vertex = true;
    ev.z = 0;
    ev.vtx_t_valid = true;
    ev.vtx_t = 0;
  };
  bench.masked = [](int lane, uint32_t crossing) {
    return lane == kMaskedLane && crossing >= 3 && crossing <= 7;
  };
  bench.attach();
  env.edit_frame = [](LaneFrame& f) {
    if (f.lane == kMaskedLane && f.crossing == 3) f.words[0] ^= 1u << 24;
  };

  BankSettings settings;
  settings.pu_en = 0;
  Bank bank = standard_bank(env, settings);
  set_servo(bank, first);
  std::vector<std::pair<int, uint32_t>> uses{{masked_channel, 1000}};
  for (const BoundaryCase& c : kBoundaryCases) uses.push_back({boundary_channel(c), c.energy});
  for (const ClampCase& c : kClampCases) {
    bank.offset[size_t(clamp_channel(c))] = uint32_t(c.offset) & 0xFFFF;
    uses.push_back({clamp_channel(c), 1000});
  }
  bring_up_directed(env, kLen, bank, ServoBench::sample(uses));
  env.apb_write(kRecover, 4);
  env.apb_write(kIrqEn, 0x40);
  env.apb_write(kErr, 0x7F);

  // A changed offset in the shadow bank, committed at the acquisition
  const int p = env.model.active_bank();
  Bank next = env.loaded[p];
  const int32_t committed_value = offset_of(next, committed) + 37;
  next.offset[size_t(committed)] = uint32_t(committed_value) & 0xFFFF;
  env.load_changes(next);
  env.wait_launch(1);
  expect_servo(env, "before the enable", false, kServoIdle);
  auto enable = env.apb_post(true, kServoCtrl, 1, 0xF, 0);
  env.run_until([&] { return enable->done; }, 50, "enable");
  bench.enabled(enable->end);
  env.apb_write(kCtrl, 1, 0);
  env.check(env.apb_read(kServoCtrl, 0) == 1, "SERVO_CTRL.EN reads 1");
  expect_servo(env, "EN written, before the boundary", false, kServoIdle);
  next_boundary(env);
  env.run(2);
  const ServoStatus acquired = expect_servo(env, "acquisition", true, kServoClearing);
  env.check(active_bank_bit(env) == (p ^ 1) && acquired.obank == bool(p ^ 1),
            "the commit at the acquisition gives the new bank, and the offset bank equals it");
  check_offsets(env, bench, {committed}, "after the acquisition");
  env.check(bench.offset[size_t(committed)] == committed_value, "bench took the committed offset");

  // First step
  const int start = bench.acquired + 1, pass = start + 1, swap = pass + pass_orbits(kLen);
  env.run(bench.launch_cycle(start, 10) - env.cycle);
  expect_servo(env, "accumulation orbit", true, kServoAccumulating);
  env.apb_write(kOffset + 4 * uint32_t(committed), 0x1234, 1);
  check_offsets(env, bench, {committed}, "after an owned offset write");
  const uint32_t walk_entry = 1000;
  env.apb_write(kWalk + 4 * walk_entry, 0xABC, 0);
  env.check(env.apb_read(kWalk + 4 * walk_entry, 0) == 0xABC,
            "WALK written while the servo owns OFFSET");
  env.loaded[env.model.active_bank() ^ 1].walk[walk_entry] = 0xABC;
  env.check(!(env.apb_read(kErr, 0) >> 6 & 1), "ERR.6 clear before the first swap");

  auto before_pass = access_at(env, false, kOffset + 4 * uint32_t(committed), 0,
                               bench.launch_cycle(pass, 5) - 1, "offset read before the pass");
  env.check(!before_pass->slverr && sign_extend(before_pass->rdata, 16) == committed_value,
            "offset read in the cycle before m = 5 served from the active offset bank");
  auto in_pass = access_at(env, false, kOffset + 4 * uint32_t(committed), 0,
                           bench.launch_cycle(pass, 100), "offset read in the pass");
  env.check(in_pass->slverr && in_pass->rdata == 0,
            "offset read during the pass ends with PSLVERR");
  expect_servo(env, "pass", true, kServoPass);

  // The second step's settings go to the shadow bank, whose offsets the servo owns
  Bank clamp = env.loaded[env.model.active_bank()];
  clamp.offset = env.loaded[env.model.active_bank() ^ 1].offset;
  set_servo(clamp, second);
  clamp.t0 = 0x8000;
  clamp.vtx_time_en = 1;
  clamp.vtx_t_offset = 0x7FFF;
  env.load_changes(clamp);

  const int cfg = active_bank_bit(env);
  env.run(bench.launch_cycle(swap - 1, 1) + 2 - env.cycle);
  env.apb_write(kCtrl, 1, 0);
  env.check(env.apb_read(kStatus, 0) >> 1 & 1, "COMMIT armed for the servo swap");
  auto end_pass = access_at(env, false, kOffset + 4 * uint32_t(committed), 0,
                            bench.launch_cycle(pass, 520) - 1, "offset read before m = 520");
  env.check(end_pass->slverr, "offset read in the cycle before m = 520 ends with PSLVERR");
  env.run(3);
  expect_servo(env, "pass over", true, kServoWaiting);

  // The swap and the commit at one boundary
  env.run(bench.launch_cycle(swap, 0) + 2 - env.cycle);
  const ServoStatus swapped = expect_servo(env, "second step", true, kServoAccumulating);
  env.check(active_bank_bit(env) == (cfg ^ 1) && swapped.obank == !acquired.obank,
            "the commit flips the bank and the servo swap the offset bank at one boundary");
  check_step_counts(env, bench, "first step");
  env.check(env.apb_read(kErr, 0) >> 6 & 1, "ERR.6 after the first swap");
  env.apb_write(kErr, 0x7F);
  std::vector<int> channels{masked_channel};
  for (const BoundaryCase& c : kBoundaryCases) channels.push_back(boundary_channel(c));
  check_offsets(env, bench, channels, "after the first step");

  const ServoBench::Step decided = bench.steps.at(0);
  const auto hand = [&](int channel, int move, const std::string& name) {
    const int32_t want = std::clamp(offset_of(env.loaded[p], channel) +
                                        (channel == committed ? 37 : 0) + move * 3,
                                    -32768, 32767);
    env.check(bench.offset[size_t(channel)] == want, "bench against the table: " + name);
    auto n = decided.counts.find(channel);
    const uint32_t early = n == decided.counts.end() ? 0 : n->second[0];
    const uint32_t late = n == decided.counts.end() ? 0 : n->second[1];
    std::printf("servo_boundaries: %s: L %u, H %u, move %+d\n", name.c_str(), early, late, move);
  };
  for (const BoundaryCase& c : kBoundaryCases) hand(boundary_channel(c), c.move, c.name);
  hand(masked_channel, 1, "cells of a masked lane");

  // Second step, on the clamp settings
  const int pass_2 = swap + 1, swap_2 = pass_2 + pass_orbits(kLen);
  auto at_start = access_at(env, false, kOffset + 4 * uint32_t(committed), 0,
                            bench.launch_cycle(pass_2, 5), "offset read at m = 5");
  env.check(at_start->slverr && at_start->rdata == 0, "offset read at m = 5 ends with PSLVERR");
  auto at_end = access_at(env, false, kOffset + 4 * uint32_t(committed), 0,
                          bench.launch_cycle(pass_2, 520), "offset read at m = 520");
  env.check(!at_end->slverr && sign_extend(at_end->rdata, 16) == bench.offset[size_t(committed)],
            "offset read at m = 520 served from the active offset bank");
  env.run(bench.launch_cycle(swap_2, 0) + 2 - env.cycle);
  const ServoStatus third = expect_servo(env, "third step", true, kServoAccumulating);
  env.check(third.obank == acquired.obank, "the second swap returns to the first offset bank");
  check_step_counts(env, bench, "clamp step");
  channels.clear();
  for (const ClampCase& c : kClampCases) channels.push_back(clamp_channel(c));
  check_offsets(env, bench, channels, "after the clamp step");
  const ServoBench::Step clamped = bench.steps.at(1);
  for (const ClampCase& c : kClampCases) {
    const ServoDecision d = servo_rule(c.move < 0 ? 16 : 0, c.move > 0 ? 16 : 0, c.offset, second);
    env.check(d.move == c.move && d.clamped == c.clamped &&
                  bench.offset[size_t(clamp_channel(c))] == d.offset,
              "bench against the table: " + std::string(c.name));
  }
  std::printf("servo_boundaries: first step %u up, %u down, %u below SERVO_MIN; clamp step %u up, "
              "%u down, %u clamped\n",
              decided.up, decided.down, decided.low, clamped.up, clamped.down, clamped.clamped);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
}

// Two steps with every parameter changed by commits that fall inside a step. Each probe
// channel decides differently under the two settings, and a step must keep the values it
// latched at its first boundary.
struct RetuneProbe {
  const char* name;
  int lane;
  uint32_t early, late;  // per orbit
  int32_t t_early, t_late;
  uint32_t energy_late;
};

constexpr RetuneProbe kRetuneProbes[] = {
    {"SERVO_WIN", 1, 8, 6, -150, 50, 1000},
    {"SERVO_EMIN", 2, 4, 6, -20, 20, 400},
    {"SERVO_DEAD", 3, 16, 24, -20, 20, 1000},
    {"SERVO_MIN", 4, 0, 5, -20, 20, 1000},
    {"K", 5, 0, 4, -20, 20, 1000},
    {"SERVO_STEP, late", 6, 0, 30, -20, 20, 1000},
    {"SERVO_STEP, early", 7, 30, 0, -20, 20, 1000},
};

void test_servo_retune(Env& env) {
  constexpr uint32_t kLen = 32;
  const ServoParams sets[] = {{2, 100, 200, 3, 0, 10}, {1, 200, 600, 7, 128, 30},
                              {3, 60, 0, 1, 32, 5}};
  auto probe_channel = [](const RetuneProbe& probe) {
    return channel_of(probe.lane, probe.lane + 4, probe.lane % 8);
  };
  ServoBench bench(env, kLen);
  bench.plan = [&](int, int, uint32_t crossing, std::vector<ServoBench::Cell>& cells) {
    for (const RetuneProbe& probe : kRetuneProbes) {
      const size_t first = cells.size();
      spread_cells(probe_channel(probe), probe.early, probe.late, probe.t_early, probe.t_late, 2,
                   crossing, cells);
      for (size_t i = first; i < cells.size(); ++i)
        if (cells[i].t == probe.t_late) cells[i].energy = probe.energy_late;
    }
  };
  bench.attach();
  BankSettings settings;
  settings.pu_en = 0;
  Bank bank = standard_bank(env, settings);
  set_servo(bank, sets[0]);
  std::vector<std::pair<int, uint32_t>> uses;
  for (const RetuneProbe& probe : kRetuneProbes) {
    uses.push_back({probe_channel(probe), 1000});
    uses.push_back({probe_channel(probe), probe.energy_late});
  }
  bring_up_directed(env, kLen, bank, ServoBench::sample(uses));

  // Settings for the shadow bank, keeping the offsets that the servo owns
  auto retune_to = [&](const ServoParams& params) {
    Bank next = env.loaded[env.model.active_bank()];
    next.offset = env.loaded[env.model.active_bank() ^ 1].offset;
    set_servo(next, params);
    env.load_changes(next);
    for (uint32_t a : {kServoOrbits, kServoWin, kServoEmin, kServoStep, kServoDead, kServoMin})
      env.check(env.apb_read(a, 0) == *bank_field(next, a), "shadow " + hex_of(a) + " read back");
  };

  env.wait_launch(1);
  auto enable = env.apb_post(true, kServoCtrl, 1, 0xF, 0);
  env.run_until([&] { return enable->done; }, 50, "enable");
  bench.enabled(enable->end);
  next_boundary(env);
  const int start = bench.acquired + 1;

  // The commit falls between the two accumulation orbits of the first step
  env.run(bench.launch_cycle(start, 2) - env.cycle);
  retune_to(sets[1]);
  env.apb_write(kCtrl, 1, 0);
  const int cfg = active_bank_bit(env);
  env.run(bench.launch_cycle(start + 1, 4) - env.cycle);
  const ServoStatus second_orbit =
      expect_servo(env, "second accumulation orbit", true, kServoAccumulating);
  env.check(second_orbit.orbit == 1 && active_bank_bit(env) == (cfg ^ 1),
            "the bank swapped inside the step, which keeps K = 2, SERVO_STATUS " +
                servo_text(second_orbit));

  const int swap = start + 2 + pass_orbits(kLen);
  env.run(bench.launch_cycle(swap, 0) + 2 - env.cycle);
  check_step_counts(env, bench, "first step");
  std::vector<int> channels;
  for (const RetuneProbe& probe : kRetuneProbes) channels.push_back(probe_channel(probe));
  check_offsets(env, bench, channels, "after the first step");

  // The next commit falls in the pass orbit of the second step
  const int pass_2 = swap + 1, swap_2 = pass_2 + pass_orbits(kLen);
  env.run(bench.launch_cycle(pass_2, 30) - env.cycle);
  retune_to(sets[2]);
  env.apb_write(kCtrl, 1, 0);
  env.run(bench.launch_cycle(swap_2, 0) + 2 - env.cycle);
  check_step_counts(env, bench, "second step");
  check_offsets(env, bench, channels, "after the second step");

  // The third step latched K = 3
  for (int orbit = 0; orbit < 4; ++orbit) {
    env.run(bench.launch_cycle(swap_2 + orbit, 8) - env.cycle);
    const ServoStatus s = read_servo(env);
    const bool good = orbit < 3 ? s.phase == kServoAccumulating && s.orbit == orbit
                                : s.phase == kServoPass && s.orbit == 0;
    env.check(good,
              "third step, orbit " + std::to_string(orbit) + ": SERVO_STATUS " + servo_text(s));
  }

  for (size_t i = 0; i < 2; ++i) {
    const ServoBench::Step& s = bench.steps.at(i);
    std::printf("servo_retune: step %zu on %s:", i + 1, params_text(s.params).c_str());
    for (const RetuneProbe& probe : kRetuneProbes) {
      const auto n = s.counts.at(probe_channel(probe));
      std::printf(" %s L %u H %u;", probe.name, n[0], n[1]);
    }
    std::printf(" %u up, %u down, %u below SERVO_MIN\n", s.up, s.down, s.low);
  }
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
}

// K = 16 at ORBIT_LEN 56, long enough for one channel to reach 4,095 in a step. X fills its late
// half and then gets cells of both kinds, Y the same with its early half, and SERVO_MIN is one
// above their frozen N, so that any cell counted after the freeze moves them. V sits exactly at
// SERVO_MIN and U one below it.
void test_servo_k16(Env& env) {
  constexpr uint32_t kLen = 56;
  constexpr int32_t kEarly = -20, kLate = 20;
  const int x = channel_of(2, 0, 0), y = channel_of(3, 5, 2), v = channel_of(4, 10, 4),
            u = channel_of(5, 15, 6), w = channel_of(6, 3, 1), t = channel_of(7, 8, 3);

  // X's cells are late up to crossing 52 and early after it, Y's the other way round
  auto late_cells = [](uint32_t crossing, bool x_side) { return (crossing < 53) == x_side; };
  uint32_t low = 0, high = 0;
  for (uint32_t orbit = 0; orbit < 16; ++orbit)
    for (uint32_t crossing = 0; crossing < kLen; ++crossing) {
      const bool late = late_cells(crossing, true);
      for (int i = 0; i < 5 && low < 4095 && high < 4095; ++i) (late ? high : low) += 1;
    }
  const uint32_t min = low + high + 1;
  const ServoParams params{16, 64, 0, 5, 0, min};
  const uint32_t v_early = (min - 1) / 2, u_early = v_early - 1;

  struct Fill {
    int channel;
    uint32_t early, late;
  };
  const Fill fills[] = {{v, v_early, min - v_early},
                        {u, u_early, min - 1 - u_early},
                        {w, 2000, 2400},
                        {t, 2400, 2000}};
  ServoBench bench(env, kLen);
  bench.plan = [&](int, int orbit, uint32_t crossing, std::vector<ServoBench::Cell>& cells) {
    for (const auto& [channel, x_side] : {std::make_pair(x, true), std::make_pair(y, false)})
      for (int i = 0; i < 5; ++i)
        cells.push_back({channel, late_cells(crossing, x_side) ? kLate : kEarly});
    if (orbit < 0) return;
    for (const Fill& f : fills)
      spread_cells(f.channel, f.early, f.late, kEarly, kLate, 5, uint32_t(orbit) * kLen + crossing,
                   cells);
  };
  bench.attach();
  BankSettings settings;
  settings.pu_en = 0;
  Bank bank = standard_bank(env, settings);
  set_servo(bank, params);
  std::vector<std::pair<int, uint32_t>> uses;
  for (int channel : {x, y, v, u, w, t}) uses.push_back({channel, 1000});
  bring_up_directed(env, kLen, bank, ServoBench::sample(uses));

  env.wait_launch(1);
  auto enable = env.apb_post(true, kServoCtrl, 1, 0xF, 0);
  env.run_until([&] { return enable->done; }, 50, "enable");
  bench.enabled(enable->end);
  next_boundary(env);
  const int start = bench.acquired + 1;
  for (int orbit = 0; orbit < 16; ++orbit) {
    env.run(bench.launch_cycle(start + orbit, 30) - env.cycle);
    const ServoStatus s = read_servo(env);
    env.check(s.owned && s.phase == kServoAccumulating && s.orbit == orbit,
              "accumulation orbit " + std::to_string(orbit) + ": SERVO_STATUS " + servo_text(s));
  }
  env.run(bench.launch_cycle(start + 16, 30) - env.cycle);
  expect_servo(env, "pass after sixteen orbits", true, kServoPass);
  const int swap = start + 16 + pass_orbits(kLen);
  env.run(bench.launch_cycle(swap, 0) + 2 - env.cycle);
  check_step_counts(env, bench, "K = 16 step");
  check_offsets(env, bench, {x, y, v, u, w, t}, "after the K = 16 step");

  const ServoBench::Step s = bench.steps.at(0);
  const std::pair<const char*, int> names[] = {{"X", x}, {"Y", y}, {"V", v},
                                               {"U", u}, {"W", w}, {"T", t}};
  const int moves[] = {0, 0, 1, 0, 1, -1};
  std::printf("servo_k16: SERVO_MIN %u:", min);
  for (int i = 0; i < 6; ++i) {
    const auto n = s.counts.at(names[i].second);
    std::printf(" %s L %u H %u;", names[i].first, n[0], n[1]);
    env.check(bench.offset[size_t(names[i].second)] ==
                  offset_of(env.loaded[0], names[i].second) + 5 * moves[i],
              std::string("bench against the plan: ") + names[i].first);
  }
  std::printf("\n");
  const auto nx = s.counts.at(x), ny = s.counts.at(y);
  env.check(nx[1] == 4095 && ny[0] == 4095 && nx[0] == low && ny[1] == low,
            "X and Y frozen with one half at 4,095");
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
}

// Acquisition and release under traffic. An uncommitted offset in the shadow bank is lost to
// the first pass. The release comes in an accumulation orbit, EN is written with 1 again
// during the copy pass, and the give-back changes the offset bank, so a banked write set up in
// its launch cycle is held. The table is taken again, released in its clearing orbit and given
// back at the same boundary as a commit. COMMITs after that leave every offset unchanged, and
// EN written with 1 and then 0 within one orbit takes nothing.
void test_servo_enable_disable(Env& env) {
  constexpr uint32_t kLen = 32;
  constexpr int64_t kOrbit = 11 * kLen;
  const int span = pass_orbits(kLen);
  bring_up(env, kLen, servo_bank(env, kTrafficServo));
  const std::vector<int> sample = sparse_channels(16), first = sparse_channels(48);
  const int lost = channel_of(10, 5, 0);
  const int32_t original = offset_of(env.loaded[env.model.active_bank()], lost);

  const uint32_t stray = uint32_t(original + 1000) & 0xFFFF;
  env.apb_write(kOffset + 4 * uint32_t(lost), stray, 0);
  env.check(env.apb_read(kOffset + 4 * uint32_t(lost), 0) == stray,
            "uncommitted offset read back from the shadow bank");

  env.wait_launch(3);
  env.apb_write(kServoCtrl, 1, 0);
  expect_servo(env, "EN written, before the boundary", false, kServoIdle);
  const int64_t acquisition = next_boundary(env);
  env.run(2);
  const int cfg = active_bank_bit(env);
  ServoStatus s = expect_servo(env, "acquisition", true, kServoClearing);
  env.check(s.obank == bool(cfg), "offset bank equals the configuration bank at the acquisition");
  env.check(read_offsets(env, {lost})[0] == original,
            "owned offset read returns the active offset bank, not the uncommitted entry");

  const int64_t swap = acquisition + kOrbit * (2 + span);
  env.run(acquisition + kOrbit + 20 - env.cycle);
  expect_servo(env, "first step", true, kServoAccumulating);
  env.run(swap + 2 - env.cycle);
  s = expect_servo(env, "after the first swap", true, kServoAccumulating);
  env.check(s.obank != bool(cfg) && env.apb_read(kServoSteps, 0) == 1,
            "first swap: offset bank flipped and SERVO_STEPS 1");

  // Release in the accumulation orbit of the second step. Owned reads are served until the
  // copy pass starts in the next orbit, which leaves room for a few under traffic.
  env.apb_write(kServoCtrl, 0, 0);
  expect_servo(env, "release in an accumulation orbit", true, kServoWaiting, true);
  env.check(env.apb_read(kServoCtrl, 0) == 0, "SERVO_CTRL.EN reads 0");
  const int32_t now = read_offsets(env, {lost})[0];
  const std::vector<int32_t> kept = read_offsets(env, first);
  env.check(env.cycle < swap + kOrbit, "offsets read before the copy pass");
  env.check(now != sign_extend(stray, 16) && std::abs(now - original) <= 2 &&
                (now - original) % 2 == 0,
            "the first pass rewrote the uncommitted offset " +
                std::to_string(sign_extend(stray, 16)) + " from the active one " +
                std::to_string(original) + ", read " + std::to_string(now));

  const int64_t copy = next_boundary(env);
  env.run(11 * 6);
  expect_servo(env, "copy pass", true, kServoPass, true);
  env.apb_write(kServoCtrl, 1, 0);
  env.run(copy + 11 * 520 + 3 - env.cycle);
  expect_servo(env, "copy pass over", true, kServoWaiting, true);

  // The give-back changes the offset bank
  const int64_t give_back = copy + kOrbit * span;
  env.run(give_back - 1 - env.cycle);
  BurstStats stats;
  {
    Burst b(env, stats);
    b.held_write(kOffset + 4 * uint32_t(lost), uint32_t(now) & 0xFFFF, give_back + OUT_LATENCY);
    b.read(kServoStatus, uint32_t(cfg) << 1);
    b.run("offset write set up in the give-back cycle", 0, OUT_LATENCY + 100);
    env.check(b.setup(0) == give_back, "write set up in the give-back cycle " +
                                           std::to_string(give_back));
  }
  const int64_t again = next_boundary(env);
  env.check(again == give_back + kOrbit, "taken again at the boundary after the give-back");
  env.run(2);
  s = expect_servo(env, "acquisition after the give-back", true, kServoClearing);
  env.check(s.obank == bool(cfg), "offset bank equals the configuration bank again");

  // Released in the clearing orbit, given back at the same boundary as a commit
  env.wait_launch(4);
  env.apb_write(kServoCtrl, 0, 0);
  expect_servo(env, "release in a clearing orbit", true, kServoWaiting, true);
  const int64_t give_back_2 = again + kOrbit * (1 + span);
  env.run(give_back_2 - kOrbit + 20 - env.cycle);
  env.apb_write(kCtrl, 1, 0);
  auto late_write = access_at(env, true, kOffset + 4 * uint32_t(lost), 0x7777, give_back_2,
                              "offset write in the give-back cycle");
  env.check(late_write->slverr,
            "offset write whose first access cycle is the give-back ends with PSLVERR");
  env.run(3);
  s = expect_servo(env, "given back with a commit", false, kServoIdle);
  env.check(active_bank_bit(env) == (cfg ^ 1) && s.obank == bool(cfg ^ 1),
            "the commit at the give-back sets the bank, and the offset bank equals it");

  // Both banks hold the offsets of the first step
  const std::vector<int32_t> shadow = read_offsets(env, sample);
  env.apb_write(kCtrl, 1, 0);
  next_boundary(env);
  env.run(2);
  const std::vector<int32_t> other = read_offsets(env, sample);
  int moved = 0, differ = 0;
  for (size_t i = 0; i < sample.size(); ++i) {
    moved += other[i] != offset_of(env.loaded[cfg], sample[i]);
    const auto early = std::find(first.begin(), first.end(), sample[i]);
    const bool known = early == first.end() || kept[size_t(early - first.begin())] == other[i];
    if (shadow[i] == other[i] && known) continue;
    if (differ++ < 4)
      env.check(false, channel_text(sample[i]) + ": offsets " + std::to_string(shadow[i]) +
                           " and " + std::to_string(other[i]) +
                           " in the two banks after the release, " +
                           (early == first.end()
                                ? std::string("not read while owned")
                                : std::to_string(kept[size_t(early - first.begin())]) +
                                      " after the first step"));
  }
  std::printf("servo_enable_disable: %d of %zu sampled channels moved in the first step, %d differ "
              "between the banks after the release or from the first step\n",
              moved, sample.size(), differ);
  env.check(moved > 0 && differ == 0, "the first step moved offsets, and both banks keep them");

  // EN written with 0 before the boundary cancels the acquisition
  env.wait_launch(2);
  env.apb_write(kServoCtrl, 1, 0);
  env.apb_write(kServoCtrl, 0, 0);
  next_boundary(env);
  env.run(2);
  expect_servo(env, "EN written with 1 and then 0 in one orbit", false, kServoIdle);

  // Released between the pass orbit's crossing 0 and its m = 5. The pass has not started, so
  // no pass, swap or step follows, and the copy pass runs in the next orbit. A stray entry in
  // the shadow bank shows that the copy pass rewrites that bank.
  const int64_t case_start = env.cycle;
  const int bank_now = active_bank_bit(env);
  const uint32_t steps_before = env.apb_read(kServoSteps, 0);
  const uint32_t stray_2 = uint32_t(original - 1000) & 0xFFFF;
  env.apb_write(kOffset + 4 * uint32_t(lost), stray_2, 0);
  env.wait_launch(1);
  env.apb_write(kServoCtrl, 1, 0);
  const int64_t taken = next_boundary(env);
  env.run(2);
  s = expect_servo(env, "acquisition before the early release", true, kServoClearing);
  env.check(s.obank == bool(bank_now), "offset bank equals the configuration bank");
  const std::vector<int32_t> active = read_offsets(env, first);
  const int32_t active_lost = read_offsets(env, {lost})[0];
  const int64_t pass_orbit = taken + kOrbit * 2;
  const int m = env.rng.uniform(1, 4);
  env.run(pass_orbit + 11 * m - 20 - env.cycle);
  expect_servo(env, "pass orbit before its m = 5", true, kServoAccumulating);
  auto release = access_at(env, true, kServoCtrl, 0, pass_orbit + 11 * m,
                           "release at the launch of m = " + std::to_string(m));
  env.check(!release->slverr, "release written");
  expect_servo(env, "released before m = 5", true, kServoWaiting, true);
  env.run(pass_orbit + 11 * 8 - env.cycle);
  expect_servo(env, "no pass from m = 5", true, kServoWaiting, true);
  env.check(read_offsets(env, {lost})[0] == active_lost, "offset read served where no pass runs");
  const int64_t copy_2 = next_boundary(env);
  env.check(copy_2 == pass_orbit + kOrbit, "copy pass orbit follows the pass orbit");
  env.run(11 * 6);
  expect_servo(env, "copy pass after the early release", true, kServoPass, true);
  env.run(pass_orbit + kOrbit * span + 2 - env.cycle);
  s = expect_servo(env, "where the step's swap would fall", true, kServoPass, true);
  env.check(s.obank == bool(bank_now) && env.apb_read(kServoSteps, 0) == steps_before,
            "no swap and no step at the boundary after the pass orbit");

  // The active bank between the copy pass and the give-back, then the bank the copy pass wrote
  const int64_t give_back_3 = copy_2 + kOrbit * span;
  env.run(copy_2 + 11 * 520 + 2 - env.cycle);
  expect_servo(env, "copy pass over", true, kServoWaiting, true);
  std::vector<int32_t> banks[2];
  banks[0] = read_offsets(env, first);
  const int32_t kept_lost = read_offsets(env, {lost})[0];
  env.check(env.cycle < give_back_3, "active bank read before the give-back");
  env.run(give_back_3 + 3 - env.cycle);
  s = expect_servo(env, "given back after the copy pass", false, kServoIdle);
  env.check(s.obank == bool(active_bank_bit(env)) && s.obank == bool(bank_now) &&
                env.apb_read(kServoSteps, 0) == steps_before,
            "offset bank equals the configuration bank at the give-back, SERVO_STEPS " +
                std::to_string(steps_before));
  banks[1] = read_offsets(env, first);
  const int32_t copied_lost = read_offsets(env, {lost})[0];
  int changed = 0;
  for (int b = 0; b < 2; ++b)
    for (size_t i = 0; i < first.size(); ++i) changed += banks[b][i] != active[i];
  std::printf("servo_enable_disable: released at the launch of m = %d of the pass orbit, %d "
              "sampled offsets changed in either bank, %lld cycles\n",
              m, changed, static_cast<long long>(env.cycle - case_start));
  env.check(changed == 0 && kept_lost == active_lost && copied_lost == active_lost,
            "offsets unchanged in both banks, and the stray shadow entry " +
                std::to_string(sign_extend(stray_2, 16)) + " copied over with " +
                std::to_string(active_lost) + " (read " + std::to_string(kept_lost) + " and " +
                std::to_string(copied_lost) + ")");
  print_stats("servo_enable_disable", stats);
}

// Resync in an accumulation orbit and in a pass with EN set, and in the copy pass of a release,
// which then runs unsynchronized and holds off bc0_i. A release written while unsynchronized
// does the same. Offsets loaded after each give-back reach both banks before bc0_i.
void test_servo_resync(Env& env) {
  constexpr uint32_t kLen = 32;
  bring_up(env, kLen, servo_bank(env, kTrafficServo));
  const std::vector<int> sample = sparse_channels(16);
  std::vector<int32_t> loaded;
  for (int channel : sample)
    loaded.push_back(offset_of(env.loaded[env.model.active_bank()], channel));
  const int cfg = active_bank_bit(env);

  auto resync = [&](const std::string& where, bool release) {
    env.apb_write(kCtrl, 2, 0);
    expect_servo(env, where, true, kServoAbandoned, release);
    env.check(!(env.apb_read(kStatus, 0) & 1), where + ": STATUS.SYNC low");
  };
  auto synchronize = [&](const std::string& where) {
    env.bc0_at(env.cycle + 3);
    env.run_until([&] { return env.model.synced(); }, 100, where);
  };

  env.wait_launch(3);
  env.apb_write(kServoCtrl, 1, 0);
  next_boundary(env);
  next_boundary(env);
  env.wait_launch(9);
  resync("resync in an accumulation orbit", false);
  finish_resync(env, 0);
  env.run(2);
  ServoStatus s = expect_servo(env, "synchronized with EN set", true, kServoClearing);
  env.check(s.obank == bool(cfg), "offset bank kept across the resync");

  next_boundary(env);
  next_boundary(env);
  env.wait_launch(20);
  expect_servo(env, "pass", true, kServoPass);
  resync("resync in a pass", false);
  finish_resync(env, 0);
  env.run(2);
  expect_servo(env, "synchronized after the pass", true, kServoClearing);

  // Resync in the copy pass of a release
  next_boundary(env);
  env.wait_launch(5);
  env.apb_write(kServoCtrl, 0, 0);
  next_boundary(env);
  env.wait_launch(20);
  expect_servo(env, "copy pass", true, kServoPass, true);
  resync("resync in the copy pass", true);
  const int64_t sent = env.model.last_launch() + OUT_LATENCY + 11;
  const int64_t given = sent + 5631;
  for (int64_t at : {sent + 400, sent + 2500, given - 20}) env.bc0_at(at);
  env.run(sent + 40 - env.cycle);
  expect_servo(env, "unsynchronized copy pass", true, kServoPass, true);
  env.run(given - 30 - env.cycle);
  expect_servo(env, "unsynchronized copy pass near its end", true, kServoPass, true);
  env.run(given + 3 - env.cycle);
  expect_servo(env, "given back after the unsynchronized copy pass", false, kServoIdle);
  env.check(!env.model.synced() && !(env.apb_read(kStatus, 0) & 1) && !(env.apb_read(kErr, 0) & 1),
            "bc0_i ignored while the copy pass ran, with no BC0 error");
  const std::vector<int32_t> after = read_offsets(env, sample);
  int differ = 0;
  for (size_t i = 0; i < sample.size(); ++i) differ += after[i] != loaded[i];
  env.check(differ == 0, std::to_string(differ) + " offsets differ from the loaded ones, "
                             "although no step completed");
  env.check(env.apb_read(kServoSteps, 0) == 0, "no step completed");

  Bank next = env.loaded[0];
  for (int i = 0; i < 3; ++i)
    next.offset[size_t(sample[size_t(i)])] = uint32_t(loaded[size_t(i)] + 7 + i) & 0xFFFF;
  env.load_changes(next);
  synchronize("synchronization after the give-back");
  env.run(2);
  s = expect_servo(env, "synchronized after the give-back", false, kServoIdle);
  env.check(s.obank == bool(active_bank_bit(env)), "offset bank follows the configuration bank");
  const std::vector<int32_t> written = read_offsets(env, {sample[0], sample[1], sample[2]});
  for (int i = 0; i < 3; ++i)
    env.check(written[size_t(i)] == loaded[size_t(i)] + 7 + i,
              "offset loaded before bc0_i reached the shadow bank");

  // EN written with 0 while unsynchronized, after the last frame has been sent
  env.wait_launch(3);
  env.apb_write(kServoCtrl, 1, 0);
  next_boundary(env);
  env.wait_launch(10);
  resync("resync with EN set", false);
  const int64_t drained = env.model.last_launch() + OUT_LATENCY + 11;
  env.run(drained + 20 - env.cycle);
  expect_servo(env, "waiting with EN set after the last frame", true, kServoAbandoned);
  auto release = env.apb_post(true, kServoCtrl, 0, 0xF, 0);
  env.run_until([&] { return release->done; }, 20, "release");
  const int64_t given_2 = release->end + 5632;
  env.run(3);
  expect_servo(env, "release while unsynchronized", true, kServoPass, true);
  env.bc0_at(given_2 - 40);
  env.run(given_2 - 10 - env.cycle);
  expect_servo(env, "unsynchronized copy pass near its end", true, kServoPass, true);
  env.run(given_2 + 3 - env.cycle);
  expect_servo(env, "given back", false, kServoIdle);
  next = env.loaded[0];
  next.offset[size_t(sample[3])] = uint32_t(loaded[3] - 11) & 0xFFFF;
  env.load_changes(next);
  synchronize("synchronization after the release");
  env.run(11 * kLen * 3);
  env.check(read_offsets(env, {sample[3]})[0] == loaded[3] - 11,
            "offset loaded before bc0_i after the release");
  env.check(env.apb_read(kServoSteps, 0) == 0, "no step completed");
}

// A reset in the middle of a pass. The servo registers read as reset at edge 3, the offsets are
// loaded again, and the next acquisition's clearing orbit must clear the counts that the reset
// kept: the channels had early cells before the reset and late ones after it.
void test_servo_reset_pass(Env& env) {
  constexpr uint32_t kLen = 32;
  const ServoParams params{1, 100, 0, 4, 0, 10};
  std::vector<int> channels;
  for (int lane = 0; lane < kLanes; lane += 4)
    channels.push_back(channel_of(lane, lane % 16, lane % 8));
  bool after = false;
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    clear_event(ev);
    const Bank& b = env.loaded[env.gen_bank];
    const uint32_t zbin = z_bin(b, 0);
    for (int channel : channels) {
      if (crossing >= (after ? 12u : 20u)) continue;
      const int lane = channel / 128, tower = channel / 8 % 16, depth = channel % 8;
      const int32_t raw = raw_time(b, lane, tower, depth, 1000, zbin, after ? 30 : -30);
      ev.cells[size_t(lane)].push_back({lane, tower, depth, 1000, raw, false});
      ev.count[size_t(lane)] = 1;
    }
  };
  BankSettings settings;
  settings.pu_en = 0;
  Bank bank = standard_bank(env, settings);
  set_servo(bank, params);
  std::vector<std::pair<int, uint32_t>> uses;
  for (int channel : channels) uses.push_back({channel, 1000});
  bring_up_directed(env, kLen, bank, ServoBench::sample(uses));

  env.wait_launch(3);
  env.apb_write(kServoCtrl, 1, 0);
  next_boundary(env);
  next_boundary(env);
  next_boundary(env);
  env.run(11 * 200 + env.rng.uniform(0, 10));
  expect_servo(env, "pass before the reset", true, kServoPass);
  env.reset(4);
  BurstStats stats;
  {
    Burst b(env, stats);
    b.read(kServoStatus, 0);
    b.read(kServoCtrl, 0);
    b.read(kServoSteps, 0);
    b.read(kServoMoves, 0);
    b.read(kServoSkips, 0);
    b.read(kServoOrbits, 1);
    b.read(kServoWin, 64);
    b.read(kServoStep, 1);
    b.read(kServoMin, 1);
    b.read(kStatus, 0);
    b.read(kErr, 0);
    run_from_edge_3(env, b, "servo registers at edge 3 after a reset in a pass");
  }

  // The pass may have rewritten part of the table, so it is loaded again
  env.apb_write(kOrbitLen, kLen);
  env.load_bank(bank, true, false);
  for (int channel : channels)
    env.apb_post(true, kOffset + 4 * uint32_t(channel), bank.offset[size_t(channel)], 0xF, 0);
  env.apb_wait();
  after = true;
  env.bc0_at(env.cycle + 5);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization after the reset");
  env.wait_launch(3);
  env.apb_write(kServoCtrl, 1, 0);
  const int64_t acquisition = next_boundary(env);
  env.run(acquisition + 11 * kLen * (2 + pass_orbits(kLen)) + 2 - env.cycle);
  env.check(env.apb_read(kServoSteps, 0) == 1, "one step after the reset");
  const std::vector<int32_t> seen = read_offsets(env, channels);
  for (size_t i = 0; i < channels.size(); ++i) {
    const int32_t want = offset_of(bank, channels[i]) + 4;
    env.check(seen[i] == want, channel_text(channels[i]) + ": offset " + std::to_string(seen[i]) +
                                   ", expected " + std::to_string(want) +
                                   " from the late cells after the reset alone");
  }
  print_stats("servo_reset_pass", stats);
}

// A capture that starts at a servo swap: the swap happens and the servo is frozen. The next
// step's swap waits while frozen, the playback of the captured orbit gives its output word for
// word, and the waiting swap happens at the first boundary after the playback has ended.
void test_servo_playback(Env& env) {
  constexpr uint32_t kLen = 32;
  constexpr int64_t kOrbit = 11 * kLen;
  static_assert(kLen == SPY_DEPTH, "one orbit fills the spy");
  const int span = pass_orbits(kLen);
  env.skew.fill(0);
  env.lanes.quiet_idle = true;
  std::map<int64_t, std::array<Frame, kOutLanes>> frames;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    frames[expect.launch] = seen;
  };
  bring_up(env, kLen, servo_bank(env, kTrafficServo));

  env.wait_launch(3);
  env.apb_write(kServoCtrl, 1, 0);
  const int64_t acquisition = next_boundary(env);
  const int64_t swap = acquisition + kOrbit * (2 + span);
  env.run(swap - kOrbit + 30 - env.cycle);
  const bool before = read_servo(env).obank;
  env.apb_write(kSpyCtrl, 1, 0);
  env.run(swap + 2 - env.cycle);

  // FROZEN rises in the cycle after STATUS.7 does, so a read after STATUS.7 is seen must show it
  env.run_until([&] { return (env.apb_read(kStatus, 0) >> 7 & 1) != 0; }, kOrbit, "STATUS.7");
  const int64_t capturing = env.cycle;
  ServoStatus s = expect_servo(env, "capture from the servo swap", true, kServoAccumulating);
  env.check(s.frozen && s.obank != before && env.apb_read(kServoSteps, 0) == 1,
            "the swap at the capture's crossing 0 happens, and the servo is frozen: SERVO_STATUS " +
                servo_text(s));
  std::printf("servo_playback: capture's crossing 0 launched at %lld, STATUS.7 seen by %lld\n",
              static_cast<long long>(swap), static_cast<long long>(capturing));
  env.run_until([&] { return env.apb_read(kSpyCtrl, 0) == 0; }, 2 * kOrbit, "capture done");

  const int64_t held = swap + kOrbit * (1 + span);
  env.run(held + 20 - env.cycle);
  s = expect_servo(env, "swap boundary while frozen", true, kServoWaiting);
  env.check(s.frozen && s.obank == !before && env.apb_read(kServoSteps, 0) == 1,
            "no swap while frozen: SERVO_STATUS " + servo_text(s));

  env.apb_write(kSpyCtrl, 2, 0);
  const int64_t play = next_boundary(env);
  env.check(play == held + kOrbit, "playback from the next boundary");
  // The playback ends 8 cycles after that boundary, and two reads can take longer than that,
  // so the freeze is read before the boundary and the playback right after it
  env.run(play + kOrbit - 12 - env.cycle);
  s = read_servo(env);
  env.check(s.frozen && env.apb_read(kStatus, 0) >> 8 & 1,
            "still frozen in the playback's last crossing: SERVO_STATUS " + servo_text(s));
  env.run(play + kOrbit + 2 - env.cycle);
  const bool playing = env.apb_read(kStatus, 0) >> 8 & 1;
  s = read_servo(env);
  env.check(playing && s.obank == !before && env.apb_read(kServoSteps, 0) == 1,
            "no swap at the boundary inside the playback's last cycles: SERVO_STATUS " +
                servo_text(s));
  env.run_until([&] { return !(env.apb_read(kStatus, 0) >> 8 & 1); }, 40, "end of the playback");
  s = expect_servo(env, "after the playback", true, kServoWaiting);
  env.check(!s.frozen && env.apb_read(kServoSteps, 0) == 1, "freeze over, swap still waiting");
  const int64_t resume = next_boundary(env);
  env.run(2);
  s = expect_servo(env, "swap after the playback", true, kServoAccumulating);
  env.check(resume == play + 2 * kOrbit && s.obank == before && env.apb_read(kServoSteps, 0) == 2,
            "the waiting swap happens at the first boundary after the freeze");
  write_at(env, kSpyCtrl, 0, 1);
  env.run(OUT_LATENCY + 11 * 40);

  int compared = 0, differ = 0;
  for (int64_t n = 0; n < int64_t(kLen); ++n) {
    auto a = frames.find(swap + 11 * n), b = frames.find(play + 11 * n);
    if (a == frames.end() || b == frames.end()) continue;
    ++compared;
    for (int k = 0; k < kOutLanes; ++k)
      for (int i = 0; i < kWords; ++i) differ += a->second[k][i] != b->second[k][i];
  }
  std::printf("servo_playback: capture from cycle %lld, playback from %lld, %d crossings compared, "
              "%d words differ\n",
              static_cast<long long>(swap), static_cast<long long>(play), compared, differ);
  env.check(compared == int(kLen) && differ == 0, "the playback gives the captured output");
}

// Prompt traffic with pile-up and every channel's offset off by up to 40 LSB. After each step
// the test takes the active offsets from the model, whose every output word and offset read
// is compared with the block, and measures them against the true offsets (the loaded table
// plus the channel's error).
struct ConvergenceRun {
  const char* name;
  uint32_t orbit_len;
  ServoParams params;
  int steps;
  bool figures;  // the 99 % and factor-5 requirements
  bool all_depths = false;  // cells on all eight depth cells, so every channel is measured
};

void test_servo_convergence(Env& env, const ConvergenceRun& run) {
  const auto started = std::chrono::steady_clock::now();
  env.events.sparse_luts = true;
  env.events.sparse_all_depths = run.all_depths;
  env.events.delayed_fraction = 0;
  env.events.oot_probability = 0;
  bring_up(env, run.orbit_len, servo_bank(env, run.params));
  const ServoParams& p = run.params;
  std::vector<int> channels = sparse_channels(1);
  if (run.all_depths) {
    channels.resize(kOffsetEntries);
    for (int channel = 0; channel < kOffsetEntries; ++channel) channels[size_t(channel)] = channel;
  }
  const Bank& base = env.loaded[env.model.active_bank()];
  std::vector<int32_t> truth;
  for (int channel : channels)
    truth.push_back(offset_of(base, channel) + env.events.channel_error[size_t(channel)]);
  auto rms = [&](const std::vector<int32_t>& offsets, const std::vector<bool>* only) {
    double sum = 0;
    int n = 0;
    for (size_t i = 0; i < channels.size(); ++i) {
      if (only && !(*only)[i]) continue;
      sum += double(offsets[i] - truth[i]) * (offsets[i] - truth[i]);
      ++n;
    }
    return n ? std::sqrt(sum / n) : 0.0;
  };
  auto model_offsets = [&] {
    std::vector<int32_t> now;
    for (int channel : channels)
      now.push_back(offset_of(env.model.bank(env.model.offset_bank()), channel));
    return now;
  };

  std::printf("%s: ORBIT_LEN %u, %s, offset errors uniform within +-%d LSB on %zu channels, "
              "pile-up %d, %.1f prompt jets per crossing, no delayed jets, %d steps\n",
              run.name, run.orbit_len, params_text(p).c_str(), kServoErrorRange, channels.size(),
              env.events.pileup, env.events.prompt_jets, run.steps);
  env.wait_launch(3);
  env.apb_write(kServoCtrl, 1, 0);
  std::vector<int32_t> offsets = model_offsets();
  const double initial = rms(offsets, nullptr);
  std::vector<bool> reached(channels.size(), true);
  std::vector<bool> reached_before(channels.size(), true);
  const int64_t orbit = 11 * int64_t(run.orbit_len);
  const int64_t acquisition = next_boundary(env);
  uint64_t toward_all = 0, judged_all = 0;
  for (int step = 1; step <= run.steps; ++step) {
    // The pass clears the counts from its m = 5 on, so they are taken at m = 4
    const int64_t start =
        acquisition + orbit * (1 + (step - 1) * (int64_t(p.orbits) + pass_orbits(run.orbit_len)));
    const int64_t pass = start + orbit * int64_t(p.orbits);
    env.run(pass + 11 * 4 + 2 - env.cycle);
    reached_before = reached;
    std::vector<uint32_t> counted;
    for (size_t i = 0; i < channels.size(); ++i) {
      const uint32_t counts = env.model.servo_count(channels[i]);
      counted.push_back((counts & 0xFFF) + (counts >> 12 & 0xFFF));
      reached[i] = counted.back() >= p.min;
    }
    std::sort(counted.begin(), counted.end());
    std::printf("%s: step %d: %.2f %% of the channels reached SERVO_MIN, N of 1 %%, 10 %% and "
                "50 %% of them at most %u, %u and %u\n",
                run.name, step,
                100.0 * double(std::count(reached.begin(), reached.end(), true)) / channels.size(),
                counted[counted.size() / 100], counted[counted.size() / 10],
                counted[counted.size() / 2]);
    env.run(pass + orbit * pass_orbits(run.orbit_len) + 2 - env.cycle);
    env.check(env.model.servo().steps == uint32_t(step),
              "step " + std::to_string(step) + " swapped at its boundary");
    const std::vector<int32_t> now = model_offsets();
    uint32_t moved = 0, toward = 0, judged = 0;
    for (size_t i = 0; i < channels.size(); ++i) {
      if (now[i] == offsets[i]) continue;
      ++moved;
      if (std::abs(truth[i] - offsets[i]) < int32_t(p.step)) continue;
      ++judged;
      toward += (now[i] > offsets[i]) == (truth[i] > offsets[i]);
    }
    offsets = now;
    toward_all += toward;
    judged_all += judged;
    std::printf("%s: step %d: %u channels moved, %u of %u moved at least SERVO_STEP from their "
                "true offset went towards it (%.1f %%), RMS error %.2f LSB\n",
                run.name, step, moved, toward, judged, judged ? 100.0 * toward / judged : 0.0,
                rms(offsets, nullptr));
  }
  env.run(3);

  // Offsets over APB for a sample, so that the figures rest on the block's table
  std::vector<int> spot = sparse_channels(16);
  if (run.all_depths)
    for (int lane = 0; lane < kLanes; ++lane)
      spot[size_t(lane)] = channel_of(lane, lane % 16, lane % 8);
  const std::vector<int32_t> read = read_offsets(env, spot);
  for (size_t i = 0; i < spot.size(); ++i)
    env.check(read[i] == offset_of(env.model.bank(env.model.offset_bank()), spot[i]),
              "offset of " + channel_text(spot[i]) + " read back as the figures took it");

  std::vector<bool> both(channels.size());
  int in_both = 0, close = 0;
  for (size_t i = 0; i < channels.size(); ++i) {
    both[i] = reached[i] && reached_before[i];
    if (!both[i]) continue;
    ++in_both;
    close += std::abs(offsets[i] - truth[i]) <= 2 * int32_t(p.step);
  }
  const double share = in_both ? 100.0 * close / in_both : 0;
  const double final_rms = rms(offsets, nullptr);
  const double factor = final_rms > 0 ? initial / final_rms : 0;
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  std::printf("%s: %d of %d channels that reached SERVO_MIN in each of the last two steps lie "
              "within 2 SERVO_STEP (%d LSB) of their true offset (%.2f %%)\n",
              run.name, close, in_both, 2 * int(p.step), share);
  std::printf("%s: RMS error over the %zu channels %.2f LSB before and %.2f LSB after, a factor of "
              "%.2f; %llu of %llu judged moves towards the true offset (%.1f %%)\n",
              run.name, channels.size(), initial, final_rms, factor,
              static_cast<unsigned long long>(toward_all),
              static_cast<unsigned long long>(judged_all),
              judged_all ? 100.0 * toward_all / judged_all : 0.0);
  std::printf("%s: run time %.0f s for %lld cycles\n", run.name, seconds,
              static_cast<long long>(env.cycle));
  env.check(env.model.servo().steps == uint32_t(run.steps), "every step completed");
  env.check(judged_all > 0 && toward_all * 4 >= judged_all * 3,
            "at least 75 % of the judged moves go towards the true offset");
  env.check(final_rms < initial, "the RMS error falls");
  if (run.figures) {
    env.check(in_both >= int(channels.size()) / 2 && close * 100 >= in_both * 99,
              "at least 99 % of the channels within 2 SERVO_STEP of their true offset");
    env.check(factor >= 5, "the RMS error falls by a factor of 5 or more");
  }
}

// Existing tests run with the servo on, the offset errors in the traffic and the default
// servo settings, so that every channel with cells on both sides of 0 moves at every step
std::function<void(Env&)> with_servo(std::function<void(Env&)> run) {
  return [run](Env& env) {
    env.events.draw_channel_errors(env.rng, kServoErrorRange);
    servo_at_bring_up = true;
    run(env);
    servo_at_bring_up = false;
    env.clear_hooks();
    const uint32_t steps = env.apb_read(kServoSteps, 0);
    std::printf("servo steps completed during the test: %u\n", steps);
    env.check(steps > 0, "the servo completed a step");
  };
}

// Traffic on the sparse mode, for tests whose purpose does not need the whole range of cell
// depths and energies. Their bring-up then takes about 15,800 cycles instead of 107,000.
std::function<void(Env&)> sparse(std::function<void(Env&)> run) {
  return [run](Env& env) {
    env.events.sparse_luts = true;
    run(env);
  };
}

}  // namespace

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"traffic", 200000, sparse([](Env& e) { test_traffic(e, 2000); })},
      {"accept", 900000, test_accept},
      {"vtx_time_physics", 300000, sparse(test_vtx_time_physics)},
      {"plateau", 120000, test_plateau},
      {"s0_zero", 120000, test_s0_zero},
      {"single_cell", 120000, test_single_cell},
      {"saturated_cell", 120000, test_saturated_cell},
      {"time_range", 120000, test_time_range},
      {"thirteen_seeds", 120000, test_thirteen_seeds},
      {"window_lane_error", 150000, sparse(test_window_lane_error)},
      {"orbit_len_32", 150000, sparse([](Env& e) { test_orbit_len(e, 32); })},
      {"orbit_len_33", 150000, sparse([](Env& e) { test_orbit_len(e, 33); })},
      {"orbit_len_34", 150000, sparse([](Env& e) { test_orbit_len(e, 34); })},
      {"orbit_len_100", 160000, sparse([](Env& e) { test_orbit_len(e, 100); })},
      {"core_rows_4_5", 120000, test_core_rows},
      {"load_then_traffic", 150000, test_load_then_traffic},
      {"bc0_first_cycle", 200000, sparse(test_bc0_first_cycle)},
      {"apb_first_cycle", 5000, test_apb_first_cycle},
      {"lane_errors", 200000, sparse(test_lane_errors)},
      {"skew", 200000, sparse(test_skew)},
      {"stuck_orbit", 200000, sparse(test_stuck_orbit)},
      {"commit_sweep", 600000, sparse(test_commit_sweep)},
      {"reset_mid_traffic", 200000, sparse(test_reset_mid_traffic)},
      {"monitor", 300000, sparse(test_monitor)},
      {"resync_bc0", 200000, sparse(test_resync)},
      {"apb_access", 50000, test_apb_access},
      {"spy_capture", 200000, sparse(test_spy)},
      // The request offsets are split over two tests, so that each half runs in parallel
      {"snapshot_boundary", 500000,
       sparse([](Env& e) { test_snapshot_boundary(e, {-1, 2, 60, 126}); })},
      {"snapshot_boundary_late", 500000,
       sparse([](Env& e) { test_snapshot_boundary(e, {128, 131, 134, 240}); })},
      {"health_boundary", 200000, sparse(test_health_boundary)},
      {"playback_late_header", 300000, sparse(test_playback_late_header)},
      {"halo_source", 400000, sparse(test_halo_source)},
      {"halo_forward", 300000, sparse(test_halo_forward)},
      {"halo_skew", 200000, sparse(test_halo_skew)},
      {"halo_lane_errors", 200000, sparse(test_halo_lane_errors)},
      {"halo_neighbour_reset", 200000, sparse(test_halo_neighbour_reset)},
      {"halo_strap_change", 200000, sparse(test_halo_strap_change)},
      {"halo_playback", 300000, sparse(test_halo_playback)},
      {"apb_back_to_back", 300000, sparse(test_apb_back_to_back)},
      {"apb_after_reset", 30000, test_apb_after_reset},
      {"apb_write_read", 300000, sparse(test_apb_write_read)},
      {"vtx_time_fallback", 200000, test_vtx_time_fallback},
      {"vtx_time_window", 200000, test_vtx_time_window},
      {"vtx_time_extremes", 200000, test_vtx_time_extremes},
      {"vtx_time_boundary", 250000, sparse(test_vtx_time_boundary)},
      {"vtx_time_spy", 200000, test_vtx_time_spy},
      {"vtx_time_reset", 300000, sparse(test_vtx_time_reset)},
      {"oot_veto_physics", 300000, sparse(test_oot_veto_physics)},
      {"oot_thr_boundary", 150000, test_oot_thr_boundary},
      {"oot_frac_boundary", 150000, test_oot_frac_boundary},
      {"oot_extremes", 150000, test_oot_extremes},
      {"oot_disabled", 150000, test_oot_disabled},
      {"oot_full_window", 150000, test_oot_full_window},
      {"oot_mask_previous", 150000, test_oot_mask_previous},
      {"oot_mask_current", 150000, test_oot_mask_current},
      {"oot_first_crossings", 150000, test_oot_first_crossings},
      {"oot_boundary_change", 250000, sparse(test_oot_boundary_change)},
      {"oot_playback", 250000, sparse(test_oot_playback)},
      {"oot_snapshot", 250000, sparse(test_oot_snapshot)},
      {"oot_reset_traffic", 300000, sparse(test_oot_reset_traffic)},
      {"oot_apb_after_reset", 30000, test_oot_apb_after_reset},
      {"tau_physics", 200000, sparse([](Env& e) { test_tau_physics(e, 1100, "tau_physics"); })},
      // Outside CI
      {"tau_physics_long", 900000,
       sparse([](Env& e) { test_tau_physics(e, 20000, "tau_physics_long"); })},
      {"tau_rules", 150000, test_tau_rules},
      {"tau_single_tower", 80000, test_tau_single_tower},
      {"tau_reset_value", 150000, sparse(test_tau_reset_value)},
      {"tau_core_window", 150000, test_tau_core_window},
      {"tau_veto", 80000, test_tau_veto},
      {"tau_boundary_change", 150000, sparse(test_tau_boundary_change)},
      {"tau_retune", 250000, sparse(test_tau_retune)},
      {"tau_playback", 150000, sparse(test_tau_playback)},
      {"tau_snapshot", 150000, sparse(test_tau_snapshot)},
      {"tau_reset_traffic", 200000, sparse(test_tau_reset_traffic)},
      {"servo_after_reset", 20000, test_servo_after_reset},
      {"servo_boundaries", 80000, test_servo_boundaries},
      {"servo_retune", 80000, test_servo_retune},
      {"servo_k16", 80000, test_servo_k16},
      {"servo_enable_disable", 150000, sparse(test_servo_enable_disable)},
      {"servo_resync", 150000, sparse(test_servo_resync)},
      {"servo_reset_pass", 80000, test_servo_reset_pass},
      {"servo_playback", 120000, sparse(test_servo_playback)},
      {"servo_monitor", 300000, sparse(with_servo(test_monitor))},
      {"servo_snapshot", 300000,
       sparse(with_servo([](Env& e) { test_snapshot_boundary(e, {-1}); }))},
      {"servo_convergence", 120000,
       [](Env& e) {
         test_servo_convergence(e, {"servo_convergence", 32, {4, 64, 0, 4, 16, 8}, 3, false});
       }},
      // Long forms, outside CI. Those of the physics tests and traffic load every LUT entry
      // and draw cells over every depth and energy. Cells on every depth cell give each channel
      // about 0.028 counted cells per crossing, so K = 16 orbits of 1,040 crossings give the
      // servo's long run about 460 counts per step, as depth 0 alone had
      {"servo_convergence_long", 3500000,
       [](Env& e) {
         test_servo_convergence(
             e, {"servo_convergence_long", 1040, {16, 64, 0, 4, 8, 100}, 14, true, true});
       }},
      {"traffic_long", 200000, [](Env& e) { test_traffic(e, 2000); }},
      {"vtx_time_physics_long", 300000, test_vtx_time_physics},
      {"oot_veto_physics_long", 300000, test_oot_veto_physics},
      {"snapshot_boundary_long", 500000,
       sparse([](Env& e) { test_snapshot_boundary(e, {-6, -1, 1, 2, 20, 60, 118, 124, 126}); })},
      {"snapshot_boundary_late_long", 500000,
       sparse([](Env& e) {
         test_snapshot_boundary(e, {128, 129, 130, 131, 132, 134, 140, 240, 250});
       })},
  };
  return cases;
}

}  // namespace tsk
