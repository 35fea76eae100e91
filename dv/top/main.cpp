#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>

#include "chip.h"
#include "tests.h"
#include "verilated.h"

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc) {
      name = argv[++i];
    } else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (!std::strcmp(argv[i], "--list")) {
      for (const auto& t : tsk::test_cases()) std::printf("%s\n", t.name.c_str());
      for (const auto& t : tsk::chip_test_cases()) std::printf("%s\n", t.name.c_str());
      return 0;
    }
  }

  const tsk::TestCase* test = nullptr;
  for (const auto& t : tsk::test_cases())
    if (t.name == name) test = &t;
  // Chip tests clock four blocks of their own
  for (const auto& t : tsk::chip_test_cases())
    if (!test && t.name == name) return tsk::run_chip_test(t, seed);
  if (!test) {
    std::printf("unknown test '%s'\n%s: 0 passed, 1 failed\n", name.c_str(), name.c_str());
    return 1;
  }

  std::printf("test %s seed %llu OUT_LATENCY %d SPY_DEPTH %d\n", name.c_str(),
              static_cast<unsigned long long>(seed), OUT_LATENCY, SPY_DEPTH);
  tsk::Env env(name, seed, test->max_cycles);
  try {
    test->run(env);
  } catch (const tsk::Watchdog& w) {
    env.check(false, w.what());
  } catch (const std::exception& e) {
    env.check(false, std::string("exception: ") + e.what());
  }
  env.clear_hooks();
  return env.finish();
}
