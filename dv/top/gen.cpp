#include "gen.h"

#include <algorithm>
#include <cmath>

namespace tsk {

void fill_weight(Bank& bank, WeightCurve curve) {
  for (uint32_t e = 0; e < kWeightEntries; ++e) {
    double w = 0;
    switch (curve) {
      case WeightCurve::kEnergy:
        w = e;
        break;
      case WeightCurve::kEnergySquared:
        w = std::min(65535.0, double(e) * e / 256.0);
        break;
      case WeightCurve::kInverseVariance:
        // 1/sigma^2 with a stochastic and a constant term
        w = 60000.0 * e / (e + 256.0);
        break;
      case WeightCurve::kFlat:
        w = e > 0 ? 100 : 0;
        break;
    }
    bank.weight[e] = static_cast<uint32_t>(w) & 0xFFFF;
  }
}

namespace {

bool in_table(uint32_t address, uint32_t base, uint32_t entries) {
  return address >= base && address < base + 4 * entries && !(address & 3);
}

template <typename B, typename Field>
Field* field_of(B& bank, uint32_t a) {
  using namespace addr;
  for (const auto& r : kBankedRegisters)
    if (r.addr == a) return &(bank.*r.field);
  if (in_table(a, kZEdge, 15)) return &bank.z_edge[(a - kZEdge) / 4];
  if (in_table(a, kEtEdge, 15)) return &bank.et_edge[(a - kEtEdge) / 4];
  if (in_table(a, kOffset, kOffsetEntries)) return &bank.offset[(a - kOffset) / 4];
  if (in_table(a, kWalk, kWalkEntries)) return &bank.walk[(a - kWalk) / 4];
  if (in_table(a, kPath, kPathEntries)) return &bank.path[(a - kPath) / 4];
  if (in_table(a, kWeight, kWeightEntries)) return &bank.weight[(a - kWeight) / 4];
  if (in_table(a, kThrDelayed, kThrEntries)) return &bank.thr_delayed[(a - kThrDelayed) / 4];
  if (in_table(a, kThrEarly, kThrEntries)) return &bank.thr_early[(a - kThrEarly) / 4];
  if (in_table(a, kTauIso, kTauIsoEntries)) return &bank.tau_iso[(a - kTauIso) / 4];
  return nullptr;
}

}  // namespace

uint32_t* bank_field(Bank& bank, uint32_t address) {
  return field_of<Bank, uint32_t>(bank, address);
}

const uint32_t* bank_field(const Bank& bank, uint32_t address) {
  return field_of<const Bank, const uint32_t>(bank, address);
}

std::vector<uint32_t> bank_registers() {
  std::vector<uint32_t> list;
  for (const auto& r : kBankedRegisters) list.push_back(r.addr);
  for (uint32_t i = 0; i < 15; ++i) {
    list.push_back(addr::kZEdge + 4 * i);
    list.push_back(addr::kEtEdge + 4 * i);
  }
  return list;
}

std::vector<uint32_t> lut_entries(bool sparse, bool all_depths) {
  using namespace addr;
  std::vector<uint32_t> list;
  auto table = [&](uint32_t base, uint32_t entries) {
    for (uint32_t i = 0; i < entries; ++i) list.push_back(base + 4 * i);
  };
  if (sparse) {
    const uint32_t depths = all_depths ? 8 : 1;
    for (uint32_t lane = 0; lane < kLanes; ++lane)
      for (uint32_t tower = 0; tower < 16; ++tower)
        for (uint32_t depth = 0; depth < depths; ++depth)
          list.push_back(kOffset + 4 * (128 * lane + 8 * tower + depth));
    for (uint32_t energy = kEnergyStep / 2; energy < 4096; energy += kEnergyStep) {
      list.push_back(kWalk + 4 * (energy >> 2));
      list.push_back(kWeight + 4 * energy);
    }
    for (uint32_t ring = 0; ring < kRows; ++ring)
      for (uint32_t depth = 0; depth < depths; ++depth)
        for (uint32_t zbin = 0; zbin < 16; ++zbin)
          list.push_back(kPath + 4 * (128 * ring + 16 * depth + zbin));
  } else {
    table(kOffset, kOffsetEntries);
    table(kWalk, kWalkEntries);
    table(kPath, kPathEntries);
    table(kWeight, kWeightEntries);
  }
  table(kThrDelayed, kThrEntries);
  table(kThrEarly, kThrEntries);
  table(kTauIso, kTauIsoEntries);
  return list;
}

Bank make_bank(Rng& rng, const BankSettings& s) {
  Bank bank;
  bank.window = s.window & 3;
  bank.seed_thr = s.seed_thr & 0x3FF;
  bank.pu_en = s.pu_en & 1;
  bank.t0 = uint32_t(s.t0) & 0xFFFF;
  bank.e_min = s.e_min & 0xFFF;
  bank.t_max = s.t_max & 0x1FFF;
  bank.frac_min = s.frac_min & 0x1FF;
  bank.hist_shift = s.hist_shift & 7;
  bank.vtx_time_en = s.vtx_time_en & 1;
  bank.vtx_t_offset = uint32_t(s.vtx_t_offset) & 0xFFFF;
  bank.oot_en = s.oot_en & 1;
  bank.oot_thr = s.oot_thr & 0x1FFFF;
  bank.oot_frac = s.oot_frac & 0x3FF;
  bank.tau_core = s.tau_core & 3;
  bank.narrow_frac = s.narrow_frac & 0x1FF;
  bank.tau_et_min = s.tau_et_min & 0x7FFF;
  for (int i = 0; i < 15; ++i) {
    bank.z_edge[i] = uint32_t(-140 + 20 * i) & 0xFFF;
    bank.et_edge[i] = uint32_t(16 * (i + 1) + 2 * i * i) & 0x1FFFF;
  }
  for (auto& v : bank.offset) v = uint32_t(rng.uniform(-150, 150)) & 0xFFFF;
  for (int i = 0; i < kWalkEntries; ++i) {
    const double energy = 4.0 * i;
    bank.walk[i] = uint32_t(std::lround(380.0 / std::sqrt(1.0 + energy / 16.0)) + 5) & 0x1FFF;
  }
  for (int ring = 0; ring < kRows; ++ring) {
    for (int depth = 0; depth < 8; ++depth) {
      for (int zbin = 0; zbin < 16; ++zbin) {
        const double eta_side = ring - 11.5;
        const double flight = 420 + 9 * std::abs(eta_side) + 5 * depth -
                              1.2 * (zbin - 7.5) * (eta_side > 0 ? 1 : -1);
        bank.path[128 * ring + 16 * depth + zbin] = uint32_t(std::lround(flight)) & 0x1FFF;
      }
    }
  }
  fill_weight(bank, s.curve);
  for (int ring = 0; ring < kRows; ++ring) {
    for (int bin = 0; bin < 16; ++bin) {
      bank.thr_delayed[16 * ring + bin] = uint32_t(s.thr_delayed - 10 * bin) & 0x3FFFF;
      bank.thr_early[16 * ring + bin] = uint32_t(s.thr_early + 10 * bin) & 0x3FFFF;
      bank.tau_iso[16 * ring + bin] = (s.tau_iso[bin] + s.tau_iso_ring_step * ring) & 0x1FFFF;
    }
  }
  return bank;
}

int32_t raw_time(const Bank& bank, int lane, int tower, int depth, uint32_t energy, uint32_t zbin,
                 int32_t true_time) {
  const int ring = 4 * (lane / 6) + tower / 4;
  const int32_t offset = sign_extend(bank.offset[128 * lane + 8 * tower + depth], 16);
  const int32_t walk = sign_extend(bank.walk[energy >> 2], 13);
  const int32_t flight = bank.path[128 * ring + 16 * depth + zbin] & 0x1FFF;
  const int32_t raw = true_time + offset + walk + sign_extend(bank.t0, 16) + flight;
  return std::min(std::max(raw, 0), 4095);
}

void draw_vertex_time(Rng& rng, const EventSettings& s, double collision, bool& valid,
                      int32_t& time) {
  valid = !rng.chance(s.vtx_t_missing);
  if (!valid) {
    time = rng.uniform(-2048, 2047);
    return;
  }
  const double report = collision + s.vtx_t_shift + rng.gauss(0, s.vtx_t_rms);
  time = std::clamp(int32_t(std::lround(report)), -2048, 2047);
}

Event::JetTruth add_jet(Rng& rng, int row, int col, double time, double delay,
                        const DepositFn& deposit) {
  Event::JetTruth jet{row, col, delay};
  jet.delayed = delay > 0;
  const double total = 40 + rng.exponential(150);
  for (int dr = -2; dr <= 2; ++dr)
    for (int dc = -2; dc <= 2; ++dc) {
      const double share = std::exp(-0.9 * (dr * dr + dc * dc));
      const double et = total * share * 0.32 * (0.8 + 0.4 * rng.real());
      deposit(row + dr, col + dc, et, time);
      jet.towers.push_back({row + dr, col + dc, et});
      jet.et += et;
    }
  return jet;
}

Event::JetTruth add_tau(Rng& rng, const EventSettings& s, int row, int col, double et,
                        double time, double delay, const DepositFn& deposit) {
  Event::JetTruth jet{row, col, delay};
  jet.kind = Event::Kind::kTau;
  jet.delayed = delay > 0;
  auto put = [&](int r, int c, double value) {
    deposit(r, c, value, time);
    jet.towers.push_back({r, c, value});
    jet.et += value;
  };

  // Core of one to three towers. The seed keeps more than half of it, so that it stays the
  // hottest tower whichever neighbours share the rest.
  const double share = std::clamp(s.tau_share + (1 - s.tau_share) * rng.real(), 0.0, 1.0);
  const double core = et * share;
  const int towers = rng.uniform(1, 3);
  static constexpr int kNeighbour[8][2] = {{-1, -1}, {-1, 0}, {-1, 1}, {0, -1},
                                           {0, 1},   {1, -1}, {1, 0},  {1, 1}};
  int first = -1, second = -1;
  double seed_part = 1;
  if (towers >= 2) {
    first = rng.uniform(0, 7);
    seed_part = 0.55 + 0.3 * rng.real();
  }
  if (towers == 3) {
    second = rng.uniform(0, 6);
    if (second >= first) ++second;
  }
  put(row, col, core * seed_part);
  const double rest = core * (1 - seed_part);
  if (first >= 0) {
    const double split = second >= 0 ? 0.2 + 0.6 * rng.real() : 1;
    put(row + kNeighbour[first][0], col + kNeighbour[first][1], rest * split);
    if (second >= 0)
      put(row + kNeighbour[second][0], col + kNeighbour[second][1], rest * (1 - split));
  }

  // Thin spread over the other towers of the 5 x 5 around the seed
  auto in_core = [&](int dr, int dc) {
    if (dr == 0 && dc == 0) return true;
    for (int index : {first, second})
      if (index >= 0 && kNeighbour[index][0] == dr && kNeighbour[index][1] == dc) return true;
    return false;
  };
  std::vector<std::pair<int, int>> around;
  std::vector<double> weight;
  double total = 0;
  for (int dr = -2; dr <= 2; ++dr)
    for (int dc = -2; dc <= 2; ++dc) {
      if (in_core(dr, dc)) continue;
      around.push_back({dr, dc});
      weight.push_back(rng.real());
      total += weight.back();
    }
  const double halo = et - core;
  if (halo > 0 && total > 0)
    for (size_t i = 0; i < around.size(); ++i)
      put(row + around[i].first, col + around[i].second, halo * weight[i] / total);
  return jet;
}

Event::JetTruth add_broad(Rng& rng, const EventSettings& s, int row, int col, double et,
                          double time, double delay, const DepositFn& deposit) {
  Event::JetTruth jet{row, col, delay};
  jet.kind = Event::Kind::kBroad;
  jet.delayed = delay > 0;

  // Gaussian profile with a tower-to-tower jitter of up to 10 %, kept below the centre so that
  // the seed stays at row, col
  const double sigma = std::max(s.broad_sigma, 0.1);
  std::array<std::array<double, 7>, 7> weight{};
  double total = 0;
  for (int dr = -3; dr <= 3; ++dr)
    for (int dc = -3; dc <= 3; ++dc) {
      double w = std::exp(-(dr * dr + dc * dc) / (2 * sigma * sigma));
      if (dr != 0 || dc != 0) w = std::min(w * (0.9 + 0.2 * rng.real()), 0.98);
      weight[dr + 3][dc + 3] = w;
      total += w;
    }
  for (int dr = -3; dr <= 3; ++dr)
    for (int dc = -3; dc <= 3; ++dc) {
      const double value = et * weight[dr + 3][dc + 3] / total;
      deposit(row + dr, col + dc, value, time);
      jet.towers.push_back({row + dr, col + dc, value});
      jet.et += value;
    }
  return jet;
}

void add_leakage(Rng& rng, const EventSettings& s, const std::vector<Event::JetTruth>& previous,
                 double vertex_time, const DepositFn& deposit, std::vector<Event::JetTruth>& jets) {
  for (const Event::JetTruth& source : previous) {
    if (source.leakage) continue;
    const double delay = rng.uniform(s.oot_delay_min, s.oot_delay_max);
    Event::JetTruth jet{source.row, source.col, delay, true};
    jet.kind = source.kind;
    jet.delayed = true;
    for (const Event::Deposit& d : source.towers) {
      deposit(d.row, d.col, s.oot_fraction * d.et, vertex_time + delay);
      jet.towers.push_back({d.row, d.col, s.oot_fraction * d.et});
      jet.et += s.oot_fraction * d.et;
    }
    jets.push_back(std::move(jet));
  }
}

void add_shape_objects(Rng& rng, const EventSettings& s, double scale, int size,
                       double vertex_time, const DepositFn& deposit,
                       std::vector<Event::JetTruth>& jets) {
  auto objects = [&](Event::Kind kind, double rate, int et_min, int et_max,
                     double delayed_fraction) {
    if (rate <= 0) return;
    const int count = rng.poisson(rate * scale);
    for (int i = 0; i < count; ++i) {
      const bool delayed = delayed_fraction > 0 && rng.chance(delayed_fraction);
      const double delay = delayed ? rng.uniform(s.delay_min, s.delay_max) : 0;
      const int row = rng.uniform(4, size - 5);
      const int col = rng.uniform(4, size - 5);
      const double et = rng.uniform(et_min, std::max(et_min, et_max));
      const double t = vertex_time + delay;
      jets.push_back(kind == Event::Kind::kTau
                         ? add_tau(rng, s, row, col, et, t, delay, deposit)
                         : add_broad(rng, s, row, col, et, t, delay, deposit));
    }
  };
  objects(Event::Kind::kTau, s.tau_rate, s.tau_et_min, s.tau_et_max, s.tau_delayed_fraction);
  objects(Event::Kind::kBroad, s.broad_rate, s.broad_et_min, s.broad_et_max,
          s.broad_delayed_fraction);
}

Event generate_event(Rng& rng, const Bank& bank, const EventSettings& s, const Event* previous,
                     bool empty) {
  Event ev;
  ev.empty = empty;
  ev.z = std::clamp(int(std::lround(rng.gauss(0, s.z_rms))), -2048, 2047);
  ev.vertex = !rng.chance(s.vertex_missing) && !empty;
  const uint32_t zbin = z_bin(bank, ev.vertex ? ev.z : 0);
  const double vertex_time = rng.gauss(0, s.t_rms);
  ev.collision = vertex_time;
  draw_vertex_time(rng, s, vertex_time, ev.vtx_t_valid, ev.vtx_t);

  std::array<std::array<double, kCols>, kRows> energy{};
  std::array<std::array<double, kCols>, kRows> time{};
  auto deposit = [&](int row, int col, double et, double t) {
    if (row < 0 || row >= kRows || col < 0 || col >= kCols || et <= 0) return;
    const double sum = energy[row][col] + et;
    time[row][col] = (time[row][col] * energy[row][col] + t * et) / sum;
    energy[row][col] = sum;
  };

  // Pile-up, soft and spread over the region
  ev.pileup = s.pileup_max > s.pileup ? rng.uniform(s.pileup, s.pileup_max) : s.pileup;
  if (empty) ev.pileup = 0;
  for (int i = 0; i < ev.pileup; ++i) {
    const double t = rng.gauss(0, 3 * s.t_rms);
    const int towers = rng.uniform(1, 4);
    for (int j = 0; j < towers; ++j)
      deposit(rng.uniform(0, kRows - 1), rng.uniform(0, kCols - 1), rng.exponential(2.0), t);
  }

  // Prompt and delayed jets
  const int jets =
      empty ? 0 : rng.poisson(s.prompt_jets) + (rng.chance(s.delayed_fraction) ? 1 : 0);
  for (int i = 0; i < jets; ++i) {
    const bool delayed = i >= jets - 1 && rng.chance(s.delayed_fraction);
    const double delay = delayed ? rng.uniform(s.delay_min, s.delay_max) : 0;
    const double t = vertex_time + delay;
    const int row = rng.uniform(2, kRows - 3);
    const int col = rng.uniform(2, kCols - 3);
    ev.jets.push_back(add_jet(rng, row, col, t, delay, deposit));
  }

  // Tau-like objects and broad jets, seeded in the core region
  if (!empty) add_shape_objects(rng, s, 1.0, kRows, vertex_time, deposit, ev.jets);

  // Leakage of the crossing before. Leakage jets themselves do not leak again.
  if (previous) {
    ev.after_previous = true;
    ev.previous_jets = previous->jets;
    ev.leakage = s.oot_probability > 0 && rng.chance(s.oot_probability);
  }
  if (ev.leakage) add_leakage(rng, s, previous->jets, vertex_time, deposit, ev.jets);

  for (int row = 0; row < kRows; ++row)
    for (int col = 0; col < kCols; ++col)
      ev.et[row][col] = std::min<uint32_t>(1023, uint32_t(std::lround(energy[row][col])));

  // Cells: the hottest towers of every lane
  for (int lane = 0; lane < kLanes; ++lane) {
    std::array<int, 16> order;
    for (int t = 0; t < 16; ++t) order[t] = t;
    auto tower_et = [&](int t) {
      return energy[4 * (lane / 6) + t / 4][4 * (lane % 6) + t % 4];
    };
    std::sort(order.begin(), order.end(), [&](int a, int b) { return tower_et(a) > tower_et(b); });
    // A uniform draw can round up to 1, so a full_lanes of 1 takes no draw at all
    const uint32_t count =
        (s.full_lanes >= 1 || rng.chance(s.full_lanes)) ? 5 : uint32_t(rng.uniform(0, 4));
    ev.count[lane] = count;
    for (uint32_t i = 0; i < 5; ++i) {
      const int tower = order[i % 16];
      const int row = 4 * (lane / 6) + tower / 4, col = 4 * (lane % 6) + tower % 4;
      Event::Cell cell{};
      cell.lane = lane;
      cell.tower = tower;
      cell.depth = rng.uniform(0, 7);
      const double e = energy[row][col] * 4 * (0.5 + rng.real());
      cell.energy = std::min<uint32_t>(4095, uint32_t(std::lround(e)));
      if (s.sparse_luts) {
        if (!s.sparse_all_depths) cell.depth = 0;
        cell.energy = cell.energy / kEnergyStep * kEnergyStep + kEnergyStep / 2;
      }
      cell.saturated = rng.chance(s.saturate) || cell.energy >= 4095;
      const double sigma = s.cell_sigma + s.cell_sigma_energy / std::sqrt(1.0 + cell.energy);
      const int32_t t = int32_t(std::lround(time[row][col] + rng.gauss(0, sigma)));
      const int32_t error = s.channel_error[128 * lane + 8 * tower + cell.depth];
      cell.raw = raw_time(bank, lane, tower, cell.depth, cell.energy, zbin, t + error);
      ev.cells[lane].push_back(cell);
    }
  }
  return ev;
}

void EventSettings::draw_channel_errors(Rng& rng, int range) {
  for (int32_t& error : channel_error) error = rng.uniform(-range, range);
}

uint32_t cell_record(const Event::Cell& cell) {
  return (uint32_t(cell.saturated) << 31) | ((uint32_t(cell.raw) & 0xFFF) << 19) |
         ((cell.energy & 0xFFF) << 7) | ((uint32_t(cell.depth) & 7) << 4) |
         (uint32_t(cell.tower) & 0xF);
}

Frame build_frame(const Event& event, int lane, uint32_t crossing) {
  Frame f{};
  f[0] = ((event.count[lane] & 7) << 12) | (crossing & 0xFFF);
  for (int t = 0; t < 16; ++t) {
    const uint64_t et = event.et[4 * (lane / 6) + t / 4][4 * (lane % 6) + t % 4] & 0x3FF;
    const int bit = 10 * t;
    f[1 + bit / 32] |= static_cast<uint32_t>(et << (bit % 32));
    if (bit % 32 > 22) f[2 + bit / 32] |= static_cast<uint32_t>(et >> (32 - bit % 32));
  }
  for (size_t i = 0; i < 5; ++i) {
    if (i < event.cells[lane].size())
      f[6 + i] = cell_record(event.cells[lane][i]);
  }
  return seal_frame(f);
}

}  // namespace tsk
