// Top-level tests of the narrow-jet and tau classifier

#include "tests_common.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

namespace tsk {

using namespace addr;

namespace {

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

}  // namespace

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

namespace {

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

}  // namespace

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

namespace {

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

}  // namespace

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
  tau_traffic(env.events);
  const PlaybackRun run = capture_and_play(env, tau_settings(), 1, "tau_playback");

  uint32_t tau = 0, narrow_delayed = 0;
  for (const auto& seen : run.captured) {
    tau += seen_summary(seen).tau;
    narrow_delayed += seen_summary(seen).narrow_delayed;
  }
  std::printf("tau_playback: capture in orbit %d, playback in orbit %d: %d crossings compared, %d "
              "words differ; the capture has %u tau jets and %u narrow delayed jets\n",
              run.capture_orbit, run.played, run.compared, run.differ, tau, narrow_delayed);
  env.check(run.compared == int(kPlaybackOrbitLen) && run.differ == 0,
            "the playback gives the capture's output");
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

}  // namespace tsk
