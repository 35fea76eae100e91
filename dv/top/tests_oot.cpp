// Top-level tests of the out-of-time veto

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

namespace {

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

}  // namespace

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

namespace {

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

}  // namespace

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

namespace {

// Generator traffic with leakage into every crossing and the veto at the physics settings
BankSettings oot_settings() {
  BankSettings s;
  s.oot_en = 1;
  s.oot_thr = kOotPhysicsThr;
  s.oot_frac = kOotPhysicsFrac;
  return s;
}

}  // namespace

// Capture of an orbit with leakage and the veto on, and its playback while the live lanes
// carry other crossings. The played orbit must give every output word of the captured one.
void test_oot_playback(Env& env) {
  env.events.oot_probability = 1;
  const PlaybackRun run = capture_and_play(env, oot_settings(), 2, "oot_playback");

  uint32_t vetoed = 0, with_e_prev = 0;
  for (const auto& seen : run.captured) {
    vetoed += seen_summary(seen).vetoed;
    for (int rank = 0; rank < kMaxJets; ++rank) with_e_prev += seen_jet(seen, rank).e_prev > 0;
  }
  std::printf("oot_playback: capture in orbit %d, playback in orbit %d: %d crossings compared, %d "
              "words differ; the capture has %u vetoed jets and %u jets with E_prev\n",
              run.capture_orbit, run.played, run.compared, run.differ, vetoed, with_e_prev);
  env.check(run.compared == int(kPlaybackOrbitLen) && run.differ == 0,
            "the playback gives the capture's output");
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

}  // namespace tsk
