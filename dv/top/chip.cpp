#include "chip.h"

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <exception>
#include <map>

#include "tests.h"
#include "upset_state.h"

namespace tsk {

using namespace addr;

namespace {

// Exchange geometry

int stream_direction(int stream) { return stream < 24 ? stream / 6 : stream - 20; }

int opposite_direction(int direction) { return direction < 4 ? direction ^ 1 : 11 - direction; }

int stream_base(int direction) { return direction < 4 ? 6 * direction : 20 + direction; }

int direction_streams(int direction) { return direction < 4 ? 6 : 1; }

int sent_lane(int stream) {
  static const int corner[] = {7, 10, 25, 28};
  const int k = stream % 6;
  switch (stream_direction(stream)) {
    case 0: return 6 * k + 1;
    case 1: return 6 * k + 4;
    case 2: return 6 + k;
    case 3: return 24 + k;
    default: return corner[stream - 24];
  }
}

int fed_lane(int stream) {
  static const int corner[] = {0, 5, 30, 35};
  const int k = stream % 6;
  switch (stream_direction(stream)) {
    case 0: return 6 * k;
    case 1: return 6 * k + 5;
    case 2: return k;
    case 3: return 30 + k;
    default: return corner[stream - 24];
  }
}

}  // namespace

// Diagonal streams first, then the phi side, then the eta side
int chip_lane_source(uint32_t strap, int lane) {
  static const int order[kHaloDirs] = {4, 5, 6, 7, 0, 1, 2, 3};
  for (int direction : order) {
    if (!(strap >> direction & 1)) continue;
    for (int k = 0; k < direction_streams(direction); ++k) {
      const int stream = stream_base(direction) + k;
      if (fed_lane(stream) == lane) return stream;
    }
  }
  return kNoStream;
}

namespace {

bool bit(uint64_t word, int index) { return word >> index & 1; }

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

// Chip

Chip::Chip(const std::string& test, uint64_t seed, int64_t max_cycles)
    : rng(seed ^ 0xC41F), test_(test) {
  // A at low eta and low phi, B its phi+ neighbour, C its eta+ neighbour, D on the diagonal
  static const struct {
    char name;
    int row, col;
    uint32_t strap;
  } layout[kInstances] = {{'A', 0, 0, 0x8A}, {'B', 0, 16, 0x49}, {'C', 16, 0, 0x26},
                          {'D', 16, 16, 0x15}};
  static const int step_row[kHaloDirs] = {0, 0, -1, 1, -1, -1, 1, 1};
  static const int step_col[kHaloDirs] = {-1, 1, 0, 0, -1, 1, -1, 1};

  for (int i = 0; i < kInstances; ++i) {
    Instance& in = inst[i];
    in.name = layout[i].name;
    in.row = layout[i].row;
    in.col = layout[i].col;
    in.strap = layout[i].strap;
    env[i] = std::make_unique<Env>(test + "/" + in.name, (seed << 2) + uint64_t(i), max_cycles);
    env[i]->label = std::string(1, in.name) + ": ";
    env[i]->coverage_file(std::string("coverage_") + in.name + ".dat");
  }
  for (Instance& in : inst) {
    for (int d = 0; d < kHaloDirs; ++d) {
      in.neighbour[d] = -1;
      for (int j = 0; j < kInstances; ++j)
        if (inst[j].row == in.row + 16 * step_row[d] && inst[j].col == in.col + 16 * step_col[d])
          in.neighbour[d] = j;
    }
    for (int lane = 0; lane < kLanes; ++lane) in.source[lane] = chip_lane_source(in.strap, lane);
  }

  // Every block enters the chip on exactly one link, and every exchange lane reaches it
  std::array<int, kChipBlocks * kChipBlocks> links{};
  for (int i = 0; i < kInstances; ++i)
    for (int lane = 0; lane < kLanes; ++lane)
      if (inst[i].source[lane] == kNoStream) ++links[block_of(i, lane)];
  for (int block = 0; block < kChipBlocks * kChipBlocks; ++block)
    if (links[block] != 1)
      fail("block " + std::to_string(block) + " enters the chip on " +
           std::to_string(links[block]) + " links");
  for (int i = 0; i < kInstances; ++i) {
    Instance& in = inst[i];
    for (int lane = 0; lane < kLanes; ++lane) {
      in.owner[lane] = i;
      in.owner_lane[lane] = lane;
      const int stream = in.source[lane];
      if (stream == kNoStream) continue;
      const int direction = stream_direction(stream);
      const int n = in.neighbour[direction];
      const std::string where = std::string(1, in.name) + " lane " + std::to_string(lane);
      if (n < 0) {
        fail(where + " takes stream " + std::to_string(stream) + " from no neighbour");
        continue;
      }
      const int sent = stream_base(opposite_direction(direction)) + stream - stream_base(direction);
      const int far_lane = sent_lane(sent);
      in.owner[lane] = n;
      in.owner_lane[lane] = far_lane;
      if (block_of(n, far_lane) != block_of(i, lane) || inst[n].source[far_lane] != kNoStream)
        fail(where + " gets " + inst[n].name + " lane " + std::to_string(far_lane) +
             ", another block or not its link");
    }
  }
  for (int i = 0; i < kInstances; ++i)
    for (int lane = 0; lane < kLanes; ++lane)
      if (inst[i].source[lane] == kNoStream) block_owner_[block_of(i, lane)] = {i, lane};

  // The model routes by its own reading of the rule
  for (uint32_t strap = 0; strap < 256; ++strap)
    for (int lane = 0; lane < kLanes; ++lane)
      if (halo_source(lane, strap) != chip_lane_source(strap, lane))
        fail("strap " + hex(strap) + " lane " + std::to_string(lane) + ": the model takes " +
             std::to_string(halo_source(lane, strap)) + ", the source-select rule " +
             std::to_string(chip_lane_source(strap, lane)));

  // One calibration for the chip, so a shared cell corrects to the same time everywhere
  Rng config(seed ^ 0x5A5A);
  BankSettings veto;
  veto.oot_en = 1;
  veto.oot_thr = kOotPhysicsThr;
  veto.oot_frac = kOotPhysicsFrac;
  const Bank base = make_bank(config, veto);
  std::vector<uint32_t> offset(kChipBlocks * kChipBlocks * 128);
  for (auto& v : offset) v = uint32_t(config.uniform(-150, 150)) & 0xFFFF;
  for (int i = 0; i < kInstances; ++i) {
    bank[i] = base;
    for (int lane = 0; lane < kLanes; ++lane)
      for (int channel = 0; channel < 128; ++channel)
        bank[i].offset[128 * lane + channel] = offset[128 * block_of(i, lane) + channel];
    for (int ring = 0; ring < kRows; ++ring) {
      const double eta_side = (inst[i].row + ring - 19.5) * 11.5 / 19.5;
      for (int depth = 0; depth < 8; ++depth)
        for (int zbin = 0; zbin < 16; ++zbin) {
          const double flight = 420 + 9 * std::abs(eta_side) + 5 * depth -
                                1.2 * (zbin - 7.5) * (eta_side > 0 ? 1 : -1);
          bank[i].path[128 * ring + 16 * depth + zbin] = uint32_t(std::lround(flight)) & 0x1FFF;
        }
    }
  }

  for (int i = 0; i < kInstances; ++i) {
    install_hooks(i);
    env[i]->bc0_auto(false);
    // The neighbours drive the in-streams and the chip drives the replaced links
    env[i]->halo_src = inst[i].strap;
    env[i]->decoy_links = false;
    env[i]->stream_noise = false;
    env[i]->loaded[0] = env[i]->loaded[1] = bank[i];
    // The chip's generator replaces every event, so the instance's own draws are kept cheap
    env[i]->events.pileup = 0;
    env[i]->events.prompt_jets = 0;
  }
  // Every chip test runs with leakage into every crossing and the veto on
  settings.events.oot_probability = 1;
}

int Chip::block_of(int index, int lane) const {
  return (inst[index].row / 4 + lane / 6) * kChipBlocks + inst[index].col / 4 + lane % 6;
}

void Chip::install_hooks(int i) {
  Env& e = *env[i];
  e.edit_inputs = [this, i](PortsIn& in) { compose_inputs(i, in); };
  e.edit_event = [this, i](Event& ev, uint32_t crossing) {
    uint32_t expect = 0;
    const ChipEvent* global = event_at(env[i]->cycle);
    if (!global || !launches_at(env[i]->cycle, expect) || expect != crossing) {
      fail(std::string(1, inst[i].name) + " launched crossing " + std::to_string(crossing) +
           " at cycle " + std::to_string(env[i]->cycle) + " off the chip's timer");
      return;
    }
    ev = view(i, *global);
  };
  e.edit_frame = [this, i](LaneFrame& f) {
    if (inst[i].source[f.lane] != kNoStream) {
      decoy(f);
      f.stream = kNoStream;
    }
    if (edit_frame[i]) edit_frame[i](f);
  };
}

// A test's hooks may capture its locals, so only the chip's own stay once it has returned
void Chip::detach_hooks() {
  for (int i = 0; i < kInstances; ++i) {
    env[i]->clear_hooks();
    edit_frame[i] = nullptr;
    install_hooks(i);
  }
  on_event = nullptr;
}

void Chip::fail(const std::string& text) {
  ++failures_;
  if (printed_ < 40) {
    std::printf("ERROR chip: %s\n", text.c_str());
    ++printed_;
  } else if (printed_ == 40) {
    std::printf("ERROR chip: further errors not printed\n");
    ++printed_;
  }
}

void Chip::check(bool ok, const std::string& what) {
  if (!ok) fail("cycle " + std::to_string(cycle()) + ": check failed: " + what);
}

void Chip::check_towers(int i, const OutFrame& expect) {
  const ChipEvent* global = event_at(expect.launch);
  const std::string where = std::string(1, inst[i].name) + " crossing " +
                            std::to_string(expect.crossing) + " launched at " +
                            std::to_string(expect.launch);
  if (!global) {
    fail(where + ": no chip event");
    return;
  }
  int wrong = 0;
  for (int row = 0; row < kRows; ++row)
    for (int col = 0; col < kCols; ++col) {
      if (expect.masked[6 * (row / 4) + col / 4]) continue;
      ++towers_checked_;
      const uint32_t want = global->et[inst[i].row + row][inst[i].col + col];
      if (expect.physics.et[row][col] == want) continue;
      ++towers_wrong_;
      if (wrong++ == 0)
        fail(where + ": tower " + std::to_string(row) + "," + std::to_string(col) + " has ET " +
             std::to_string(expect.physics.et[row][col]) + ", the chip's event " +
             std::to_string(want));
    }
}

// Crossing timer

bool Chip::launches_at(int64_t at, uint32_t& crossing) const {
  if (t0 < 0 || at < t0 || (at - t0) % 11 != 0) return false;
  crossing = uint32_t((at - t0) / 11 % orbit_len);
  return true;
}

int64_t Chip::next_bc0_after(int64_t at) const {
  const int64_t orbit = 11 * int64_t(orbit_len);
  if (at < t0) return t0;
  return t0 + ((at - t0) / orbit + 1) * orbit;
}

const ChipEvent* Chip::event_at(int64_t launch) const {
  for (const auto& [at, ev] : events_)
    if (at == launch) return &ev;
  return nullptr;
}

// Clocking

void Chip::step() {
  const int64_t now = cycle();
  for (int i = 1; i < kInstances; ++i)
    if (env[i]->cycle != now)
      fail(std::string(1, inst[i].name) + " at cycle " + std::to_string(env[i]->cycle) +
           ", out of lockstep with A at " + std::to_string(now));

  const int64_t next = now + 1;
  uint32_t crossing = 0;
  if (launches_at(next, crossing)) {
    if (crossing == 0)
      for (auto& e : env) e->bc0_at(next);
    if (traffic_) {
      const bool follows = !events_.empty() && events_.back().first == next - 11;
      ChipEvent ev = generate(follows ? &events_.back().second : nullptr);
      events_.emplace_back(next, std::move(ev));
      if (on_event) on_event(events_.back().second);
      while (events_.size() > 64) events_.pop_front();
      // Links keep running while an instance is not synchronized
      for (int i = 0; i < kInstances; ++i)
        if (!env[i]->in_reset && !env[i]->model.synced()) drive_links(i, next, crossing);
    }
  }

  for (int i = 0; i < kInstances; ++i) out_[i] = env[i]->xchg_out();
  for (auto& e : env) e->step();
}

void Chip::run(int64_t cycles) {
  for (int64_t i = 0; i < cycles; ++i) step();
}

bool Chip::run_until(const std::function<bool()>& done, int64_t limit, const std::string& what) {
  for (int64_t i = 0; i < limit; ++i) {
    if (done()) return true;
    step();
  }
  if (done()) return true;
  fail("cycle " + std::to_string(cycle()) + ": timed out waiting for " + what);
  return false;
}

void Chip::traffic(bool on) {
  traffic_ = on;
  for (auto& e : env) e->traffic(on);
}

void Chip::reset_all(int low_cycles) {
  for (auto& e : env) e->set_reset(true);
  run(low_cycles);
  for (auto& e : env) e->set_reset(false);
}

// APB

void Chip::post_write(int index, uint32_t address, uint32_t data) {
  env[index]->apb_post(true, address, data, 0xF, -1);
}

void Chip::post_bank(int index, bool luts) {
  Env& e = *env[index];
  const Bank& b = bank[index];
  if (!e.model.synced())
    e.loaded[0] = e.loaded[1] = b;
  else
    e.loaded[e.model.active_bank() ^ 1] = b;
  for (uint32_t address : bank_registers()) post_write(index, address, *bank_field(b, address));
  if (!luts) return;
  for (uint32_t address : lut_entries(settings.sparse_luts))
    e.apb_post(true, address, *bank_field(b, address), 0xF, 0);
}

bool Chip::apb_idle() const {
  for (const auto& e : env)
    if (!e->apb.idle()) return false;
  return true;
}

uint32_t Chip::apb_read(int index, uint32_t address) {
  auto t = env[index]->apb_post(false, address, 0, 0xF, -1);
  run_until([&] { return t->done; }, 20000, std::string("APB read on ") + inst[index].name);
  check(!t->slverr, std::string("read of 0x") + hex(address) + " on " + inst[index].name +
                        " ends without PSLVERR");
  return t->rdata;
}

void Chip::bring_up(uint32_t length, uint32_t recover) {
  reset_all();
  run(2);
  for (int i = 0; i < kInstances; ++i) {
    // The configuration waits for the end of MEM_INIT, 8,192 cycles, behind a read of ID
    if (settings.mem_init) {
      post_write(i, kCtrl, 4);
      env[i]->apb_post(false, kId, 0, 0xF, 8200);
    }
    post_write(i, kOrbitLen, length);
    post_write(i, kRecover, recover);
    post_bank(i, true);
  }
  // Each block takes its configuration clocked on its own, because one model clocked alone runs
  // several times faster in the simulator than four in lockstep. No block is synchronized yet, so
  // nothing crosses between them, and their in-streams stay quiet until they are back in step.
  solo_ = true;
  int64_t configured = cycle();
  for (int i = 0; i < kInstances; ++i) {
    Env& e = *env[i];
    e.run_until([&] { return e.apb.idle(); }, 400000,
                std::string("configuration of ") + inst[i].name);
    configured = std::max(configured, e.cycle);
  }
  for (auto& e : env) e->run(configured - e->cycle);
  solo_ = false;
  orbit_len = length;
  t0 = cycle() + 7;
  traffic(true);
  run_until(
      [&] {
        for (const auto& e : env)
          if (!e->model.synced()) return false;
        return true;
      },
      100, "synchronization");
}

// Stimulus

ChipEvent Chip::generate(const ChipEvent* previous) {
  const EventSettings& s = settings.events;
  const Bank& b = bank[0];
  ChipEvent ev;
  ev.z = std::clamp(int(std::lround(rng.gauss(0, s.z_rms))), -2048, 2047);
  ev.vertex = !rng.chance(s.vertex_missing);
  const uint32_t zbin = z_bin(b, ev.vertex ? ev.z : 0);
  const double vertex_time = rng.gauss(0, s.t_rms);
  ev.collision = vertex_time;
  draw_vertex_time(rng, s, vertex_time, ev.vtx_t_valid, ev.vtx_t);

  std::array<std::array<double, kChipTowers>, kChipTowers> energy{}, time{};
  auto deposit = [&](int row, int col, double et, double t) {
    if (row < 0 || row >= kChipTowers || col < 0 || col >= kChipTowers || et <= 0) return;
    const double sum = energy[row][col] + et;
    time[row][col] = (time[row][col] * energy[row][col] + t * et) / sum;
    energy[row][col] = sum;
  };

  // Pile-up and jet rates are given per region and scaled to the chip
  const double area = double(kChipTowers * kChipTowers) / (kRows * kCols);
  ev.pileup = s.pileup_max > s.pileup ? rng.uniform(s.pileup, s.pileup_max) : s.pileup;
  const int interactions = int(std::lround(ev.pileup * area));
  for (int i = 0; i < interactions; ++i) {
    const double t = rng.gauss(0, 3 * s.t_rms);
    const int towers = rng.uniform(1, 4);
    for (int j = 0; j < towers; ++j)
      deposit(rng.uniform(0, kChipTowers - 1), rng.uniform(0, kChipTowers - 1),
              rng.exponential(2.0), t);
  }

  const int jets = rng.poisson(s.prompt_jets * area) + (rng.chance(s.delayed_fraction) ? 1 : 0);
  for (int i = 0; i < jets; ++i) {
    const bool delayed = i >= jets - 1 && rng.chance(s.delayed_fraction);
    const double t = vertex_time + (delayed ? rng.uniform(s.delay_min, s.delay_max) : 0);
    int row = rng.uniform(2, kChipTowers - 3), col = rng.uniform(2, kChipTowers - 3);
    if (settings.jet_band_low >= 0) {
      const int band = rng.uniform(settings.jet_band_low, settings.jet_band_high);
      const int axis = rng.uniform(0, 2);
      if (axis != 1) row = band;
      if (axis != 0) col = axis == 2 ? rng.uniform(settings.jet_band_low, settings.jet_band_high)
                                     : band;
    }
    ev.jets.push_back(add_jet(rng, row, col, t, t - vertex_time, deposit));
  }

  // Tau-like objects and broad jets, at the rates per region scaled to the chip
  add_shape_objects(rng, s, area, kChipTowers, vertex_time, deposit, ev.jets);

  // Leakage of the jets of the crossing before, as the block's generator gives it
  ev.leakage = previous && s.oot_probability > 0 && rng.chance(s.oot_probability);
  if (ev.leakage) add_leakage(rng, s, previous->jets, vertex_time, deposit, ev.jets);

  for (int row = 0; row < kChipTowers; ++row)
    for (int col = 0; col < kChipTowers; ++col)
      ev.et[row][col] = std::min<uint32_t>(1023, uint32_t(std::lround(energy[row][col])));

  // Cells of the hottest towers of every block, timed through its owner's calibration
  for (int block = 0; block < kChipBlocks * kChipBlocks; ++block) {
    const auto [owner, lane] = block_owner_[block];
    const int row0 = 4 * (block / kChipBlocks), col0 = 4 * (block % kChipBlocks);
    std::array<int, 16> order;
    for (int t = 0; t < 16; ++t) order[t] = t;
    auto tower_et = [&](int t) { return energy[row0 + t / 4][col0 + t % 4]; };
    std::sort(order.begin(), order.end(), [&](int a, int c) { return tower_et(a) > tower_et(c); });
    ev.count[block] =
        (s.full_lanes >= 1 || rng.chance(s.full_lanes)) ? 5 : uint32_t(rng.uniform(0, 4));
    for (int i = 0; i < 5; ++i) {
      const int tower = order[i];
      const int row = row0 + tower / 4, col = col0 + tower % 4;
      Event::Cell cell{};
      cell.lane = lane;
      cell.tower = tower;
      cell.depth = rng.uniform(0, 7);
      cell.energy = std::min<uint32_t>(4095, uint32_t(std::lround(energy[row][col] * 4 *
                                                                   (0.5 + rng.real()))));
      if (settings.sparse_luts) {
        cell.depth = 0;
        cell.energy = cell.energy / kEnergyStep * kEnergyStep + kEnergyStep / 2;
      }
      cell.saturated = rng.chance(s.saturate) || cell.energy >= 4095;
      const double sigma = 8 + 150 / std::sqrt(1.0 + cell.energy);
      const int32_t t = int32_t(std::lround(time[row][col] + rng.gauss(0, sigma)));
      const std::vector<int32_t>& errors = offset_error[owner];
      const int32_t error =
          errors.empty() ? 0 : errors[size_t(128 * lane + 8 * tower + cell.depth)];
      cell.raw = raw_time(bank[owner], lane, tower, cell.depth, cell.energy, zbin, t + error);
      ev.cells[block].push_back(cell);
    }
  }
  return ev;
}

Event Chip::view(int index, const ChipEvent& global) const {
  const Instance& in = inst[index];
  Event ev;
  for (int row = 0; row < kRows; ++row)
    for (int col = 0; col < kCols; ++col) ev.et[row][col] = global.et[in.row + row][in.col + col];
  for (int lane = 0; lane < kLanes; ++lane) {
    const int block = block_of(index, lane);
    ev.cells[lane] = global.cells[block];
    for (Event::Cell& cell : ev.cells[lane]) cell.lane = lane;
    ev.count[lane] = global.count[block];
  }
  ev.vertex = global.vertex;
  ev.z = global.z;
  ev.vtx_t_valid = global.vtx_t_valid;
  ev.vtx_t = global.vtx_t;
  ev.collision = global.collision;
  ev.pileup = global.pileup;
  return ev;
}

// A link that the instance has replaced by a stream carries frames it must ignore
void Chip::decoy(LaneFrame& f) {
  switch (rng.uniform(0, 6)) {
    case 0:
      f.words[0] ^= uint32_t(rng.uniform(1, 255)) << 24;
      break;
    case 1:
      f.words[0] = (f.words[0] & ~0xFFFu) | ((f.crossing + rng.uniform(1, 4000)) & 0xFFF);
      f.words = seal_frame(f.words);
      break;
    case 2:
      for (uint32_t& w : f.words) w = rng.bits();
      break;
    case 3:
      f.send = false;
      break;
    case 4:
      f.length = rng.uniform(12, 14);
      break;
    case 5:
      f.length = rng.uniform(1, 10);
      break;
    default:
      f.skew = rng.uniform(9, 11);
      break;
  }
}

void Chip::drive_links(int index, int64_t launch, uint32_t crossing) {
  Env& e = *env[index];
  const ChipEvent* global = event_at(launch);
  if (!global) return;
  const Event ev = view(index, *global);
  for (int lane = 0; lane < kLanes; ++lane) {
    LaneFrame f;
    f.lane = lane;
    f.crossing = crossing;
    f.launch = launch;
    f.words = build_frame(ev, lane, crossing);
    f.skew = e.skew[lane];
    if (e.edit_frame) e.edit_frame(f);
    if (f.send) e.lanes.schedule(f, e.rng);
  }
}

// Inputs

void Chip::compose_inputs(int i, PortsIn& in) {
  in.halo_src = inst[i].strap;
  in.xchg_valid = in.xchg_sof = 0;
  for (int d = 0; d < kHaloDirs; ++d) {
    const int n = solo_ ? -1 : inst[i].neighbour[d];
    for (int k = 0; k < direction_streams(d); ++k) {
      const int stream = stream_base(d) + k;
      bool valid = false, sof = false;
      uint32_t data = 0;
      if (n >= 0) {
        const int sent = stream_base(opposite_direction(d)) + k;
        valid = bit(out_[n].valid, sent);
        sof = bit(out_[n].sof, sent);
        data = out_[n].data[sent];
      } else if (!solo_) {
        // Unjoined in-streams float, and the strap must keep them out
        valid = rng.chance(0.5);
        sof = rng.chance(0.5);
        data = rng.bits();
      }
      if (valid) in.xchg_valid |= 1u << stream;
      if (sof) in.xchg_sof |= 1u << stream;
      in.xchg_data[stream] = data;
    }
  }
}

int Chip::finish() {
  detach_hooks();
  traffic(false);
  try {
    run(OUT_LATENCY + 80);
  } catch (const Watchdog& w) {
    fail(w.what());
  }
  // Each instance then drains on its own, with its strap and no streams
  solo_ = true;
  int failed = failures_ ? 1 : 0;
  for (auto& e : env) failed |= e->finish();
  uint64_t forwarded = 0;
  for (const auto& e : env) forwarded += e->xchg_words;
  std::printf("%s: %llu forwarded out-stream words checked over the four blocks, %llu tower "
              "energies against the chip's events, %llu wrong\n",
              test_.c_str(), static_cast<unsigned long long>(forwarded),
              static_cast<unsigned long long>(towers_checked_),
              static_cast<unsigned long long>(towers_wrong_));
  if (failures_) std::printf("%s: %d chip errors\n", test_.c_str(), failures_);
  std::printf("%s: %d passed, %d failed\n", test_.c_str(), failed ? 0 : 1, failed ? 1 : 0);
  return failed;
}

int run_chip_test(const ChipTestCase& test, uint64_t seed) {
  std::printf("test %s seed %llu OUT_LATENCY %d SPY_DEPTH %d\n", test.name.c_str(),
              static_cast<unsigned long long>(seed), OUT_LATENCY, SPY_DEPTH);
  Chip chip(test.name, seed, test.max_cycles);
  try {
    test.run(chip);
  } catch (const Watchdog& w) {
    chip.check(false, w.what());
  } catch (const std::exception& e) {
    chip.check(false, std::string("exception: ") + e.what());
  }
  return chip.finish();
}

// Tests

namespace {

struct Seen {
  int flagged = 0;  // output lanes whose header carries the error flag
  uint64_t mask = 0;
  uint32_t kinds = 0;
};

Seen summary(const std::array<Frame, kOutLanes>& seen) {
  Seen s;
  for (int k = 0; k < kOutLanes; ++k) s.flagged += seen[k][0] >> 23 & 1;
  s.mask = seen[1][10] | uint64_t(seen[2][10] & 0xF) << 32;
  s.kinds = seen[2][10] >> 4 & 0x3F;
  return s;
}

std::string describe(const Seen& s) {
  return "flag on " + std::to_string(s.flagged) + " lanes, mask " + hex(s.mask) + ", kinds " +
         hex(s.kinds);
}

// Whether the window of a jet seeded at row, col holds energy of a tower that the block takes
// from an in-stream
bool window_uses_exchange(const Chip::Instance& in, const ChipEvent& global, int row, int col,
                          int half) {
  for (int r = std::max(0, row - half); r <= std::min(kRows - 1, row + half); ++r)
    for (int c = std::max(0, col - half); c <= std::min(kCols - 1, col + half); ++c)
      if (in.source[6 * (r / 4) + c / 4] != kNoStream && global.et[in.row + r][in.col + c])
        return true;
  return false;
}

void record_frames(Chip& chip, std::array<std::map<int64_t, Seen>, kInstances>& frames) {
  for (int i = 0; i < kInstances; ++i)
    chip.env[i]->on_frame = [&chip, &frames, i](const OutFrame& expect,
                                                const std::array<Frame, kOutLanes>& seen) {
      frames[i][expect.launch] = summary(seen);
      chip.check_towers(i, expect);
    };
}

void check_strap(Chip& chip, int i) {
  const uint32_t status = chip.apb_read(i, kStatus);
  chip.check((status & 1) && (status >> 16 & 0xFF) == chip.inst[i].strap,
             std::string(1, chip.inst[i].name) + " STATUS " + hex(status) + " shows strap " +
                 hex(chip.inst[i].strap) + " in force");
}

// Jets near the inner boundaries, so that their windows and pile-up use exchanged towers
void test_chip_traffic(Chip& chip, uint64_t crossings) {
  chip.settings.events.prompt_jets = 1.0;
  chip.settings.jet_band_low = 16;
  chip.settings.jet_band_high = 23;
  chip.settings.sparse_luts = true;
  for (Bank& b : chip.bank) b.vtx_time_en = 1;
  chip.bring_up(700);
  for (int i = 0; i < kInstances; ++i) check_strap(chip, i);

  const int half = int(chip.bank[0].window) + 1;
  std::array<uint64_t, kInstances> frames{}, flagged{}, jets{}, exchanged{}, from_vertex{},
      time_wrong{}, vetoed{}, vetoed_exchanged{};
  uint64_t untraced = 0;
  for (int i = 0; i < kInstances; ++i) {
    chip.env[i]->on_frame = [&, i](const OutFrame& expect,
                                   const std::array<Frame, kOutLanes>& seen) {
      const Chip::Instance& in = chip.inst[i];
      ++frames[i];
      chip.check_towers(i, expect);
      const Seen s = summary(seen);
      if (s.flagged || s.mask || s.kinds) {
        if (flagged[i]++ == 0)
          chip.check(false, std::string(1, in.name) + " crossing " +
                                std::to_string(expect.crossing) + ": " + describe(s));
      }
      const ChipEvent* global = chip.event_at(expect.launch);
      const bool bit = seen[2][10] >> 15 & 1;
      from_vertex[i] += bit;
      if (!global || bit != (global->vertex && global->vtx_t_valid)) ++time_wrong[i];
      for (int k = 0; k < kOutLanes; ++k)
        for (int j = 0; j < 3; ++j) {
          const uint32_t j0 = seen[k][1 + 3 * j];
          if (!(j0 >> 31)) continue;
          ++jets[i];
          if (!global) {
            ++untraced;
            continue;
          }
          const int row = j0 >> 22 & 31, col = j0 >> 17 & 31;
          const bool uses = window_uses_exchange(in, *global, row, col, half);
          if (uses) ++exchanged[i];
          const bool veto = seen[k][2 + 3 * j] >> 31;
          vetoed[i] += veto;
          vetoed_exchanged[i] += veto && uses;
        }
    };
  }

  const uint64_t start = chip.env[0]->model.launches();
  chip.run_until([&] { return chip.env[0]->model.launches() - start >= crossings; },
                 int64_t(crossings) * 11 + 100, "crossings");
  chip.run(1);
  chip.traffic(false);
  chip.run(OUT_LATENCY + 40);

  uint64_t all_jets = 0, all_exchanged = 0;
  for (int i = 0; i < kInstances; ++i) {
    std::printf("chip_traffic: %c: %llu frames, %llu with a lane masked, %llu jets, %llu of them "
                "with exchanged towers in the window, %llu with the event time from the vertex\n",
                chip.inst[i].name, static_cast<unsigned long long>(frames[i]),
                static_cast<unsigned long long>(flagged[i]),
                static_cast<unsigned long long>(jets[i]),
                static_cast<unsigned long long>(exchanged[i]),
                static_cast<unsigned long long>(from_vertex[i]));
    std::printf("chip_traffic: %c: %llu jets vetoed, %llu of them with exchanged towers in the "
                "window\n",
                chip.inst[i].name, static_cast<unsigned long long>(vetoed[i]),
                static_cast<unsigned long long>(vetoed_exchanged[i]));
    chip.check(vetoed[i] > 0 && vetoed_exchanged[i] > 0,
               std::string(1, chip.inst[i].name) + " vetoes, some with exchanged towers");
    all_jets += jets[i];
    all_exchanged += exchanged[i];
    chip.check(frames[i] >= crossings, std::string(1, chip.inst[i].name) + " frame per crossing");
    chip.check(flagged[i] == 0, std::string(1, chip.inst[i].name) + " no lane masked");
    chip.check(exchanged[i] * 10 >= crossings,
               std::string(1, chip.inst[i].name) + " jets on exchanged towers every tenth crossing");
    chip.check(from_vertex[i] > 0 && time_wrong[i] == 0,
               std::string(1, chip.inst[i].name) +
                   " event time from the vertex exactly on the crossings sent a vertex with a time");
  }
  std::printf("chip_traffic: %llu jets, %llu with exchanged towers in the window\n",
              static_cast<unsigned long long>(all_jets),
              static_cast<unsigned long long>(all_exchanged));
  chip.check(untraced == 0, "every jet traced to its chip event");
}

// One block reset alone under traffic, while its neighbours keep running
void test_chip_reset_one(Chip& chip) {
  constexpr uint32_t kOrbit = 64, kRecover = 12;
  chip.settings.sparse_luts = true;
  chip.bring_up(kOrbit, kRecover);
  const int x = chip.rng.uniform(0, kInstances - 1);
  const std::string name(1, chip.inst[x].name);

  std::array<uint64_t, kInstances> from_x{};
  for (int j = 0; j < kInstances; ++j) {
    if (j == x) continue;
    for (int lane = 0; lane < kLanes; ++lane)
      if (chip.inst[j].source[lane] != kNoStream && chip.inst[j].owner[lane] == x)
        from_x[j] |= uint64_t(1) << lane;
    chip.check(from_x[j] != 0, std::string(1, chip.inst[j].name) + " takes lanes from " + name);
  }
  std::array<std::map<int64_t, Seen>, kInstances> frames;
  record_frames(chip, frames);

  // rst_ni falls between two edges at a random phase of crossing 10
  chip.run_until(
      [&] {
        uint32_t crossing = 0;
        return chip.launches_at(chip.cycle(), crossing) && crossing == 10;
      },
      11 * kOrbit + 20, "crossing 10");
  chip.run(chip.rng.uniform(0, 10));
  const int64_t fall = chip.cycle() + 1;
  chip.env[x]->set_reset(true);
  chip.run(chip.rng.uniform(60, 100));
  chip.env[x]->set_reset(false);
  const int64_t release = chip.cycle() + 1;
  int64_t first_launch = -1;
  uint32_t first_crossing = 0;
  chip.env[x]->on_launch = [&](int64_t launch, uint32_t crossing) {
    if (first_launch >= 0) return;
    first_launch = launch;
    first_crossing = crossing;
  };
  std::printf("chip_reset_one: %s in reset from cycle %lld, released at %lld\n", name.c_str(),
              static_cast<long long>(fall), static_cast<long long>(release));

  // Registers again, with the strap not yet in force
  chip.run(2);
  chip.post_write(x, kOrbitLen, kOrbit);
  chip.post_write(x, kRecover, kRecover);
  chip.post_bank(x, false);
  chip.run_until([&] { return chip.env[x]->apb.idle(); }, 5000, "registers of " + name);
  const uint32_t waiting = chip.apb_read(x, kStatus);
  chip.check((waiting & 1) == 0 && (waiting >> 16 & 0xFF) == 0,
             name + " STATUS " + hex(waiting) + " unsynchronized with strap 0 before its bc0");
  const int64_t bc0 = chip.next_bc0_after(release + 2);
  chip.check(chip.cycle() < bc0, name + " configured before the next bc0");
  chip.run_until([&] { return chip.env[x]->model.synced(); }, 11 * kOrbit + 50,
                 "synchronization of " + name);
  chip.check(first_launch == bc0 && first_crossing == 0,
             name + " launches crossing 0 at the first bc0 after its reset, cycle " +
                 std::to_string(bc0) + ", seen crossing " + std::to_string(first_crossing) +
                 " at " + std::to_string(first_launch));
  check_strap(chip, x);
  chip.run(11 * (kRecover + 10));
  chip.traffic(false);
  chip.run(OUT_LATENCY + 40);

  // Every frame of a crossing launched from last_lost on misses the reset block's words, and one
  // launched from first_whole on has them all
  auto launch_at_or_before = [&](int64_t at) { return chip.t0 + (at - chip.t0) / 11 * 11; };
  const int64_t last_lost = launch_at_or_before(release - 17);
  const int64_t first_whole = launch_at_or_before(release + 2 + 10);
  const int64_t masked_until = last_lost + 11 * kRecover;
  const int64_t used_from = first_whole + 11 * kRecover;
  for (int j = 0; j < kInstances; ++j) {
    if (j == x) continue;
    const std::string who(1, chip.inst[j].name);
    uint64_t masked = 0, other = 0, early = 0, late = 0, before = 0, during = 0, after = 0;
    int64_t first_masked = -1, last_masked = -1;
    for (const auto& [launch, s] : frames[j]) {
      const uint64_t fed = s.mask & from_x[j];
      if (fed) {
        ++masked;
        if (first_masked < 0) first_masked = launch;
        last_masked = launch;
      }
      if (s.mask & ~from_x[j]) ++other;
      if (launch < fall - 20 && (fed || s.flagged)) ++before;
      if (launch >= fall && launch <= masked_until) {
        ++during;
        if (fed != from_x[j] || s.flagged != kOutLanes) ++early;
      }
      if (launch >= used_from) {
        ++after;
        if (fed || s.flagged) ++late;
      }
    }
    std::printf("chip_reset_one: %s masks the lanes %llx from %s in %llu crossings, launched "
                "from %+lld to %+lld cycles after the fall (required through %+lld, and no later "
                "than %+lld)\n",
                who.c_str(), static_cast<unsigned long long>(from_x[j]), name.c_str(),
                static_cast<unsigned long long>(masked), static_cast<long long>(first_masked - fall),
                static_cast<long long>(last_masked - fall),
                static_cast<long long>(masked_until - fall),
                static_cast<long long>(used_from - 11 - fall));
    chip.check(other == 0, who + " masks only lanes from " + name);
    chip.check(before == 0, who + " uses the lanes from " + name + " before its reset");
    chip.check(during > 0 && early == 0,
               who + " masks every lane from " + name + " until its frames resume, then " +
                   std::to_string(kRecover) + " more crossings");
    chip.check(after > 0 && late == 0,
               who + " uses the lanes from " + name + " within RECOVER_COUNT crossings of their "
                     "frames resuming");
  }
  uint64_t resumed = 0;
  for (const auto& [launch, s] : frames[x]) {
    if (launch >= bc0) ++resumed;
    chip.check(!s.flagged && !s.mask && !s.kinds, name + " frame launched at " +
                                                     std::to_string(launch) + ": " + describe(s));
  }
  std::printf("chip_reset_one: %s synchronized at cycle %lld with strap %s, %llu frames since, "
              "none flagged\n",
              name.c_str(), static_cast<long long>(first_launch),
              hex(chip.inst[x].strap).c_str(), static_cast<unsigned long long>(resumed));
  chip.check(resumed >= kRecover, name + " frames after its resynchronization");
}

// A CRC error on A lane 4, which is also B lane 0 through the exchange
void test_chip_shared_link_crc(Chip& chip) {
  constexpr uint32_t kOrbit = 64, kRecover = 16;
  chip.settings.sparse_luts = true;
  chip.bring_up(kOrbit);
  chip.check(chip.inst[0].source[4] == kNoStream && chip.inst[1].source[0] != kNoStream &&
                 chip.inst[1].owner[0] == 0 && chip.inst[1].owner_lane[0] == 4,
             "B lane 0 is A lane 4");
  const int64_t bad = chip.t0 + 11 * int64_t(kOrbit + 20);
  int corrupted = 0;
  chip.edit_frame[0] = [&](LaneFrame& f) {
    if (f.lane != 4 || f.launch != bad) return;
    f.words[0] ^= 1u << 24;
    ++corrupted;
  };
  std::array<std::map<int64_t, Seen>, kInstances> frames;
  record_frames(chip, frames);
  chip.run_until([&] { return chip.cycle() > bad + 11 * int64_t(kRecover + 8); },
                 bad + 11 * int64_t(kRecover + 10), "crossings after the error");
  chip.traffic(false);
  chip.run(OUT_LATENCY + 40);

  chip.check(corrupted == 1, "one frame corrupted");
  const int shared[kInstances] = {4, 0, -1, -1};
  for (int i = 0; i < kInstances; ++i) {
    const std::string who(1, chip.inst[i].name);
    const uint64_t bit = shared[i] >= 0 ? uint64_t(1) << shared[i] : 0;
    int wrong = 0, sticky = 0;
    bool hit = false;
    for (const auto& [launch, s] : frames[i]) {
      Seen expect;
      if (bit && launch == bad) {
        expect = {kOutLanes, bit, 1};
        hit = true;
      } else if (bit && launch > bad && launch <= bad + 11 * int64_t(kRecover)) {
        expect = {kOutLanes, bit, 0};
        ++sticky;
      }
      if (s.flagged == expect.flagged && s.mask == expect.mask && s.kinds == expect.kinds)
        continue;
      if (wrong++ < 4)
        chip.check(false, who + " crossing launched at " + std::to_string(launch) + ": " +
                              describe(s) + ", expected " + describe(expect));
    }
    std::printf("chip_shared_link_crc: %s: %zu frames, %d differ from the expected flags, "
                "masks and kinds%s\n",
                who.c_str(), frames[i].size(), wrong,
                bit ? (", lane " + std::to_string(shared[i]) + " flagged with a CRC error and then " +
                       std::to_string(sticky) + " crossings sticky").c_str()
                    : "");
    chip.check(wrong == 0, who + " flags, masks and error kinds of every crossing");
    if (bit) {
      chip.check(hit, who + " frame of the crossing with the error");
      chip.check(sticky == int(kRecover), who + " lane sticky for RECOVER_COUNT crossings");
    }
  }
}

// Shape flags

// τ-like objects and broad jets in the traffic, and the shape settings of the physics test in
// every block, at the window the test chooses
void tau_objects(Chip& chip) {
  EventSettings& e = chip.settings.events;
  e.tau_rate = 1.0;
  e.broad_rate = 1.0;
  e.tau_et_min = e.broad_et_min = int(kTauPhysicsEtLow);
  e.tau_et_max = e.broad_et_max = int(kTauPhysicsEtHigh);
  e.tau_delayed_fraction = 0.3;
  e.broad_delayed_fraction = 0.2;
  for (Bank& b : chip.bank) {
    b.tau_core = kTauPhysicsCore;
    b.narrow_frac = kTauPhysicsNarrowFrac;
    b.tau_et_min = kTauPhysicsCoreMin;
    for (int ring = 0; ring < kRows; ++ring)
      for (int bin = 0; bin < 16; ++bin) b.tau_iso[size_t(16 * ring + bin)] = tau_physics_iso(bin);
  }
}

// τ-like objects anywhere in the chip, so that every block reports τ jets and some of their
// cores and windows take exchanged towers
void test_chip_tau(Chip& chip) {
  constexpr uint64_t kCrossings = 200;
  chip.settings.sparse_luts = true;
  tau_objects(chip);
  for (Bank& b : chip.bank) b.window = kTauPhysicsWindow;
  chip.bring_up(100);

  const int half = int(chip.bank[0].window) + 1;
  std::array<uint64_t, kInstances> frames{}, jets{}, narrow{}, tau{}, tau_exchanged{},
      narrow_delayed{}, counted{};
  for (int i = 0; i < kInstances; ++i) {
    chip.env[i]->on_frame = [&, i](const OutFrame& expect,
                                   const std::array<Frame, kOutLanes>& seen) {
      const Chip::Instance& in = chip.inst[i];
      ++frames[i];
      chip.check_towers(i, expect);
      const ChipEvent* global = chip.event_at(expect.launch);
      for (int k = 0; k < kOutLanes; ++k)
        for (int j = 0; j < 3; ++j) {
          const uint32_t j0 = seen[k][1 + 3 * j], j1 = seen[k][2 + 3 * j];
          if (!(j0 >> 31)) continue;
          ++jets[i];
          narrow[i] += j1 >> 29 & 1;
          narrow_delayed[i] += (j1 >> 29 & 1) && (j0 >> 28 & 1);
          if (!(j1 >> 28 & 1)) continue;
          ++tau[i];
          const int row = j0 >> 22 & 31, col = j0 >> 17 & 31;
          tau_exchanged[i] += global && window_uses_exchange(in, *global, row, col, half);
        }
      counted[i] += seen[3][10] >> 24 & 15;
    };
  }

  const uint64_t start = chip.env[0]->model.launches();
  chip.run_until([&] { return chip.env[0]->model.launches() - start >= kCrossings; },
                 int64_t(kCrossings) * 11 + 100, "crossings");
  chip.run(1);
  chip.traffic(false);
  chip.run(OUT_LATENCY + 40);

  std::printf("chip_tau: W = %d, C = %u, NARROW_FRAC %u, TAU_ET_MIN %u, %.1f tau-like and %.1f "
              "broad objects of ET %u to %u per region and crossing\n",
              2 * half + 1, 2 * chip.bank[0].tau_core + 1, chip.bank[0].narrow_frac,
              chip.bank[0].tau_et_min, chip.settings.events.tau_rate,
              chip.settings.events.broad_rate, kTauPhysicsEtLow, kTauPhysicsEtHigh);
  for (int i = 0; i < kInstances; ++i) {
    const std::string who(1, chip.inst[i].name);
    std::printf("chip_tau: %s: %llu frames, %llu jets, %llu narrow, %llu tau (%llu with exchanged "
                "towers in the window), %llu narrow and delayed\n",
                who.c_str(), static_cast<unsigned long long>(frames[i]),
                static_cast<unsigned long long>(jets[i]),
                static_cast<unsigned long long>(narrow[i]),
                static_cast<unsigned long long>(tau[i]),
                static_cast<unsigned long long>(tau_exchanged[i]),
                static_cast<unsigned long long>(narrow_delayed[i]));
    chip.check(frames[i] >= kCrossings, who + " frame per crossing");
    chip.check(tau[i] > 0 && tau_exchanged[i] > 0,
               who + " reports tau jets, some with exchanged towers in the window");
    chip.check(narrow[i] > tau[i] && narrow[i] < jets[i], who + " narrow and broad jets both");
    chip.check(narrow_delayed[i] > 0 && counted[i] == narrow_delayed[i],
               who + " narrow and delayed jets, as word 10 counts them");
  }
}

// Calibration servo

constexpr int kChipErrorRange = 40;

struct ChipServo {
  uint32_t orbits, step, dead, min;
};

// Each block loads its offsets off the chip calibration by errors of its own, which the cells
// do not follow, and every block gets the servo's settings. Returns the calibration.
std::array<std::vector<int32_t>, kInstances> servo_errors(Chip& chip, const ChipServo& servo) {
  std::array<std::vector<int32_t>, kInstances> truth;
  for (int i = 0; i < kInstances; ++i) {
    Rng draw(chip.rng.bits());
    Bank& b = chip.bank[i];
    chip.offset_error[i].assign(kOffsetEntries, 0);
    truth[i].assign(kOffsetEntries, 0);
    for (int channel = 0; channel < kOffsetEntries; ++channel) {
      const int32_t error = draw.uniform(-kChipErrorRange, kChipErrorRange);
      truth[i][channel] = sign_extend(b.offset[channel], 16);
      chip.offset_error[i][channel] = error;
      b.offset[channel] = uint32_t(truth[i][channel] - error) & 0xFFFF;
    }
    b.servo_orbits = servo.orbits;
    b.servo_win = 64;
    b.servo_emin = 0;
    b.servo_step = servo.step;
    b.servo_dead = servo.dead;
    b.servo_min = servo.min;
  }
  return truth;
}

std::string servo_settings(const ChipServo& servo) {
  return "K " + std::to_string(servo.orbits) + ", SERVO_WIN 64, SERVO_EMIN 0, SERVO_STEP " +
         std::to_string(servo.step) + ", SERVO_DEAD " + std::to_string(servo.dead) +
         ", SERVO_MIN " + std::to_string(servo.min);
}

// SERVO_CTRL.EN in all four blocks within one orbit, so that they take their tables at the
// same boundary, which is returned
int64_t enable_servo(Chip& chip) {
  chip.run_until(
      [&] {
        uint32_t crossing = 0;
        return chip.launches_at(chip.cycle(), crossing) && crossing == 1;
      },
      11 * int64_t(chip.orbit_len) + 20, "crossing 1");
  for (int i = 0; i < kInstances; ++i) chip.post_write(i, kServoCtrl, 1);
  chip.run_until([&] { return chip.apb_idle(); }, 100, "SERVO_CTRL writes");
  return chip.next_bc0_after(chip.cycle());
}

// The servo on in all four blocks, each with offset errors of its own, for one step. A block's
// moves must mostly go towards the chip calibration, on its own lanes and on those it takes
// from a neighbour alike.
void test_chip_servo(Chip& chip) {
  constexpr uint32_t kOrbit = 32;
  const ChipServo servo{2, 4, 32, 6};
  chip.settings.sparse_luts = true;
  chip.settings.events.delayed_fraction = 0;
  const auto truth = servo_errors(chip, servo);
  std::array<std::vector<uint32_t>, kInstances> loaded;
  for (int i = 0; i < kInstances; ++i) loaded[i] = chip.bank[i].offset;
  chip.bring_up(kOrbit);
  const int64_t acquisition = enable_servo(chip);
  const int span = int((520 + kOrbit - 1) / kOrbit);
  const int64_t swap = acquisition + 11 * int64_t(kOrbit) * (1 + servo.orbits + span);
  chip.run(swap + 3 - chip.cycle());

  std::printf("chip_servo: ORBIT_LEN %u, %s, offset errors of each block within +-%d LSB\n",
              kOrbit, servo_settings(servo).c_str(), kChipErrorRange);
  for (int i = 0; i < kInstances; ++i) {
    Env& e = *chip.env[i];
    const std::string who(1, chip.inst[i].name);
    const uint32_t status = chip.apb_read(i, kServoStatus), steps = chip.apb_read(i, kServoSteps);
    const uint32_t moves = chip.apb_read(i, kServoMoves);
    const uint32_t bank_bit = chip.apb_read(i, kStatus) >> 2 & 1;
    chip.check(steps == 1 && (status & 1) && (status >> 1 & 1) != bank_bit,
               who + " one step, SERVO_STATUS " + hex(status) + ", SERVO_STEPS " +
                   std::to_string(steps));
    const std::vector<uint32_t>& now = e.model.bank(e.model.offset_bank()).offset;
    uint32_t moved = 0, judged = 0, toward = 0, exchanged = 0;
    double before = 0, after = 0;
    int channels = 0;
    for (int lane = 0; lane < kLanes; ++lane)
      for (int tower = 0; tower < 16; ++tower) {
        const size_t channel = size_t(128 * lane + 8 * tower);
        const int32_t old = sign_extend(loaded[i][channel], 16);
        const int32_t next = sign_extend(now[channel], 16);
        const int32_t want = truth[i][channel];
        before += double(old - want) * (old - want);
        after += double(next - want) * (next - want);
        ++channels;
        if (next == old) continue;
        ++moved;
        if (std::abs(want - old) < int32_t(servo.step)) continue;
        ++judged;
        const bool good = (next > old) == (want > old);
        toward += good;
        exchanged += good && chip.inst[i].source[lane] != kNoStream;
      }
    std::printf("chip_servo: %s: SERVO_MOVES %u up and %u down, %u of %u judged moves towards the "
                "calibration (%u on lanes from a neighbour), RMS error %.2f LSB before and %.2f "
                "after\n",
                who.c_str(), moves & 0x1FFF, moves >> 16 & 0x1FFF, toward, judged, exchanged,
                std::sqrt(before / channels), std::sqrt(after / channels));
    chip.check(moved > 0 && judged > 0 && toward * 10 >= judged * 7 && exchanged > 0,
               who + " moves mostly towards the calibration, some on lanes from a neighbour");
  }
}

// Acceptance at chip level: every lane full, pile-up up to 200, every word of all four blocks,
// with single upsets in every table kind of every block
void test_chip_accept(Chip& chip, uint64_t crossings, int reach) {
  const uint64_t kCrossings = crossings;
  constexpr int kPileupMax = 200;
  constexpr int kLatencyLimit = 264;
  const auto started = std::chrono::steady_clock::now();
  chip.settings.events.pileup = 0;
  chip.settings.events.pileup_max = kPileupMax;
  chip.settings.events.full_lanes = 1;

  uint64_t generated = 0, all_full = 0, at_max = 0;
  int pileup_low = kPileupMax + 1, pileup_high = -1;
  chip.on_event = [&](const ChipEvent& ev) {
    ++generated;
    bool full = true;
    for (int block = 0; block < kChipBlocks * kChipBlocks; ++block)
      full = full && ev.count[block] == 5 && ev.cells[block].size() == 5;
    if (full) ++all_full;
    if (ev.pileup == kPileupMax) ++at_max;
    pileup_low = std::min(pileup_low, ev.pileup);
    pileup_high = std::max(pileup_high, ev.pileup);
  };

  struct Count {
    uint64_t frames = 0, words = 0, wrong = 0, gaps = 0, flagged = 0;
    int64_t previous = -1;
    uint64_t previous_seq = 0;
  };
  std::array<Count, kInstances> count;
  for (int i = 0; i < kInstances; ++i)
    chip.env[i]->on_frame = [&chip, &count, i](const OutFrame& expect,
                                               const std::array<Frame, kOutLanes>& seen) {
      Count& c = count[i];
      ++c.frames;
      chip.check_towers(i, expect);
      for (int k = 0; k < kOutLanes; ++k)
        for (int w = 0; w < kWords; ++w) {
          ++c.words;
          if (seen[k][w] != expect.words[k][w]) ++c.wrong;
        }
      if (summary(seen).flagged) ++c.flagged;
      if (c.previous >= 0 && (expect.launch != c.previous + 11 || expect.seq != c.previous_seq + 1))
        ++c.gaps;
      c.previous = expect.launch;
      c.previous_seq = expect.seq;
    };

  tau_objects(chip);
  for (Bank& b : chip.bank) b.vtx_time_en = 1;
  const ChipServo servo{1, 2, 16, 8};
  servo_errors(chip, servo);
  chip.settings.mem_init = true;
  chip.bring_up(700);
  enable_servo(chip);
  std::vector<std::unique_ptr<UpsetRain>> rains;
  std::vector<std::shared_ptr<ApbTxn>> upset_en;
  for (int i = 0; i < kInstances; ++i) {
    rains.push_back(std::make_unique<UpsetRain>(*chip.env[i], 4, reach));
    upset_en.push_back(chip.env[i]->apb_post(true, kUpsetCtrl, 1, 0xF, 0));
  }
  chip.run_until([&] { return chip.apb_idle(); }, 2000, "UPSET_EN writes");
  for (int i = 0; i < kInstances; ++i) {
    UpsetRain& rain = *rains[size_t(i)];
    rain.start(upset_en[size_t(i)]->end);
    chip.env[i]->on_launch = [&rain](int64_t launch, uint32_t) { rain.launch(launch); };
  }
  const uint64_t start = chip.env[0]->model.launches();
  chip.run_until([&] { return chip.env[0]->model.launches() - start >= kCrossings; },
                 int64_t(kCrossings) * 11 + 100, "crossings");
  for (auto& rain : rains) rain->stop();
  chip.run(1);
  chip.traffic(false);
  chip.run(OUT_LATENCY + 40);
  int64_t repaired = chip.cycle();
  for (const auto& rain : rains) repaired = std::max(repaired, rain->repaired_by());
  chip.run(repaired - chip.cycle() + 20);
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();

  std::printf("chip_accept: settings: %llu chip crossings generated, %llu with five cell records "
              "on all 100 links, pile-up per region drawn per crossing from 0 to %d (seen %d to "
              "%d), %llu crossings at %d\n",
              static_cast<unsigned long long>(generated), static_cast<unsigned long long>(all_full),
              kPileupMax, pileup_low, pileup_high, static_cast<unsigned long long>(at_max),
              kPileupMax);
  std::printf("chip_accept: leakage of %.2f of every jet into the next crossing, veto on with "
              "OOT_THR %u and OOT_FRAC %u in every block\n",
              chip.settings.events.oot_fraction, chip.bank[0].oot_thr, chip.bank[0].oot_frac);
  chip.check(generated >= kCrossings,
             "at least " + std::to_string(kCrossings) + " crossings generated");
  for (int i = 0; i < kInstances; ++i) {
    const UpsetRain& rain = *rains[size_t(i)];
    const std::string who(1, chip.inst[i].name);
    const uint32_t corrected = chip.apb_read(i, kUpsetCorr);
    const uint32_t uncorrectable = chip.apb_read(i, kUpsetUncorr);
    const uint32_t location = chip.apb_read(i, kUpsetLoc);
    const uint32_t err = chip.apb_read(i, kErr);
    std::printf("chip_accept: %s: single upsets by table: %s, %llu in all, UPSET_CORR %u, "
                "UPSET_UNCORR %u, UPSET_LOC %08x\n",
                who.c_str(), rain.text().c_str(), static_cast<unsigned long long>(rain.total()),
                corrected, uncorrectable, location);
    for (uint64_t hits : rain.hits) chip.check(hits > 0, who + " upsets in every table kind");
    chip.check(corrected == rain.total(), who + " every upset repaired once by its scrubber");
    chip.check(uncorrectable == 0 && location == 0 && !(err >> 7 & 1),
               who + " no uncorrectable word found");
  }
  chip.check(all_full == generated, "five cell records on every link of every crossing");
  // A short run may draw no crossing at exactly the largest pile-up
  if (kCrossings >= 2000)
    chip.check(at_max > 0 && pileup_high == kPileupMax, "crossings at the largest pile-up");
  for (int i = 0; i < kInstances; ++i) {
    const Env& e = *chip.env[i];
    const Count& c = count[i];
    const std::string who(1, chip.inst[i].name);
    std::string latencies;
    for (int64_t l : e.latencies) latencies += " " + std::to_string(l);
    std::printf("chip_accept: %s: %llu jets vetoed, E_prev and the veto of %llu jets against the "
                "double-precision model\n",
                who.c_str(), static_cast<unsigned long long>(e.vetoed_seen),
                static_cast<unsigned long long>(e.e_prev_compared));
    chip.check(e.vetoed_seen > 0, who + " jets made by leakage vetoed");
    std::printf("chip_accept: %s: %llu narrow and %llu tau jets\n", who.c_str(),
                static_cast<unsigned long long>(e.narrow_seen),
                static_cast<unsigned long long>(e.tau_seen));
    chip.check(e.tau_seen > 0 && e.narrow_seen > e.tau_seen, who + " narrow and tau jets");
    std::printf("chip_accept: %s: %llu frames, %llu launch gaps, %llu words compared, %llu differ, "
                "%llu flagged, latency%s, %llu jet times, worst difference %.4f LSB\n",
                who.c_str(), static_cast<unsigned long long>(c.frames),
                static_cast<unsigned long long>(c.gaps), static_cast<unsigned long long>(c.words),
                static_cast<unsigned long long>(c.wrong),
                static_cast<unsigned long long>(c.flagged), latencies.c_str(),
                static_cast<unsigned long long>(e.times_compared), e.worst_time_error);
    chip.check(c.frames == generated && c.gaps == 0, who + " one frame per crossing, back to back");
    chip.check(c.wrong == 0, who + " every output word equals the model's");
    chip.check(c.flagged == 0, who + " no lane masked");
    chip.check(e.latencies.size() == 1 && *e.latencies.begin() <= kLatencyLimit,
               who + " one latency within the limit");
    chip.check(e.times_compared > 0 && e.worst_time_error <= 1.0,
               who + " jet times within one LSB of the double-precision model");
  }
  std::string steps;
  for (int i = 0; i < kInstances; ++i) {
    const uint32_t done = chip.apb_read(i, kServoSteps);
    steps += std::string(i ? ", " : "") + chip.inst[i].name + " " + std::to_string(done);
    if (kCrossings >= 2000)
      chip.check(done > 0, std::string(1, chip.inst[i].name) + " servo steps completed");
  }
  std::printf("chip_accept: servo on in every block with %s, offset errors of each block within "
              "+-%d LSB, steps completed: %s\n",
              servo_settings(servo).c_str(), kChipErrorRange, steps.c_str());
  std::printf("chip_accept: run time %.0f s for %lld cycles of four blocks\n", seconds,
              static_cast<long long>(chip.cycle()));
}

}  // namespace

const std::vector<ChipTestCase>& chip_test_cases() {
  static const std::vector<ChipTestCase> cases = {
      {"chip_traffic", 400000, [](Chip& c) { test_chip_traffic(c, 300); }},
      {"chip_traffic_long", 400000, [](Chip& c) { test_chip_traffic(c, 1000); }},
      {"chip_reset_one", 400000, test_chip_reset_one},
      {"chip_shared_link_crc", 400000, test_chip_shared_link_crc},
      {"chip_accept", 1200000, [](Chip& c) { test_chip_accept(c, 20000, 0); }},
      {"chip_accept_300", 200000, [](Chip& c) { test_chip_accept(c, 300, 200); }},
      {"upset_chip", 60000, test_upset_chip},
      {"chip_servo", 80000, test_chip_servo},
      {"chip_tau", 40000, test_chip_tau},
  };
  return cases;
}

}  // namespace tsk
