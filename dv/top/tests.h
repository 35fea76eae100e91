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

// Shape settings for the generator's τ-like objects and broad jets at W = 9 and C = 3. A τ-like
// object keeps at least 90 % of its ET in one to three adjacent towers, which a 3 × 3 core
// around its hottest tower holds, while a broad jet of width 1.5 towers has about half of its ET
// in that core. NARROW_FRAC 192 (three quarters) lies between the two with room for the pile-up
// that subtraction leaves in the window. The isolation limit of a bin is a fifth of its upper
// edge plus 24 counts of pile-up, and TAU_ET_MIN keeps cores below the objects' ET range out.
constexpr uint32_t kTauPhysicsWindow = 3, kTauPhysicsCore = 1, kTauPhysicsNarrowFrac = 192;
constexpr uint32_t kTauPhysicsCoreMin = 40;
constexpr uint32_t kTauPhysicsEtLow = 60, kTauPhysicsEtHigh = 300;
inline uint32_t tau_physics_iso(int bin) {
  // Upper ET edge of each bin as make_bank sets the edges, 16 (i + 1) + 2 i^2
  const uint32_t upper = bin < 15 ? uint32_t(16 * (bin + 1) + 2 * bin * bin) : 700;
  return 24 + upper / 5;
}

struct TestCase {
  std::string name;
  int64_t max_cycles;
  std::function<void(Env&)> run;
};

const std::vector<TestCase>& test_cases();

}  // namespace tsk
