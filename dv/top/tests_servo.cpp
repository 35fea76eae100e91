// Top-level tests of the calibration servo

#include "tests_common.h"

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

using namespace addr;

namespace {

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

ServoParams servo_params(const Bank& bank) {
  return {bank.servo_orbits & 0x1F, bank.servo_win & 0xFFF, bank.servo_emin & 0xFFF,
          bank.servo_step & 0xFF,   bank.servo_dead & 0xFF, bank.servo_min & 0x1FFF};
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
Bank servo_bank(Env& env, const ServoParams& params) {
  env.events.draw_channel_errors(env.rng, kServoErrorRange);
  Bank bank = standard_bank(env);
  set_servo(bank, params);
  return bank;
}

const ServoParams kTrafficServo{1, 64, 0, 2, 16, 4};

}  // namespace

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

namespace {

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

}  // namespace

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

namespace {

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

}  // namespace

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

// Convergence of the offsets under traffic, the run as tests.h describes it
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

}  // namespace tsk
