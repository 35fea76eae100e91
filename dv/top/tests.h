#pragma once

#include <functional>
#include <string>
#include <vector>

#include "env.h"

namespace tsk {

// Veto thresholds for the generator's leakage, which brings back a fraction f of every jet of
// a crossing in the next one, late. A jet made by it has about f times the ET that the crossing
// before left in its window, so E_prev / ET is about 1/f, 2 at the generator's f = 0.5 and
// above 1 for any f below 1. A genuine delayed jet away from the jets of the crossing before
// sees only what pile-up subtraction left of that crossing, a small part of its own ET. We veto
// from E_prev = ET on (OOT_FRAC 256), a factor of 1/f below the leakage. A leakage seed needs
// SEED_THR (24) in a tower that held at least 24 / f = 48 in the crossing before, and that
// tower lies in its window. OOT_THR 40 stays below that with room for the pile-up that the seed
// tower adds, and keeps small genuine jets from being vetoed by pile-up left in their window.
constexpr uint32_t kOotPhysicsThr = 40;
constexpr uint32_t kOotPhysicsFrac = 256;

// Shape settings for the generator's τ-like objects and broad jets at W = 9 and C = 3 with a
// pile-up of 120, chosen from the generator's shapes before any run on the design. Over objects
// of ET 100 to 300, 95 % of the τ-like ones keep 256 E_core / ET at 153 or more and 95 % of the
// broad ones stay at 125 or less, so NARROW_FRAC lies at 150. The τ-like objects' E_iso stays at
// 97 or less for 95 % of them and grows with ET (their share outside the core is up to a tenth),
// so the isolation limit of a bin is 80 counts of pile-up plus a sixth of its upper ET edge.
// A broad jet's central tower holds about 7 % of its ET, so SEED_THR 8 is needed for it to seed
// near its centre at all. Delayed objects are late by 500 to 800 time LSB, which the window's
// prompt pile-up cells pull down to a jet time of 130 LSB or more for 95 % of them, well above a
// THR_DELAYED of 50 LSB (800 in 1/16).
constexpr uint32_t kTauPhysicsWindow = 3, kTauPhysicsCore = 1, kTauPhysicsNarrowFrac = 150;
constexpr uint32_t kTauPhysicsCoreMin = 40, kTauPhysicsSeedThr = 8;
constexpr uint32_t kTauPhysicsEtLow = 100, kTauPhysicsEtHigh = 300;
constexpr int kTauPhysicsDelayMin = 500, kTauPhysicsDelayMax = 800;
constexpr int32_t kTauPhysicsThrDelayed = 800;
inline uint32_t tau_physics_iso(int bin) {
  // Upper ET edge of each bin as make_bank sets the edges, 16 (i + 1) + 2 i^2
  const uint32_t upper = bin < 15 ? uint32_t(16 * (bin + 1) + 2 * bin * bin) : 700;
  return 80 + upper / 6;
}

struct TestCase {
  std::string name;
  int64_t max_cycles;
  std::function<void(Env&)> run;
};

const std::vector<TestCase>& test_cases();

}  // namespace tsk
