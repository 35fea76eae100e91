// Top-level tests of the APB interface

#include "tests_common.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

namespace tsk {

using namespace addr;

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
  timed(false, 0x5C, 0, true);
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

namespace {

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

}  // namespace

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
    b.read(kIrqEn, 0xD5);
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
    b.bad_read(0x5C);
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
  // cycle already returns p, and the read ahead of it still returns q.
  swap = arm_commit(env, stats, 0x1 | p << 2);
  {
    env.check(bank_q.t0 != t0, "T0 differs between the banks");
    env.run(swap - 7 - env.cycle);
    Burst b(env, stats);
    b.write(kIrqEn, 0);
    b.read(kT0, bank_q.t0);
    b.read(kT0, t0);
    b.read(kStatus, 0x11 | q << 2, 0x1F);
    b.read(walk, walk_early);
    b.read(kSeedThr, bank_p.seed_thr);
    b.run("third swap", 0, OUT_LATENCY + 400);
    env.check(b.setup(1) + 1 == swap - 3 && b.setup(2) + 1 == swap,
              "T0 reads with their first access cycles in cycles " + std::to_string(swap - 3) +
                  " and " + std::to_string(swap) + ", the swap");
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
    b.bad_read(0x5C);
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

namespace {

std::string word_text(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

void placed_read(Env& env, uint32_t address, int64_t first, uint32_t expect,
                 const std::string& what) {
  auto t = access_at(env, false, address, 0, first, what);
  const bool lut = address >= kOffset;
  env.check(lut ? t->end >= first + 2 && t->end <= t->setup + 32 : t->end == first + 1,
            what + ": completed in cycle " + std::to_string(t->end) + ", first access cycle " +
                std::to_string(first));
  env.check(!t->slverr && t->rdata == expect,
            what + ": read " + word_text(t->rdata) + (t->slverr ? " with PSLVERR" : "") +
                ", expected " + word_text(expect));
}

}  // namespace

void test_reads_at_launch(Env& env) {
  constexpr int64_t kOrbitLength = 32;
  const uint32_t walk = kWalk + 4 * 77;
  const uint32_t phase_10 = 10u << 16;

  // Both banks take the first values while the block is not synchronized
  std::array<uint32_t, 2> seed_thr = {0x0A5, 0x0A5}, walk_value = {0x0123, 0x0123};
  env.reset();
  env.run(2);
  env.apb_write(kOrbitLen, kOrbitLength, 0);
  env.apb_write(kSeedThr, seed_thr[0], 0);
  env.apb_write(walk, walk_value[0], 0);
  env.apb_wait();
  const int64_t t0 = env.cycle + 4;
  env.bc0_at(t0);
  auto launch = [&](int64_t n) { return t0 + 11 * n; };

  // CROSSING and ORBIT at launches and in the cycle before, N counted on across orbits
  placed_read(env, kCrossing, launch(0), 0x000F0000u,
              "CROSSING at the synchronizing launch T_0, seen only from T_0 + 1");
  env.check(env.model.synced() && env.model.last_x0_launch() == t0,
            "the block synchronized at T_0 = " + std::to_string(t0));
  placed_read(env, kCrossing, launch(1), 1, "CROSSING at T_1");
  placed_read(env, kCrossing, launch(2) - 1, 1 | phase_10, "CROSSING at T_2 - 1");
  placed_read(env, kCrossing, launch(12), 12, "CROSSING at T_12");
  placed_read(env, kCrossing, launch(13) - 1, 12 | phase_10, "CROSSING at T_13 - 1");
  placed_read(env, kOrbit, launch(20), 0, "ORBIT in orbit 0");
  placed_read(env, kCrossing, launch(31), 31, "CROSSING at T_31");
  placed_read(env, kCrossing, launch(32) - 1, 31 | phase_10,
              "CROSSING in the cycle before the crossing 0 of orbit 1");
  placed_read(env, kCrossing, launch(64), 0, "CROSSING at the crossing 0 of orbit 2");
  placed_read(env, kCrossing, launch(64 + 12), 12, "CROSSING at crossing 12 of orbit 2");
  placed_read(env, kOrbit, launch(96) - 1, 2,
              "ORBIT in the cycle before the crossing 0 of orbit 3");
  placed_read(env, kOrbit, launch(128), 4, "ORBIT at the crossing 0 of orbit 4");

  // One access per swap, placed at the swap T_s, in the cycle before or after it. Ahead of
  // each swap SEED_THR and the WALK entry get new values in the shadow bank, once the last
  // swap's hold has ended (240 cycles after it), and COMMIT is armed.
  enum Target { kStatusAt, kStatusBefore, kCtrlAt, kCtrlBefore, kSeedAt, kSeedBefore, kWalkAt,
                kWalkBefore, kWriteAt, kHoldAfter };
  const Target targets[] = {kStatusAt,   kStatusBefore, kCtrlAt, kCtrlBefore, kSeedAt,
                            kSeedBefore, kWalkAt,       kWalkBefore, kWriteAt, kHoldAfter};
  int active = 0;
  int64_t orbit = 4;
  int round = 0;
  for (const Target target : targets) {
    const int64_t before = launch(kOrbitLength * orbit);
    const int64_t swap = launch(kOrbitLength * (orbit + 1));
    const int old_shadow = active ^ 1;
    ++round;
    if (env.cycle < before + 250) env.run(before + 250 - env.cycle);
    seed_thr[old_shadow] = 0x100 + 0x11 * uint32_t(round);
    walk_value[old_shadow] = 0x0800 + 0x13 * uint32_t(round);
    env.apb_write(kSeedThr, seed_thr[old_shadow], 0);
    env.apb_write(walk, walk_value[old_shadow], 0);
    env.apb_write(kCtrl, 1, 0);
    env.check(env.cycle < swap - 8, "commit armed ahead of the swap at " + std::to_string(swap));

    const std::string at = " at T_s = " + std::to_string(swap);
    switch (target) {
      case kStatusAt:
        placed_read(env, kStatus, swap, 0x1 | old_shadow << 2, "STATUS" + at);
        break;
      case kStatusBefore:
        placed_read(env, kStatus, swap - 1, 0x3 | active << 2, "STATUS at T_s - 1" + at);
        break;
      case kCtrlAt:
        placed_read(env, kCtrl, swap, 0, "CTRL" + at);
        break;
      case kCtrlBefore:
        placed_read(env, kCtrl, swap - 1, 1, "CTRL at T_s - 1" + at);
        break;
      case kSeedAt:
        placed_read(env, kSeedThr, swap, seed_thr[active], "SEED_THR" + at);
        break;
      case kSeedBefore:
        placed_read(env, kSeedThr, swap - 1, seed_thr[old_shadow], "SEED_THR at T_s - 1" + at);
        break;
      case kWalkAt:
        placed_read(env, walk, swap, walk_value[active], "WALK entry" + at);
        break;
      case kWalkBefore:
        placed_read(env, walk, swap - 1, walk_value[old_shadow], "WALK entry at T_s - 1" + at);
        break;
      case kWriteAt: {
        // Accepted ahead of the swap, so it lands in the bank that becomes active, unheld
        const uint32_t value = 0x3C3;
        auto t = access_at(env, true, kSeedThr, value, swap + 1, "SEED_THR write set up" + at);
        env.check(!t->slverr && t->end == swap + 1,
                  "SEED_THR write set up" + at + " completed in cycle " + std::to_string(t->end) +
                      ", expected " + std::to_string(swap + 1) + " (not held)");
        seed_thr[old_shadow] = value;
        break;
      }
      case kHoldAfter:
        placed_read(env, kStatus, swap + 1, 0x11 | old_shadow << 2, "STATUS at T_s + 1" + at);
        break;
    }
    env.check(env.model.last_x0_launch() == swap && env.model.active_bank() == old_shadow,
              "the banks swapped at T_s = " + std::to_string(swap));
    active = old_shadow;

    // After the swap reads return the old active bank
    placed_read(env, kSeedThr, swap + 20, seed_thr[active ^ 1], "SEED_THR after the swap" + at);
    placed_read(env, walk, swap + 30, walk_value[active ^ 1], "WALK entry after the swap" + at);
    ++orbit;
  }
  std::printf("reads_at_launch: %d swaps, T_0 %lld, last swap %lld\n", round,
              static_cast<long long>(t0), static_cast<long long>(launch(kOrbitLength * orbit)));
}

void test_apb_read_pwdata(Env& env) {
  std::map<int64_t, uint32_t> pwdata;
  env.edit_inputs = [&](PortsIn& in) {
    if (in.psel) pwdata[env.cycle] = in.pwdata;
  };
  Rng local(env.rng.bits());
  const uint32_t walk = kWalk + 4 * 300;
  uint64_t reads = 0, varied_cycles = 0;
  int64_t most_waits = 0;

  // PWDATA must differ from one cycle to the next from the setup phase to the completion
  auto varied_read = [&](uint32_t address, uint32_t expect, int idle, const std::string& what) {
    auto t = env.apb_post(false, address, 0, 0xF, idle);
    t->vary_pwdata = true;
    env.run_until([&] { return t->done; }, 200, what);
    bool changed = t->end > t->setup;
    for (int64_t c = t->setup + 1; c <= t->end; ++c) {
      auto now = pwdata.find(c), last = pwdata.find(c - 1);
      changed = changed && now != pwdata.end() && last != pwdata.end() &&
                now->second != last->second;
    }
    env.check(changed, what + ": PWDATA steady in a cycle from the setup phase to the completion");
    env.check(!t->slverr && t->rdata == expect, what + ": read " + word_text(t->rdata) +
                                                    (t->slverr ? " with PSLVERR" : "") +
                                                    ", expected " + word_text(expect));
    const int64_t waits = t->end - t->setup - 1;
    env.check(address >= kOffset ? waits >= 2 : waits == 1,
              what + ": " + std::to_string(waits) + " wait states");
    ++reads;
    varied_cycles += uint64_t(t->end - t->setup);
    most_waits = std::max(most_waits, waits);
  };

  auto round = [&](const std::string& name) {
    const uint32_t irq_en = local.bits() & 0xFF, walk_value = local.bits() & 0x1FFF;
    env.apb_write(kIrqEn, irq_en, 0);
    env.apb_write(walk, walk_value, 0);
    for (int i = 0; i < 12; ++i) {
      const int idle = local.uniform(0, 12);
      varied_read(kId, 0x54534B31, idle, name + " ID");
      varied_read(kIrqEn, irq_en, local.uniform(0, 3), name + " IRQ_EN");
      varied_read(walk, walk_value, local.uniform(0, 3), name + " WALK entry");
    }

    // PSEL high from a write through a varied read to the next write
    const uint32_t next = walk_value ^ 0x1555;
    env.apb_post(true, walk, next, 0xF, 0);
    varied_read(walk, next, 0, name + " WALK entry right after its write");
    env.apb_post(true, kIrqEn, 0, 0xF, 0);
    varied_read(kIrqEn, 0, 0, name + " IRQ_EN right after its write");
  };

  env.reset();
  env.run(2);
  round("not synchronized:");
  env.apb_write(kOrbitLen, 32, 0);
  env.bc0_at(env.cycle + 4);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
  round("synchronized:");
  env.clear_hooks();
  std::printf("apb_read_pwdata: %llu reads, PWDATA changed in %llu cycles, up to %lld wait "
              "states\n",
              static_cast<unsigned long long>(reads),
              static_cast<unsigned long long>(varied_cycles), static_cast<long long>(most_waits));
}

}  // namespace tsk
