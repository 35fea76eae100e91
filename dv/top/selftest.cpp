// Model pieces checked on their own, without the RTL
#include <cmath>
#include <cstdio>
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
  PortsIn in;
  in.rst_n = true;
  m.step(in, ApbOut{});
  m.step(in, ApbOut{});
  return m;
}

static void check_apb() {
  Model m = apb_model();
  ApbResult r = apb_access(m, true, addr::kIrqEn, 0x15);
  expect(r.waits == 0 && !r.slverr, "register write in its first access cycle");
  r = apb_access(m, false, addr::kIrqEn, 0);
  expect(r.waits == 1 && r.rdata == 0x15, "register read with one wait state");
  r = apb_access(m, false, 0x48, 0);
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

  // A SEED_THR read whose first access cycle is a swap cycle returns the bank that was the
  // shadow bank in that cycle, and the other bank's value is flagged
  for (const bool right : {true, false}) {
    Model swap = apb_model();
    apb_access(swap, true, addr::kOrbitLen, 32);
    PortsIn in;
    in.rst_n = true;
    in.bc0 = true;
    swap.step(in, ApbOut{});
    const int64_t t0 = swap.last_launch();
    apb_access(swap, true, addr::kSeedThr, 5);
    apb_access(swap, true, addr::kCtrl, 1);
    in.bc0 = false;
    while (swap.cycle() < t0 + 11 * 32 - 2) swap.step(in, ApbOut{});
    in.psel = true;
    in.paddr = addr::kSeedThr;
    swap.step(in, ApbOut{});
    in.penable = true;
    swap.step(in, swap.respond(in));
    ApbOut out = swap.respond(in);
    const bool swapped = swap.active_bank() == 1 && swap.last_x0_launch() == swap.cycle();
    expect(swapped && out.pready && out.prdata == 5, "SEED_THR read across the swap returns 5");
    if (!right) out.prdata = 0;
    swap.step(in, out);
    expect(swap.errors.empty() == right, std::string("SEED_THR read of ") + (right ? "5" : "0") +
                                             (right ? " accepted" : " flagged"));
    if (!right) continue;

    // A banked write after the swap completes in the first cycle with STATUS.HOLD low, which
    // is when the old bank's last frame has been sent
    const int64_t hold_end = t0 + 11 * 32 + 240;
    Model early = swap;
    const ApbResult held = apb_access(swap, true, addr::kSeedThr, 6);
    expect(held.waits > 0 && swap.cycle() == hold_end && swap.errors.empty(),
           "held SEED_THR write completes in cycle " + std::to_string(hold_end) + ", seen " +
               std::to_string(swap.cycle()));
    apb_access(early, true, addr::kSeedThr, 6, 0xF, held.waits - 1);
    expect(!early.errors.empty(), "model flags a held write that completes a cycle early");
  }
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
  ServoBench() { run_to(2); }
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
  expect(bench.read(addr::kVersion) == 0x00010005, "VERSION 0x00010005");
  expect(bench.access(true, addr::kServoOrbits, 0).slverr &&
             bench.access(true, addr::kServoOrbits, 17).slverr &&
             bench.access(true, addr::kServoWin, 0x1000).slverr &&
             bench.access(true, addr::kServoStep, 0x100).slverr &&
             !bench.access(true, addr::kServoOrbits, 0x30).slverr &&
             bench.read(addr::kServoOrbits) == 16,
         "SERVO_ORBITS of 0 or 17, SERVO_WIN of 0 and SERVO_STEP of 0 end with PSLVERR");
  bench.access(true, addr::kIrqEn, 0xFF);
  expect(bench.read(addr::kIrqEn) == 0x7F, "IRQ_EN has seven bits");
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
  check_servo_decide();
  check_servo_schedule();
  check_servo_ports();
  check_servo_freeze();
  std::printf("model_selftest: %d checks, %d failed\n", checks, failures);
  std::printf("model_selftest: %d passed, %d failed\n", failures ? 0 : 1, failures ? 1 : 0);
  return failures ? 1 : 0;
}
