#pragma once

#include <functional>
#include <string>
#include <vector>

#include "env.h"

namespace tsk {

struct TestCase {
  std::string name;
  int64_t max_cycles;
  std::function<void(Env&)> run;
};

const std::vector<TestCase>& test_cases();

}  // namespace tsk
