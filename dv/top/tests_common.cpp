#include "tests_common.h"

#include <algorithm>
#include <cstdio>

namespace tsk {

using namespace addr;

// Bring-up

BankSettings standard_settings() { return BankSettings{}; }

bool servo_at_bring_up = false;

void bring_up(Env& env, uint32_t orbit_len, const Bank& bank, bool traffic) {
  env.reset();
  env.run(2);
  env.apb_write(kOrbitLen, orbit_len);
  env.load_bank(bank);
  env.traffic(traffic);
  env.bc0_at(env.cycle + 7);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
  if (servo_at_bring_up) env.apb_write(kServoCtrl, 1);
}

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

Bank standard_bank(Env& env, const BankSettings& settings) {
  Rng config(env.rng.bits());
  return make_bank(config, settings);
}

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

void finish_resync(Env& env, uint32_t strap) {
  const int64_t ready = std::max(env.model.drain_cycle(), env.model.last_x0_launch() + 352);
  if (ready > env.cycle) env.run(ready - env.cycle);
  env.halo_src = strap;
  env.bc0_at(env.cycle + 3);
  env.run_until([&] { return env.model.synced(); }, 100, "resynchronization");
}

void retune(Env& env, const Bank& next, int64_t limit) {
  env.load_changes(next);
  env.apb_write(kCtrl, 1);
  const int before = env.model.active_bank();
  env.run_until([&] { return env.model.active_bank() != before; }, limit, "swap");
}

// Towers, cells and output words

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
              bool saturated, int depth) {
  const int lane = lane_of(row, col), tower = tower_of(row, col);
  Event::Cell cell{lane, tower, depth, energy, 0, saturated};
  cell.raw = raw_time(bank, lane, tower, depth, energy, z_bin(bank, ev.vertex ? ev.z : 0), t_true);
  ev.cells[lane].push_back(cell);
  ev.count[lane] = uint32_t(ev.cells[lane].size());
}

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

SeenSummary seen_summary(const std::array<Frame, kOutLanes>& seen) {
  return {seen[0][10] >> 28 & 15, seen[0][10] >> 24 & 15, seen[3][10] >> 7 & 15,
          seen[3][10] >> 11 & 15, seen[0][10] & 0x1FFFFF, seen[3][10] & 0x7F,
          bool(seen[3][10] >> 15 & 1), seen[3][10] >> 16 & 15, seen[3][10] >> 20 & 15,
          seen[3][10] >> 24 & 15, seen[3][10] >> 28};
}

bool find_jet(const std::array<Frame, kOutLanes>& seen, int row, int col, SeenJet& jet) {
  for (int rank = 0; rank < kMaxJets; ++rank) {
    jet = seen_jet(seen, rank);
    if (jet.valid && jet.row == row && jet.col == col) return true;
  }
  return false;
}

std::string at(int row, int col) { return std::to_string(row) + "," + std::to_string(col); }

// Out-of-time veto and shape flags

VetoRegs veto_regs(const Bank& b) {
  return {b.window & 3,        b.seed_thr & 0x3FF,      b.pu_en & 1,      b.oot_en & 1,
          b.oot_thr & 0x1FFFF, b.oot_frac & 0x3FF,      b.thr_delayed,    b.thr_early,
          b.tau_core & 3,      b.narrow_frac & 0x1FF,   b.tau_et_min & 0x7FFF, b.tau_iso};
}

int core_half_of(uint32_t tau_core, int half) { return std::min({int(tau_core & 3), 2, half}); }

Shape shape_rule(uint32_t e_core, uint32_t et, uint32_t tau_iso_limit, uint32_t narrow_frac,
                 uint32_t tau_et_min) {
  Shape s;
  s.e_core = e_core;
  s.e_iso = et - e_core;
  s.narrow = uint64_t(256) * e_core >= uint64_t(narrow_frac) * et;
  s.tau = s.narrow && e_core >= tau_et_min && s.e_iso <= tau_iso_limit;
  return s;
}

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

bool VetoCheck::frame(const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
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

void VetoCheck::print(const char* test) const {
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

void spread_sum(Event& ev, int row, int col, int half, uint32_t sum) {
  for (int r = row - half; r <= row + half; ++r)
    for (int c = col - half; c <= col + half; ++c) {
      const uint32_t part = std::min<uint32_t>(sum, 1023);
      ev.et[r][c] = part;
      sum -= part;
    }
}

void finish_veto_test(Env& env, const VetoCheck& check, const char* name) {
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  check.print(name);
  env.check(check.counts.frames > 0 && check.counts.untraced == 0, "every frame traced");
}

PlaybackRun capture_and_play(Env& env, const BankSettings& settings, int orbits_before,
                             const char* name) {
  static_assert(kPlaybackOrbitLen == SPY_DEPTH, "one orbit fills the spy");
  constexpr uint32_t kOrbitLen = kPlaybackOrbitLen;
  env.skew.fill(0);
  env.lanes.quiet_idle = true;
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

  bring_up(env, kOrbitLen, standard_bank(env, settings));
  env.run(11 * orbits_before * kOrbitLen);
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
  finish_veto_test(env, check, name);

  // The hooks refer to this function's locals
  env.clear_hooks();

  PlaybackRun run;
  run.capture_orbit = capture_orbit;
  run.played = played;
  for (uint32_t n = 0; n < kOrbitLen; ++n) {
    auto a = frames.find(launch_of[{capture_orbit, n}]), b = frames.find(launch_of[{played, n}]);
    if (a == frames.end() || b == frames.end()) {
      env.check(false, "frames of crossing " + std::to_string(n) + " in both orbits");
      continue;
    }
    ++run.compared;
    for (int k = 0; k < kOutLanes; ++k)
      for (int i = 0; i < kWords; ++i) run.differ += a->second[k][i] != b->second[k][i];
    run.captured.push_back(a->second);
  }
  return run;
}

void tau_traffic(EventSettings& events) {
  events.tau_rate = 1.0;
  events.broad_rate = 1.0;
  events.tau_et_min = events.broad_et_min = int(kTauPhysicsEtLow);
  events.tau_et_max = events.broad_et_max = int(kTauPhysicsEtHigh);
  events.tau_delayed_fraction = 0.3;
  events.broad_delayed_fraction = 0.2;
}

// Calibration servo

void set_servo(Bank& bank, const ServoParams& p) {
  bank.servo_orbits = p.orbits;
  bank.servo_win = p.win;
  bank.servo_emin = p.emin;
  bank.servo_step = p.step;
  bank.servo_dead = p.dead;
  bank.servo_min = p.min;
}

std::string params_text(const ServoParams& p) {
  return "K " + std::to_string(p.orbits) + ", SERVO_WIN " + std::to_string(p.win) +
         ", SERVO_EMIN " + std::to_string(p.emin) + ", SERVO_STEP " + std::to_string(p.step) +
         ", SERVO_DEAD " + std::to_string(p.dead) + ", SERVO_MIN " + std::to_string(p.min);
}

// Back-to-back APB bursts

namespace {

bool in_table(uint32_t a, uint32_t base, uint32_t entries) {
  return a >= base && a < base + 4 * entries && !(a & 3);
}

bool is_register(uint32_t a) {
  if (a & 3) return false;
  return a <= kUpsetVote || (a >= kWindow && a <= kTauEtMin) || in_table(a, kZEdge, 15) ||
         in_table(a, kEtEdge, 15) || (a >= kServoOrbits && a <= kServoMin) || a == kMonCtrl ||
         a == kSnapOrbit || a == kSnapSkipped || a == kSpyCtrl;
}

}  // namespace

uint32_t field_mask(uint32_t a) {
  switch (a) {
    case kIrqEn:
      return 0xFF;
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

void Burst::run(const std::string& name, int first_idle, int64_t limit) {
  name_ = name;
  env_.check(env_.apb.idle(), name_ + ": APB queue empty before the burst");
  for (size_t i = 0; i < steps.size(); ++i)
    steps[i].txn = env_.apb_post(steps[i].write, steps[i].addr, steps[i].data, steps[i].strb,
                                 i == 0 ? first_idle : 0);
  const auto last = steps.back().txn;
  env_.run_until([&] { return last->done; }, limit, name_);
  check();
}

BurstAccess& Burst::add(bool write, uint32_t addr, uint32_t data, uint32_t strb) {
  BurstAccess a;
  a.write = write;
  a.addr = addr;
  a.data = data;
  a.strb = strb;
  a.wait = is_register(addr) ? Wait::kRegister : Wait::kBounded;
  steps.push_back(a);
  return steps.back();
}

void Burst::check() {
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

void run_from_edge_3(Env& env, Burst& b, const std::string& name) {
  const int64_t edge_3 = env.cycle + 3;
  b.err4 = 0;
  b.run(name, 2);
  env.check(b.setup(0) == edge_3, name + ": first setup phase in cycle " +
                                      std::to_string(b.setup(0)) + ", edge 3 is cycle " +
                                      std::to_string(edge_3));
}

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

int64_t swap_after_sync(Env& env, BurstStats& stats) {
  env.run(2);
  env.apb_write(kOrbitLen, 32);
  env.bc0_at(env.cycle + 5);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
  const int64_t swap = arm_commit(env, stats, 0x1);
  env.run(swap + 1 - env.cycle);
  return swap;
}

}  // namespace tsk
