// Four blocks in a 2 x 2 chip, joined by their exchange streams
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "env.h"

namespace tsk {

constexpr int kInstances = 4;
constexpr int kChipTowers = 40;
constexpr int kChipBlocks = 10;
constexpr int kNoStream = -1;

// In-stream that a lane takes under a strap, from the source-select rule
int chip_lane_source(uint32_t strap, int lane);

// Energies and cells of one crossing over the whole chip
struct ChipEvent {
  std::array<std::array<uint32_t, kChipTowers>, kChipTowers> et{};
  std::array<std::vector<Event::Cell>, kChipBlocks * kChipBlocks> cells;
  std::array<uint32_t, kChipBlocks * kChipBlocks> count{};
  bool vertex = true;
  int32_t z = 0;
  bool vtx_t_valid = false;
  int32_t vtx_t = 0;
  double collision = 0;
  int pileup = 0;
  // Jets in chip towers, leakage of the crossing before among them
  std::vector<Event::JetTruth> jets;
  bool leakage = false;
};

struct ChipSettings {
  EventSettings events;
  // Jets centred within these global rows or columns, or anywhere when low is negative
  int jet_band_low = -1, jet_band_high = -1;
  // Cells on depth 0 with energies on a grid, so that bring-up loads only the LUT entries
  // they use. A full load takes about 94,000 cycles.
  bool sparse_luts = false;
  // MEM_INIT in every block after reset, ahead of the configuration
  bool mem_init = false;
};

class Chip {
 public:
  struct Instance {
    char name;
    int row, col;    // global tower of region tower 0,0
    uint32_t strap;  // halo_src_i
    std::array<int, kHaloDirs> neighbour;
    std::array<int, kLanes> source;  // in-stream or kNoStream
    std::array<int, kLanes> owner, owner_lane;
  };

  Chip(const std::string& test, uint64_t seed, int64_t max_cycles);

  // Clocking, all four in lockstep
  void step();
  void run(int64_t cycles);
  bool run_until(const std::function<bool()>& done, int64_t limit, const std::string& what);
  int64_t cycle() const { return env[0]->cycle; }

  void reset_all(int low_cycles = 5);
  void bring_up(uint32_t orbit_len, uint32_t recover = 16);
  void post_bank(int index, bool luts);
  void post_write(int index, uint32_t addr, uint32_t data);
  uint32_t apb_read(int index, uint32_t addr);
  bool apb_idle() const;
  void traffic(bool on);

  // Crossing timer shared by every instance through bc0_i
  bool launches_at(int64_t cycle, uint32_t& crossing) const;
  int64_t next_bc0_after(int64_t cycle) const;
  const ChipEvent* event_at(int64_t launch) const;

  void check(bool ok, const std::string& what);
  // Tower energies the model of a block worked on against the chip's event, lane by lane
  void check_towers(int index, const OutFrame& expect);
  void detach_hooks();
  int finish();

  // Test hooks: an instance's link frames after the chip's own edits, and each chip event
  std::array<std::function<void(LaneFrame&)>, kInstances> edit_frame;
  std::function<void(const ChipEvent&)> on_event;

  std::array<std::unique_ptr<Env>, kInstances> env;
  std::array<Instance, kInstances> inst;
  std::array<Bank, kInstances> bank;
  // Offset error of every channel of each block, by its own lanes: the cells of a link arrive
  // this much later than the loaded table of the block that owns the link says. Empty for none.
  // A block that takes the link from a neighbour sees the same cells through its own table.
  std::array<std::vector<int32_t>, kInstances> offset_error;
  ChipSettings settings;
  Rng rng;
  uint32_t orbit_len = 3564;
  int64_t t0 = -1;

  int block_of(int index, int lane) const;  // global block of an instance lane

 private:
  void install_hooks(int index);
  // previous is the chip event launched just before, or null
  ChipEvent generate(const ChipEvent* previous);
  Event view(int index, const ChipEvent& ev) const;
  void decoy(LaneFrame& frame);
  void drive_links(int index, int64_t launch, uint32_t crossing);
  void compose_inputs(int index, PortsIn& in);
  void fail(const std::string& text);

  std::string test_;
  bool traffic_ = false;
  bool solo_ = false;
  std::array<XchgOut, kInstances> out_{};
  std::deque<std::pair<int64_t, ChipEvent>> events_;
  std::array<std::pair<int, int>, kChipBlocks * kChipBlocks> block_owner_{};  // instance, lane
  int failures_ = 0;
  int printed_ = 0;
  uint64_t towers_checked_ = 0, towers_wrong_ = 0;
};

struct ChipTestCase {
  std::string name;
  int64_t max_cycles;
  std::function<void(Chip&)> run;
};

const std::vector<ChipTestCase>& chip_test_cases();
void test_upset_chip(Chip& chip);
int run_chip_test(const ChipTestCase& test, uint64_t seed);

}  // namespace tsk
