// Top-level tests of the vertex time

#include "tests_common.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

namespace tsk {

using namespace addr;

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

namespace {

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

}  // namespace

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

}  // namespace tsk
