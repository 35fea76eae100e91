#include <algorithm>

#include "model.h"

namespace tsk {

uint8_t crc8_bits(uint8_t crc, uint32_t value, int bits) {
  for (int i = bits - 1; i >= 0; --i) {
    const bool feedback = ((crc >> 7) & 1) ^ ((value >> i) & 1);
    crc = static_cast<uint8_t>(crc << 1);
    if (feedback) crc ^= 0x07;
  }
  return crc;
}

uint8_t frame_crc(const Frame& frame) {
  uint8_t crc = crc8_bits(0xFF, frame[0] & 0xFFFFFF, 24);
  for (int i = 1; i < kWords; ++i) crc = crc8_bits(crc, frame[i], 32);
  return crc;
}

Frame seal_frame(Frame frame) {
  frame[0] = (frame[0] & 0xFFFFFF) | (uint32_t(frame_crc(frame)) << 24);
  return frame;
}

int64_t floor_div(__int128 num, __int128 den) {
  __int128 quotient = num / den;
  if ((num % den != 0) && ((num < 0) != (den < 0))) --quotient;
  return static_cast<int64_t>(quotient);
}

uint64_t isqrt_u128(unsigned __int128 value) {
  uint64_t root = 0;
  for (int bit = 63; bit >= 0; --bit) {
    const unsigned __int128 trial = root | (uint64_t(1) << bit);
    if (trial * trial <= value) root = static_cast<uint64_t>(trial);
  }
  return root;
}

int32_t sign_extend(uint32_t value, int bits) {
  const uint32_t mask = (bits == 32) ? 0xFFFFFFFFu : ((1u << bits) - 1);
  value &= mask;
  if (bits < 32 && (value >> (bits - 1)) & 1) value |= ~mask;
  return static_cast<int32_t>(value);
}

int32_t jet_time(const Moments& m) {
  if (m.s0 <= 0) return 0;
  return static_cast<int32_t>(floor_div(__int128(32) * m.s1 + m.s0, __int128(2) * m.s0));
}

uint32_t jet_spread(const Moments& m) {
  if (m.s0 <= 0) return 0;
  const __int128 variance = __int128(m.s0) * m.s2 - __int128(m.s1) * m.s1;
  const __int128 scaled = floor_div(256 * variance, __int128(m.s0) * m.s0);
  return static_cast<uint32_t>(isqrt_u128(static_cast<unsigned __int128>(scaled)));
}

// SECDED code

uint32_t secded_column(int bit) {
  uint32_t column = 2;
  for (int i = 0; i <= bit; ++i) {
    ++column;
    while ((column & (column - 1)) == 0) ++column;
  }
  return column;
}

static uint32_t check_bits(uint32_t field, int width) {
  static const std::array<uint32_t, 26> columns = [] {
    std::array<uint32_t, 26> c{};
    for (int i = 0; i < 26; ++i) c[i] = secded_column(i);
    return c;
  }();
  uint32_t check = 0;
  for (int i = 0; i < width; ++i)
    if (field >> i & 1) check ^= columns[i];
  return check;
}

uint32_t secded_encode(uint32_t field, int width) {
  field &= (1u << width) - 1;
  const uint32_t check = check_bits(field, width);
  const uint32_t parity = __builtin_parity(field) ^ __builtin_parity(check);
  return parity << (width + 5) | check << width | field;
}

WordRead secded_decode(uint32_t word, int width) {
  WordRead r;
  r.field = word & ((1u << width) - 1);
  const uint32_t syndrome = ((word >> width) & 31) ^ check_bits(r.field, width);
  const bool parity = __builtin_parity(word & ((1u << (width + 6)) - 1));
  if (syndrome == 0 && !parity) return r;
  r.state = WordState::kUncorrectable;
  if (!parity) return r;
  if ((syndrome & (syndrome - 1)) == 0) {
    r.state = WordState::kCorrected;
    return r;
  }
  for (int i = 0; i < width; ++i) {
    if (secded_column(i) != syndrome) continue;
    r.field ^= 1u << i;
    r.state = WordState::kCorrected;
  }
  return r;
}

// Tables and their copies

const TableShape& table_shape(int table) {
  static const TableShape shapes[kUpsetTables] = {
      {"OFFSET", 16, 18, 512},     {"WALK", 13, 18, 2048},       {"PATH", 13, 18, 1024},
      {"WEIGHT", 16, 18, 8192},    {"THR_DELAYED", 18, 2, 768},  {"THR_EARLY", 18, 2, 768},
      {"TAU_ISO", 17, 2, 768},     {"histogram", 24, 18, 768},   {"servo count", 24, 18, 256}};
  return shapes[table];
}

std::vector<WordPlace> entry_places(int table, int bank, int entry) {
  std::vector<WordPlace> places;
  switch (table) {
    case kTableOffset: {
      const int lane = entry / 128;
      places.push_back({table, lane / 2, 256 * bank + 128 * (lane % 2) + entry % 128});
      break;
    }
    case kTableWalk:
      for (int s = 0; s < 18; ++s) places.push_back({table, s, 1024 * bank + entry});
      break;
    case kTablePath: {
      const int ring = entry / 128;
      for (int s = 3 * (ring / 4); s < 3 * (ring / 4) + 3; ++s)
        places.push_back({table, s, 512 * bank + 128 * (ring % 4) + entry % 128});
      break;
    }
    case kTableWeight:
      for (int s = 0; s < 18; ++s) places.push_back({table, s, 4096 * bank + entry});
      break;
    default:
      for (int lane = 0; lane < 2; ++lane) places.push_back({table, lane, 384 * bank + entry});
      break;
  }
  return places;
}

void place_entry(const WordPlace& place, int& bank, int& entry) {
  const int a = place.addr;
  switch (place.table) {
    case kTableOffset:
      bank = a / 256;
      entry = 128 * (2 * place.copy + (a % 256) / 128) + a % 128;
      break;
    case kTableWalk:
      bank = a / 1024;
      entry = a % 1024;
      break;
    case kTablePath:
      bank = a / 512;
      entry = 128 * (4 * (place.copy / 3) + (a % 512) / 128) + a % 128;
      break;
    case kTableWeight:
      bank = a / 4096;
      entry = a % 4096;
      break;
    default:
      bank = a / 384;
      entry = a % 384;
      break;
  }
}

// The specification leaves open which copy of a replicated table a LUT-bus read decodes. We
// take the lowest copy that holds the entry.
int apb_read_copy(int table, int entry) { return entry_places(table, 0, entry).front().copy; }

bool lut_address(uint32_t paddr, int& table, int& entry) {
  struct Window {
    uint32_t base;
    int entries, table;
  };
  static const Window windows[] = {
      {addr::kOffset, kOffsetEntries, kTableOffset},     {addr::kWalk, kWalkEntries, kTableWalk},
      {addr::kPath, kPathEntries, kTablePath},           {addr::kWeight, kWeightEntries, kTableWeight},
      {addr::kThrDelayed, kThrEntries, kTableThrDelayed}, {addr::kThrEarly, kThrEntries, kTableThrEarly},
      {addr::kTauIso, kTauIsoEntries, kTableTauIso}};
  if (paddr & 3) return false;
  for (const Window& w : windows) {
    if (paddr < w.base || paddr >= w.base + 4 * uint32_t(w.entries)) continue;
    table = w.table;
    entry = int((paddr - w.base) / 4);
    return true;
  }
  return false;
}

uint32_t upset_loc_value(const WordPlace& place) {
  return 1u << 31 | uint32_t(place.table) << 19 | uint32_t(place.copy) << 13 |
         uint32_t(place.addr & 0x1FFF);
}

void Bank::reset_registers() {
  window = seed_thr = pu_en = t0 = e_min = frac_min = hist_shift = 0;
  vtx_time_en = vtx_t_offset = 0;
  oot_en = oot_thr = oot_frac = 0;
  servo_emin = servo_dead = 0;
  servo_orbits = servo_step = servo_min = 1;
  servo_win = 64;
  t_max = 4096;
  tau_core = 1;
  narrow_frac = 0;
  tau_et_min = 32767;
  z_edge.fill(0);
  et_edge.fill(0);
}

uint32_t z_bin(const Bank& bank, int32_t z) {
  uint32_t bin = 0;
  for (uint32_t edge : bank.z_edge)
    if (sign_extend(edge, 12) <= z) ++bin;
  return bin;
}

EventTime event_time(const Bank& bank, bool vtx_taken, bool t_valid, uint32_t t) {
  EventTime et;
  et.from_vtx = (bank.vtx_time_en & 1) && vtx_taken && t_valid;
  et.e = et.from_vtx ? sign_extend(bank.vtx_t_offset, 16) + sign_extend(t, 12)
                     : sign_extend(bank.t0, 16);
  return et;
}

uint32_t spy_vtx_entry(bool taken, uint32_t z, bool t_valid, uint32_t t) {
  if (!taken) return 0;
  uint32_t entry = (z & 0xFFF) | (1u << 12);
  if (t_valid) entry |= ((t & 0xFFF) << 13) | (1u << 25);
  return entry;
}

int core_half(uint32_t tau_core, int window_half) {
  const int half = std::min(int(tau_core & 3), 2);
  return std::min(half, window_half);
}

static int64_t floor_shift(int64_t value, int shift) {
  return floor_div(value, int64_t(1) << shift);
}

Physics run_physics(const Bank& bank, const std::array<bool, kLanes>& masked,
                    const std::array<Frame, kLanes>& frames, uint32_t zbin, int32_t event_time,
                    const TowerMap* previous, const TableView& view) {
  Physics p;

  // A table read: the decoded word of the stored tables, or the bank's field
  auto read = [&](int table, int copy, int addr, uint32_t field, bool jet) {
    if (!view.reader) return WordRead{field, WordState::kClean};
    const WordPlace place{table, copy, addr};
    const WordRead r = view.reader->read(place);
    if (r.state == WordState::kUncorrectable) {
      p.bad.push_back({place, jet});
      p.upset = true;
    }
    if (r.state == WordState::kUnknown) p.unknown.push_back({place, jet});
    return r;
  };
  auto bad = [](const WordRead& r) { return r.state == WordState::kUncorrectable; };

  // Towers and cells
  for (int lane = 0; lane < kLanes; ++lane) {
    if (masked[lane]) continue;
    const Frame& f = frames[lane];
    for (int tower = 0; tower < 16; ++tower) {
      const int bit = 10 * tower;
      uint64_t chunk = f[1 + bit / 32] >> (bit % 32);
      if (bit % 32 > 22) chunk |= uint64_t(f[2 + bit / 32]) << (32 - bit % 32);
      const int row = 4 * (lane / 6) + tower / 4;
      const int col = 4 * (lane % 6) + tower % 4;
      p.et[row][col] = static_cast<uint32_t>(chunk & 0x3FF);
    }

    const int slice = lane / 2;
    const uint32_t count = (f[0] >> 12) & 7;
    for (uint32_t i = 0; i < count && i < 5; ++i) {
      const uint32_t rec = f[6 + i];
      const bool saturated = rec >> 31;
      const int32_t traw = (rec >> 19) & 0xFFF;
      const uint32_t energy = (rec >> 7) & 0xFFF;
      const int depth = (rec >> 4) & 7;
      const int tower = rec & 0xF;
      const int row = 4 * (lane / 6) + tower / 4;
      const int col = 4 * (lane % 6) + tower % 4;
      const int channel = 128 * lane + 8 * tower + depth;

      // A saturated cell reads no table
      bool treated = saturated;
      int32_t t = 0;
      if (!saturated) {
        const WordRead offset = read(kTableOffset, slice, 256 * view.obank + channel % 256,
                                     bank.offset[channel], false);
        const WordRead walk = read(kTableWalk, slice, 1024 * view.bank + int(energy >> 2),
                                   bank.walk[energy >> 2], false);
        const int path_entry = 128 * row + 16 * depth + int(zbin);
        const WordRead path = read(kTablePath, slice, 512 * view.bank + path_entry % 512,
                                   bank.path[path_entry], false);
        treated = bad(offset) || bad(walk) || bad(path);
        const int32_t x = traw - sign_extend(offset.field, 16) - sign_extend(walk.field, 13) -
                          event_time - int32_t(path.field & 0x1FFF);
        t = std::min(std::max(x, -4096), 4095);
        const int64_t bin = std::min<int64_t>(
            std::max<int64_t>(floor_shift(t, bank.hist_shift & 7) + 32, 0), 63);
        if (!treated) p.hist[row][bin]++;
        p.times.push_back({lane, int(i), channel, row, energy, t, !treated, int(bin)});
      }

      if (energy < (bank.e_min & 0xFFF)) continue;
      const bool in_time = std::abs(t) <= int32_t(bank.t_max & 0x1FFF);
      uint32_t w = 0;
      if (!treated && in_time) {
        const WordRead weight = read(kTableWeight, slice, 4096 * view.bank + int(energy),
                                     bank.weight[energy], false);
        if (!bad(weight)) w = weight.field & 0xFFFF;
      }
      Moments& m = p.tower[row][col];
      m.s0 += w;
      m.s1 += int64_t(w) * t;
      m.s2 += __int128(w) * t * t;
      m.e += energy;
      if (w > 0) m.et += energy;
      p.cells.push_back({row, col, t, w, energy});
    }
  }

  // Pile-up
  const uint32_t seed_thr = bank.seed_thr & 0x3FF;
  for (int row = 0; row < kRows; ++row) {
    uint64_t sum = 0, n = 0;
    for (int col = 0; col < kCols; ++col) {
      const int lane = 6 * (row / 4) + col / 4;
      if (masked[lane] || p.et[row][col] >= seed_thr) continue;
      sum += p.et[row][col];
      ++n;
    }
    const uint32_t rho = ((bank.pu_en & 1) && n > 0) ? static_cast<uint32_t>(sum / n) : 0;
    for (int col = 0; col < kCols; ++col) {
      const uint32_t et = p.et[row][col];
      p.et_sub[row][col] = (et >= seed_thr) ? et : (et > rho ? et - rho : 0);
    }
  }

  // Previous-crossing map, without the towers that this crossing cannot see
  p.prev_used = previous != nullptr;
  if (previous) {
    for (int row = 0; row < kRows; ++row)
      for (int col = 0; col < kCols; ++col)
        if (!masked[6 * (row / 4) + col / 4]) p.prev[row][col] = (*previous)[row][col];
  }

  // Seeds
  const int half = 1 + int(bank.window & 3);
  p.half = half;
  struct Candidate {
    int row, col;
    uint32_t et;
  };
  std::vector<Candidate> candidates;
  for (int row = 4; row < 20; ++row) {
    for (int col = 4; col < 20; ++col) {
      const uint32_t v = p.et_sub[row][col];
      if (v < seed_thr) continue;
      bool seed = true;
      uint32_t sum = 0;
      for (int dr = -half; dr <= half; ++dr) {
        for (int dc = -half; dc <= half; ++dc) {
          const uint32_t u = p.et_sub[row + dr][col + dc];
          sum += u;
          if (dr == 0 && dc == 0) continue;
          const bool earlier = dr < 0 || (dr == 0 && dc < 0);
          if (earlier ? !(v > u) : !(v >= u)) seed = false;
        }
      }
      if (!seed) continue;
      p.seeds.push_back(24 * row + col);
      candidates.push_back({row, col, sum});
    }
  }

  // Selection
  std::stable_sort(candidates.begin(), candidates.end(),
                   [](const Candidate& a, const Candidate& b) { return a.et > b.et; });
  if (candidates.size() > kMaxJets) candidates.resize(kMaxJets);

  // Jet timing and classification
  const uint32_t oot_thr = bank.oot_thr & 0x1FFFF, oot_frac = bank.oot_frac & 0x3FF;
  const int core = core_half(bank.tau_core, half);
  const uint32_t narrow_frac = bank.narrow_frac & 0x1FF, tau_et_min = bank.tau_et_min & 0x7FFF;
  for (const Candidate& c : candidates) {
    Jet jet{};
    jet.row = c.row;
    jet.col = c.col;
    jet.et = c.et;
    for (int dr = -half; dr <= half; ++dr) {
      for (int dc = -half; dc <= half; ++dc) {
        const Moments& m = p.tower[c.row + dr][c.col + dc];
        jet.m.s0 += m.s0;
        jet.m.s1 += m.s1;
        jet.m.s2 += m.s2;
        jet.m.e += m.e;
        jet.m.et += m.et;
        jet.e_prev += p.prev[c.row + dr][c.col + dc];
      }
    }
    jet.time = jet_time(jet.m);
    jet.spread = jet_spread(jet.m);
    for (uint32_t edge : bank.et_edge)
      if ((edge & 0x1FFFF) <= jet.et) ++jet.et_bin;
    jet.timed = jet.m.s0 > 0 && jet.m.e > 0 &&
                int64_t(256) * jet.m.et >= int64_t(bank.frac_min & 0x1FF) * jet.m.e;
    const int rank = int(p.jets.size()), lane = rank % 2;
    const int entry = 16 * c.row + int(jet.et_bin);
    int32_t thr_delayed = 0, thr_early = 0;
    if (jet.timed) {
      const WordRead delayed = read(kTableThrDelayed, lane, 384 * view.bank + entry,
                                    bank.thr_delayed[entry], true);
      const WordRead early = read(kTableThrEarly, lane, 384 * view.bank + entry,
                                  bank.thr_early[entry], true);
      thr_delayed = sign_extend(delayed.field, 18);
      thr_early = sign_extend(early.field, 18);
      if (bad(delayed) || bad(early)) jet.timed = false;
    }
    jet.late = jet.timed && jet.time > thr_delayed;
    jet.vetoed = jet.late && (bank.oot_en & 1) && p.prev_used && jet.e_prev >= oot_thr &&
                 uint64_t(256) * jet.e_prev >= uint64_t(oot_frac) * jet.et;
    jet.delayed = jet.late && !jet.vetoed;
    jet.early = jet.timed && !jet.late && jet.time < thr_early;
    jet.prompt = jet.timed && !jet.late && !jet.early;
    if (jet.delayed) {
      ++p.delayed;
      p.ht += jet.et;
    }
    if (jet.vetoed) ++p.vetoed;
    if (jet.early) ++p.early;
    if (jet.prompt) ++p.prompt;

    // Shape flags
    for (int dr = -core; dr <= core; ++dr)
      for (int dc = -core; dc <= core; ++dc) jet.e_core += p.et_sub[c.row + dr][c.col + dc];
    jet.e_iso = jet.et - jet.e_core;
    jet.narrow = uint64_t(256) * jet.e_core >= uint64_t(narrow_frac) * jet.et;
    jet.iso_limit = bank.tau_iso[entry] & 0x1FFFF;
    jet.tau = false;
    if (jet.narrow && jet.e_core >= tau_et_min) {
      const WordRead iso =
          read(kTableTauIso, lane, 384 * view.bank + entry, bank.tau_iso[entry], true);
      jet.iso_limit = iso.field & 0x1FFFF;
      jet.tau = !bad(iso) && jet.e_iso <= jet.iso_limit;
    }
    if (jet.narrow) ++p.narrow;
    if (jet.tau) ++p.tau;
    if (jet.narrow && jet.delayed) ++p.narrow_delayed;
    p.jets.push_back(jet);
  }
  return p;
}

}  // namespace tsk
