// Top-level tests of the halo exchange

#include "tests_common.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

namespace tsk {

using namespace addr;

namespace {

uint64_t lane_mask_of(const std::array<Frame, kOutLanes>& seen) {
  return seen[1][10] | uint64_t(seen[2][10] & 0xF) << 32;
}

uint32_t kinds_of_frame(const std::array<Frame, kOutLanes>& seen) {
  return seen[2][10] >> 4 & 0x3F;
}

uint64_t lane_bits(std::initializer_list<int> lanes) {
  uint64_t bits = 0;
  for (int lane : lanes) bits |= uint64_t(1) << lane;
  return bits;
}

void resync_with(Env& env, uint32_t strap) {
  write_at(env, kCtrl, 2, 10);
  finish_resync(env, strap);
}

}  // namespace

void test_halo_source(Env& env) {
  const uint32_t straps[] = {0x01, 0x02, 0x04, 0x08, 0x10, 0x20, 0x40,
                             0x80, 0xFF, 0x0F, 0x0C, 0x05, 0x3A, 0x00};
  uint32_t strap_now = 0;
  int64_t since = INT64_MAX;
  uint64_t clean = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (expect.launch < since) return;
    ++clean;
    const uint64_t mask = lane_mask_of(seen);
    const uint32_t kinds = kinds_of_frame(seen);
    env.check(mask == 0 && kinds == 0 && !(seen[0][0] >> 23 & 1),
              "strap " + hex_of(strap_now) + " crossing " + std::to_string(expect.crossing) +
                  ": mask " + hex_of(mask) + " kinds " + hex_of(kinds) + ", expected none");
  };

  bool first = true;
  for (const uint32_t strap : straps) {
    const uint64_t before = clean;
    strap_now = strap;
    if (first) {
      env.halo_src = strap;
      bring_up(env, 64, standard_bank(env));
      first = false;
    } else {
      resync_with(env, strap);
    }
    since = env.cycle;
    env.run(11 * 40 + OUT_LATENCY);
    const uint32_t status = env.apb_read(kStatus);
    env.check((status & 1) && (status >> 16 & 0xFF) == strap,
              "STATUS " + hex_of(status) + " shows the strap " + hex_of(strap));

    int streams = 0;
    for (int lane = 0; lane < kLanes; ++lane) streams += halo_source(lane, strap) >= 0;
    std::string corners;
    for (int lane : {0, 5, 30, 35}) {
      const int stream = halo_source(lane, strap);
      corners += " " + std::to_string(lane) + ":" +
                 (stream < 0 ? std::string("link") : "stream " + std::to_string(stream));
    }
    std::printf("halo_source: strap 0x%02x, %d lanes from in-streams, corners%s, %llu clean "
                "crossings\n",
                strap, streams, corners.c_str(), static_cast<unsigned long long>(clean - before));
    env.check(clean - before >= 40, "crossings checked under strap " + hex_of(strap));
  }
}

void test_halo_forward(Env& env) {
  bool inject = false;
  Rng noise(env.rng.bits());
  const uint64_t all_lanes = (uint64_t(1) << kLanes) - 1;
  env.edit_inputs = [&](PortsIn& in) {
    if (!inject) return;
    in.lane_valid = (uint64_t(noise.bits()) << 32 | noise.bits()) & all_lanes;
    in.lane_sof = (uint64_t(noise.bits()) << 32 | noise.bits()) & all_lanes;
    for (uint32_t& word : in.lane_data) word = noise.bits();
    in.halo_src = noise.bits() & 0xFF;
  };
  auto reset_with_words = [&](int low) {
    inject = true;
    env.set_reset(true);
    env.run(low);
    env.set_reset(false);
    env.run(30);
    inject = false;
  };
  Bank bank = standard_bank(env);
  // No header in the last cycles of a crossing, where the writes of PLAY and RESYNC land
  for (int lane = 0; lane < kLanes; ++lane) env.skew[lane] = env.rng.uniform(1, 7);

  // Reset, release and the unsynchronized block, with random words on every lane
  env.halo_src = 0xFF;
  reset_with_words(6);
  env.apb_write(kOrbitLen, 40);
  env.load_bank(bank);
  env.traffic(true);
  env.bc0_at(env.cycle + 4);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
  env.run(11 * 30);

  // Capture and playback under traffic
  env.apb_write(kSpyCtrl, 1);
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 11 * 200, "capture done");
  env.apb_write(kSpyCtrl, 2);
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 11 * 200, "playback done");
  write_at(env, kSpyCtrl, 0, 10);
  env.run(11 * 10);

  // Resync, with random words while the block waits
  write_at(env, kCtrl, 2, 10);
  env.run(40);
  inject = true;
  env.run(150);
  inject = false;
  finish_resync(env, 0x00);
  env.run(11 * 30);

  // Reset in mid-traffic at a random phase
  env.run(env.rng.uniform(0, 10));
  reset_with_words(3);
  env.apb_write(kOrbitLen, 40);
  env.load_bank(bank, true, false);
  env.halo_src = 0x3C;
  env.bc0_at(env.cycle + 4);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
  env.run(11 * 30);

  const char* names[] = {"reset", "release", "first", "unsynchronized", "synchronized",
                         "resync wait", "capture", "playback"};
  for (int state = 0; state < kXchgStates; ++state) {
    std::printf("halo_forward: %s: %llu cycles checked\n", names[state],
                static_cast<unsigned long long>(env.xchg_checked[state]));
    env.check(env.xchg_checked[state] > 0,
              std::string("out-streams checked with lane words offered: ") + names[state]);
  }
  std::printf("halo_forward: %llu valid out-stream words compared\n",
              static_cast<unsigned long long>(env.xchg_words));
}

void test_halo_skew(Env& env) {
  const int skews[] = {0, 8, 9, 10};
  const int links[4][2] = {{7, 8}, {9, 10}, {14, 15}, {21, 22}};
  const int exchanged[4][2] = {{1, 6}, {2, 11}, {3, 30}, {31, 35}};
  for (int lane = 0; lane < kLanes; ++lane) env.skew[lane] = env.rng.uniform(1, 7);
  uint64_t late = 0;
  for (int i = 0; i < 4; ++i)
    for (int j = 0; j < 2; ++j) {
      env.skew[links[i][j]] = env.skew[exchanged[i][j]] = skews[i];
      if (skews[i] > 8) late |= lane_bits({links[i][j], exchanged[i][j]});
    }
  env.halo_src = 0xFF;
  uint64_t frames = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    ++frames;
    const uint64_t mask = lane_mask_of(seen);
    const uint32_t kinds = kinds_of_frame(seen);
    // Late headers are charged to the next crossing, so the first one misses them
    const uint32_t want = expect.seq == 0 ? 1u << 5 : (1u << 3) | (1u << 4);
    env.check(mask == late, "crossing " + std::to_string(expect.crossing) + " mask " +
                                hex_of(mask) + ", expected skew 9 and 10 lanes " + hex_of(late));
    env.check(kinds == want, "crossing " + std::to_string(expect.crossing) + " kinds " +
                                 hex_of(kinds) + ", expected " + hex_of(want));
  };
  bring_up(env, 100, standard_bank(env));
  env.run(11 * 150);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  env.check(frames >= 140, "frames seen");
}

void test_halo_lane_errors(Env& env) {
  constexpr int kCrc = 2, kCount = 35, kGarbage = 18, kLow = 33;
  const int garbage_stream = halo_source(kGarbage, 0xFF), low_stream = halo_source(kLow, 0xFF);
  env.skew[kGarbage] = env.skew[kLow] = 4;
  env.halo_src = 0xFF;
  env.edit_frame = [&](LaneFrame& f) {
    if (f.lane == kCrc && f.crossing == 10) f.words[0] ^= 1u << 24;
    if (f.lane == kCount && f.crossing == 40) f.words = seal_frame([&] {
      Frame w = f.words;
      w[0] |= 6u << 12;
      return w;
    }());
  };
  env.on_launch = [&](int64_t, uint32_t crossing) {
    if (crossing == 70) env.streams.stuck[garbage_stream] = Stuck::kGarbage;
    if (crossing == 80) env.streams.stuck[garbage_stream] = Stuck::kNone;
    if (crossing == 100) env.streams.stuck[low_stream] = Stuck::kLow;
    if (crossing == 110) env.streams.stuck[low_stream] = Stuck::kNone;
  };

  // A bad crossing masks its lane for that crossing and RECOVER_COUNT clean ones after it
  uint64_t frames = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    ++frames;
    const uint32_t n = expect.crossing;
    uint64_t want = 0;
    if (n >= 10 && n <= 26) want |= lane_bits({kCrc});
    if (n >= 40 && n <= 56) want |= lane_bits({kCount});
    if (n >= 69 && n <= 95) want |= lane_bits({kGarbage});
    if (n >= 99 && n <= 125) want |= lane_bits({kLow});
    const uint64_t mask = lane_mask_of(seen);
    const uint32_t kinds = kinds_of_frame(seen);
    const std::string where = "crossing " + std::to_string(n) + ": ";
    env.check(mask == want, where + "mask " + hex_of(mask) + ", expected " + hex_of(want));
    env.check((seen[0][0] >> 23 & 1) == (want != 0), where + "error flag");
    const bool bad = n == 10 || n == 40 || (n >= 69 && n <= 79) || (n >= 99 && n <= 109);
    if (!bad) env.check(kinds == 0, where + "kinds " + hex_of(kinds) + " on a clean crossing");
    if (n == 10) env.check(kinds == 1u << 0, where + "CRC error only, kinds " + hex_of(kinds));
    if (n == 40) env.check(kinds == 1u << 1, where + "count error only, kinds " + hex_of(kinds));
    if ((n >= 70 && n <= 79) || (n >= 100 && n <= 109))
      env.check(kinds == 1u << 5, where + "missing frame only, kinds " + hex_of(kinds));
  };

  bring_up(env, 300, standard_bank(env));
  env.wait_launch(75);
  env.check(env.apb_read(kSticky0) == lane_bits({kGarbage}), "garbage stream lane sticky alone");
  env.wait_launch(105);
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == lane_bits({kLow}) >> 32,
            "silent stream lane sticky alone");
  env.wait_launch(150);
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0, "every lane recovered");
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  env.check(frames >= 150, "frames seen");
}

void test_halo_neighbour_reset(Env& env) {
  const uint32_t phi_high = 0x3Fu << 6;
  const uint64_t lanes = lane_bits({5, 11, 17, 23, 29, 35});
  for (int lane = 0; lane < kLanes; ++lane)
    if (lanes >> lane & 1) env.skew[lane] = 3;
  env.halo_src = 0x0F;
  int64_t cut_at = INT64_MAX, resume_at = INT64_MAX;
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    if (crossing == 30) cut_at = launch + 3 + 2 + 5;
    if (crossing == 60) resume_at = launch + 3 + 2 + 4;
  };
  // The φ+ neighbour goes into reset in the middle of frame 30 and is back in frame 60
  uint64_t silent = 0;
  env.edit_inputs = [&](PortsIn& in) {
    if (env.cycle < cut_at || env.cycle >= resume_at) return;
    in.xchg_valid &= ~phi_high;
    in.xchg_sof &= ~phi_high;
    ++silent;
  };
  uint64_t frames = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    ++frames;
    const uint32_t n = expect.crossing;
    const uint64_t want = n >= 30 && n <= 76 ? lanes : 0;
    const uint32_t kinds = kinds_of_frame(seen);
    const uint32_t want_kinds = n >= 30 && n <= 60 ? 1u << 5 : 0;
    const std::string where = "crossing " + std::to_string(n) + ": ";
    env.check(lane_mask_of(seen) == want,
              where + "mask " + hex_of(lane_mask_of(seen)) + ", expected " + hex_of(want));
    env.check(kinds == want_kinds, where + "kinds " + hex_of(kinds) + ", expected " +
                                       hex_of(want_kinds));
  };
  bring_up(env, 200, standard_bank(env));
  env.wait_launch(100);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  std::printf("halo_neighbour_reset: in-streams 6 to 11 silent for %llu cycles\n",
              static_cast<unsigned long long>(silent));
  env.check(silent > 300, "neighbour silent across crossings 30 to 60");
  env.check(frames >= 100, "frames seen");
}

void test_halo_strap_change(Env& env) {
  auto strap_of = [](uint32_t status) { return status >> 16 & 0xFF; };

  // The resync completes at launch + 5. The last crossing still takes the headers of lanes at
  // skew 6 to 8, which arrive after it, so every frame stays clean
  uint64_t late = 0;
  for (int lane = 0; lane < kLanes; ++lane)
    if (env.skew[lane] > 5) late |= uint64_t(1) << lane;
  int64_t last = INT64_MAX;
  uint64_t frames = 0;
  int last_seen = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    ++frames;
    const uint64_t mask = lane_mask_of(seen);
    const uint32_t kinds = kinds_of_frame(seen);
    const std::string where = "crossing " + std::to_string(expect.crossing) + " launched at " +
                              std::to_string(expect.launch) + ": mask " + hex_of(mask) +
                              " kinds " + hex_of(kinds);
    if (expect.launch == last) ++last_seen;
    env.check(mask == 0 && kinds == 0,
              where + ", expected clean, with the headers after the resync on lanes " +
                  hex_of(late) + " taken by the last crossing");
  };

  // The pins change on both sides of the synchronizing bc0, and STATUS.HALO_SRC moves with SYNC
  auto sync_with = [&](uint32_t before, uint32_t at, uint32_t after, uint32_t old) {
    env.halo_src = before;
    const int64_t bc0 = env.cycle + 12;
    env.bc0_at(bc0);
    std::vector<std::shared_ptr<ApbTxn>> reads;
    for (int i = 0; i < 12; ++i) reads.push_back(env.apb_post(false, kStatus, 0, 0xF, 0));
    while (env.cycle < bc0 - 1) env.step();
    env.halo_src = at;
    env.step();
    env.halo_src = after;
    env.check(env.model.synced(), "synchronized at the bc0 of cycle " + std::to_string(bc0));
    env.apb_wait();
    int unsynced = 0, synced = 0;
    for (auto& read : reads) {
      const bool sync = read->rdata & 1;
      ++(sync ? synced : unsynced);
      env.check(strap_of(read->rdata) == (sync ? at : old),
                "STATUS read at " + std::to_string(read->end) + " is " + hex_of(read->rdata));
    }
    env.check(unsynced > 0 && synced > 0, "STATUS read on both sides of the synchronization");
  };

  env.halo_src = 0x5A;
  env.reset();
  env.run(2);
  env.check(env.apb_read(kStatus) == 0, "HALO_SRC 0 from reset with the pins at 0x5a");
  env.apb_write(kOrbitLen, 64);
  env.load_bank(standard_bank(env));
  env.traffic(true);
  sync_with(0x33, 0x0F, 0xF0, 0);
  env.run(11 * 40);
  env.check(strap_of(env.apb_read(kStatus)) == 0x0F, "strap 0x0f kept with the pins at 0xf0");

  last = write_at(env, kCtrl, 2, 5);
  env.run(20);
  const uint32_t waiting = env.apb_read(kStatus);
  env.check((waiting & 9) == 8 && strap_of(waiting) == 0x0F,
            "strap kept while waiting after a resync, STATUS " + hex_of(waiting));
  const int64_t ready = std::max(env.model.drain_cycle(), env.model.last_x0_launch() + 352);
  env.run(ready - env.cycle - 10);
  sync_with(0x0F, 0xF0, 0x00, 0x0F);
  env.run(11 * 40);
  env.check(strap_of(env.apb_read(kStatus)) == 0xF0, "strap 0xf0 after the resync");
  env.check(late != 0, "lanes at skew 6 to 8");
  env.check(last_seen == 1, "frame of the last crossing before the resync seen");
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0, "no lane sticky");

  env.halo_src = 0xA5;
  env.run(11 * 5);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  env.reset();
  env.run(2);
  env.check(env.apb_read(kStatus) == 0, "reset returns the strap to 0");
  env.check(frames >= 70, "frames seen under both straps");
}

void test_halo_playback(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  constexpr int64_t kOrbitCycles = 11 * kOrbitLen;
  constexpr int kProbe = 30;
  for (int lane = 0; lane < kLanes; ++lane)
    env.skew[lane] = halo_source(lane, 0xFF) >= 0 ? 8 : env.rng.uniform(2, 8);
  env.skew[7] = env.skew[20] = 0;
  env.skew[9] = 1;
  env.lanes.quiet_idle = env.streams.quiet_idle = true;
  env.halo_src = 0xFF;
  env.edit_vertex = [&](int64_t launch, uint32_t, int64_t& cycle, uint32_t&, uint32_t&) {
    cycle = launch + env.rng.uniform(0, 7);
    return env.rng.chance(0.8);
  };

  enum class Stage { kLive, kCapture, kPlay };
  Stage stage = Stage::kLive;
  int64_t capture_start = -1, play_start = -1;
  Frame probe{};
  uint64_t spoiled = 0;
  std::map<int64_t, std::array<Frame, kOutLanes>> seen_frames;
  env.edit_frame = [&](LaneFrame& f) {
    if (stage == Stage::kCapture && f.crossing == 0) {
      capture_start = f.launch;
      if (f.lane == kProbe) probe = f.words;
    }
    if (stage == Stage::kPlay && f.crossing == 0) play_start = f.launch;
    // Live in-streams of the playback orbit carry CRC errors that the playback must hide
    if (play_start >= 0 && f.launch < play_start + kOrbitCycles && f.stream >= 0) {
      f.words[0] ^= 1u << 24;
      ++spoiled;
    }
  };
  env.on_launch = [&](int64_t, uint32_t crossing) {
    if (crossing == 0) stage = Stage::kLive;
  };
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    seen_frames[expect.launch] = seen;
  };

  bring_up(env, kOrbitLen, standard_bank(env));
  env.run(kOrbitCycles * 2);

  // Capture
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 1);
  stage = Stage::kCapture;
  env.run_until([&] { return capture_start >= 0; }, 2 * kOrbitCycles, "capture start");
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles, "capture done");

  // The probe lane's in-stream header came at T_0 + 10 and is recorded as word 8
  const uint32_t base = kSpyData + 8 * (512 * kProbe);
  const uint32_t flags7 = env.apb_read(base + 8 * 7 + 4, 0);
  const uint32_t flags8 = env.apb_read(base + 8 * 8 + 4, 0);
  const uint32_t word8 = env.apb_read(base + 8 * 8, 0), word9 = env.apb_read(base + 8 * 9, 0);
  env.check(flags7 == 1 && flags8 == 3 && word8 == probe[0] && word9 == probe[1],
            "lane 30 header recorded at word 8 after the last word of the frame before: flags " +
                hex_of(flags7) + " " + hex_of(flags8) + " words " + hex_of(word8) + " " +
                hex_of(word9) + ", expected header " + hex_of(probe[0]));
  env.run_until([&] { return env.cycle > capture_start + kOrbitCycles + OUT_LATENCY + 20; },
                2 * kOrbitCycles + OUT_LATENCY, "capture orbit frames");

  // Playback over live in-streams with errors
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 2);
  stage = Stage::kPlay;
  env.run_until([&] { return play_start >= 0; }, 2 * kOrbitCycles, "playback start");
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles, "playback done");
  env.run_until([&] { return env.cycle > play_start + kOrbitCycles + OUT_LATENCY + 20; },
                2 * kOrbitCycles + OUT_LATENCY, "playback frames");

  int differ = 0, compared = 0;
  for (uint32_t n = 0; n < kOrbitLen; ++n) {
    auto live = seen_frames.find(capture_start + 11 * n);
    auto again = seen_frames.find(play_start + 11 * n);
    if (live == seen_frames.end() || again == seen_frames.end()) {
      env.check(false, "frames of crossing " + std::to_string(n) + " seen");
      continue;
    }
    env.check(lane_mask_of(live->second) == 0, "capture crossing " + std::to_string(n) + " clean");
    ++compared;
    for (int k = 0; k < kOutLanes; ++k)
      for (int i = 0; i < kWords; ++i) differ += live->second[k][i] != again->second[k][i];
  }
  std::printf("halo_playback: %d crossings compared, %d words differ, %llu live in-stream frames "
              "spoiled under the playback\n",
              compared, differ, static_cast<unsigned long long>(spoiled));
  env.check(compared == int(kOrbitLen) && differ == 0, "playback output equals the capture's");
  env.check(spoiled >= 20 * kOrbitLen, "live in-streams carried errors during the playback");

  // Back to live lanes with PLAY cleared at launch + 1. Lanes at skew 0 miss that crossing and
  // recover one crossing after the rest, and a header at skew 1 comes with the write and counts
  const int64_t live = write_at(env, kSpyCtrl, 0, 1);
  uint64_t early = 0;
  for (int lane = 0; lane < kLanes; ++lane)
    if (env.skew[lane] < 1) early |= uint64_t(1) << lane;
  env.run_until([&] { return env.cycle > live + 11 * 16 + OUT_LATENCY + 20; },
                11 * 16 + OUT_LATENCY + 40, "frames after the return to live lanes");
  if (auto found = seen_frames.find(live); found != seen_frames.end())
    env.check(kinds_of_frame(found->second) == 1u << 5,
              "first live crossing misses the frames that began before PLAY was cleared, kinds " +
                  hex_of(kinds_of_frame(found->second)));
  else
    env.check(false, "first live crossing seen");
  if (auto found = seen_frames.find(live + 11 * 16); found != seen_frames.end())
    env.check(lane_mask_of(found->second) == early,
              "lanes at skew 0 still masked 16 crossings later, mask " +
                  hex_of(lane_mask_of(found->second)) + ", expected " + hex_of(early));
  else
    env.check(false, "live crossing 16 seen");
  env.run(11 * 4);
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0, "live lanes recovered");
}

}  // namespace tsk
