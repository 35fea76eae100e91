// Top-level tests of the datapath: traffic, directed jets and bank commits

#include "tests_common.h"
#include "upset_state.h"

#include <algorithm>
#include <array>
#include <chrono>
#include <cstdio>
#include <map>
#include <set>
#include <string>

namespace tsk {

using namespace addr;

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

// The customer's first use case: every lane full, pile-up up to 200, checked crossing by crossing,
// with single upsets in every table kind. A reach above 0 keeps each upset within that many
// words ahead of its scrubber, so that a short run ends soon after its last upset.
void test_accept(Env& env, uint64_t crossings, int reach) {
  const uint64_t kCrossings = crossings;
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
  env.reset();
  env.run(2);
  env.apb_write(kCtrl, 4, 0);
  env.run_until([&] { return !env.model.mem_init_running(); }, 9000, "the end of MEM_INIT");
  bring_up(env, 700, bank);
  env.apb_write(kServoCtrl, 1, 0);
  UpsetRain rain(env, 4, reach);
  auto upset_en = env.apb_post(true, kUpsetCtrl, 1);
  env.run_until([&] { return upset_en->done; }, 2000, "UPSET_EN write");
  rain.start(upset_en->end);
  env.on_launch = [&](int64_t launch, uint32_t) { rain.launch(launch); };
  const uint64_t start = env.model.launches();
  env.run_until([&] { return env.model.launches() - start >= kCrossings; },
                int64_t(kCrossings) * 11 + 100, "crossings");
  rain.stop();
  // Stopping off a launch cycle keeps the last generated crossing among the checked frames
  env.run(1);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  if (rain.repaired_by() > env.cycle) env.run(rain.repaired_by() - env.cycle);
  env.run(20);
  const uint32_t corrected = env.apb_read(kUpsetCorr, 0);
  const uint32_t uncorrectable = env.apb_read(kUpsetUncorr, 0);
  const uint32_t location = env.apb_read(kUpsetLoc, 0);
  const uint32_t err = env.apb_read(kErr, 0);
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
  std::printf("accept: single upsets by table: %s, %llu in all, UPSET_CORR %u, UPSET_UNCORR %u, "
              "UPSET_LOC %08x\n",
              rain.text().c_str(), static_cast<unsigned long long>(rain.total()), corrected,
              uncorrectable, location);
  std::printf("accept: run time %.0f s for %lld cycles\n", seconds,
              static_cast<long long>(env.cycle));

  // Acceptance
  env.check(generated >= kCrossings,
            "at least " + std::to_string(kCrossings) + " crossings generated");
  for (uint64_t hits : rain.hits) env.check(hits > 0, "upsets in every table kind");
  env.check(corrected == rain.total(), "every upset repaired once by its scrubber");
  env.check(uncorrectable == 0 && location == 0 && !(err >> 7 & 1),
            "no uncorrectable word found");
  env.check(all_full == generated, "five cell records on every lane of every crossing");
  // A short run may draw no crossing at exactly the largest pile-up
  if (kCrossings >= 2000)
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
  // A step takes two orbits of 700 crossings, more than a short run has
  if (kCrossings >= 2000) env.check(steps > 0, "servo steps completed");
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

}  // namespace tsk
