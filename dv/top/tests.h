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

struct TestCase {
  std::string name;
  int64_t max_cycles;
  std::function<void(Env&)> run;
};

const std::vector<TestCase>& test_cases();

}  // namespace tsk
