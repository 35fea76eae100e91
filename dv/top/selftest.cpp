// Model pieces checked on their own, without the RTL
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "gen.h"
#include "model.h"

using namespace tsk;

static int failures = 0;
static int checks = 0;

static void expect(bool ok, const std::string& what) {
  ++checks;
  if (!ok) {
    ++failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

// Byte-wise table CRC, written apart from the bit-serial one in the model
static uint8_t table_crc(const Frame& f) {
  uint8_t table[256];
  for (int i = 0; i < 256; ++i) {
    uint8_t c = uint8_t(i);
    for (int b = 0; b < 8; ++b) c = uint8_t((c & 0x80) ? (c << 1) ^ 0x07 : (c << 1));
    table[i] = c;
  }
  uint8_t crc = 0xFF;
  auto byte = [&](uint8_t v) { crc = table[crc ^ v]; };
  byte(uint8_t(f[0] >> 16));
  byte(uint8_t(f[0] >> 8));
  byte(uint8_t(f[0]));
  for (int i = 1; i < kWords; ++i)
    for (int s = 24; s >= 0; s -= 8) byte(uint8_t(f[i] >> s));
  return crc;
}

static Moments cells(std::initializer_list<std::pair<uint32_t, int32_t>> list) {
  Moments m;
  for (auto [w, t] : list) {
    m.s0 += w;
    m.s1 += int64_t(w) * t;
    m.s2 += __int128(w) * t * t;
  }
  return m;
}

static void check_crc() {
  Rng rng(7);
  for (int n = 0; n < 2000; ++n) {
    Frame f;
    for (auto& w : f) w = rng.bits();
    const uint8_t crc = frame_crc(f);
    expect(crc == table_crc(f), "bit and byte CRC agree");
    // Appending the CRC leaves a zero remainder
    expect(crc8_bits(crc8_bits(0xFF, 0, 0), 0, 0) == 0xFF, "empty CRC is the initial value");
    uint8_t residue = crc8_bits(crc, crc, 8);
    expect(residue == 0, "CRC residue is zero");
    const Frame sealed = seal_frame(f);
    expect((sealed[0] >> 24) == crc && (sealed[0] & 0xFFFFFF) == (f[0] & 0xFFFFFF),
           "sealed header keeps bits 23:0");
  }
  Frame zero{};
  expect(frame_crc(zero) == table_crc(zero), "all-zero frame");
  // The CRC bits of the header are not covered
  Frame a{}, b{};
  b[0] = 0xAB000000;
  expect(frame_crc(a) == frame_crc(b), "header bits 31:24 not covered");
  // One flipped bit anywhere in the covered 344 bits changes the CRC
  for (int bit = 0; bit < 344; ++bit) {
    Frame c{};
    if (bit < 24)
      c[0] = 1u << (23 - bit);
    else
      c[1 + (bit - 24) / 32] = 1u << (31 - (bit - 24) % 32);
    expect(frame_crc(c) != frame_crc(a), "single-bit error detected at bit " + std::to_string(bit));
  }
}

static void check_timing() {
  Moments m = cells({{5, 1000}, {5, 1000}, {5, 1001}});
  expect(jet_time(m) == 16005, "three cells give time 16005, got " + std::to_string(jet_time(m)));
  expect(jet_spread(m) == 7, "three cells give spread 7, got " + std::to_string(jet_spread(m)));

  expect(jet_time(Moments{}) == 0 && jet_spread(Moments{}) == 0, "S0 = 0 gives 0");
  m = cells({{1, 1234}});
  expect(jet_time(m) == 16 * 1234 && jet_spread(m) == 0, "single cell");

  // Ties round up for either sign
  m = Moments{};
  m.s0 = 32;
  m.s1 = -1;
  expect(jet_time(m) == 0, "-0.5 rounds to 0");
  m.s1 = 1;
  expect(jet_time(m) == 1, "+0.5 rounds to 1");
  m.s1 = -3;
  expect(jet_time(m) == -1, "-1.5 rounds to -1");
  m.s1 = -5;
  expect(jet_time(m) == -2, "-2.5 rounds to -2");

  m = cells({{65535, -4096}, {65535, -4096}});
  expect(jet_time(m) == -65536 && jet_spread(m) == 0, "time at the low end");
  m = cells({{65535, 4095}, {1, 4095}});
  expect(jet_time(m) == 65520, "time at the high end");
  m = cells({{65535, -4096}, {65535, 4095}});
  expect(jet_time(m) == -8, "symmetric extremes");
  expect(jet_spread(m) == 65528, "widest spread " + std::to_string(jet_spread(m)));

  // Largest window sums: 81 towers of 5 cells at full weight
  Moments big;
  for (int i = 0; i < 405; ++i) {
    const int32_t t = (i % 2) ? 4095 : -4096;
    big.s0 += 65535;
    big.s1 += int64_t(65535) * t;
    big.s2 += __int128(65535) * t * t;
  }
  const double mean = double(big.s1) / big.s0;
  expect(std::abs(jet_time(big) - 16 * mean) <= 0.5, "full-scale window time");

  Rng rng(11);
  for (int n = 0; n < 20000; ++n) {
    Moments r;
    const int count = rng.uniform(1, 20);
    double s0 = 0, s1 = 0;
    std::vector<std::pair<uint32_t, int32_t>> list;
    for (int i = 0; i < count; ++i) {
      const uint32_t w = rng.uniform(0, 65535);
      const int32_t t = rng.uniform(-4096, 4095);
      r.s0 += w;
      r.s1 += int64_t(w) * t;
      r.s2 += __int128(w) * t * t;
      s0 += w;
      s1 += double(w) * t;
      list.push_back({w, t});
    }
    if (s0 == 0) continue;
    const double mean_d = s1 / s0;
    double var = 0;
    for (auto [w, t] : list) var += w * (t - mean_d) * (t - mean_d);
    var /= s0;
    expect(std::abs(jet_time(r) - 16 * mean_d) <= 0.5 + 1e-9, "random time within half an LSB");
    expect(std::abs(double(jet_spread(r)) - 16 * std::sqrt(var)) <= 1.0, "random spread within 1");
  }
}

static void set_tower(std::array<Frame, kLanes>& frames, int row, int col, uint32_t et) {
  const int lane = 6 * (row / 4) + col / 4, tower = 4 * (row % 4) + col % 4;
  const int bit = 10 * tower;
  Frame& f = frames[lane];
  f[1 + bit / 32] &= ~uint32_t(0x3FFull << (bit % 32));
  f[1 + bit / 32] |= uint32_t(uint64_t(et) << (bit % 32));
  if (bit % 32 > 22) {
    f[2 + bit / 32] &= ~uint32_t(0x3FF >> (32 - bit % 32));
    f[2 + bit / 32] |= et >> (32 - bit % 32);
  }
}

static void check_physics() {
  Bank bank;
  std::array<bool, kLanes> masked{};
  std::array<Frame, kLanes> frames{};

  // Tower field example: lane 7 tower 6 is row 5, column 6
  set_tower(frames, 5, 6, 321);
  Physics p = run_physics(bank, masked, frames, 0, 0);
  expect(p.et[5][6] == 321, "lane 7 tower 6 is row 5 column 6");
  expect((frames[7][1] >> 0) == 0 && ((frames[7][2] >> 28) & 0xF) == (321 & 0xF),
         "tower 6 sits at bits 69:60");

  // Plateau of equal towers: one seed, by the comparison rule its first tower
  frames = {};
  bank.seed_thr = 10;
  for (int r = 8; r < 10; ++r)
    for (int c = 8; c < 11; ++c) set_tower(frames, r, c, 50);
  p = run_physics(bank, masked, frames, 0, 0);
  expect(p.seeds.size() == 1 && p.seeds[0] == 24 * 8 + 8, "plateau seed at its first tower");
  expect(p.jets.size() == 1 && p.jets[0].et == 200, "plateau jet ET");

  // Pile-up mean over the unmasked towers below threshold, floored
  frames = {};
  bank.pu_en = 1;
  bank.seed_thr = 100;
  set_tower(frames, 6, 0, 7);
  set_tower(frames, 6, 1, 8);
  set_tower(frames, 6, 23, 200);
  p = run_physics(bank, masked, frames, 0, 0);
  expect(p.et_sub[6][1] == 8 - 15 / 23 && p.et_sub[6][23] == 200, "rho floors");
  masked[7] = masked[8] = masked[9] = masked[10] = true;
  p = run_physics(bank, masked, frames, 0, 0);
  expect(p.et_sub[6][1] == 8 - 2 && p.et_sub[6][0] == 7 - 2, "masked lanes leave the mean");

  // z bin counts edges at or below z, unsorted edges allowed
  Bank zb;
  zb.z_edge.fill(0x7FF);
  zb.z_edge[3] = uint32_t(-10) & 0xFFF;
  zb.z_edge[9] = 5;
  expect(z_bin(zb, -11) == 0 && z_bin(zb, -10) == 1 && z_bin(zb, 5) == 2 && z_bin(zb, 2047) == 15,
         "z bins");
  expect(sign_extend(0x800, 12) == -2048 && sign_extend(0xFFFF, 16) == -1, "sign extension");
}

// Event time at the specification's examples, through the correction of one cell
static void check_event_time() {
  auto corrected = [](Bank bank, int32_t event, uint32_t traw, uint32_t energy) {
    std::array<bool, kLanes> masked{};
    std::array<Frame, kLanes> frames{};
    frames[0][0] = 1u << 12;
    frames[0][6] = (traw << 19) | (energy << 7);
    bank.weight[energy] = 1;
    const Physics p = run_physics(bank, masked, frames, 0, event);
    return p.cells.empty() ? 99999 : p.cells[0].t;
  };
  Bank bank;
  bank.vtx_time_en = 1;
  bank.t0 = 0x1234;

  bank.vtx_t_offset = 32767;
  EventTime e = event_time(bank, true, true, 2047);
  expect(e.from_vtx && e.e == 34814, "largest E is 34814, got " + std::to_string(e.e));
  expect(corrected(bank, e.e, 4095, 0) == -4096, "traw 4095 at the largest E gives -4096");
  // A 16-bit sum would wrap to -30722 and give 4095
  expect(corrected(bank, int16_t(e.e), 4095, 0) == 4095, "the wrapped E gives the other end");

  bank.vtx_t_offset = 0x8000;
  e = event_time(bank, true, true, 0x800);
  expect(e.from_vtx && e.e == -34816, "smallest E is -34816, got " + std::to_string(e.e));
  expect(corrected(bank, e.e, 0, 0) == 4095, "traw 0 at the smallest E gives 4095");

  bank.vtx_t_offset = 100;
  e = event_time(bank, true, true, uint32_t(-25) & 0xFFF);
  expect(e.from_vtx && e.e == 75, "offset 100 and time -25 give E 75");
  Bank mid = bank;
  mid.offset[0] = 20;
  mid.walk[400 >> 2] = 5;
  mid.path[0] = 300;
  expect(corrected(mid, e.e, 1000, 400) == 600, "the middle example gives t 600");

  // T0 whenever the vertex gives no time
  const int32_t t0 = sign_extend(0x1234, 16);
  e = event_time(bank, true, false, 5);
  expect(!e.from_vtx && e.e == t0, "time not valid gives T0");
  e = event_time(bank, false, true, 5);
  expect(!e.from_vtx && e.e == t0, "no vertex gives T0");
  bank.vtx_time_en = 0;
  e = event_time(bank, true, true, 5);
  expect(!e.from_vtx && e.e == t0, "VTX_TIME_EN clear gives T0");
  bank.t0 = 0x8000;
  expect(event_time(bank, false, false, 0).e == -32768, "T0 signed");

  // Spy entry fields
  expect(spy_vtx_entry(false, 0xABC, true, 0x123) == 0, "no vertex gives a zero entry");
  expect(spy_vtx_entry(true, 0xABC, false, 0x123) == 0x1ABC, "time field 0 when not valid");
  expect(spy_vtx_entry(true, 0xABC, true, 0xFED) == (0x2000000u | (0xFEDu << 13) | 0x1ABC),
         "entry with a valid time");
}

// APB master of the port-level runs: the accesses one after the other from cycle 4. An address
// with bit 0 set is a read, whose data goes to reads, or 0xDEAD0000 on PSLVERR.
class PortApb {
 public:
  explicit PortApb(const std::vector<std::pair<uint32_t, uint32_t>>& accesses)
      : accesses_(accesses) {}

  // One cycle of the model with the next access added to in, its frames moved to out
  void step(Model& m, PortsIn& in, int64_t cycle, std::vector<OutFrame>& out) {
    if (next_ < accesses_.size() && cycle > 3) {
      const bool read = accesses_[next_].first & 1;
      in.psel = true;
      in.penable = phase_ == 1;
      in.pwrite = !read;
      in.paddr = accesses_[next_].first & ~3u;
      in.pwdata = accesses_[next_].second;
      in.pstrb = 0xF;
    }
    const ApbOut apb = m.respond(in);
    m.step(in, apb);
    if (in.psel) {
      if (phase_ == 0) {
        phase_ = 1;
      } else if (apb.pready) {
        if (!in.pwrite) reads.push_back(apb.pslverr ? 0xDEAD0000u : apb.prdata);
        phase_ = 0;
        ++next_;
      }
    }
    while (!m.expected.empty()) {
      out.push_back(m.expected.front());
      m.expected.pop_front();
    }
  }

  std::vector<uint32_t> reads;

 private:
  const std::vector<std::pair<uint32_t, uint32_t>>& accesses_;
  size_t next_ = 0;
  int phase_ = 0;
};

// Vertex words and the two banked parameters through the model's ports
static void check_vertex_ports() {
  Model m(240, 32);
  m.clear_tables();
  std::map<int64_t, PortsIn> words;
  const int64_t t0 = 40;
  auto vertex = [&](int64_t cycle, uint32_t crossing, bool t_valid, int32_t t) {
    PortsIn& in = words[cycle];
    in.vtx_valid = true;
    in.vtx_crossing = crossing;
    in.vtx_z = 3;
    in.vtx_t_valid = t_valid;
    in.vtx_t = uint32_t(t) & 0xFFF;
  };
  // 0: time -25; 1: no time; 2: no vertex; 3: first without a time, then one with a time;
  // 4: a time-valid word of the wrong crossing, then the right one at T_N + 10
  vertex(t0, 0, true, -25);
  vertex(t0 + 11 + 4, 1, false, 7);
  vertex(t0 + 33 + 2, 3, false, 100);
  vertex(t0 + 33 + 5, 3, true, 100);
  vertex(t0 + 44 + 1, 5, true, 9);
  vertex(t0 + 44 + 10, 4, true, 2047);
  // Time inputs with vtx_valid low in every other cycle
  for (int64_t k = 1; k < 500; ++k) {
    PortsIn& in = words[k];
    if (in.vtx_valid) continue;
    in.vtx_t_valid = true;
    in.vtx_t = uint32_t(k) & 0xFFF;
    in.vtx_crossing = uint32_t(k / 11) & 0xFFF;
  }
  // Register writes before synchronization reach both banks
  const std::vector<std::pair<uint32_t, uint32_t>> writes = {
      {addr::kVtxTimeEn, 0xFFFFFFFF}, {addr::kVtxTOffset, 0xFFFF0064}, {addr::kT0, 0x0123}};
  PortApb apb(writes);
  std::vector<OutFrame> out;
  for (int64_t k = 1; k < 500; ++k) {
    PortsIn in = words[k];
    in.rst_n = true;
    in.bc0 = k == t0;
    apb.step(m, in, k, out);
  }
  expect(m.errors.empty(), "no model complaint with vertex times");
  expect(m.bank(0).vtx_time_en == 1 && m.bank(1).vtx_t_offset == 0x64,
         "parameters written to both banks, masked to their fields");
  expect(out.size() >= 5, "frames of the vertex crossings");
  if (out.size() < 5) return;
  auto bit15 = [&](int n) { return out[n].words[2][10] >> 15 & 1; };
  const int32_t t0_value = 0x123;
  expect(bit15(0) && out[0].time.e == 75, "crossing 0 takes E 75 from the vertex");
  expect(!bit15(1) && out[1].time.e == t0_value && out[1].vtx_taken,
         "crossing 1 has a vertex without a time and uses T0");
  expect(!bit15(2) && out[2].time.e == t0_value && !out[2].vtx_taken, "crossing 2 has no vertex");
  expect(!bit15(3) && out[3].time.e == t0_value, "crossing 3 keeps the first vertex, without time");
  expect(bit15(4) && out[4].time.e == 100 + 2047, "crossing 4 takes the word at T_N + 10");
  for (int n = 0; n < 5; ++n)
    expect((out[n].words[2][10] >> 16) == 0, "word 10 lane 2 bits 31:16 reserved");
  const MonCounts& counts = m.monitor().begin()->second;
  expect(counts.vtxtime == 2, "two crossings counted with the event time from the vertex, got " +
                                  std::to_string(counts.vtxtime));
}

// Receiver rules on a few lanes, fed straight into the model
static void check_receiver() {
  Model m(240, 32);
  m.clear_tables();
  std::map<int64_t, std::array<std::pair<int, uint32_t>, kLanes>> words;  // sof+1, data
  auto put = [&](int lane, int64_t cycle, bool sof, uint32_t data) {
    words[cycle][lane] = {sof ? 2 : 1, data};
  };
  const int64_t t0 = 3;
  for (uint32_t n = 0; n < 8; ++n) {
    Frame f{};
    f[0] = n;
    f[1] = 0x155 * (n + 1);
    f = seal_frame(f);
    for (int lane = 0; lane < 6; ++lane) {
      int skew = 0, length = 11;
      Frame g = f;
      if (lane == 1 && n == 2) skew = 9;
      if (lane == 2 && n == 2) g[0] ^= 1u << 24;
      if (lane == 3 && n == 2) length = 12;
      if (lane == 3 && n > 2) skew = 1;
      if (lane == 4 && n == 2) length = 5;
      if (lane == 5 && n == 2) g = seal_frame([&] { Frame h = g; h[0] |= 6u << 12; return h; }());
      for (int i = 0; i < length; ++i)
        put(lane, t0 + 11 * n + skew + i, i == 0, i < kWords ? g[i] : 0x12345678);
    }
  }
  std::vector<OutFrame> out;
  for (int64_t k = 1; k < 400; ++k) {
    PortsIn in;
    in.rst_n = true;
    in.bc0 = k == t0;
    auto hit = words.find(k);
    for (int lane = 0; lane < kLanes; ++lane) {
      const int flag = hit == words.end() ? 0 : hit->second[lane].first;
      if (flag) in.lane_valid |= uint64_t(1) << lane;
      if (flag == 2) in.lane_sof |= uint64_t(1) << lane;
      if (flag) in.lane_data[lane] = hit->second[lane].second;
    }
    m.step(in, ApbOut{});
    while (!m.expected.empty()) {
      out.push_back(m.expected.front());
      m.expected.pop_front();
    }
  }
  expect(m.errors.empty(), "no model complaint");
  expect(out.size() >= 8, "frames for the crossings");
  if (out.size() < 8) return;
  auto kinds = [&](int n) { return out[n].words[2][10] >> 4 & 0x3F; };
  auto mask = [&](int n) { return out[n].words[1][10]; };
  // Lanes 6 to 35 never send, so they are masked throughout
  const uint32_t quiet = ~0x3Fu;
  expect(kinds(1) == (1u << 5) && (mask(1) & 0x3F) == 0, "crossing 1 clean on lanes 0 to 5");
  expect(kinds(2) == ((1u << 0) | (1u << 1) | (1u << 2) | (1u << 5)),
         "crossing 2 kinds CRC, count, length, missing: " + std::to_string(kinds(2)));
  expect((mask(2) & 0x3F) == 0x3E, "crossing 2 masks lanes 1 to 5");
  expect(kinds(3) == ((1u << 2) | (1u << 3) | (1u << 4) | (1u << 5)),
         "crossing 3 kinds length, crossing, window: " + std::to_string(kinds(3)));
  expect((mask(3) & quiet) == quiet, "silent lanes masked");
  expect((out[2].words[0][0] >> 23 & 1) == 1, "error flag");
}

// Halo routing against the specification's tables, and in-stream timing in the model
static void check_exchange() {
  const std::vector<std::vector<int>> lanes_of = {
      {0, 6, 12, 18, 24, 30}, {5, 11, 17, 23, 29, 35}, {0, 1, 2, 3, 4, 5},
      {30, 31, 32, 33, 34, 35}, {0}, {5}, {30}, {35}};
  for (int dir = 0; dir < kHaloDirs; ++dir) {
    std::vector<int> taken;
    for (int lane = 0; lane < kLanes; ++lane)
      if (halo_source(lane, 1u << dir) >= 0) taken.push_back(lane);
    expect(taken == lanes_of[dir], "lanes of strap bit " + std::to_string(dir));
  }
  const int carried[kStreams] = {1,  7,  13, 19, 25, 31, 4,  10, 16, 22, 28, 34, 6,  7,
                                 8,  9,  10, 11, 24, 25, 26, 27, 28, 29, 7,  10, 25, 28};
  for (int stream = 0; stream < kStreams; ++stream)
    expect(out_stream_lane(stream) == carried[stream],
           "lane of out-stream " + std::to_string(stream));
  expect(halo_source(0, 0xFF) == 24 && halo_source(0, 0x0F) == 0 &&
             halo_source(0, 0x0C) == 12 && halo_source(0, 0xEA) == -1,
         "corner 0 order");
  expect(halo_source(35, 0x80) == 27 && halo_source(35, 0x0A) == 11 &&
             halo_source(35, 0x08) == 23 && halo_source(35, 0x75) == -1,
         "corner 35 order");

  // Lane 0 from stream 24 and lane 1 on its link, both at skews 0, 8, 8 and then 9, with a
  // CRC error on frame 6 of lane 0 and a bad frame on the link of lane 0 every crossing
  Model m(240, 32);
  m.clear_tables();
  std::map<int64_t, std::pair<int, uint32_t>> stream_words, link0, link1;
  const int64_t t0 = 3;
  for (uint32_t n = 0; n < 8; ++n) {
    Frame f{};
    f[0] = n;
    f[1] = 0x2AA * (n + 1);
    f = seal_frame(f);
    Frame bad = f;
    bad[0] ^= 1u << 24;
    Frame g = f;
    if (n == 6) g[0] ^= 1u << 24;
    const int skew = n == 0 ? 0 : n < 3 ? 8 : 9;
    for (int i = 0; i < kWords; ++i) {
      stream_words[t0 + 11 * n + 2 + skew + i] = {i == 0 ? 2 : 1, g[i]};
      link0[t0 + 11 * n + i] = {i == 0 ? 2 : 1, bad[i]};
      link1[t0 + 11 * n + skew + i] = {i == 0 ? 2 : 1, f[i]};
    }
  }
  std::vector<OutFrame> out;
  for (int64_t k = 1; k < 400; ++k) {
    PortsIn in;
    in.rst_n = true;
    in.bc0 = k == t0;
    in.halo_src = k == t0 ? 0x10 : 0x01;
    auto put = [&](const std::map<int64_t, std::pair<int, uint32_t>>& words, int lane) {
      auto hit = words.find(k);
      if (hit == words.end()) return;
      in.lane_valid |= uint64_t(1) << lane;
      if (hit->second.first == 2) in.lane_sof |= uint64_t(1) << lane;
      in.lane_data[lane] = hit->second.second;
    };
    put(link0, 0);
    put(link1, 1);
    auto hit = stream_words.find(k);
    if (hit != stream_words.end()) {
      in.xchg_valid = 1u << 24;
      in.xchg_sof = hit->second.first == 2 ? 1u << 24 : 0;
      in.xchg_data[24] = hit->second.second;
    }
    m.step(in, ApbOut{});
    while (!m.expected.empty()) {
      out.push_back(m.expected.front());
      m.expected.pop_front();
    }
  }
  expect(m.errors.empty(), "no model complaint with exchange");
  expect(m.halo() == 0x10, "strap taken at the synchronizing bc0");
  expect(out.size() >= 8, "frames with exchange");
  if (out.size() < 8) return;
  const uint32_t late = (1u << 3) | (1u << 4);
  const uint32_t want[8] = {0, 0, 0, 1u << 5, late, late, late, late | 1u << 0};
  for (int n = 0; n < 8; ++n) {
    expect(out[n].kinds[0] == want[n], "lane 0 kinds of crossing " + std::to_string(n) + ": " +
                                            std::to_string(out[n].kinds[0]));
    expect(out[n].kinds[1] == (want[n] & ~1u), "lane 1 kinds of crossing " + std::to_string(n) +
                                                   ": " + std::to_string(out[n].kinds[1]));
  }
  expect(!out[1].masked[0] && !out[2].masked[0] && out[3].masked[0], "lane 0 masks");
}

static void add_cell(std::array<Frame, kLanes>& frames, int row, int col, uint32_t energy,
                     uint32_t traw) {
  const int lane = 6 * (row / 4) + col / 4, tower = 4 * (row % 4) + col % 4;
  Frame& f = frames[lane];
  const uint32_t count = f[0] >> 12 & 7;
  f[6 + count] = (traw << 19) | (energy << 7) | uint32_t(tower);
  f[0] = (f[0] & ~0x7000u) | ((count + 1) << 12);
}

static const Jet* jet_at(const Physics& p, int row, int col) {
  for (const Jet& jet : p.jets)
    if (jet.row == row && jet.col == col) return &jet;
  return nullptr;
}

// E_prev at the example of Previous-crossing energy
static void check_previous_energy() {
  Bank bank;
  bank.seed_thr = 10;
  std::array<bool, kLanes> masked{};
  std::array<Frame, kLanes> frames{};
  TowerMap previous{};
  previous[10][11] = 200;
  previous[10][12] = 100;
  set_tower(frames, 11, 11, 50);
  set_tower(frames, 11, 5, 40);

  Physics p = run_physics(bank, masked, frames, 0, 0, &previous);
  const Jet* jet = jet_at(p, 11, 11);
  expect(p.prev_used && jet && jet->e_prev == 300, "seed 11,11 with W = 3 gets E_prev 300");
  jet = jet_at(p, 11, 5);
  expect(jet && jet->e_prev == 0, "a seed away from the previous jet gets 0");

  masked[15] = true;
  p = run_physics(bank, masked, frames, 0, 0, &previous);
  jet = jet_at(p, 11, 11);
  expect(jet && jet->e_prev == 200, "lane 15 masked in crossing N leaves 200");
  expect(p.prev[10][12] == 0 && p.prev[10][11] == 200, "P zero on the masked lane only");
  masked[15] = false;

  p = run_physics(bank, masked, frames, 0, 0, nullptr);
  jet = jet_at(p, 11, 11);
  expect(!p.prev_used && jet && jet->e_prev == 0, "no previous map gives 0");

  frames = {};
  set_tower(frames, 11, 9, 50);
  p = run_physics(bank, masked, frames, 0, 0, &previous);
  jet = jet_at(p, 11, 9);
  expect(jet && jet->e_prev == 0, "seed 11,9 with W = 3 reaches columns 8 to 10 and gets 0");
  bank.window = 1;
  p = run_physics(bank, masked, frames, 0, 0, &previous);
  jet = jet_at(p, 11, 9);
  expect(jet && jet->e_prev == 200, "seed 11,9 with W = 5 reaches column 11 and gets 200");

  // A full 9 x 9 window of the crossing before
  bank.window = 3;
  for (auto& row : previous) row.fill(1023);
  p = run_physics(bank, masked, frames, 0, 0, &previous);
  jet = jet_at(p, 11, 9);
  expect(jet && jet->e_prev == 82863, "a 9 x 9 window of full towers gives 82,863");
}

// The veto at the example of Classification and at its edges
static void check_veto() {
  Bank bank;
  bank.seed_thr = 10;
  bank.weight[100] = 1;
  bank.oot_en = 1;
  bank.oot_thr = 50;
  std::array<bool, kLanes> masked{};
  std::array<Frame, kLanes> frames{};
  set_tower(frames, 11, 11, 300);
  add_cell(frames, 11, 11, 100, 50);
  TowerMap previous{};
  previous[10][11] = 90;

  auto run = [&](const TowerMap* prev) {
    const Physics p = run_physics(bank, masked, frames, 0, 0, prev);
    expect(p.jets.size() == 1, "one jet");
    return p;
  };
  bank.oot_frac = 76;
  Physics p = run(&previous);
  const Jet& a = p.jets[0];
  expect(a.et == 300 && a.e_prev == 90 && a.time == 800 && a.late, "late jet of ET 300, E_prev 90");
  expect(a.vetoed && !a.delayed && !a.prompt && !a.early, "OOT_FRAC 76 vetoes (23,040 >= 22,800)");
  expect(p.vetoed == 1 && p.delayed == 0 && p.ht == 0, "a vetoed jet adds to neither count nor HT");

  bank.oot_frac = 77;
  p = run(&previous);
  expect(!p.jets[0].vetoed && p.jets[0].delayed && p.vetoed == 0 && p.delayed == 1 && p.ht == 300,
         "OOT_FRAC 77 keeps the jet delayed (23,040 < 23,100)");

  bank.oot_frac = 0;
  bank.oot_thr = 90;
  expect(run(&previous).jets[0].vetoed, "OOT_THR equal to E_prev vetoes");
  bank.oot_thr = 91;
  expect(run(&previous).jets[0].delayed, "OOT_THR above E_prev keeps the jet");
  bank.oot_thr = 0;
  bank.oot_en = 0;
  p = run(&previous);
  expect(p.jets[0].delayed && !p.jets[0].vetoed && p.jets[0].e_prev == 90,
         "OOT_EN clear vetoes nothing and still reports E_prev");

  // No previous map: nothing vetoed even with both cuts at 0
  bank.oot_en = 1;
  p = run(nullptr);
  expect(p.jets[0].delayed && !p.jets[0].vetoed && p.vetoed == 0,
         "no jet vetoed when the previous map does not count");

  // Early and prompt jets are never vetoed
  for (auto& v : bank.thr_delayed) v = 5000;
  p = run(&previous);
  expect(p.jets[0].prompt && !p.jets[0].vetoed && p.prompt == 1, "a prompt jet is not vetoed");
  for (auto& v : bank.thr_early) v = 5000;
  p = run(&previous);
  expect(p.jets[0].early && !p.jets[0].vetoed && p.early == 1, "an early jet is not vetoed");

  // An untimed jet is none of the four
  for (auto& v : bank.thr_delayed) v = 0;
  bank.weight[100] = 0;
  p = run(&previous);
  expect(!p.jets[0].timed && !p.jets[0].late && !p.jets[0].vetoed && p.vetoed == 0,
         "an untimed jet is not vetoed");

  // Fields masked to their widths
  bank.weight[100] = 1;
  bank.oot_thr = 0x20000 | 90;
  bank.oot_frac = 0x400 | 76;
  expect(run(&previous).jets[0].vetoed, "OOT_THR and OOT_FRAC use bits 16:0 and 9:0");
}

// Model run from its ports: every lane sends the frames that make_frames gives, at skew 0, and
// the register writes go in before synchronization
struct PortRun {
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  std::function<bool(int lane, int n, Frame& frame)> make_frame;
  int crossings = 40;
  std::vector<OutFrame> out;
  std::map<uint32_t, MonCounts> monitor;
  std::vector<std::string> errors;
  std::vector<uint32_t> reads;  // values of the reads among the writes (address | 1)
};

static void run_ports(PortRun& run) {
  Model m(240, 32);
  m.clear_tables();
  const int64_t t0 = 4 + 2 * int64_t(run.writes.size()) + 20;
  std::map<int64_t, std::array<std::pair<int, uint32_t>, kLanes>> words;
  for (int n = 0; n < run.crossings; ++n) {
    for (int lane = 0; lane < kLanes; ++lane) {
      Frame f{};
      if (!run.make_frame(lane, n, f)) continue;
      for (int i = 0; i < kWords; ++i) words[t0 + 11 * n + i][lane] = {i == 0 ? 2 : 1, f[i]};
    }
  }
  PortApb apb(run.writes);
  const int64_t end = t0 + 11 * run.crossings + 300;
  for (int64_t k = 1; k < end; ++k) {
    PortsIn in;
    in.rst_n = true;
    in.bc0 = k == t0;
    auto hit = words.find(k);
    for (int lane = 0; lane < kLanes && hit != words.end(); ++lane) {
      const int flag = hit->second[lane].first;
      if (flag) in.lane_valid |= uint64_t(1) << lane;
      if (flag == 2) in.lane_sof |= uint64_t(1) << lane;
      in.lane_data[lane] = hit->second[lane].second;
    }
    apb.step(m, in, k, run.out);
  }
  run.reads = apb.reads;
  run.monitor = m.monitor();
  run.errors = m.errors;
}

static uint32_t e_prev_of(const Frame& f, int j) {
  return (f[2 + 3 * j] >> 30 & 1) << 16 | f[3 + 3 * j] >> 16;
}

// Crossing to crossing through the ports: the kept map, crossing 0, a lane masked in crossing
// N only, the frame fields, SNAP_VETOED and the registers
static void check_veto_ports() {
  // Even crossings leave ET' 200 at 10,11 and 100 at 10,12, odd ones have a late jet at 11,11.
  // Lane 15 misses crossing 5, so it is masked in crossings 5 to 21 (RECOVER_COUNT 16).
  PortRun run;
  run.writes = {{addr::kOrbitLen, 32},     {addr::kSeedThr, 10},       {addr::kWeight + 400, 1},
                {addr::kOotEn, 0xFFFFFFFF}, {addr::kOotThr, 250},       {addr::kOotFrac, 256},
                {addr::kOotEn | 1, 0},      {addr::kOotThr | 1, 0},     {addr::kOotFrac | 1, 0},
                {addr::kVersion | 1, 0},    {addr::kTauCore | 1, 0},    {addr::kSnapVetoed | 1, 0},
                {0x17C | 1, 0}};
  run.crossings = 36;
  run.make_frame = [](int lane, int n, Frame& f) {
    if (lane == 15 && n == 5) return false;
    std::array<Frame, kLanes> frames{};
    if (n % 2 == 0) {
      set_tower(frames, 10, 11, 200);
      set_tower(frames, 10, 12, 100);
    } else {
      set_tower(frames, 11, 11, 300);
      add_cell(frames, 11, 11, 100, 50);
    }
    f = frames[lane];
    f[0] |= uint32_t(n % 32);
    f = seal_frame(f);
    return true;
  };
  run_ports(run);
  expect(run.errors.empty(), "no model complaint in the veto run");
  expect(run.reads.size() == 7 && run.reads[0] == 1 && run.reads[1] == 250 &&
             run.reads[2] == 256 && run.reads[3] == kVersionValue && run.reads[4] == 1 &&
             run.reads[5] == 0xDEAD0000u && run.reads[6] == 0xDEAD0000u,
         "OOT registers read back, VERSION, TAU_CORE, SNAP_VETOED and 0x17C errors");
  expect(run.out.size() >= 36, "frames of the veto run");
  if (run.out.size() < 36) return;

  uint32_t vetoed_orbit0 = 0;
  for (int n = 0; n < 36; ++n) {
    const auto& w = run.out[n].words;
    const std::string at = "crossing " + std::to_string(n) + ": ";
    const bool used = n % 32 != 0;
    expect((w[3][10] >> 15 & 1) == uint32_t(used), at + "previous crossing used bit");
    // Every crossing has one jet whose 3 x 3 window is its core: narrow at NARROW_FRAC 0,
    // E_iso 0, never tau at TAU_ET_MIN 32,767
    expect((w[3][10] >> 16 & 15) == 1 && (w[3][10] >> 20 & 15) == 0 && (w[3][10] >> 28) == 0,
           at + "narrow count 1, tau count 0, bits 31:28 reserved");
    expect((w[0][2] >> 22 & 0xFF) == 0x80, at + "J1 narrow, not tau, E_iso 0");
    if (n % 2 == 0) {
      expect((w[3][10] >> 24 & 15) == 0, at + "prompt jet not narrow and delayed");
      // The jet at 10,11 sees the odd crossing's 300 at 11,11
      expect(e_prev_of(w[0], 0) == (used ? 300u : 0u), at + "even crossing E_prev");
      expect((w[0][2] >> 31) == 0 && (w[3][10] >> 11 & 15) == 0, at + "prompt jet not vetoed");
      continue;
    }
    const bool lane15 = n >= 5 && n <= 21;
    const uint32_t e_prev = lane15 ? 200 : 300;
    const bool vetoed = e_prev >= 250;
    expect(e_prev_of(w[0], 0) == e_prev, at + "odd crossing E_prev " +
                                              std::to_string(e_prev_of(w[0], 0)));
    expect((w[0][2] >> 31) == uint32_t(vetoed) && (w[0][1] >> 28 & 1) == uint32_t(!vetoed),
           at + "vetoed or delayed");
    expect((w[3][10] >> 11 & 15) == uint32_t(vetoed), at + "vetoed count");
    expect((w[0][10] >> 28) == uint32_t(!vetoed) && (w[0][10] & 0x1FFFFF) == (vetoed ? 0u : 300u),
           at + "delayed count and HT without the vetoed jet");
    expect((w[3][10] >> 24 & 15) == uint32_t(!vetoed), at + "narrow and delayed unless vetoed");
    if (n < 32 && vetoed) ++vetoed_orbit0;
  }
  auto orbit0 = run.monitor.find(0);
  expect(orbit0 != run.monitor.end() && orbit0->second.vetoed == vetoed_orbit0 &&
             vetoed_orbit0 == 7,
         "orbit 0 counts its 7 vetoed jets (crossings 1, 3 and 23 to 31)");
  expect(orbit0 != run.monitor.end() && orbit0->second.narrow == 32 && orbit0->second.tau == 0 &&
             orbit0->second.narrow_delayed == 9,
         "orbit 0 counts 32 narrow jets, no tau and 9 narrow and delayed (16 odd less 7 vetoed)");
}

// A 9 x 9 window of full towers through the ports, with OOT_THR above 16 bits
static void check_full_window_ports() {
  for (uint32_t thr : {70000u, 82863u, 82864u}) {
    PortRun run;
    run.writes = {{addr::kOrbitLen, 32}, {addr::kWindow, 3},  {addr::kSeedThr, 10},
                  {addr::kWeight + 400, 1}, {addr::kOotEn, 1}, {addr::kOotThr, thr},
                  {addr::kOotFrac, 1023}};
    run.crossings = 4;
    run.make_frame = [](int lane, int n, Frame& f) {
      std::array<Frame, kLanes> frames{};
      if (n % 2 == 0) {
        for (int row = 0; row < kRows; ++row)
          for (int col = 0; col < kCols; ++col) set_tower(frames, row, col, 1023);
      } else {
        set_tower(frames, 11, 11, 500);
        add_cell(frames, 11, 11, 100, 50);
      }
      f = frames[lane];
      f[0] |= uint32_t(n);
      f = seal_frame(f);
      return true;
    };
    run_ports(run);
    expect(run.errors.empty() && run.out.size() >= 4, "frames of the full-window run");
    if (run.out.size() < 4) continue;
    const Frame& f = run.out[1].words[0];
    const bool vetoed = thr <= 82863;
    expect(e_prev_of(f, 0) == 82863 && (f[2] >> 30 & 1) == 1 && (f[3] >> 16) == (82863 & 0xFFFF),
           "E_prev 82,863 with bit 16 in J1 and bits 15:0 in J2");
    expect((f[2] >> 31) == uint32_t(vetoed),
           "OOT_THR " + std::to_string(thr) + (vetoed ? " vetoes" : " keeps the jet"));
  }
}

// Leakage, the empty crossing and the truth that the generator records
static void check_leakage() {
  Rng config(5);
  const Bank bank = make_bank(config, BankSettings{});
  EventSettings settings;
  settings.prompt_jets = 3;

  // With the default probability of 0 a previous event changes nothing
  Rng a(9), b(9);
  const Event first = generate_event(a, bank, settings);
  Rng c(9);
  generate_event(c, bank, settings);
  const Event plain = generate_event(a, bank, settings);
  const Event after = generate_event(c, bank, settings, &first);
  expect(plain.et == after.et && after.after_previous && !after.leakage &&
             after.jets.size() == plain.jets.size() && a.bits() == c.bits(),
         "no leakage and no extra draw at probability 0");
  (void)b;

  // Every jet of the crossing before comes back at oot_fraction, without pile-up or jets of its own
  settings.oot_probability = 1;
  settings.oot_fraction = 0.5;
  settings.pileup = 0;
  Rng d(3);
  Event source;
  while (source.jets.empty()) source = generate_event(d, bank, settings);
  const Event gap = generate_event(d, bank, settings, &source, true);
  expect(gap.empty && !gap.vertex && gap.pileup == 0 && gap.leakage, "empty crossing with leakage");
  expect(gap.previous_jets.size() == source.jets.size(), "previous jets recorded");
  size_t leaked = 0;
  bool delays = true, places = true;
  for (const Event::JetTruth& jet : gap.jets) {
    if (!jet.leakage) continue;
    ++leaked;
    delays = delays && jet.delay >= 200 && jet.delay <= 500;
    bool found = false;
    for (const Event::JetTruth& s : source.jets)
      found = found || (s.row == jet.row && s.col == jet.col);
    places = places && found;
  }
  expect(leaked == source.jets.size() && leaked == gap.jets.size(),
         "one leakage jet for every jet before, none of its own");
  expect(delays && places, "leakage at the source jets' places with delays of 200 to 500");
  double source_sum = 0, gap_sum = 0;
  for (const auto& row : source.et)
    for (uint32_t v : row) source_sum += v;
  for (const auto& row : gap.et)
    for (uint32_t v : row) gap_sum += v;
  expect(source_sum > 0 && std::abs(gap_sum - 0.5 * source_sum) <= 0.02 * source_sum + 50,
         "leaked ET is half of the jets' ET");
  bool same_towers = true;
  for (int row = 0; row < kRows; ++row)
    for (int col = 0; col < kCols; ++col)
      if (gap.et[row][col] > 0 && source.et[row][col] == 0) same_towers = false;
  expect(same_towers, "leakage only in the towers of the jets before");

  // Leakage jets do not leak again
  const Event next = generate_event(d, bank, settings, &gap, true);
  expect(next.leakage && next.jets.empty(), "leakage of leakage is not generated");
}

// APB completion cycles from the model's own responses, and its complaints about wrong ones
struct ApbResult {
  int waits = -1;
  uint32_t rdata = 0;
  bool slverr = false;
};

// What the model answers to an access phase, in the cycle it would complete it
static ApbOut model_answer(const Model& m, const PortsIn& in) {
  Model ahead = m;
  ApbOut out = ahead.respond(in);
  for (int i = 0; i < 400 && !out.pready; ++i) {
    ahead.step(in, ApbOut{});
    out = ahead.respond(in);
  }
  return out;
}

// One access from its setup phase. With end_at set, the block is played as completing after
// that many wait states with the model's data.
static ApbResult apb_access(Model& m, bool write, uint32_t addr, uint32_t data,
                            uint32_t strb = 0xF, int end_at = -1) {
  PortsIn in;
  in.rst_n = true;
  in.psel = true;
  in.pwrite = write;
  in.paddr = addr;
  in.pwdata = data;
  in.pstrb = strb;
  m.step(in, m.respond(in));
  in.penable = true;
  ApbResult result;
  for (int waits = 0; waits < 400; ++waits) {
    ApbOut out = m.respond(in);
    if (end_at >= 0) out = waits == end_at ? model_answer(m, in) : ApbOut{};
    m.step(in, out);
    if (out.pready) {
      result.waits = waits;
      result.rdata = out.prdata;
      result.slverr = out.pslverr;
      break;
    }
  }
  return result;
}

static Model apb_model() {
  Model m(240, 32);
  m.clear_tables();
  PortsIn in;
  in.rst_n = true;
  m.step(in, ApbOut{});
  m.step(in, ApbOut{});
  return m;
}

// Synchronizes at the given orbit length with bc0 in the next cycle, and returns the launch of
// the crossing 0 that follows the synchronizing one
static int64_t synchronize(Model& m, PortsIn& in, uint32_t orbit_len = 32) {
  apb_access(m, true, addr::kOrbitLen, orbit_len);
  in.rst_n = true;
  in.bc0 = true;
  m.step(in, ApbOut{});
  in.bc0 = false;
  return m.last_launch() + 11 * int64_t(orbit_len);
}

// Steps the model with the same inputs until the given cycle
static void run_to(Model& m, const PortsIn& in, int64_t cycle) {
  while (m.cycle() < cycle) m.step(in, ApbOut{});
}

static void check_apb() {
  Model m = apb_model();
  ApbResult r = apb_access(m, true, addr::kIrqEn, 0x15);
  expect(r.waits == 0 && !r.slverr, "register write in its first access cycle");
  r = apb_access(m, false, addr::kIrqEn, 0);
  expect(r.waits == 1 && r.rdata == 0x15, "register read with one wait state");
  r = apb_access(m, false, 0x5C, 0);
  expect(r.waits == 1 && r.slverr && r.rdata == 0, "errored read with one wait state");
  r = apb_access(m, true, addr::kId, 1);
  expect(r.waits == 0 && r.slverr, "errored write in its first access cycle");
  r = apb_access(m, true, addr::kOffset + 8, 0x1234, 0x3);
  expect(r.waits == 0 && r.slverr, "errored LUT write in its first access cycle");
  r = apb_access(m, true, addr::kOffset + 8, 0x1234);
  expect(r.waits == 2 && !r.slverr, "LUT write with two wait states or more");
  r = apb_access(m, false, addr::kOffset + 8, 0);
  expect(r.waits == 2 && r.rdata == 0x1234, "LUT read with two wait states or more");
  r = apb_access(m, false, addr::kSnapOrbit, 0);
  expect(r.waits == 1 && r.slverr, "snapshot read with no snapshot held");
  r = apb_access(m, false, addr::kErr, 0);
  expect(r.waits == 1 && (r.rdata & 0x10), "ERR.4 after PSLVERR");
  expect(m.errors.empty(), "no model complaint about its own APB responses");

  // Each of these completes one cycle off, and the model must say so
  struct Wrong {
    bool write;
    uint32_t addr, data, strb;
    int end_at;
    const char* what;
  };
  const Wrong wrong[] = {
      {false, addr::kId, 0, 0xF, 0, "a register read in its first access cycle"},
      {true, addr::kIrqEn, 1, 0xF, 1, "a register write after a wait state"},
      {false, 0x48, 0, 0xF, 0, "an errored read in its first access cycle"},
      {false, 0x48, 0, 0xF, 2, "an errored read after two wait states"},
      {true, addr::kId, 1, 0xF, 1, "an errored write after a wait state"},
      {true, addr::kWalk, 1, 0xF, 1, "a LUT write after one wait state"},
      {false, addr::kWalk, 0, 0xF, 0, "a LUT read in its first access cycle"},
  };
  for (const Wrong& w : wrong) {
    Model bad = apb_model();
    apb_access(bad, w.write, w.addr, w.data, w.strb, w.end_at);
    expect(!bad.errors.empty(), std::string("model flags ") + w.what);
  }

  // A SEED_THR read whose first access cycle is a swap cycle sees the swap: it returns the old
  // active bank, 0 from reset, and the 5 just written to the old shadow bank is flagged.
  // STATUS.HOLD shows the swap's hold from the cycle after the swap.
  for (const bool right : {true, false}) {
    Model swap = apb_model();
    PortsIn in;
    const int64_t x0 = synchronize(swap, in);
    apb_access(swap, true, addr::kSeedThr, 5);
    apb_access(swap, true, addr::kCtrl, 1);
    while (swap.cycle() < x0 - 2) swap.step(in, ApbOut{});
    in.psel = true;
    in.paddr = addr::kSeedThr;
    swap.step(in, ApbOut{});
    in.penable = true;
    swap.step(in, swap.respond(in));
    ApbOut out = swap.respond(in);
    const bool swapped = swap.active_bank() == 1 && swap.last_x0_launch() == swap.cycle();
    expect(swapped && out.pready && out.prdata == 0, "SEED_THR read at the swap returns 0");
    expect(!swap.hold(), "STATUS.HOLD low in the swap cycle");
    if (!right) out.prdata = 5;
    swap.step(in, out);
    expect(swap.hold(), "STATUS.HOLD high in the cycle after the swap");
    expect(swap.errors.empty() == right, std::string("SEED_THR read of ") + (right ? "0" : "5") +
                                             (right ? " accepted" : " flagged"));
    if (!right) continue;

    // A banked write after the swap completes in the first cycle with STATUS.HOLD low, which
    // is when the old bank's last frame has been sent
    const int64_t hold_end = x0 + 240;
    Model early = swap;
    const ApbResult held = apb_access(swap, true, addr::kSeedThr, 6);
    expect(held.waits > 0 && swap.cycle() == hold_end && swap.errors.empty(),
           "held SEED_THR write completes in cycle " + std::to_string(hold_end) + ", seen " +
               std::to_string(swap.cycle()));
    apb_access(early, true, addr::kSeedThr, 6, 0xF, held.waits - 1);
    expect(!early.errors.empty(), "model flags a held write that completes a cycle early");
  }
}

// ARM or PLAY that completes at a crossing-0 launch or before it starts at that launch, and
// one that completes a cycle later starts at the next crossing 0
static void check_spy_start() {
  constexpr int64_t kOrbit = 11 * 32;
  for (const uint32_t command : {1u, 2u}) {
    const std::string name = command == 1 ? "ARM" : "PLAY";
    for (const int offset : {-2, -1, 0, 1}) {
      Model m = apb_model();
      PortsIn in;
      const int64_t x0 = synchronize(m, in);
      while (m.cycle() < x0 + offset - 2) m.step(in, ApbOut{});
      apb_access(m, true, addr::kSpyCtrl, command);
      const std::string where =
          name + " ending at T_0" +
          (offset ? (offset < 0 ? " - " : " + ") + std::to_string(std::abs(offset)) : "");
      expect(m.cycle() == x0 + offset, where + ": write ends in the intended cycle");

      auto running = [&] { return command == 1 ? m.spy_capturing() : m.spy_playing(); };
      while (m.cycle() < x0 + 2) m.step(in, ApbOut{});
      const bool first = running();
      expect(first == (offset <= 0), where + (offset <= 0 ? ": starts at that launch"
                                                         : ": waits for the next crossing 0"));
      if (offset > 0) {
        while (m.cycle() < x0 + kOrbit + 2) m.step(in, ApbOut{});
        expect(running() && m.last_x0_launch() == x0 + kOrbit,
               where + ": starts at the next crossing 0");
      }
      expect(m.errors.empty(), where + ": no model complaint");
    }
  }
}

// PLAY written during a capture, and ARM during a playback. The second run starts at the first
// crossing 0 after the first has ended, each bit clears at the end of its own run and ERR.5 is
// set at both ends. Only a playback that ends with PLAY set holds the lanes.
static void check_spy_meet() {
  constexpr int64_t kOrbit = 11 * 32, kDone = 11 * 32 + 12;
  for (const uint32_t first : {1u, 2u}) {
    const uint32_t second = 3 - first;
    const std::string name = first == 1 ? "PLAY during a capture" : "ARM during a playback";
    Model m = apb_model();
    PortsIn in;
    const int64_t x0 = synchronize(m, in);
    apb_access(m, true, addr::kSpyCtrl, first);
    while (m.cycle() < x0 + 20) m.step(in, ApbOut{});
    apb_access(m, true, addr::kSpyCtrl, second);

    // The crossing 0 inside the first run starts nothing, the one after it starts the second
    const int64_t x1 = x0 + 2 * kOrbit;
    const int64_t capture = first == 1 ? x0 : x1, play = first == 1 ? x1 : x0;
    auto status = [&](int64_t start, int64_t at) {
      return at >= start + 4 && at < start + kDone - 1;
    };
    int64_t clear_at = -1;
    int wrong_ctrl = 0, wrong_status = 0, wrong_err = 0;
    while (m.cycle() < x1 + kOrbit + 40) {
      for (const uint32_t a : {addr::kSpyCtrl, addr::kStatus, addr::kErr}) {
        const int64_t at = m.cycle() + 2;
        const ApbResult r = apb_access(m, false, a, 0);
        if (a == addr::kSpyCtrl) wrong_ctrl += r.rdata != (at < x1 + kDone ? second : 0);
        if (a == addr::kStatus)
          wrong_status += (r.rdata >> 7 & 3) !=
                          (uint32_t(status(capture, at)) | uint32_t(status(play, at)) << 1);
        if (a == addr::kErr) {
          const bool set = (at >= x0 + kDone && (clear_at < 0 || at <= clear_at)) ||
                           at >= x1 + kDone;
          wrong_err += (r.rdata >> 5 & 1) != uint32_t(set);
        }
      }
      if (clear_at < 0 && m.cycle() > x0 + kDone + 20) {
        apb_access(m, true, addr::kErr, 1u << 5);
        clear_at = m.cycle();
      }
    }
    expect(wrong_ctrl == 0, name + ": SPY_CTRL holds the second bit until its own run ends (" +
                                std::to_string(wrong_ctrl) + " reads wrong)");
    expect(wrong_status == 0, name + ": STATUS.7 and STATUS.8 from T_0 + 4 of each run (" +
                                  std::to_string(wrong_status) + " reads wrong)");
    expect(wrong_err == 0, name + ": ERR.5 at the end of each run (" +
                               std::to_string(wrong_err) + " reads wrong)");
    expect(m.spy_lanes_held() == (first == 1),
           name + (first == 1 ? ": lanes held after the playback" : ": no hold after it"));
    expect(m.errors.empty(), name + ": no model complaint");
  }
}

// The lane hold after a playback. PLAY as it stands after the writes that complete by
// T_0 + 11·SPY_DEPTH + 7 decides it, and any accepted SPY_CTRL write after that ends it. A
// lane cycle is processed two cycles later, so the hold shows from T_0 + 11·SPY_DEPTH + 10.
static void check_spy_hold() {
  constexpr int64_t kOrbit = 11 * 32, kSpan = 11 * 32 + 8;
  PortsIn in;

  // A playback from the first crossing 0 after synchronization
  auto start = [&](Model& m, uint32_t orbit_len = 32) {
    const int64_t x0 = synchronize(m, in, orbit_len);
    apb_access(m, true, addr::kSpyCtrl, 2);
    return x0;
  };
  auto write_ending = [&](Model& m, int64_t cycle, uint32_t data) {
    run_to(m, in, cycle - 2);
    const ApbResult r = apb_access(m, true, addr::kSpyCtrl, data);
    expect(m.cycle() == cycle, "SPY_CTRL write ends in cycle " + std::to_string(cycle));
    return r;
  };

  // One write of 0, ARM or PLAY completing from T_0 + 11·SPY_DEPTH + 7 to + 11, with the hold
  // checked in every cycle around it. PLAY stays the running playback's own bit up to + 10,
  // so only a write of PLAY in + 11 asks for a second playback.
  for (int offset = 7; offset <= 11; ++offset) {
    for (const uint32_t data : {0u, 1u, 2u}) {
      const std::string name = "SPY_CTRL written with " + std::to_string(data) +
                               " at T_0 + 11·SPY_DEPTH + " + std::to_string(offset);
      Model m = apb_model();
      const int64_t x0 = start(m);
      const int64_t end = x0 + 11 * 32 + offset;
      const bool asked = offset > 7 || data == 2;
      run_to(m, in, end - 2);
      int wrong = 0;
      bool taken = false;
      for (int64_t cycle = end - 1; cycle <= x0 + kSpan + 8; ++cycle) {
        PortsIn p = in;
        if (cycle == end - 1 || cycle == end) {
          p.psel = p.pwrite = true;
          p.penable = cycle == end;
          p.paddr = addr::kSpyCtrl;
          p.pwdata = data;
          p.pstrb = 0xF;
        }
        const ApbOut out = m.respond(p);
        m.step(p, out);
        if (cycle == end) taken = out.pready && !out.pslverr;
        const bool held = asked && !(offset > 7 && end <= cycle - 2);
        if (cycle >= x0 + kSpan + 2 && m.spy_lanes_held() != held) ++wrong;
      }
      expect(taken, name + ": write taken in its first access cycle");
      expect(wrong == 0, name + (asked ? ": lanes held" : ": no hold") +
                             (asked && offset > 7 ? " until the write's lane cycle" : "") + " (" +
                             std::to_string(wrong) + " cycles wrong)");

      const bool capture = data == 1, replay = data == 2 && offset == 11;
      expect(apb_access(m, false, addr::kSpyCtrl, 0).rdata == (capture ? 1u : replay ? 2u : 0u),
             name + ": SPY_CTRL after the playback's end");
      expect((apb_access(m, false, addr::kErr, 0).rdata >> 5 & 1) == 1,
             name + ": ERR.5 after the playback's end");
      run_to(m, in, x0 + 2 * kOrbit + 2);
      expect(m.spy_capturing() == capture && m.spy_playing() == replay,
             name + (capture ? ": capture" : replay ? ": second playback" : ": no run") +
                 " at the next crossing 0");
      run_to(m, in, x0 + 2 * kOrbit + kSpan + 12);
      expect(m.spy_lanes_held() == (replay || (data == 2 && offset == 7)),
             name + (replay ? ": held after the second playback"
                            : data == 2 && offset == 7 ? ": still held" : ": no hold later"));
      expect(m.errors.empty(), name + ": no model complaint");
    }
  }

  // An orbit of SPY_DEPTH + 1 crossings launches crossing 0 in T_0 + 11·SPY_DEPTH + 11, the
  // cycle in which PLAY clears. PLAY written in that cycle starts a playback at that launch,
  // and PLAY written one cycle earlier starts none there. Neither starts one at the next
  // crossing 0, where the second playback's own bit clears.
  for (const int offset : {10, 11}) {
    const std::string name = "PLAY written at T_0 + 11·SPY_DEPTH + " + std::to_string(offset) +
                             " with crossing 0 launched at + 11";
    Model m = apb_model();
    const int64_t x0 = start(m, 33);
    write_ending(m, x0 + 11 * 32 + offset, 2);
    run_to(m, in, x0 + 11 * 33 + 2);
    expect(m.spy_playing() == (offset == 11),
           name + (offset == 11 ? ": playback from that launch" : ": no playback there"));
    run_to(m, in, x0 + 2 * 11 * 33 + 2);
    expect(!m.spy_playing() && !m.spy_capturing(), name + ": no run at the next crossing 0");
    run_to(m, in, x0 + 11 * 33 + kSpan + 12);
    expect(apb_access(m, false, addr::kSpyCtrl, 0).rdata == 0, name + ": PLAY clear at the end");
    expect(m.errors.empty(), name + ": no model complaint");
  }

  // Writes in the hold, once PLAY has cleared. PLAY and ARM also start a run at the next
  // crossing 0, or at the launch in their own cycle. A write with PSLVERR leaves the hold.
  struct Case {
    uint32_t data;
    int64_t end;  // from the crossing 0 after the playback's own
    bool slverr;
  };
  for (const Case c : {Case{2, 40, false}, Case{2, kOrbit, false}, Case{1, 40, false},
                       Case{0, 40, false}, Case{3, 40, true}}) {
    const std::string name = "SPY_CTRL written with " + std::to_string(c.data) + " in the hold" +
                             (c.end == kOrbit ? " at a crossing-0 launch" : "");
    Model m = apb_model();
    const int64_t x0 = start(m);
    const int64_t x1 = x0 + 2 * kOrbit;
    run_to(m, in, x1);
    expect(m.spy_lanes_held() && apb_access(m, false, addr::kSpyCtrl, 0).rdata == 0,
           name + ": lanes held and PLAY clear before the write");
    const ApbResult r = write_ending(m, x1 + c.end, c.data);
    expect(r.slverr == c.slverr, name + (c.slverr ? ": PSLVERR" : ": taken"));
    run_to(m, in, x1 + c.end + 2);
    expect(m.spy_lanes_held() == c.slverr, name + (c.slverr ? ": hold kept" : ": hold ended"));

    const int64_t next = x1 + (c.end <= kOrbit - 40 ? kOrbit : c.end);
    run_to(m, in, next + 2);
    const bool capture = c.data == 1 && !c.slverr, play = c.data == 2 && !c.slverr;
    expect(m.spy_capturing() == capture && m.spy_playing() == play,
           name + (capture ? ": capture" : play ? ": playback" : ": no run") +
               " from the crossing-0 launch at " + std::to_string(next));
    expect(apb_access(m, false, addr::kSpyCtrl, 0).rdata == (c.slverr ? 0 : c.data),
           name + ": SPY_CTRL holds the written bit during the run");

    // A playback that ends with PLAY set holds the lanes again
    run_to(m, in, next + kSpan + 12);
    expect(m.spy_lanes_held() == (play || c.slverr),
           name + (play || c.slverr ? ": lanes held after it" : ": no hold after it"));
    expect(apb_access(m, false, addr::kSpyCtrl, 0).rdata == 0, name + ": SPY_CTRL clear after it");
    expect(m.errors.empty(), name + ": no model complaint");
  }
}

// Spy memory accesses around a capture and a playback, by first access cycle from T_0. From
// T_0 + 4 to T_0 + 11·SPY_DEPTH + 10 they are refused in the first access cycle, in T_0 + 2 and
// T_0 + 3 the spy refuses them after three wait states and a write in T_0 + 1 after four.
static void check_spy_refusals() {
  constexpr int64_t kLast = 11 * 32 + 10;
  const size_t index = 512 * 5 + 100;
  const uint32_t word = addr::kSpyData + 8 * uint32_t(index);
  struct Case {
    int64_t first;
    bool write, slverr;
    int waits;  // -1 for a served access, two or more
  };
  const Case cases[] = {{0, true, false, -1},         {0, false, false, -1},
                        {1, true, true, 4},           {1, false, false, -1},
                        {2, true, true, 3},           {2, false, true, 3},
                        {3, true, true, 3},           {3, false, true, 3},
                        {4, true, true, 0},           {4, false, true, 1},
                        {kLast, true, true, 0},       {kLast, false, true, 1},
                        {kLast + 1, true, false, -1}, {kLast + 1, false, false, -1}};
  PortsIn in;
  for (const uint32_t command : {1u, 2u}) {
    for (const Case& c : cases) {
      const std::string name = std::string(command == 1 ? "capture" : "playback") + ": spy " +
                               (c.write ? "write" : "read") + " in T_0 + " +
                               std::to_string(c.first);
      Model m = apb_model();
      const int64_t x0 = synchronize(m, in);
      apb_access(m, true, addr::kSpyCtrl, command);
      run_to(m, in, x0 + c.first - 2);
      const uint32_t before = m.spy_data[index];
      const ApbResult r = apb_access(m, c.write, word, 0xA5000000u | command);
      expect(r.slverr == c.slverr, name + (c.slverr ? ": PSLVERR" : ": served"));
      if (c.waits < 0)
        expect(r.waits >= 2, name + ": two wait states or more");
      else
        expect(r.waits == c.waits, name + ": " + std::to_string(c.waits) + " wait states, seen " +
                                       std::to_string(r.waits));
      expect((m.err() >> 4 & 1) == uint32_t(c.slverr), name + ": ERR.4");
      const uint32_t after = c.write && !c.slverr ? 0xA5000000u | command : before;
      expect(m.spy_data[index] == after, name + ": the word as expected");
      expect(m.errors.empty(), name + ": no model complaint");
    }
  }

  // A block that answers one of these otherwise must be flagged
  struct Wrong {
    int64_t first;
    bool write;
    int waits;
    bool slverr;
    const char* what;
  };
  const Wrong wrong[] = {{1, true, 4, false, "a write in T_0 + 1 served"},
                         {1, true, 3, true, "a write in T_0 + 1 refused after three wait states"},
                         {2, false, 2, true, "a read in T_0 + 2 refused after two wait states"},
                         {3, true, 3, false, "a write in T_0 + 3 served"},
                         {1, false, 2, true, "a read in T_0 + 1 refused"},
                         {kLast + 1, false, 2, true, "a read in T_0 + 11·SPY_DEPTH + 11 refused"}};
  for (const Wrong& w : wrong) {
    Model m = apb_model();
    const int64_t x0 = synchronize(m, in);
    apb_access(m, true, addr::kSpyCtrl, 1);
    run_to(m, in, x0 + w.first - 2);
    PortsIn p = in;
    p.psel = true;
    p.pwrite = w.write;
    p.paddr = word;
    p.pwdata = 1;
    p.pstrb = 0xF;
    m.step(p, m.respond(p));
    p.penable = true;
    for (int i = 0; i < w.waits; ++i) m.step(p, ApbOut{});
    ApbOut out;
    out.pready = true;
    out.pslverr = w.slverr;
    m.step(p, out);
    expect(!m.errors.empty(), std::string("model flags ") + w.what);
  }
}

// ERR written with 1 in a bit in the cycle in which a new event sets that bit keeps it set. The
// end of a capture sets ERR.5 in T_0 + 11·SPY_DEPTH + 11, and a write of ERR.4 and ERR.5 then
// clears ERR.4 alone. One cycle later it clears both.
static void check_err_meet() {
  constexpr int64_t kDone = 11 * 32 + 11;
  PortsIn in;
  for (const int64_t end : {kDone, kDone + 1}) {
    const std::string name = "ERR written with 0x30 at T_0 + 11·SPY_DEPTH + " +
                             std::to_string(end - 11 * 32);
    Model m = apb_model();
    const int64_t x0 = synchronize(m, in);
    apb_access(m, true, addr::kSpyCtrl, 1);
    apb_access(m, true, addr::kId, 0);
    run_to(m, in, x0 + end - 2);
    apb_access(m, true, addr::kErr, 0x30);
    expect(m.cycle() == x0 + end, name + ": write ends in the intended cycle");
    const uint32_t err = apb_access(m, false, addr::kErr, 0).rdata;
    expect((err >> 4 & 1) == 0, name + ": ERR.4 cleared");
    expect((err >> 5 & 1) == uint32_t(end == kDone),
           name + (end == kDone ? ": ERR.5 stays set" : ": ERR.5 cleared"));
    expect(m.errors.empty(), name + ": no model complaint");
  }
}

// SNAP_REL while a snapshot is requested or taken and not yet held is ignored, and the snapshot
// is held as usual. Once held, a release ends it.
static void check_release_pending() {
  constexpr int64_t kHeld = 240 + 11;
  PortsIn in;
  for (const int64_t release : {int64_t(-20), int64_t(20), kHeld + 20}) {
    const std::string name = "SNAP_REL at T_0 " + std::string(release < 0 ? "- " : "+ ") +
                             std::to_string(std::abs(release));
    Model m = apb_model();
    const int64_t x0 = synchronize(m, in);
    apb_access(m, true, addr::kMonCtrl, 1);
    run_to(m, in, x0 + release - 2);
    apb_access(m, true, addr::kMonCtrl, 2);
    run_to(m, in, x0 + kHeld + 40);
    const bool held = release < kHeld;
    expect(m.snapshot_held() == held, name + (held ? ": snapshot held" : ": snapshot released"));
    expect(apb_access(m, false, addr::kSnapOrbit, 0).slverr == !held,
           name + (held ? ": SNAP_ORBIT read" : ": SNAP_ORBIT read with PSLVERR"));
    expect(m.errors.empty(), name + ": no model complaint");
  }
}

// A capture that starts three cycles after a playback with no hold, at ORBIT_LEN 33. Every lane
// waits for its next header from T_0 + 11·SPY_DEPTH + 8 and is recorded idle until then,
// whatever its link carries.
static void check_spy_record_waiting() {
  Model m = apb_model();
  PortsIn in;
  const int64_t x0 = synchronize(m, in, 33);
  apb_access(m, true, addr::kSpyCtrl, 2);
  run_to(m, in, x0 + 100);
  apb_access(m, true, addr::kSpyCtrl, 1);

  // Lane 0 carries the rest of a cut frame and its next header in capture word 5, lane 1 a
  // header in word 0 and then quiet idle, lane 2 idle noise with no header, lane 3 idle noise
  // with a header in word 2
  const int64_t x1 = x0 + 11 * 33;
  auto drive = [&](PortsIn& p, int64_t cycle) {
    const int64_t i = cycle - x1;
    p.lane_valid = p.lane_sof = 0;
    p.lane_data = {};
    auto word = [&](int lane, bool valid, bool sof, uint32_t data) {
      if (valid) p.lane_valid |= uint64_t(1) << lane;
      if (sof) p.lane_sof |= uint64_t(1) << lane;
      p.lane_data[lane] = data;
    };
    if (i < 5)
      word(0, true, false, 0x1000u + uint32_t(i + 10));
    else
      word(0, true, i == 5, 0xA0000000u + uint32_t(i));
    if (i == 0) word(1, true, true, 0xB0000000u);
    word(2, false, true, 0xDEAD0000u + uint32_t(i & 0xFF));
    if (i == 2)
      word(3, true, true, 0xC0000000u);
    else
      word(3, false, true, 0xBEEF0000u + uint32_t(i & 0xFF));
  };
  bool started_early = false, started = false;
  while (m.cycle() < x1 + 11 * 32 + 20) {
    PortsIn p = in;
    drive(p, m.cycle() + 1);
    m.step(p, ApbOut{});
    if (m.cycle() == x1 + 1) started_early = m.spy_capturing();
    if (m.cycle() == x1 + 2) started = m.spy_capturing();
  }
  expect(!started_early && started,
         "capture from the crossing-0 launch three cycles after the playback");

  int wrong = 0;
  auto record = [&](int lane, int i, uint32_t flags, uint32_t data) {
    const uint32_t index = 512 * lane + i;
    if (m.spy_flags[index] == flags && m.spy_data[index] == data) return;
    if (++wrong <= 4)
      std::printf("  lane %d word %d: flags %u data 0x%08x, expected flags %u data 0x%08x\n", lane,
                  i, m.spy_flags[index], m.spy_data[index], flags, data);
  };
  for (int i = 0; i < 11 * 32 + 8; ++i) {
    record(0, i, i < 5 ? 0 : i == 5 ? 3 : 1, i < 5 ? 0 : 0xA0000000u + uint32_t(i));
    record(1, i, i == 0 ? 3 : 0, i == 0 ? 0xB0000000u : 0);
    record(2, i, 0, 0);
    record(3, i, i < 2 ? 0 : i == 2 ? 3 : 2,
           i < 2 ? 0 : i == 2 ? 0xC0000000u : 0xBEEF0000u + uint32_t(i & 0xFF));
  }
  expect(wrong == 0, "waiting lanes recorded idle until their header, then as the link carries "
                     "them (" + std::to_string(wrong) + " words wrong)");
  expect(m.errors.empty(), "no model complaint in the capture of waiting lanes");
}

// Core sums, the narrow and tau flags and their counts at hand-computed cases
static void check_shape() {
  Bank bank;
  bank.seed_thr = 10;
  std::array<bool, kLanes> masked{};
  std::array<Frame, kLanes> frames{};
  auto one_jet = [&](const std::string& what) {
    const Physics p = run_physics(bank, masked, frames, 0, 0);
    expect(p.jets.size() == 1 && p.jets[0].row == 11 && p.jets[0].col == 11,
           what + ": one jet at 11,11");
    return p.jets.empty() ? Jet{} : p.jets[0];
  };

  // Rings around the seed at 11,11: 500, then 8 x 10, 16 x 5, 24 x 2 and 32 x 1, so the
  // 1, 3, 5, 7 and 9 wide squares hold 500, 580, 660, 708 and 740
  for (int dr = -4; dr <= 4; ++dr)
    for (int dc = -4; dc <= 4; ++dc) {
      static constexpr uint32_t kRing[5] = {500, 10, 5, 2, 1};
      set_tower(frames, 11 + dr, 11 + dc, kRing[std::max(std::abs(dr), std::abs(dc))]);
    }
  // E_core by TAU_CORE (rows) and WINDOW (columns)
  static constexpr uint32_t kCore[4][4] = {
      {500, 500, 500, 500}, {580, 580, 580, 580}, {580, 660, 660, 660}, {580, 660, 660, 660}};
  static constexpr uint32_t kEt[4] = {580, 660, 708, 740};
  for (uint32_t core = 0; core < 4; ++core) {
    for (uint32_t window = 0; window < 4; ++window) {
      bank.tau_core = core;
      bank.window = window;
      const std::string at =
          "TAU_CORE " + std::to_string(core) + " WINDOW " + std::to_string(window);
      const Jet jet = one_jet(at);
      expect(jet.et == kEt[window] && jet.e_core == kCore[core][window] &&
                 jet.e_iso == kEt[window] - kCore[core][window],
             at + ": ET " + std::to_string(jet.et) + ", E_core " + std::to_string(jet.e_core) +
                 ", E_iso " + std::to_string(jet.e_iso));
      expect(jet.narrow && !jet.tau, at + ": narrow at NARROW_FRAC 0, not tau at reset");
    }
  }
  expect(core_half(0, 1) == 0 && core_half(2, 1) == 1 && core_half(3, 1) == 1 &&
             core_half(3, 4) == 2 && core_half(7, 4) == 2,
         "core half-width from TAU_CORE and the window");

  // A masked lane inside the core: lane 15 holds 10,12 to 11,15 of the 5 x 5 core
  bank.tau_core = 2;
  bank.window = 3;
  masked[15] = true;
  Jet jet = one_jet("lane 15 masked");
  // Lane 15 covers rows 8 to 11 and columns 12 to 15. Of its towers, 10,12 and 11,12 (10
  // each) and 9,12 9,13 10,13 11,13 (5 each) lie in the 5 x 5 core, 40 in all. Rows 11 and 10
  // hold 10 + 5 + 2 + 1 each, row 9 holds 5 + 5 + 2 + 1 and row 8 holds 2 + 2 + 2 + 1, 56 in
  // the 9 x 9 window.
  expect(jet.e_core == 660 - 40 && jet.et == 740 - 56,
         "masked lane leaves the core (E_core " + std::to_string(jet.e_core) + ", ET " +
             std::to_string(jet.et) + ")");
  masked[15] = false;

  // Exactly on the narrow boundary: seed 256 and eight neighbours of 32, C = 1, W = 3
  frames = {};
  set_tower(frames, 11, 11, 256);
  for (int dr = -1; dr <= 1; ++dr)
    for (int dc = -1; dc <= 1; ++dc)
      if (dr || dc) set_tower(frames, 11 + dr, 11 + dc, 32);
  bank.tau_core = 0;
  bank.window = 0;
  bank.narrow_frac = 128;
  jet = one_jet("narrow boundary");
  expect(jet.et == 512 && jet.e_core == 256 && jet.e_iso == 256 && jet.narrow,
         "256 x 256 = 128 x 512 is narrow");
  bank.narrow_frac = 129;
  expect(!one_jet("narrow boundary").narrow, "NARROW_FRAC 129 (66,048 > 65,536) is not narrow");

  // 256 E_core one below NARROW_FRAC ET: 256 x 254 = 65,024 against 255 x 255 = 65,025
  frames = {};
  set_tower(frames, 11, 11, 254);
  set_tower(frames, 12, 12, 1);
  bank.narrow_frac = 255;
  jet = one_jet("one below");
  expect(jet.et == 255 && jet.e_core == 254 && !jet.narrow, "65,024 < 65,025 is not narrow");
  bank.narrow_frac = 254;
  expect(one_jet("one below").narrow, "NARROW_FRAC 254 (64,770) is narrow");
  bank.narrow_frac = 256;
  expect(!one_jet("one below").narrow, "NARROW_FRAC 256 needs E_iso 0");
  bank.narrow_frac = 0;
  expect(one_jet("one below").narrow, "NARROW_FRAC 0 takes every jet");

  // A single tower of ET 1 with the seed threshold at 0
  frames = {};
  set_tower(frames, 11, 11, 1);
  bank.seed_thr = 0;
  bank.narrow_frac = 256;
  jet = one_jet("single tower of ET 1");
  expect(jet.et == 1 && jet.e_core == 1 && jet.e_iso == 0 && jet.narrow,
         "a single tower of ET 1 is narrow at NARROW_FRAC 256 with E_iso 0");
  bank.seed_thr = 10;

  // Tau: the 512 jet has ET bin 5 with edges 100, 200 to 1,500, so it reads entry
  // 16 x 11 + 5 = 181. Every other entry lets everything through.
  frames = {};
  set_tower(frames, 11, 11, 256);
  for (int dr = -1; dr <= 1; ++dr)
    for (int dc = -1; dc <= 1; ++dc)
      if (dr || dc) set_tower(frames, 11 + dr, 11 + dc, 32);
  for (int i = 0; i < 15; ++i) bank.et_edge[i] = 100 * (i + 1);
  bank.tau_iso.assign(kTauIsoEntries, 0x1FFFF);
  bank.narrow_frac = 128;
  expect(!one_jet("tau at reset").tau, "no tau at TAU_ET_MIN 32,767 with the table open");
  bank.tau_et_min = 256;
  bank.tau_iso[181] = 256;
  jet = one_jet("tau");
  expect(jet.et_bin == 5 && jet.tau, "E_iso 256 at its limit and E_core at TAU_ET_MIN is tau");
  bank.tau_iso[181] = 255;
  expect(!one_jet("tau").tau, "E_iso one above its limit is not tau");
  bank.tau_iso[181] = 256;
  bank.tau_et_min = 257;
  expect(!one_jet("tau").tau, "E_core one below TAU_ET_MIN is not tau");
  bank.tau_et_min = 0;
  bank.narrow_frac = 129;
  expect(!one_jet("tau").tau, "a jet that is not narrow is not tau");

  // Counts: the tau jet with a late cell is narrow and delayed, and not when vetoed
  bank.narrow_frac = 0;
  bank.weight[100] = 1;
  add_cell(frames, 11, 11, 100, 50);
  Physics p = run_physics(bank, masked, frames, 0, 0);
  expect(p.jets.size() == 1 && p.jets[0].delayed && p.narrow == 1 && p.tau == 1 &&
             p.narrow_delayed == 1,
         "a delayed tau jet counts as narrow, tau and narrow-delayed");
  bank.oot_en = 1;
  TowerMap previous{};
  previous[11][11] = 1;
  p = run_physics(bank, masked, frames, 0, 0, &previous);
  expect(p.jets.size() == 1 && p.jets[0].vetoed && p.narrow == 1 && p.tau == 1 &&
             p.narrow_delayed == 0,
         "a vetoed narrow jet is not narrow-delayed");
}

// The examples of Core energy and Classification
static void check_shape_example() {
  Bank bank;
  bank.seed_thr = 10;
  bank.window = 1;
  for (int i = 0; i < 15; ++i) bank.et_edge[i] = 70 * (i + 1);
  std::array<bool, kLanes> masked{};
  std::array<Frame, kLanes> frames{};
  set_tower(frames, 11, 11, 200);
  set_tower(frames, 10, 11, 60);
  set_tower(frames, 9, 9, 50);
  set_tower(frames, 11, 12, 40);
  set_tower(frames, 13, 11, 50);
  auto seed = [&](const std::string& what) {
    const Physics p = run_physics(bank, masked, frames, 0, 0);
    const Jet* jet = jet_at(p, 11, 11);
    expect(jet != nullptr, what + ": a jet at 11,11");
    return jet ? *jet : Jet{};
  };
  Jet jet = seed("TAU_CORE 1");
  expect(jet.et == 400 && jet.e_core == 300 && jet.e_iso == 100 && jet.et_bin == 5,
         "example: ET 400, E_core 300, E_iso 100, bin 5");
  bank.tau_core = 0;
  expect(seed("TAU_CORE 0").e_core == 200, "example: TAU_CORE 0 gives 200");
  for (uint32_t core : {2u, 3u}) {
    bank.tau_core = core;
    expect(seed("TAU_CORE 2 or 3").e_core == 400, "example: TAU_CORE 2 and 3 give 400");
  }
  bank.tau_core = 1;
  masked[15] = true;
  jet = seed("lane 15 masked");
  expect(jet.e_core == 260 && jet.et == 360, "example: lane 15 masked gives 260 and 360");
  masked[15] = false;
  bank.window = 0;
  bank.tau_core = 2;
  jet = seed("W = 3");
  expect(jet.e_core == 300 && jet.et == 300, "example: W = 3 clips the 5 x 5 core to 300");

  bank.window = 1;
  bank.tau_core = 1;
  bank.narrow_frac = 192;
  bank.tau_et_min = 300;
  bank.tau_iso[181] = 100;
  jet = seed("narrow example");
  expect(jet.narrow && jet.tau, "example: narrow at 192, tau with entry 181 at 100");
  bank.tau_iso[181] = 99;
  expect(!seed("narrow example").tau, "example: not tau with entry 181 at 99");
  bank.tau_iso[181] = 0x1FFFF;
  bank.tau_et_min = 301;
  expect(!seed("narrow example").tau, "example: not tau at TAU_ET_MIN 301");
  bank.narrow_frac = 193;
  expect(!seed("narrow example").narrow, "example: not narrow at 193");
}

// Truth of the tau-like objects and broad jets of the generator
static void check_shape_objects() {
  Rng rng(7);
  BankSettings settings;
  const Bank bank = make_bank(rng, settings);
  EventSettings s;
  s.pileup = 0;
  s.prompt_jets = 0;
  s.delayed_fraction = 0;
  s.tau_rate = 1.5;
  s.broad_rate = 1.5;
  s.tau_delayed_fraction = 1;
  int taus = 0, broads = 0, tau_wrong = 0, broad_wrong = 0;
  for (int n = 0; n < 300; ++n) {
    const Event ev = generate_event(rng, bank, s);
    for (const Event::JetTruth& jet : ev.jets) {
      double sum = 0, seed = 0, peak = 0, near = 0;
      int reach = 0;
      for (const Event::Deposit& d : jet.towers) {
        const int distance = std::max(std::abs(d.row - jet.row), std::abs(d.col - jet.col));
        reach = std::max(reach, distance);
        sum += d.et;
        if (distance == 0) seed += d.et;
        if (distance > 0) peak = std::max(peak, d.et);
        if (distance <= 1) near += d.et;
      }
      const bool et_ok =
          std::abs(sum - jet.et) < 1e-6 && jet.et > 40 - 1e-6 && jet.et < 300 + 1e-6;
      if (jet.kind == Event::Kind::kTau) {
        ++taus;
        const bool delayed = jet.delayed && jet.delay >= 100 && jet.delay <= 400;
        tau_wrong += !(et_ok && seed > peak && reach <= 2 && near >= 0.9 * jet.et - 1e-6 &&
                       delayed);
      } else if (jet.kind == Event::Kind::kBroad) {
        ++broads;
        broad_wrong += !(et_ok && jet.towers.size() == 49 && reach == 3 && seed > peak &&
                         !jet.delayed && jet.delay == 0);
      }
    }
  }
  expect(taus > 300 && broads > 300, "tau-like and broad objects drawn");
  expect(tau_wrong == 0, "every tau-like object keeps 90 % of its ET within one tower of its "
                         "hottest seed, reaches 5 x 5 at most and is delayed by 100 to 400");
  expect(broad_wrong == 0, "every broad jet fills 7 x 7 around its hottest seed and is prompt");
}

// The shape registers, the tau table and the new snapshot counters over APB
static void check_shape_apb() {
  Model m = apb_model();
  auto read = [&](uint32_t a) { return apb_access(m, false, a, 0); };
  ApbResult r = read(addr::kTauCore);
  expect(!r.slverr && r.rdata == 1, "TAU_CORE resets to 1");
  r = read(addr::kNarrowFrac);
  expect(!r.slverr && r.rdata == 0, "NARROW_FRAC resets to 0");
  r = read(addr::kTauEtMin);
  expect(!r.slverr && r.rdata == 32767, "TAU_ET_MIN resets to 32,767");
  r = read(addr::kVersion);
  expect(r.rdata == 0x00010006, "VERSION 1.6");

  r = apb_access(m, true, addr::kNarrowFrac, 256);
  expect(!r.slverr && read(addr::kNarrowFrac).rdata == 256, "NARROW_FRAC 256 accepted");
  r = apb_access(m, true, addr::kNarrowFrac, 257);
  expect(r.slverr && read(addr::kNarrowFrac).rdata == 256, "NARROW_FRAC 257 refused, no effect");
  r = apb_access(m, true, addr::kNarrowFrac, 0xFFFFFE00);
  expect(!r.slverr && read(addr::kNarrowFrac).rdata == 0, "NARROW_FRAC keeps bits 8:0");
  apb_access(m, true, addr::kTauCore, 0xFFFFFFFF);
  apb_access(m, true, addr::kTauEtMin, 0xFFFFFFFF);
  expect(read(addr::kTauCore).rdata == 3 && read(addr::kTauEtMin).rdata == 0x7FFF,
         "TAU_CORE 1:0 and TAU_ET_MIN 14:0");

  r = apb_access(m, true, addr::kTauIso + 4 * 383, 0xFFFFFFFF);
  expect(r.waits >= 2 && !r.slverr, "TAU_ISO write with wait states");
  r = read(addr::kTauIso + 4 * 383);
  expect(r.waits >= 2 && r.rdata == 0x1FFFF, "TAU_ISO entry 383 holds bits 16:0");
  r = read(addr::kTauIso + 4 * 384);
  expect(r.slverr, "no TAU_ISO entry 384");
  for (uint32_t a : {addr::kSnapNarrow, addr::kSnapTau, addr::kSnapNarrowDelayed})
    expect(read(a).slverr, "snapshot counter read with no snapshot held");
  expect(read(addr::kSnapNarrowDelayed + 4).slverr, "nothing after SNAP_NARROWDLY");
  expect(m.errors.empty(), "no model complaint about the shape accesses");
}

// Shape fields of the output words and the monitor through the ports: a jet of 300 at 11,11
// with 63 or 64 beside it and a late cell on every other pair of crossings, and a broad jet at
// 16,5 (100 with eight neighbours of 20)
static void check_shape_ports() {
  const uint32_t iso_entry = addr::kTauIso + 4 * (16 * 11 + 15);  // every ET edge at 0
  PortRun run;
  run.writes = {{addr::kOrbitLen, 32},    {addr::kSeedThr, 10},     {addr::kWeight + 400, 1},
                {addr::kTauCore, 0},      {addr::kNarrowFrac, 200}, {addr::kNarrowFrac, 257},
                {addr::kErr | 1, 0},      {addr::kNarrowFrac | 1, 0}, {addr::kTauEtMin, 300},
                {iso_entry, 63},          {iso_entry | 1, 0}};
  run.crossings = 36;
  run.make_frame = [](int lane, int n, Frame& f) {
    std::array<Frame, kLanes> frames{};
    set_tower(frames, 11, 11, 300);
    set_tower(frames, 11, 12, n % 2 ? 64 : 63);
    if (n % 4 < 2) add_cell(frames, 11, 11, 100, 50);
    set_tower(frames, 16, 5, 100);
    for (int dr = -1; dr <= 1; ++dr)
      for (int dc = -1; dc <= 1; ++dc)
        if (dr || dc) set_tower(frames, 16 + dr, 5 + dc, 20);
    f = frames[lane];
    f[0] |= uint32_t(n % 32);
    f = seal_frame(f);
    return true;
  };
  run_ports(run);
  expect(run.errors.empty(), "no model complaint in the shape run");
  expect(run.reads.size() == 3 && (run.reads[0] >> 4 & 1) && run.reads[1] == 200 &&
             run.reads[2] == 63,
         "NARROW_FRAC 257 ends with PSLVERR and leaves 200, TAU_ISO reads back");
  expect(run.out.size() >= 36, "frames of the shape run");
  if (run.out.size() < 36) return;
  for (int n = 0; n < 36; ++n) {
    const auto& w = run.out[n].words;
    const std::string at = "crossing " + std::to_string(n) + ": ";
    // 256 x 300 = 76,800 against 200 x 363 = 72,600 or 200 x 364 = 72,800, so narrow, and tau
    // with E_iso 63 only. The broad jet: 25,600 against 52,000, E_iso 160 saturated.
    const bool tau = n % 2 == 0, delayed = n % 4 < 2;
    expect((w[0][2] >> 22 & 0xFF) == (tau ? 0xFFu : 0xBFu), at + "J1 of the narrow jet");
    expect((w[0][5] >> 22 & 0xFF) == 0x3F, at + "J1 of the broad jet");
    expect((w[0][1] >> 28 & 1) == uint32_t(delayed), at + "delayed");
    expect((w[3][10] >> 16) == (1u | uint32_t(tau) << 4 | uint32_t(delayed) << 8),
           at + "narrow, tau and narrow-delayed counts in word 10");
  }
  auto orbit0 = run.monitor.find(0);
  expect(orbit0 != run.monitor.end() && orbit0->second.narrow == 32 &&
             orbit0->second.tau == 16 && orbit0->second.narrow_delayed == 16,
         "orbit 0 counts 32 narrow, 16 tau and 16 narrow-delayed jets");
}

// Servo decisions at the specification's examples, and the dead band against a division
static void check_servo_decide() {
  auto counts = [](uint32_t low, uint32_t high) { return low | high << 12; };
  ServoMove m = servo_decide(counts(30, 50), 100, 4, 32, 20);
  expect(m.move == 1 && m.offset == 104 && !m.low && !m.clamped, "L 30 H 50 moves 100 up to 104");
  m = servo_decide(counts(50, 30), 100, 4, 32, 20);
  expect(m.move == -1 && m.offset == 96, "L 50 H 30 moves 100 down to 96");
  m = servo_decide(counts(37, 43), 100, 4, 32, 20);
  expect(m.move == 0 && m.offset == 100 && !m.low, "L 37 H 43 stays in the dead band");
  m = servo_decide(counts(2, 15), 100, 4, 32, 20);
  expect(m.move == 0 && m.offset == 100 && m.low, "N 17 below SERVO_MIN 20 stays, counted low");
  m = servo_decide(counts(0, 30), 32700, 255, 32, 20);
  expect(m.move == 1 && m.offset == 32767 && m.clamped, "32,700 up by 255 clamps to 32,767");
  m = servo_decide(counts(30, 0), -32600, 255, 32, 20);
  expect(m.move == -1 && m.offset == -32768 && m.clamped, "-32,600 down by 255 clamps to -32,768");
  m = servo_decide(counts(0, 30), 32512, 255, 32, 20);
  expect(m.offset == 32767 && !m.clamped, "32,512 up by 255 reaches 32,767 unclamped");
  m = servo_decide(counts(0, 0), 5, 4, 0, 0);
  expect(m.move == 0 && !m.low, "N 0 with SERVO_MIN 0 is not low and does not move");
  m = servo_decide(counts(4095, 4094), 0, 1, 0, 8191);
  expect(m.low, "N 8,189 is below SERVO_MIN 8,191");

  // 256·|D| equal to SERVO_DEAD·N never moves, and one more count of H or L does
  int equal = 0, wrong = 0;
  for (uint32_t dead = 0; dead < 256; dead += 1) {
    for (uint32_t low = 0; low < 70; ++low) {
      for (uint32_t high = 0; high < 70; ++high) {
        const int64_t n = low + high, d = int64_t(high) - int64_t(low);
        const ServoMove move = servo_decide(counts(low, high), 0, 1, dead, 1);
        int expect_move = 0;
        if (n >= 1) {
          const double ratio = double(d) / double(n), band = dead / 256.0;
          if (ratio > band) expect_move = 1;
          if (-ratio > band) expect_move = -1;
        }
        wrong += move.move != expect_move;
        if (n > 0 && 256 * (d < 0 ? -d : d) == int64_t(dead) * n) {
          ++equal;
          wrong += move.move != 0;
        }
      }
    }
  }
  expect(equal > 200 && wrong == 0,
         "dead band against a division: " + std::to_string(wrong) + " wrong, " +
             std::to_string(equal) + " cases on the band's edge");
}

// A block on the model's ports: every crossing carries one cell on channel 0 of lane 0, and
// the other lanes send empty frames. APB accesses run while the crossings go on.
struct ServoBench {
  Model m{240, 32};
  int64_t t0 = 0;
  std::vector<uint32_t> raws = {10};  // cell times on channel 0, one record each
  bool traffic = true;
  std::map<int64_t, std::array<std::pair<int, uint32_t>, kLanes>> words;
  std::function<void(const OutFrame&)> on_frame;

  // The block answers the APB from edge 3 after reset
  ServoBench() {
    m.clear_tables();
    run_to(2);
  }
  void tick(PortsIn in) {
    const int64_t k = m.cycle() + 1;
    in.rst_n = true;
    in.bc0 = k == t0;
    const int launch = m.peek_launch(in);
    if (launch >= 0 && traffic) {
      for (int lane = 0; lane < kLanes; ++lane) {
        Frame f{};
        f[0] = uint32_t(launch) & 0xFFF;
        if (lane == 0) {
          f[0] |= uint32_t(raws.size()) << 12;
          for (size_t i = 0; i < raws.size(); ++i) f[6 + i] = (raws[i] & 0xFFF) << 19 | 100u << 7;
        }
        f = seal_frame(f);
        for (int i = 0; i < kWords; ++i) words[k + i][lane] = {i == 0 ? 2 : 1, f[i]};
      }
    }
    auto hit = words.find(k);
    if (hit != words.end()) {
      for (int lane = 0; lane < kLanes; ++lane) {
        const int flag = hit->second[lane].first;
        if (flag) in.lane_valid |= uint64_t(1) << lane;
        if (flag == 2) in.lane_sof |= uint64_t(1) << lane;
        in.lane_data[lane] = hit->second[lane].second;
      }
      words.erase(hit);
    }
    m.step(in, m.respond(in));
    while (!m.expected.empty()) {
      if (on_frame) on_frame(m.expected.front());
      m.expected.pop_front();
    }
  }
  void run_to(int64_t cycle) {
    while (m.cycle() < cycle) tick(PortsIn{});
  }
  ApbResult access(bool write, uint32_t addr, uint32_t data = 0) {
    PortsIn in;
    in.rst_n = true;
    in.psel = true;
    in.pwrite = write;
    in.paddr = addr;
    in.pwdata = data;
    in.pstrb = 0xF;
    tick(in);
    in.penable = true;
    ApbResult result;
    for (int waits = 0; waits < 400; ++waits) {
      const ApbOut out = m.respond(in);
      tick(in);
      if (!out.pready) continue;
      result.waits = waits;
      result.rdata = out.prdata;
      result.slverr = out.pslverr;
      break;
    }
    return result;
  }
  uint32_t read(uint32_t addr) { return access(false, addr).rdata; }
};

// Steps of K + ceil(520 / ORBIT_LEN) orbits from the acquisition at synchronization, with the
// swap at the first crossing 0 at or after m = 520 of the pass orbit
static void check_servo_schedule() {
  expect(1 + (520 + 520 - 1) / 520 == 2 && 1 + (520 + 3564 - 1) / 3564 == 2 &&
             1 + (520 + 32 - 1) / 32 == 18 && 1 + (520 + 33 - 1) / 33 == 17,
         "K + 1 at 520 and above, K + 17 at 32 and K + 16 at 33");
  const std::pair<uint32_t, uint32_t> cases[] = {{32, 1}, {32, 3}, {33, 2}, {100, 1},
                                                 {520, 2}, {3564, 1}};
  for (const auto& [length, orbits] : cases) {
    const std::string at = "ORBIT_LEN " + std::to_string(length) + " K " +
                           std::to_string(orbits) + ": ";
    ServoBench bench;
    bench.traffic = false;
    bench.t0 = 200;
    bench.access(true, addr::kOrbitLen, length);
    bench.access(true, addr::kServoOrbits, orbits);
    bench.access(true, addr::kServoCtrl, 1);

    // Orbit 0 clears, orbit 1 starts the first step
    uint32_t rounds = 1;
    while (rounds * length < 520) ++rounds;
    const int64_t orbit = 11 * int64_t(length);
    const int64_t step = orbits + rounds;
    std::vector<int64_t> swaps, passes, waits;
    int last_phase = -1;
    uint32_t steps = 0;
    for (int64_t k = bench.m.cycle(); k < bench.t0 + orbit * (1 + 3 * step) + 20; ++k) {
      bench.tick(PortsIn{});
      const ServoState& s = bench.m.servo();
      if (s.steps != steps) swaps.push_back(bench.m.cycle());
      if (s.phase != last_phase && s.phase == 3) passes.push_back(bench.m.cycle());
      if (s.phase != last_phase && s.phase == 4) waits.push_back(bench.m.cycle());
      steps = s.steps;
      last_phase = s.phase;
    }
    const int64_t t0 = bench.t0;
    bool ok = swaps.size() == 3 && passes.size() == 3;
    for (size_t j = 0; ok && j < 3; ++j) {
      const int64_t start = t0 + orbit * (1 + int64_t(j) * step);
      const int64_t pass_orbit = start + orbit * orbits;
      ok = swaps[j] == start + orbit * step && passes[j] == pass_orbit + 55;
      const bool separate_wait = 520 % length != 0;
      if (separate_wait) ok = ok && j < waits.size() && waits[j] == pass_orbit + 11 * 520;
    }
    expect(ok, at + "swaps every " + std::to_string(step) + " orbits from orbit 1 + " +
                   std::to_string(step) + ", passes at m = 5, waiting from m = 520 (" +
                   std::to_string(swaps.size()) + " swaps)");
    expect(bench.m.servo().obank == 1 && bench.m.servo().owned, at + "offset bank 1 after three swaps");
    expect(bench.m.errors.empty(), at + "no model complaint");
  }
}

// One late channel through the ports: counts, moves, swaps, the offset in use, and the APB
// rules of ownership, then a release with its copy pass and give-back
static void check_servo_ports() {
  ServoBench bench;
  bench.t0 = 300;
  std::map<uint32_t, uint32_t> reset_values = {
      {addr::kServoOrbits, 1}, {addr::kServoWin, 64}, {addr::kServoEmin, 0},
      {addr::kServoStep, 1},   {addr::kServoDead, 0}, {addr::kServoMin, 1},
      {addr::kServoCtrl, 0},   {addr::kServoStatus, 0}, {addr::kServoSteps, 0}};
  bool resets = true;
  for (const auto& [a, v] : reset_values) resets = resets && bench.read(a) == v;
  expect(resets, "servo registers at their reset values");
  expect(bench.read(addr::kVersion) == 0x00010006, "VERSION 0x00010006");
  expect(bench.access(true, addr::kServoOrbits, 0).slverr &&
             bench.access(true, addr::kServoOrbits, 17).slverr &&
             bench.access(true, addr::kServoWin, 0x1000).slverr &&
             bench.access(true, addr::kServoStep, 0x100).slverr &&
             !bench.access(true, addr::kServoOrbits, 0x30).slverr &&
             bench.read(addr::kServoOrbits) == 16,
         "SERVO_ORBITS of 0 or 17, SERVO_WIN of 0 and SERVO_STEP of 0 end with PSLVERR");
  bench.access(true, addr::kIrqEn, 0xFF);
  expect(bench.read(addr::kIrqEn) == 0xFF, "IRQ_EN has eight bits");
  bench.access(true, addr::kIrqEn, 0);
  for (const auto& [a, v] : std::map<uint32_t, uint32_t>{{addr::kOrbitLen, 32},
                                                         {addr::kServoOrbits, 1},
                                                         {addr::kServoStep, 4},
                                                         {addr::kHistShift, 0},
                                                         {addr::kOffset + 4 * 8, 0x1234},
                                                         {addr::kServoCtrl, 1}})
    bench.access(true, a, v);
  expect(bench.m.cycle() < bench.t0, "set up before synchronization");

  // Acquisition at T0, clearing orbit 0, accumulation in orbit 1, pass in orbit 2 from m = 5
  // to m = 520, swap at orbit 19
  const int64_t t0 = bench.t0, orbit = 352;
  bench.run_to(t0 + 100);
  expect(bench.read(addr::kServoStatus) == 0x11, "owned and clearing in orbit 0");
  expect(bench.access(true, addr::kOffset, 7).slverr, "offset write while owned ends with PSLVERR");
  ApbResult r = bench.access(false, addr::kOffset + 4 * 8);
  expect(!r.slverr && r.rdata == 0x1234, "offset read while owned returns the active bank");
  bench.run_to(t0 + orbit + 200);
  expect(bench.read(addr::kServoStatus) == 0x21, "accumulating in orbit 1");
  expect(bench.m.servo_count(0) > (10u << 12) && (bench.m.servo_count(0) & 0xFFF) == 0,
         "channel 0 counts late cells in H");
  bench.run_to(t0 + 2 * orbit + 11 * 5 - 3);
  expect(bench.m.servo_count(0) == 32u << 12, "32 late cells in orbit 1, none in orbit 2");
  ServoBench early = bench;
  r = early.access(false, addr::kOffset + 4 * 8);
  expect(!r.slverr && r.rdata == 0x1234, "offset read in the cycle before m = 5 is served");
  bench.run_to(t0 + 2 * orbit + 11 * 5 - 2);
  r = bench.access(false, addr::kOffset + 4 * 8);
  expect(r.slverr && r.rdata == 0, "offset read from m = 5 on ends with PSLVERR");
  expect(bench.read(addr::kServoStatus) == 0x31 && bench.m.servo_count(0) == 0,
         "pass phase, counts cleared");
  bench.run_to(t0 + 2 * orbit + 11 * 520 + 5);
  expect(bench.read(addr::kServoStatus) == 0x41, "waiting from m = 520");
  expect(sign_extend(bench.m.bank(1).offset[0], 16) == 4 && bench.m.bank(0).offset[0] == 0 &&
             bench.m.bank(1).offset[8] == 0x1234,
         "the pass wrote 4 for channel 0 and copied the rest into bank 1");
  bench.run_to(t0 + 19 * orbit + 40);
  const ServoState& s = bench.m.servo();
  expect(s.steps == 1 && s.obank == 1 && s.up == 1 && s.down == 0 && s.low == 4607 &&
             s.clamped == 0,
         "one step: one up move, 4,607 channels below SERVO_MIN");
  expect(bench.read(addr::kServoMoves) == 1 && bench.read(addr::kServoSkips) == 4607 &&
             bench.read(addr::kServoSteps) == 1 && (bench.read(addr::kErr) & 0x40),
         "SERVO_MOVES, SERVO_SKIPS, SERVO_STEPS and ERR.6 after the swap");
  expect(bench.read(addr::kServoStatus) == 0x23 && bench.m.offset_bank() == 1 &&
             bench.m.active_bank() == 0,
         "next step on offset bank 1 while the configuration bank stays 0");

  // The histogram of the corrected time moves with the offset: t = 10 - 4 in bin 38
  int seen = 0;
  bool wrong_bin = false;
  bench.on_frame = [&](const OutFrame& f) {
    if (f.obank != 1) return;
    ++seen;
    wrong_bin = wrong_bin || f.physics.hist[0][38] != 1 || !f.marked;
  };
  bench.run_to(t0 + 19 * orbit + 330);
  expect(seen > 3 && !wrong_bin, "marked crossings on offset bank 1 correct channel 0 to t = 6");
  bench.on_frame = nullptr;

  // Release in the accumulation of step 2: waiting, copy pass in orbit 20, give-back at
  // orbit 37 with a hold, since the offset bank goes back from 1 to 0
  bench.access(true, addr::kServoCtrl, 0);
  expect(bench.read(addr::kServoStatus) == 0x4B, "release under way, waiting");
  bench.run_to(t0 + 20 * orbit + 11 * 5 + 5);
  expect(bench.read(addr::kServoStatus) == 0x3B, "copy pass in the orbit after the release");
  bench.run_to(t0 + 37 * orbit - 20);
  expect(bench.m.servo().owned && bench.m.bank(0).offset[0] == bench.m.bank(1).offset[0] &&
             sign_extend(bench.m.bank(0).offset[0], 16) == 4 && bench.m.servo().steps == 1,
         "the copy pass leaves both banks equal and publishes nothing");
  bench.run_to(t0 + 37 * orbit + 1);
  expect(!bench.m.servo().owned && bench.m.offset_bank() == 0 && bench.m.hold(),
         "give-back at orbit 37 to offset bank 0 starts a write hold");
  r = bench.access(true, addr::kOffset, 9);
  expect(!r.slverr && r.waits > 200, "an offset write after the give-back waits for the hold");
  expect(bench.m.errors.empty(), "no model complaint in the servo run");
}

// Counts stop once H reaches 4,095: two early and three late cells a crossing freeze the
// channel at L 2,730 and H 4,095 after 1,365 crossings of the 3,564 in the orbit
static void check_servo_freeze() {
  ServoBench bench;
  bench.t0 = 100;
  bench.raws = {90, 90, 110, 110, 110};
  bench.access(true, addr::kT0, 100);
  bench.access(true, addr::kServoCtrl, 1);
  const int64_t orbit = 11 * 3564;
  bench.run_to(bench.t0 + orbit + 11 * 1363 + 30);
  expect(bench.m.servo_count(0) == (2728u | 4092u << 12), "1,364 crossings counted one by one");
  bench.run_to(bench.t0 + 2 * orbit + 40);
  expect(bench.m.servo_count(0) == (2730u | 4095u << 12),
         "counts frozen at L 2,730 and H 4,095, seen " + std::to_string(bench.m.servo_count(0)));
  bench.run_to(bench.t0 + 3 * orbit + 40);
  expect(bench.m.servo().up == 1 && sign_extend(bench.m.bank(1).offset[0], 16) == 1,
         "the frozen counts move channel 0 up");
  expect(bench.m.errors.empty(), "no model complaint in the freeze run");
}

// Upset protection: the code

static void check_code() {
  const uint32_t columns[] = {3,  5,  6,  7,  9,  10, 11, 12, 13, 14, 15, 17, 18,
                              19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31};
  bool same = true;
  for (int i = 0; i < 26; ++i) same = same && secded_column(i) == columns[i];
  expect(same, "columns 3, 5, 6, 7, 9 and on to 31");
  expect(secded_encode(0x0001, 16) == 0x230001, "offset 0x0001 is stored as 0x230001");
  expect(secded_decode(0x230001, 16).state == WordState::kClean &&
             secded_decode(0x230001, 16).field == 1,
         "0x230001 reads clean as 0x0001");

  // Every width in use: zeros give zeros, every word has even parity, one bad bit is corrected
  // and two are found
  Rng rng(17);
  int single = 0, wrong_single = 0, wrong_double = 0, odd = 0;
  for (int width : {13, 16, 17, 18, 24}) {
    expect(secded_encode(0, width) == 0, "zero field of " + std::to_string(width) + " bits");
    for (int n = 0; n < 40; ++n) {
      const uint32_t field = rng.bits() & ((1u << width) - 1);
      const uint32_t word = secded_encode(field, width);
      odd += __builtin_parity(word);
      if (secded_decode(word, width).state != WordState::kClean) ++wrong_single;
      for (int a = 0; a < width + 6; ++a) {
        const WordRead r = secded_decode(word ^ 1u << a, width);
        ++single;
        if (r.state != WordState::kCorrected || r.field != field) ++wrong_single;
        for (int b = a + 1; b < width + 6; ++b)
          if (secded_decode(word ^ 1u << a ^ 1u << b, width).state != WordState::kUncorrectable)
            ++wrong_double;
      }
    }
  }
  expect(odd == 0, "every code word has even parity");
  expect(wrong_single == 0, "single bad bits corrected, " + std::to_string(wrong_single) +
                                " wrong of " + std::to_string(single));
  expect(wrong_double == 0, "two bad bits uncorrectable, " + std::to_string(wrong_double) + " not");

  // A field bit and a check bit: corrected, and the stored field used with the bit inverted
  WordRead r = secded_decode(0x230001 ^ 1u << 3, 16);
  expect(r.state == WordState::kCorrected && r.field == 1, "data bit 3 corrected");
  r = secded_decode(0x230001 ^ 1u << 18, 16);
  expect(r.state == WordState::kCorrected && r.field == 1, "check bit c[2] corrected");
  r = secded_decode(0x230001 ^ 1u << 21, 16);
  expect(r.state == WordState::kCorrected && r.field == 1, "parity bit corrected");
  // A syndrome that names a column past the field is uncorrectable: for 13 bits the columns end
  // at 18, so parity and c = 19 (0b10011) flipped together name no bit
  r = secded_decode(secded_encode(5, 13) ^ (19u << 13) ^ 1u << 18, 13);
  expect(r.state == WordState::kUncorrectable, "syndrome of an unused column is uncorrectable");

  // Where a word lives
  const std::vector<WordPlace> offset = entry_places(kTableOffset, 1, 128 * 7 + 8 * 6 + 3);
  expect(offset.size() == 1 && offset[0].copy == 3 && offset[0].addr == 256 + 128 + 48 + 3,
         "OFFSET of lane 7 tower 6 depth 3 in bank 1: copy 3, word 435");
  const std::vector<WordPlace> path = entry_places(kTablePath, 0, 128 * 10 + 16 * 2 + 5);
  expect(path.size() == 3 && path[0].copy == 6 && path[2].copy == 8 &&
             path[0].addr == 128 * 2 + 32 + 5,
         "PATH of ring 10 in the three slices of block row 2");
  expect(entry_places(kTableWeight, 1, 77).size() == 18 &&
             entry_places(kTableWeight, 1, 77)[17].addr == 4096 + 77,
         "WEIGHT in every slice at 4096 bank + E");
  expect(entry_places(kTableTauIso, 1, 181)[1].addr == 384 + 181, "TAU_ISO in both jet lanes");
  bool back = true;
  for (int table = 0; table < kLutTables; ++table)
    for (int bank = 0; bank < 2; ++bank)
      for (int entry : {0, 5, 127, 200, 383}) {
        for (const WordPlace& place : entry_places(table, bank, entry)) {
          int b = -1, e = -1;
          place_entry(place, b, e);
          back = back && b == bank && e == entry;
        }
      }
  expect(back, "word addresses map back to their bank and entry");
  expect(upset_loc_value({kTableThrEarly, 1, 390}) == (1u << 31 | 5u << 19 | 1u << 13 | 390),
         "UPSET_LOC fields");
}

// A reader that finds chosen words uncorrectable and every other word clean with the bank's
// field
struct BadWords : TableReader {
  const Bank* bank = nullptr;
  std::vector<WordPlace> bad;
  WordRead read(const WordPlace& place) const override {
    for (const WordPlace& b : bad)
      if (b.table == place.table && b.copy == place.copy && b.addr == place.addr)
        return {0x5A5A & ((1u << table_shape(place.table).field) - 1),
                WordState::kUncorrectable};
    int index = 0, entry = 0;
    place_entry(place, index, entry);
    const std::vector<uint32_t>* fields[] = {&bank->offset,      &bank->walk,      &bank->path,
                                             &bank->weight,      &bank->thr_delayed,
                                             &bank->thr_early,   &bank->tau_iso};
    return {(*fields[place.table])[entry], WordState::kClean};
  }
};

static void check_upset_results() {
  Bank bank;
  bank.seed_thr = 10;
  bank.t_max = 4095;
  bank.et_edge.fill(0x1FFFF);
  for (uint32_t& w : bank.weight) w = 4;
  for (uint32_t& t : bank.thr_delayed) t = 4000;
  for (uint32_t& t : bank.thr_early) t = uint32_t(-4000) & 0x3FFFF;
  std::array<bool, kLanes> masked{};
  std::array<Frame, kLanes> frames{};
  // One jet at (9, 9), lane 14 tower 5, with two cells at time 100 and 102
  set_tower(frames, 9, 9, 200);
  add_cell(frames, 9, 9, 400, 100);
  add_cell(frames, 9, 9, 400, 102);
  BadWords reader;
  reader.bank = &bank;
  auto run = [&](std::vector<WordPlace> bad) {
    reader.bad = std::move(bad);
    return run_physics(bank, masked, frames, 0, 0, nullptr, TableView{&reader, 0, 0});
  };
  const int slice = 7, channel = 128 * 14 + 8 * 5;

  Physics p = run({});
  expect(p.jets.size() == 1 && p.jets[0].timed && p.jets[0].prompt && !p.upset && p.bad.empty(),
         "clean words: a timed prompt jet");
  uint32_t hist_clean = 0;
  for (const auto& row : p.hist)
    for (uint32_t v : row) hist_clean += v;

  // OFFSET of the first cell's channel: treated as saturated, E kept, no time, no histogram
  p = run({{kTableOffset, slice, channel % 256}});
  expect(p.upset && p.bad.size() == 2 && p.bad[0].place.table == kTableOffset,
         "an uncorrectable OFFSET is used once by each of its two cells");
  expect(p.jets.size() == 1 && !p.jets[0].timed && p.jets[0].m.e == 800 && p.jets[0].m.s0 == 0,
         "both cells treated as saturated: E counts, w = 0");
  uint32_t counted = 0;
  for (const auto& row : p.hist)
    for (uint32_t v : row) counted += v;
  expect(counted == 0 && hist_clean == 2, "cells on a bad OFFSET leave the histograms");
  bool weight_read = false;
  for (const UsedWord& u : p.bad) weight_read = weight_read || u.place.table == kTableWeight;
  expect(!weight_read && p.times.size() == 2 && !p.times[0].counted,
         "a cell treated as saturated reads no WEIGHT and counts for no servo");

  // WALK and PATH the same way
  p = run({{kTableWalk, slice, 400 >> 2}});
  expect(p.bad.size() == 2 && !p.jets[0].timed, "an uncorrectable WALK saturates its cells");
  p = run({{kTablePath, slice, 128 * (9 % 4) + 16 * 0 + 0}});
  expect(p.bad.size() == 2 && !p.jets[0].timed, "an uncorrectable PATH saturates its cells");
  p = run({{kTablePath, slice, 512 + 128 * (9 % 4)}});
  expect(p.bad.empty() && p.jets[0].timed, "PATH of the other bank is not read");

  // WEIGHT: w = 0 and untimed, but the histograms take the cells
  p = run({{kTableWeight, slice, 400}});
  counted = 0;
  for (const auto& row : p.hist)
    for (uint32_t v : row) counted += v;
  expect(p.bad.size() == 2 && !p.jets[0].timed && counted == 2 && p.times[0].counted,
         "an uncorrectable WEIGHT: w = 0, histogrammed");
  bank.e_min = 401;
  p = run({{kTableWeight, slice, 400}});
  expect(p.bad.empty(), "a cell below E_MIN reads no WEIGHT");
  bank.e_min = 0;
  bank.t_max = 50;
  p = run({{kTableWeight, slice, 400}});
  expect(p.bad.empty(), "a cell beyond T_MAX reads no WEIGHT");
  bank.t_max = 4095;

  // Thresholds: the jet untimed with its time kept, once per table
  const Jet clean = run({}).jets[0];
  const int thr = 16 * 9;  // ring 9, ET bin 0
  p = run({{kTableThrDelayed, 0, thr}});
  expect(p.bad.size() == 1 && !p.jets[0].timed && !p.jets[0].prompt && p.prompt == 0 &&
             p.jets[0].time == clean.time && p.jets[0].spread == clean.spread,
         "an uncorrectable THR_DELAYED: untimed, no class, time kept");
  p = run({{kTableThrEarly, 0, thr}, {kTableThrDelayed, 0, thr}});
  expect(p.bad.size() == 2 && !p.jets[0].timed, "both thresholds bad: counted once each");
  p = run({{kTableThrEarly, 1, thr}});
  expect(p.bad.empty() && p.jets[0].timed, "rank 0 reads jet lane 0");
  for (uint32_t& w : bank.weight) w = 0;
  p = run({{kTableThrDelayed, 0, thr}});
  expect(p.bad.empty(), "an untimed jet reads no threshold");
  for (uint32_t& w : bank.weight) w = 4;

  // TAU_ISO: tau 0, and not read below TAU_ET_MIN
  bank.tau_et_min = 100;
  for (uint32_t& t : bank.tau_iso) t = 1000;
  p = run({});
  expect(p.jets[0].tau, "a narrow jet above TAU_ET_MIN is tau");
  p = run({{kTableTauIso, 0, thr}});
  expect(p.bad.size() == 1 && !p.jets[0].tau && p.jets[0].narrow && p.jets[0].timed,
         "an uncorrectable TAU_ISO: tau 0, the rest kept");
  bank.tau_et_min = 32767;
  p = run({{kTableTauIso, 0, thr}});
  expect(p.bad.empty() && !p.upset, "TAU_ISO is not read at the reset TAU_ET_MIN");
  bank.tau_et_min = 100;
  bank.narrow_frac = 256;
  bank.tau_core = 0;
  set_tower(frames, 9, 10, 50);
  p = run({{kTableTauIso, 0, thr}});
  expect(p.bad.empty() && !p.jets[0].narrow, "a jet that is not narrow reads no TAU_ISO");
}

// Upset reports through the model's ports: an APB read of a bad word, the counts and the
// location
static void check_upset_apb() {
  Model m = apb_model();
  const uint32_t entry = 16 * 3 + 2, a = addr::kThrEarly + 4 * entry;
  ApbResult r = apb_access(m, true, a, 0x1234);
  expect(!r.slverr && apb_access(m, false, a, 0).rdata == 0x1234, "THR_EARLY written and read");
  // Not synchronized: the read decodes the shadow bank, bank 1
  const WordPlace place{kTableThrEarly, apb_read_copy(kTableThrEarly, int(entry)), 384 + int(entry)};
  expect(m.stored_word(place) == secded_encode(0x1234, 18), "stored as its code word");

  m.flip_word(place, 1u << 4);
  r = apb_access(m, false, a, 0);
  expect(!r.slverr && r.rdata == 0x1234, "a corrected word reads right");
  r = apb_access(m, false, addr::kUpsetCorr, 0);
  expect(r.rdata == 0, "no count while UPSET_EN is clear");

  apb_access(m, true, addr::kUpsetCtrl, 1);
  r = apb_access(m, false, a, 0);
  for (int i = 0; i < 40; ++i) m.step(PortsIn{true}, ApbOut{});
  expect(m.upset_corr(m.cycle()).min == 1 && m.upset_corr(m.cycle()).max == 1,
         "an APB read of a corrected word counts in UPSET_CORR");

  m.flip_word(place, 1u << 9);
  r = apb_access(m, false, a, 0);
  expect(r.slverr && r.rdata == 0, "an uncorrectable word reads 0 with PSLVERR");
  r = apb_access(m, false, addr::kErr, 0);
  expect((r.rdata >> 4 & 1) && (r.rdata >> 7 & 1), "ERR.4 and ERR.7 set");
  for (int i = 0; i < 40; ++i) m.step(PortsIn{true}, ApbOut{});
  expect(m.upset_uncorr(m.cycle()).min == 1, "UPSET_UNCORR counts the read");
  const std::vector<uint32_t> loc = m.upset_loc(m.cycle());
  expect(loc.size() == 1 && loc[0] == upset_loc_value(place), "UPSET_LOC names the word");
  apb_access(m, true, addr::kUpsetLoc, 0);
  apb_access(m, true, addr::kUpsetUncorr, 0);
  expect(m.upset_loc(m.cycle()) == std::vector<uint32_t>{0} &&
             m.upset_uncorr(m.cycle()).max == 0,
         "a write clears UPSET_LOC and UPSET_UNCORR");

  // A write repairs the word
  apb_access(m, true, a, 0x4321);
  r = apb_access(m, false, a, 0);
  expect(!r.slverr && r.rdata == 0x4321, "a LUT write repairs the word");

  // MEM_INIT: refused while running, then every table reads 0
  r = apb_access(m, true, addr::kCtrl, 4);
  expect(!r.slverr && m.mem_init_running(), "MEM_INIT accepted while not synchronized");
  r = apb_access(m, true, addr::kCtrl, 4);
  expect(r.slverr, "MEM_INIT refused while one runs");
  r = apb_access(m, false, a, 0);
  expect(r.slverr, "a LUT access during MEM_INIT ends with PSLVERR");
  r = apb_access(m, false, addr::kStatus, 0);
  expect(r.rdata >> 9 & 1, "STATUS.INIT while MEM_INIT runs");
  while (m.mem_init_running()) m.step(PortsIn{true}, ApbOut{});
  r = apb_access(m, false, a, 0);
  expect(!r.slverr && r.rdata == 0 && m.stored_word(place) == 0, "every table reads 0 after it");
  expect(m.errors.empty(), "no model complaint in the upset APB run");
  for (const std::string& e : m.errors) std::printf("  %s\n", e.c_str());
}

// The scrubber's walk from the UPSET_EN write: word a read within 11 (a + R + 1) + 16 cycles,
// repaired 11 later
static void check_upset_scrub() {
  Model m = apb_model();
  const WordPlace walk{kTableWalk, 3, 10}, walk2{kTableWalk, 5, 10}, weight{kTableWeight, 0, 30};
  const WordPlace bad{kTableOffset, 2, 40};
  m.flip_word(walk, 1u << 2);
  m.flip_word(walk2, 1u << 18);
  m.flip_word(weight, 1u << 21);
  m.flip_word(bad, 3);
  apb_access(m, true, addr::kUpsetCtrl, 1);
  const int64_t start = m.cycle();
  expect(m.scrub_start(1) == start, "the walk starts at the UPSET_EN write");
  // WALK word 10 in its step 11, written back in step 12
  while (m.cycle() < start + 11 * 11 + 16 + 11) m.step(PortsIn{true}, ApbOut{});
  const CountRange early = m.upset_corr(m.cycle());
  expect(m.stored_word(walk) == 0 && m.stored_word(walk2) == 0,
         "both copies of WALK word 10 rewritten in the bound");
  expect(early.min == 0 && early.max == 2, "their two write-backs may have counted");
  while (m.cycle() < start + 11 * 12 + 16 + 40) m.step(PortsIn{true}, ApbOut{});
  expect(m.upset_corr(m.cycle()).exact() && m.upset_corr(m.cycle()).min == 2,
         "one count for each copy's write-back");
  expect(m.stored_word(weight) != 0, "WEIGHT word 30 not reached yet");
  while (m.cycle() < start + 11 * 32 + 16 + 40) m.step(PortsIn{true}, ApbOut{});
  expect(m.stored_word(weight) == 0 && m.upset_corr(m.cycle()).min == 3,
         "WEIGHT word 30 rewritten by step 32");
  // The uncorrectable OFFSET word is found, not counted, and stays
  while (m.cycle() < start + 11 * 41 + 16 + 40) m.step(PortsIn{true}, ApbOut{});
  expect(m.upset_uncorr(m.cycle()).max == 0 && m.stored_word(bad) == 3,
         "a scrubber read of a bad word is not counted and writes nothing");
  expect(m.upset_loc(m.cycle()) == std::vector<uint32_t>{upset_loc_value(bad)} &&
             (m.err() >> 7 & 1),
         "the scrubber locates the bad word and sets ERR.7");
  expect(!m.scrub_unsure(0) && !m.scrub_unsure(1) && !m.scrub_unsure(3), "no unsure step");
  expect(m.errors.empty(), "no model complaint in the scrub run");
}

int main() {
  check_receiver();
  check_exchange();
  check_crc();
  check_timing();
  check_physics();
  check_event_time();
  check_vertex_ports();
  check_previous_energy();
  check_veto();
  check_veto_ports();
  check_full_window_ports();
  check_leakage();
  check_apb();
  check_spy_start();
  check_spy_meet();
  check_spy_hold();
  check_spy_refusals();
  check_err_meet();
  check_release_pending();
  check_spy_record_waiting();
  check_shape();
  check_shape_example();
  check_shape_objects();
  check_shape_apb();
  check_shape_ports();
  check_servo_decide();
  check_servo_schedule();
  check_servo_ports();
  check_servo_freeze();
  check_code();
  check_upset_results();
  check_upset_apb();
  check_upset_scrub();
  std::printf("model_selftest: %d checks, %d failed\n", checks, failures);
  std::printf("model_selftest: %d passed, %d failed\n", failures ? 0 : 1, failures ? 1 : 0);
  return failures ? 1 : 0;
}
