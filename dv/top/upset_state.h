// Random table upsets for the acceptance runs
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <tuple>

#include "env.h"

namespace tsk {

// Single-bit upsets in every table kind, one every so many launches, never in a word that may
// still hold an unrepaired upset. Offset words are hit only in the active offset bank while the
// servo accumulates, so that the scrubber repairs them before a pass writes that bank again,
// and every upset is then repaired by exactly one scrubber write-back.
class UpsetRain {
 public:
  UpsetRain(Env& env, int spacing, int reach) : env_(env), spacing_(spacing), reach_(reach) {}

  // The walk of every scrubber starts at the UPSET_EN write that completed in this cycle
  void start(int64_t walk_start);
  // From on_launch
  void launch(int64_t cycle);
  void stop() { running_ = false; }
  // The cycle by which every upset so far has been repaired
  int64_t repaired_by() const;

  std::array<uint64_t, kLutTables> hits{};
  uint64_t total() const;
  std::string text() const;

 private:
  int scrub_position(int scrubber, int64_t at) const;
  bool pick(int table, WordPlace& place);

  Env& env_;
  int spacing_, reach_;
  bool running_ = false;
  int64_t walk_start_ = 0;
  int64_t launches_ = 0;
  int next_table_ = 0;
  std::map<std::tuple<int, int, int>, int64_t> pending_;  // word, repair deadline
  std::array<int, 5> outstanding_{};
};

}  // namespace tsk
