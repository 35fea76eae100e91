// Top-level tests of the monitor, the snapshots, spy capture and playback

#include "tests_common.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <iterator>
#include <map>
#include <memory>
#include <string>
#include <vector>

namespace tsk {

using namespace addr;

void test_monitor(Env& env) {
  bring_up(env, 64, standard_bank(env));
  env.edit_frame = [&](LaneFrame& f) {
    if (f.lane == 2 && f.crossing % 7 == 3) f.words[0] ^= 0x01000000;
    if (f.lane == 20 && f.crossing % 13 == 5) f.send = false;
  };
  env.apb_read(kSnapCrossings, 1);
  env.apb_read(kHist + 4 * 10, 1);
  env.apb_write(kIrqEn, 0x3F);
  env.run(11 * 70);

  for (int round = 0; round < 2; ++round) {
    if (round == 0)
      env.apb_write(kMonCtrl, 1);
    else
      env.apb_write(kMonCtrl, 3);  // release and a new request in one write
    env.run_until([&] { return (env.apb_read(kStatus) >> 6 & 1) != 0; }, 11 * 200, "snapshot held");
    env.check(env.apb_read(kErr) & 4, "ERR.2 with the snapshot");
    for (uint32_t a = kSnapOrbit; a <= kSnapVetoed; a += 4) env.apb_read(a, 0);
    for (int lane = 0; lane < kLanes; ++lane)
      for (int kind = 0; kind < 6; ++kind) env.apb_read(kSnapLaneErr + 4 * (8 * lane + kind), 0);
    for (int i = 0; i < 64 * kRows; ++i) env.apb_read(kHist + 4 * i, 0);
    env.apb_read(kSnapLaneErr + 4 * 6, 1);
    env.apb_write(kErr, 4);
    env.run(11 * 64 * 2);
    env.apb_read(kSnapSkipped, 0);
    env.apb_read(kMonCtrl);
  }
  env.apb_write(kMonCtrl, 2);
  env.apb_read(kSnapOrbit, 1);
}

void test_spy(Env& env) {
  env.skew.fill(0);
  env.lanes.quiet_idle = true;
  env.edit_vertex = [&](int64_t launch, uint32_t, int64_t& cycle, uint32_t&, uint32_t&) {
    cycle = launch + env.rng.uniform(0, 7);
    return env.rng.chance(0.8);
  };
  bring_up(env, 40, standard_bank(env));
  env.edit_frame = [&](LaneFrame& f) {
    if (f.lane == 9 && f.crossing == 38) f.words[0] ^= 0x01000000;
  };
  env.run(11 * 30);
  env.apb_read(kSpyCtrl, 0);
  env.apb_write(kSpyCtrl, 1);
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 11 * 200, "capture done");
  env.run(40);
  env.check(env.apb_read(kErr) >> 5 & 1, "ERR.5 after the capture");
  env.apb_read(kSpySticky0, 0);
  env.apb_read(kSpySticky1, 0);
  const int words = 11 * SPY_DEPTH + 8;
  for (int n = 0; n < SPY_DEPTH; ++n) env.apb_read(kSpyVtx + 4 * n, 0);
  for (int lane : {0, 9, 35})
    for (int i = 0; i < words; ++i) {
      env.apb_post(false, kSpyData + 8 * (512 * lane + i), 0, 0xF, 0);
      env.apb_post(false, kSpyData + 8 * (512 * lane + i) + 4, 0, 0xF, 0);
    }
  for (int n = 0; n < 300; ++n) {
    const int lane = env.rng.uniform(0, kLanes - 1), i = env.rng.uniform(0, words - 1);
    env.apb_post(false, kSpyData + 8 * (512 * lane + i) + 4 * env.rng.uniform(0, 1));
  }
  env.apb_wait();

  // Edit one recorded frame so that the playback differs from the capture
  Frame f;
  const int lane = 14, start = 11 * 3;
  for (int i = 0; i < kWords; ++i) f[i] = env.model.spy_data[512 * lane + start + i];
  f[1] ^= 0x3FF;
  f = seal_frame(f);
  env.apb_write(kSpyData + 8 * (512 * lane + start), f[0]);
  env.apb_write(kSpyData + 8 * (512 * lane + start + 1), f[1]);
  env.apb_write(kSpyVtx + 4 * 5, 0x1000 | 0x7D0);

  env.apb_write(kSpyCtrl, 2);
  std::printf("PLAY written at cycle %lld\n", static_cast<long long>(env.cycle));
  env.run_until([&] { return env.model.spy_running(); }, 11 * 100, "playback start");
  std::printf("playback from cycle %lld\n", static_cast<long long>(env.cycle));
  env.run(50);
  env.apb_read(kSpyData, 1);
  env.check(env.apb_read(kStatus) >> 8 & 1, "STATUS.8 while playing");
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 11 * 200, "playback done");
  env.run(11 * 10);
  env.apb_write(kSpyCtrl, 0);
  env.run(11 * 60);
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0, "live lanes recovered");
}

// Snapshot requests placed around the first-of-orbit launch, where the cell, lane error and
// flag streams cross the orbit boundary at different cycles
void test_snapshot_boundary(Env& env, const std::vector<int>& offsets) {
  constexpr uint32_t kOrbitLen = 32;
  constexpr int64_t kOrbitCycles = 11 * kOrbitLen;
  int64_t orbit = -1;
  int64_t last_x0 = -1;
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    if (crossing != 0) return;
    ++orbit;
    last_x0 = launch;
  };

  // Lane errors whose counts change from orbit to orbit
  env.edit_frame = [&](LaneFrame& f) {
    const int64_t frame_orbit = orbit + (f.crossing == 0 ? 1 : 0);
    if (f.lane == 2 && (f.crossing == 0 || f.crossing == kOrbitLen - 1)) f.words[0] ^= 1u << 24;
    if (f.lane == 20 && f.crossing >= 1 && f.crossing <= uint32_t(frame_orbit % 4)) f.send = false;
    if (f.lane == 33 && f.crossing == kOrbitLen - 2 && frame_orbit % 2) f.words[0] ^= 1u << 25;
  };
  bring_up(env, kOrbitLen, standard_bank(env));
  env.run(kOrbitCycles * 2);

  // Completion cycle of the SNAP_REQ write relative to the crossing-0 launch
  for (const int offset : offsets) {
    env.apb_wait();
    int64_t boundary = last_x0;
    while (boundary + offset - 2 <= env.cycle) boundary += kOrbitCycles;
    env.run(boundary + offset - 2 - env.cycle);
    auto request = env.apb_post(true, kMonCtrl, 1, 0xF, 0);
    env.run_until([&] { return request->done; }, 50, "snapshot request");
    const std::string where = "request at launch " + std::string(offset < 0 ? "" : "+") +
                              std::to_string(offset) + ": ";
    env.check(request->end == boundary + offset && !request->slverr,
              where + "SNAP_REQ write ended at " + std::to_string(request->end));
    // The request is taken at the first crossing-0 launch after the write
    const uint32_t expect_orbit = uint32_t(orbit);
    env.apb_read(kMonCtrl, 0);

    env.run_until([&] { return env.model.snapshot_held(); }, 2 * kOrbitCycles + OUT_LATENCY + 40,
                  "snapshot held");
    env.check(env.apb_read(kStatus) >> 6 & 1, where + "STATUS.6 with the snapshot held");

    // The orbit must differ from the one before it, or a mixed snapshot would go unseen
    const auto& mon = env.model.monitor();
    auto now = mon.find(expect_orbit), before = mon.find(expect_orbit - 1);
    if (now != mon.end() && before != mon.end()) {
      const MonCounts &a = now->second, &b = before->second;
      env.check(a.hist != b.hist, where + "histograms differ from the previous orbit");
      env.check(a.prompt != b.prompt || a.delayed != b.delayed || a.early != b.early,
                where + "flag counts differ from the previous orbit");
      env.check(a.lane_err != b.lane_err, where + "lane errors differ from the previous orbit");
    } else {
      env.check(false, where + "model holds the previous orbit's counts");
    }

    env.check(env.apb_read(kSnapOrbit, 0) == expect_orbit,
              where + "SNAP_ORBIT is the orbit current at the request");
    env.check(env.apb_read(kSnapSkipped, 0) == 0, where + "SNAP_SKIPPED 0 when read at once");
    env.check(env.apb_read(kSnapCrossings, 0) == kOrbitLen, where + "SNAP_CROSSINGS whole orbit");

    // Every snapshot word, compared with the model as each read ends
    std::vector<std::shared_ptr<ApbTxn>> counters, lane_errors, hist;
    for (uint32_t a = kSnapPrompt; a <= kSnapVetoed; a += 4)
      counters.push_back(env.apb_post(false, a, 0, 0xF, 0));
    for (int lane = 0; lane < kLanes; ++lane)
      for (int kind = 0; kind < 6; ++kind)
        lane_errors.push_back(env.apb_post(false, kSnapLaneErr + 4 * (8 * lane + kind), 0, 0xF, 0));
    for (int i = 0; i < 64 * kRows; ++i)
      hist.push_back(env.apb_post(false, kHist + 4 * i, 0, 0xF, 0));
    env.apb_wait();
    uint64_t flags = 0, errors = 0, cells = 0;
    bool slverr = false;
    for (size_t i = 0; i < 3; ++i) flags += counters[i]->rdata;
    for (auto& t : lane_errors) errors += t->rdata;
    for (auto& t : hist) cells += t->rdata;
    for (auto* group : {&counters, &lane_errors, &hist})
      for (auto& t : *group) slverr |= t->slverr;
    env.check(!slverr, where + "no PSLVERR while the snapshot is held");
    env.check(flags > 0 && errors > 0 && cells > 0,
              where + "flag counts, lane errors and histograms all non-zero");

    env.apb_write(kMonCtrl, 2);
    env.apb_read(kSnapOrbit, 1);
  }
}

// Lane health saved by a capture across the crossing-0 boundary and loaded by playback
void test_health_boundary(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  constexpr int64_t kOrbitCycles = 11 * kOrbitLen;
  // Lane roles: late error at the boundary, recovering lanes, cut live frames, spoiled live lane
  constexpr int kLate = 9, kRecovering = 4, kAlmost = 27, kCutError = 15, kCutClean = 21,
                kLive = 30;
  env.skew.fill(0);
  env.skew[kLate] = env.skew[kCutError] = env.skew[kCutClean] = 8;
  env.lanes.quiet_idle = true;
  env.edit_vertex = [&](int64_t launch, uint32_t, int64_t& cycle, uint32_t&, uint32_t&) {
    cycle = launch + env.rng.uniform(0, 7);
    return env.rng.chance(0.8);
  };

  enum class Stage { kLive, kCapture, kPlay, kPlayCut };
  Stage stage = Stage::kLive;
  bool spoil_live = false;
  int64_t capture_launch = -1;
  std::vector<int64_t> play_launches;
  std::map<int64_t, std::array<Frame, kOutLanes>> seen_frames;

  auto crc_error = [](LaneFrame& f) { f.words[0] ^= 1u << 24; };
  env.edit_frame = [&](LaneFrame& f) {
    const uint32_t n = f.crossing;
    switch (stage) {
      case Stage::kCapture:
        if (f.lane == kRecovering && n == 20) crc_error(f);
        if (f.lane == kAlmost && n == 16) crc_error(f);
        if (f.lane == kLate && n == kOrbitLen - 1) crc_error(f);
        break;
      case Stage::kPlay:
        if (n == kOrbitLen - 1 && env.skew[f.lane] == 8) f.send = false;
        break;
      case Stage::kPlayCut:
        if (n == kOrbitLen - 1 && f.lane == kLate) f.send = false;
        if (n == kOrbitLen - 1 && f.lane == kCutError) crc_error(f);
        if (n == 0 && f.lane == kLive) crc_error(f);
        break;
      default:
        break;
    }
    if (spoil_live && f.lane == kLive) crc_error(f);
  };
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    if (crossing == 2) spoil_live = false;
    if (crossing != 0) return;
    if (stage == Stage::kCapture) capture_launch = launch;
    if (stage == Stage::kPlay || stage == Stage::kPlayCut) play_launches.push_back(launch);
    spoil_live = stage == Stage::kPlayCut;
    stage = Stage::kLive;
  };
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    seen_frames[expect.launch] = seen;
  };

  bring_up(env, kOrbitLen, standard_bank(env));
  env.run(kOrbitCycles * 2);

  // Capture, armed early in the orbit whose last crossing fails late on lane kLate
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 1);
  stage = Stage::kCapture;
  env.run_until([&] { return capture_launch >= 0; }, 2 * kOrbitCycles, "capture start");
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles, "capture done");
  env.check(env.apb_read(kErr) >> 5 & 1, "ERR.5 after the capture");
  const uint32_t saved = (1u << kLate) | (1u << kRecovering) | (1u << kAlmost);
  env.check(env.apb_read(kSpySticky0, 0) == saved,
            "SPY_STICKY0 holds the health after the readout of the last crossing");
  env.check(env.apb_read(kSpySticky1, 0) == 0, "SPY_STICKY1 clear");
  env.run_until([&] { return env.cycle > capture_launch + kOrbitCycles + OUT_LATENCY + 20; },
                2 * kOrbitCycles + OUT_LATENCY, "capture orbit frames");

  // Masks of the capture orbit follow from the saved counts and RECOVER_COUNT 16
  for (uint32_t n = 0; n < kOrbitLen; ++n) {
    auto found = seen_frames.find(capture_launch + 11 * n);
    if (found == seen_frames.end()) {
      env.check(false, "capture frame of crossing " + std::to_string(n) + " seen");
      continue;
    }
    const uint32_t mask = found->second[1][10];
    const uint32_t expect = (n < 16 ? 1u << kLate : 0) | (n < 5 ? 1u << kRecovering : 0) |
                            (n < 1 ? 1u << kAlmost : 0);
    env.check(mask == expect, "capture crossing " + std::to_string(n) + " lane mask " +
                                  std::to_string(mask) + ", expected " + std::to_string(expect));
  }

  // Two playbacks: one after a clean boundary, one with live frames cut by the switch
  for (const Stage play : {Stage::kPlay, Stage::kPlayCut}) {
    const std::string name = play == Stage::kPlay ? "playback" : "playback with cut frames";
    const size_t index = play_launches.size();
    env.wait_launch(1);
    env.apb_write(kSpyCtrl, 2);
    stage = play;
    env.run_until([&] { return play_launches.size() > index; }, 2 * kOrbitCycles, name + " start");
    const int64_t start = play_launches[index];

    // kCutError must never be sticky, whatever the live lane did at the switch
    env.run(25);
    env.check((env.apb_read(kSticky0) >> kCutError & 1) == 0, name + ": cut lane not sticky");
    env.run(11 * 4);
    env.check((env.apb_read(kSticky0) >> kCutError & 1) == 0, name + ": cut lane not sticky later");

    env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles, name + " done");
    env.run_until([&] { return env.cycle > start + kOrbitCycles + OUT_LATENCY + 20; },
                  2 * kOrbitCycles + OUT_LATENCY, name + " frames");
    for (uint32_t n = 0; n < kOrbitLen; ++n) {
      auto live = seen_frames.find(capture_launch + 11 * n);
      auto again = seen_frames.find(start + 11 * n);
      if (live == seen_frames.end() || again == seen_frames.end()) {
        env.check(false, name + ": frames of crossing " + std::to_string(n) + " seen");
        continue;
      }
      for (int k = 0; k < kOutLanes; ++k)
        for (int i = 0; i < kWords; ++i)
          env.check(live->second[k][i] == again->second[k][i],
                    name + ": crossing " + std::to_string(n) + " lane " + std::to_string(k) +
                        " word " + std::to_string(i) + " differs from the capture");
    }

    // Back to live lanes, which recover after RECOVER_COUNT clean crossings
    env.apb_write(kSpyCtrl, 0);
    env.run(11 * 40);
    env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0,
              name + ": live lanes recovered");
  }
}

// Live headers after the last arrival window before the switch to playback, which must
// leave nothing in crossing 0
void test_playback_late_header(Env& env) {
  constexpr uint32_t kOrbitLen = 32;
  constexpr int64_t kOrbitCycles = 11 * kOrbitLen;
  constexpr uint32_t kLast = kOrbitLen - 1;

  // Last live frame of a lane, by header cycle after T_{-1} and header contents
  struct Cut {
    int lane;
    int skew;
    int number;  // crossing number in the header, -1 as generated
    bool count_error;
  };
  const Cut cuts[] = {
      {3, 9, -1, false},  {17, 10, -1, false}, {22, 9, 0, false},
      {34, 10, 0, true},  {28, 8, 30, false},
  };
  constexpr uint32_t kLate0 = (1u << 3) | (1u << 17) | (1u << 22);
  constexpr uint32_t kLate1 = 1u << (34 - 32);
  constexpr uint32_t kCut0 = kLate0 | (1u << 28);

  enum class Stage { kLive, kControl, kCapture, kCut };
  Stage stage = Stage::kLive;
  int64_t control_start = -1, capture_start = -1, play_start = -1;
  std::map<int64_t, std::array<Frame, kOutLanes>> seen_frames;

  env.skew.fill(0);
  env.lanes.quiet_idle = true;
  env.edit_vertex = [&](int64_t launch, uint32_t, int64_t& cycle, uint32_t&, uint32_t&) {
    cycle = launch + env.rng.uniform(0, 7);
    return env.rng.chance(0.8);
  };
  env.edit_frame = [&](LaneFrame& f) {
    if ((stage != Stage::kControl && stage != Stage::kCut) || f.crossing != kLast) return;
    for (const Cut& cut : cuts) {
      if (cut.lane != f.lane) continue;
      f.skew = cut.skew;
      if (cut.number >= 0) f.words[0] = (f.words[0] & ~0xFFFu) | uint32_t(cut.number);
      if (cut.count_error) f.words[0] = (f.words[0] & ~0x7000u) | 0x6000u;
      f.words = seal_frame(f.words);
    }
  };
  env.on_launch = [&](int64_t launch, uint32_t crossing) {
    if (crossing != 0) return;
    if (stage == Stage::kControl) control_start = launch;
    if (stage == Stage::kCapture) capture_start = launch;
    if (stage == Stage::kCut) play_start = launch;
    stage = Stage::kLive;
  };
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    seen_frames[expect.launch] = seen;
  };
  auto frame_at = [&](int64_t launch, const std::string& what) {
    auto found = seen_frames.find(launch);
    env.check(found != seen_frames.end(), what + " frame seen");
    return found == seen_frames.end() ? nullptr : &found->second;
  };
  auto kinds_of = [](const std::array<Frame, kOutLanes>& f) { return f[2][10] >> 4 & 0x3F; };
  auto hex = [](uint32_t v) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%x", v);
    return std::string(text);
  };

  bring_up(env, kOrbitLen, standard_bank(env));
  env.run(kOrbitCycles * 2);

  // Live control, where the late headers charge crossing 0
  env.wait_launch(1);
  stage = Stage::kControl;
  env.run_until([&] { return control_start >= 0; }, 2 * kOrbitCycles, "control orbit");
  env.run_until([&] { return env.cycle > control_start + OUT_LATENCY + 20; }, OUT_LATENCY + 40,
                "control frame");
  if (auto* f = frame_at(control_start, "live crossing 0")) {
    const uint32_t kinds = kinds_of(*f);
    env.check((kinds >> 4 & 1) && (kinds >> 3 & 1) && (kinds >> 1 & 1),
              "live crossing 0 carries the window, crossing and count errors, kinds " + hex(kinds));
    env.check(((*f)[1][10] & kLate0) == kLate0 && ((*f)[2][10] & kLate1) == kLate1,
              "late lanes masked in live crossing 0");
  }

  // Capture of a clean orbit
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 1);
  stage = Stage::kCapture;
  env.run_until([&] { return capture_start >= 0; }, 2 * kOrbitCycles, "capture start");
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles, "capture done");
  env.check(env.apb_read(kSpySticky0, 0) == 0 && env.apb_read(kSpySticky1, 0) == 0,
            "capture saved clean health");

  // Playback after an orbit whose last live frames are cut by the switch
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 2);
  stage = Stage::kCut;
  env.apb_write(kErr, 0x3F);
  env.run_until([&] { return play_start >= 0; }, 2 * kOrbitCycles, "playback start");

  // ERR.1 from the last live crossing is cleared within 11 cycles of showing, ahead of the
  // readout of crossing 0, so that ERR.1 later on can only come from the playback
  env.run(7);
  bool live_error = false;
  for (int i = 0; i < 30 && !live_error; ++i) {
    auto read = env.apb_post(false, kErr, 0, 0xF, 0);
    env.run_until([&] { return read->done; }, 50, "ERR read");
    live_error = read->rdata >> 1 & 1;
  }
  env.check(live_error, "ERR.1 from the missing frames of the last live crossing");
  auto clear = env.apb_post(true, kErr, 2, 0xF, 0);
  env.run_until([&] { return clear->done; }, 50, "ERR.1 clear");

  // Error and sticky state once crossing 0 is read out
  env.run_until([&] { return env.cycle > play_start + 11 * 8 + 20; }, 11 * 12,
                "playback crossing 8");
  env.check((env.apb_read(kErr) >> 1 & 1) == 0, "no lane error from crossing 0 of the playback");
  const uint32_t sticky0 = env.apb_read(kSticky0), sticky1 = env.apb_read(kSticky1);
  env.check(sticky0 == 0 && sticky1 == 0, "loaded health leaves no lane sticky, LANE_STICKY0 " +
                                              hex(sticky0) + " LANE_STICKY1 " + hex(sticky1));

  // Monitor counts of the playback orbit
  env.apb_write(kMonCtrl, 1);
  env.run_until([&] { return (env.apb_read(kStatus) >> 6 & 1) != 0; },
                2 * kOrbitCycles + OUT_LATENCY + 40, "snapshot held");
  env.check(env.apb_read(kSnapCrossings, 0) == kOrbitLen, "snapshot of the whole playback orbit");
  env.check(env.apb_read(kSnapErrXing, 0) == 0, "no playback crossing with the error flag");
  for (const Cut& cut : cuts)
    for (int kind = 0; kind < 6; ++kind) {
      const uint32_t count = env.apb_read(kSnapLaneErr + 4 * (8 * cut.lane + kind), 0);
      env.check(count == 0, "playback orbit lane " + std::to_string(cut.lane) + " error kind " +
                                std::to_string(kind) + " count " + std::to_string(count));
    }
  env.apb_write(kMonCtrl, 2);

  // The last live crossing misses the cut frames, with no other error kind
  if (auto* f = frame_at(play_start - 11, "last live crossing")) {
    env.check((*f)[1][10] == kCut0 && ((*f)[2][10] & 0xF) == kLate1,
              "cut lanes masked in the last live crossing, seen " + hex((*f)[1][10]) + " " +
                  hex((*f)[2][10] & 0xF));
    env.check(kinds_of(*f) == 1u << 5, "the last live crossing sees missing frames only, kinds " +
                                           hex(kinds_of(*f)));
  }

  // Crossing 0 of the playback carries nothing of the cut frames
  env.run_until([&] { return env.cycle > play_start + kOrbitCycles + OUT_LATENCY + 20; },
                2 * kOrbitCycles + OUT_LATENCY, "playback frames");
  if (auto* f = frame_at(play_start, "playback crossing 0")) {
    env.check((*f)[1][10] == 0 && ((*f)[2][10] & 0xF) == 0 && ((*f)[0][0] >> 23 & 1) == 0,
              "no lane masked in playback crossing 0, seen " + hex((*f)[1][10]) + " " +
                  hex((*f)[2][10] & 0xF));
    env.check(kinds_of(*f) == 0, "no error kind in playback crossing 0, seen " + hex(kinds_of(*f)));
  }
  for (uint32_t n = 0; n < kOrbitLen; ++n) {
    auto live = seen_frames.find(capture_start + 11 * n);
    auto again = seen_frames.find(play_start + 11 * n);
    if (live == seen_frames.end() || again == seen_frames.end()) {
      env.check(false, "frames of crossing " + std::to_string(n) + " seen");
      continue;
    }
    for (int k = 0; k < kOutLanes; ++k)
      for (int i = 0; i < kWords; ++i)
        env.check(live->second[k][i] == again->second[k][i],
                  "playback crossing " + std::to_string(n) + " lane " + std::to_string(k) +
                      " word " + std::to_string(i) + " differs from the capture");
  }

  // Back to live lanes
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles, "playback done");
  env.apb_write(kSpyCtrl, 0);
  env.run(11 * 40);
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0, "live lanes recovered");
}

// PLAY written in the last cycles before a crossing-0 launch, each the first playback after its
// own capture, and spy memory rewritten while PLAY waits for the launch
void test_spy_play_at_launch(Env& env) {
  constexpr uint32_t kOrbitLength = 40;
  constexpr int64_t kOrbitCycles = 11 * kOrbitLength;
  constexpr int kCellLanes = 6;  // lanes of block row 0, the only ones with cells
  static_assert(SPY_DEPTH < int(kOrbitLength), "the playback ends inside its orbit");

  env.skew.fill(0);
  env.lanes.quiet_idle = true;
  env.events.sparse_luts = true;
  BankSettings settings = standard_settings();
  settings.vtx_time_en = 1;
  const Bank bank = standard_bank(env, settings);
  env.edit_event = [](Event& ev, uint32_t) {
    for (int lane = kCellLanes; lane < kLanes; ++lane) {
      ev.cells[lane].clear();
      ev.count[lane] = 0;
    }
  };

  std::map<int64_t, std::array<Frame, kOutLanes>> seen_frames, model_frames;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    seen_frames[expect.launch] = seen;
    model_frames[expect.launch] = expect.words;
  };

  // Bring-up with the LUT entries that cells of block row 0 read, and the thresholds of every
  // seed row whose window reaches them
  std::vector<uint32_t> entries = bank_registers();
  for (uint32_t lane = 0; lane < kCellLanes; ++lane)
    for (uint32_t tower = 0; tower < 16; ++tower)
      entries.push_back(kOffset + 4 * (128 * lane + 8 * tower));
  for (uint32_t energy = kEnergyStep / 2; energy < 4096; energy += kEnergyStep) {
    entries.push_back(kWalk + 4 * (energy >> 2));
    entries.push_back(kWeight + 4 * energy);
  }
  for (uint32_t ring = 0; ring < 4; ++ring)
    for (uint32_t zbin = 0; zbin < 16; ++zbin) entries.push_back(kPath + 4 * (128 * ring + zbin));
  for (uint32_t row = 0; row < 4 + bank.window + 1; ++row)
    for (uint32_t bin = 0; bin < 16; ++bin) {
      entries.push_back(kThrDelayed + 4 * (16 * row + bin));
      entries.push_back(kThrEarly + 4 * (16 * row + bin));
    }
  env.reset();
  env.run(2);
  env.apb_write(addr::kOrbitLen, kOrbitLength);
  env.loaded[0] = env.loaded[1] = bank;
  env.load(bank, entries);
  env.traffic(true);
  env.bc0_at(env.cycle + 7);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
  env.run(kOrbitCycles);

  auto at_launch = [](int64_t cycle, int64_t launch) {
    const int64_t d = cycle - launch;
    return "T_0" + (d ? (d < 0 ? " - " : " + ") + std::to_string(std::abs(d)) : std::string());
  };
  auto masked = [](const std::array<Frame, kOutLanes>& f, int lane) {
    return lane < 32 ? (f[1][10] >> lane & 1) != 0 : (f[2][10] >> (lane - 32) & 1) != 0;
  };
  auto z_bin = [&](uint32_t z) {
    int bin = 0;
    for (uint32_t edge : bank.z_edge) bin += sign_extend(edge, 12) <= sign_extend(z, 12);
    return uint32_t(bin);
  };

  struct Play {
    std::string name;
    int64_t capture = -1, start = -1;
    int edited_lane = -1;  // lane whose word 0 was rewritten, -1 for none
    uint32_t entry = 0;    // SPY_VTX entry 0 as rewritten
  };
  std::vector<Play> plays;

  // Capture from the next crossing 0, returning its launch
  auto capture = [&](const std::string& name) {
    env.wait_launch(1);
    const int64_t start = env.model.last_x0_launch() + kOrbitCycles;
    env.apb_write(kSpyCtrl, 1);
    env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles,
                  name + ": capture done");
    env.check(env.model.last_x0_launch() == start, name + ": capture of the orbit after ARM");
    return start;
  };

  // A register write that completes in the given cycle, measured
  auto write_in = [&](uint32_t address, uint32_t data, int64_t cycle, const std::string& what) {
    env.apb_wait();
    env.check(env.cycle <= cycle - 2, what + ": cycle " + std::to_string(cycle) + " still ahead");
    if (env.cycle < cycle - 2) env.run(cycle - 2 - env.cycle);
    auto write = env.apb_post(true, address, data, 0xF, 0);
    env.run_until([&] { return write->done; }, 50, what);
    env.check(write->end == cycle && !write->slverr,
              what + " ends in cycle " + std::to_string(cycle) + ", seen " +
                  std::to_string(write->end) + (write->slverr ? " with PSLVERR" : ""));
    return write->end;
  };

  // STATUS.8 shows the playback from T_0 + 4, and after it PLAY clears and goes back to 0
  auto finish_play = [&](const Play& play) {
    env.run(play.start + 2 - env.cycle);
    env.check(env.model.last_x0_launch() == play.start, play.name + ": T_0 is a crossing-0 launch");
    auto read = env.apb_post(false, kStatus, 0, 0xF, 0);
    env.run_until([&] { return read->done; }, 50, "STATUS read");
    env.check(read->setup + 1 == play.start + 4 && (read->rdata >> 8 & 1),
              play.name + ": STATUS.8 read in T_0 + 4 shows the playback");
    env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 2 * kOrbitCycles,
                  play.name + ": playback done");
    write_at(env, kSpyCtrl, 0, 1);
    plays.push_back(play);
  };

  // PLAY ending one cycle before the launch, in it, and two cycles before it
  for (const int offset : {-1, 0, -2}) {
    Play play;
    play.name = "PLAY ending at " + at_launch(offset, 0);
    play.capture = capture(play.name);
    play.start = play.capture + kOrbitCycles;
    write_in(kSpyCtrl, 2, play.start + offset, play.name + ": PLAY write");
    std::printf("%s: capture from %lld, PLAY write ends at %lld, playback from %lld\n",
                play.name.c_str(), static_cast<long long>(play.capture),
                static_cast<long long>(play.start + offset), static_cast<long long>(play.start));
    finish_play(play);
  }

  // Word 0 of a lane and the vertex entry of crossing 0 rewritten while PLAY waits, the last
  // write ending in T_0 - 1. Word 0 is the header of crossing 0 at skew 0; the new one has a
  // bad CRC. The new entry has a vertex with a time, in another z bin than the captured one.
  for (const bool entry_last : {true, false}) {
    Play play;
    play.edited_lane = entry_last ? 8 : 33;
    play.name = std::string("word 0 of lane ") + std::to_string(play.edited_lane) +
                " and SPY_VTX entry 0 written while PLAY waits, " +
                (entry_last ? "the entry" : "the word") + " last";
    play.capture = capture(play.name);
    play.start = play.capture + kOrbitCycles;
    auto pending = env.apb_post(true, kSpyCtrl, 2, 0xF, 0);
    env.run_until([&] { return pending->done; }, 50, "PLAY write");
    env.check(!pending->slverr && pending->end < play.start - 20,
              play.name + ": PLAY written well ahead of T_0");

    const uint32_t word = kSpyData + 8 * (512 * uint32_t(play.edited_lane));
    const uint32_t header = env.apb_read(word, 0);
    env.check(env.apb_read(word + 4, 0) == 3 && (header & 0xFFF) == 0,
              play.name + ": word 0 holds the header of crossing 0");
    const uint32_t captured = env.apb_read(kSpyVtx, 0);
    const uint32_t captured_z = captured >> 12 & 1 ? captured & 0xFFF : 0;
    const uint32_t z = z_bin(captured_z) == 15 ? uint32_t(-150) & 0xFFF : 150;
    play.entry = (1u << 25) | (0x155u << 13) | (1u << 12) | z;

    // Each write's length, from the same write with the captured value
    struct Write {
      uint32_t address, data, same;
    };
    std::vector<Write> writes = {{word, header ^ (1u << 24), header},
                                 {kSpyVtx, play.entry, captured}};
    if (!entry_last) std::swap(writes[0], writes[1]);
    std::vector<int64_t> length;
    for (const Write& w : writes) {
      auto same = env.apb_post(true, w.address, w.same, 0xF, 0);
      env.run_until([&] { return same->done; }, 50, "spy memory write");
      env.check(!same->slverr, play.name + ": spy memory write while PLAY waits");
      length.push_back(same->end - same->setup);
    }

    // Back to back, so that the second setup phase follows the first completion
    const int64_t second_setup = play.start - 1 - length[1];
    const int64_t first_setup = second_setup - 1 - length[0];
    env.check(env.cycle < first_setup - 1, play.name + ": time left for the late writes");
    if (env.cycle < first_setup - 1) env.run(first_setup - 1 - env.cycle);
    std::vector<std::shared_ptr<ApbTxn>> late;
    for (const Write& w : writes) late.push_back(env.apb_post(true, w.address, w.data, 0xF, 0));
    env.run_until([&] { return late[1]->done; }, 100, "late spy memory writes");
    for (size_t i = 0; i < late.size(); ++i) {
      const std::string what = writes[i].address == kSpyVtx ? "SPY_VTX write" : "SPY_DATA write";
      env.check(!late[i]->slverr && late[i]->end < play.start,
                play.name + ": " + what + " ends before the launch, at " +
                    at_launch(late[i]->end, play.start));
    }
    std::printf("%s: capture from %lld, PLAY write ends at %s, the two writes at %s and %s, "
                "playback from %lld\n",
                play.name.c_str(), static_cast<long long>(play.capture),
                at_launch(pending->end, play.start).c_str(),
                at_launch(late[0]->end, play.start).c_str(),
                at_launch(late[1]->end, play.start).c_str(), static_cast<long long>(play.start));
    finish_play(play);
  }
  env.run(11 * (SPY_DEPTH + 1) + OUT_LATENCY);

  // Every played crossing against its capture
  for (const Play& play : plays) {
    int differ = 0, first = -1, last = -1, lanes_differ = 0;
    for (int n = 0; n < SPY_DEPTH; ++n) {
      const int64_t live_launch = play.capture + 11 * n, launch = play.start + 11 * n;
      auto live = seen_frames.find(live_launch), again = seen_frames.find(launch);
      auto model = model_frames.find(launch);
      if (live == seen_frames.end() || again == seen_frames.end() || model == model_frames.end()) {
        env.check(false, play.name + ": frames of crossing " + std::to_string(n) + " seen");
        continue;
      }
      if (play.edited_lane < 0)
        env.check(model->second == live->second,
                  play.name + ": model's playback of crossing " + std::to_string(n) +
                      " equals the capture");
      if (again->second == live->second) continue;
      ++differ;
      if (first < 0) first = n;
      last = n;
      for (int lane = 0; lane < kLanes; ++lane)
        lanes_differ += masked(again->second, lane) != masked(live->second, lane);
    }
    std::printf("%s: %d of %d played crossings differ from the capture", play.name.c_str(),
                differ, SPY_DEPTH);
    if (differ)
      std::printf(" (crossings %d to %d, %d lane masks differ in all)", first, last,
                  lanes_differ);
    std::printf("\n");
    if (play.edited_lane < 0) {
      env.check(differ == 0, play.name + ": " + std::to_string(differ) +
                                 " played crossings differ from the capture, the first " +
                                 std::to_string(first));
      continue;
    }

    // Crossing 0 plays the rewritten header and entry
    auto live = seen_frames.find(play.capture), again = seen_frames.find(play.start);
    if (live == seen_frames.end() || again == seen_frames.end()) continue;
    const Frame& w = again->second[2];
    const uint32_t zbin = z_bin(play.entry & 0xFFF);
    env.check(!masked(live->second, play.edited_lane),
              play.name + ": the edited lane is used in the captured crossing 0");
    env.check(masked(again->second, play.edited_lane) && (w[10] >> 4 & 1) &&
                  (again->second[0][0] >> 23 & 1),
              play.name + ": played crossing 0 masks the lane with a CRC error");
    env.check((w[10] >> 10 & 1) && (w[10] >> 11 & 0xF) == zbin && (w[10] >> 15 & 1),
              play.name + ": played crossing 0 takes the written vertex, z bin " +
                  std::to_string(zbin) + " and its time, seen word 10 " + hex_of(w[10]));
  }
  env.check(env.model.unknown_reads == 0, "the traffic read only loaded table words");
}

// PLAY written with 1 again while the lanes are held idle after a playback, without a 0 first
void test_spy_play_in_hold(Env& env) {
  constexpr uint32_t kOrbitLength = 40;
  constexpr int64_t kOrbitCycles = 11 * kOrbitLength;
  static_assert(SPY_DEPTH < int(kOrbitLength), "the playback ends inside its orbit");

  env.skew.fill(0);
  env.lanes.quiet_idle = true;
  bring_up(env, kOrbitLength, standard_bank(env));
  env.run(kOrbitCycles);

  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 1);
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 3 * kOrbitCycles, "capture done");
  env.wait_launch(1);
  env.apb_write(kSpyCtrl, 2);
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 3 * kOrbitCycles, "playback done");

  // PLAY reads 0 and the lanes are held, so this write asks for a new playback
  env.wait_launch(1);
  const int64_t start = env.model.last_x0_launch() + kOrbitCycles;
  env.apb_write(kSpyCtrl, 2);
  auto status = access_at(env, false, kStatus, 0, start + 4, "STATUS read in T_0 + 4");
  env.check(status->rdata >> 8 & 1, "STATUS.8 shows the second playback from T_0 + 4");
  env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 3 * kOrbitCycles,
                "second playback done");

  write_at(env, kSpyCtrl, 0, 1);
  env.run(11 * 40);
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0, "live lanes recovered");
}

// Spy memory accesses at the start and the end of captures and playbacks, by first access
// cycle. Each run has one access at its start and one at its end, on word 0 of lane 5, which a
// capture records in T_0 + 2, so that a refused write that landed at the start shows after it.
void test_spy_write_at_start(Env& env) {
  constexpr uint32_t kOrbitLength = 40;
  constexpr int64_t kOrbitCycles = 11 * kOrbitLength;
  constexpr int64_t kLast = 11 * SPY_DEPTH + 10;
  static_assert(SPY_DEPTH < int(kOrbitLength), "the run ends inside its orbit");
  const size_t index = 512 * 5;
  const uint32_t word = kSpyData + 8 * uint32_t(index);

  struct Access {
    bool write;
    int64_t first;
  };
  const Access starts[] = {{true, 1}, {false, 2}, {true, 2}, {false, 3}, {true, 3}};
  const Access ends[] = {{false, kLast}, {true, kLast}, {false, kLast + 1}, {true, kLast + 1},
                         {true, kLast}};

  env.skew.fill(0);
  env.lanes.quiet_idle = true;
  bring_up(env, kOrbitLength, standard_bank(env));
  env.run(kOrbitCycles);

  // The spy memory powers up unknown
  env.apb_write(word, 0x12345678);

  auto err4 = [&](bool expected, const std::string& what) {
    const bool set = env.apb_read(kErr) >> 4 & 1;
    env.check(set == expected, what + (expected ? ": ERR.4 set" : ": ERR.4 clear"));
    if (set) env.apb_write(kErr, 1u << 4);
  };
  auto waits = [](const ApbTxn& t) { return t.end - t.setup - 1; };

  for (const uint32_t command : {1u, 2u}) {
    const bool capture = command == 1;
    for (size_t run = 0; run < std::size(starts); ++run) {
      const Access& first = starts[run];
      const Access& last = ends[run];
      const std::string name = std::string(capture ? "capture " : "playback ") +
                               std::to_string(run);
      const uint32_t before = env.apb_read(word);
      int64_t start = env.model.last_x0_launch() + kOrbitCycles;
      if (env.cycle > start - 16) start += kOrbitCycles;
      env.apb_write(kSpyCtrl, command);

      // Refused by the spy, after four wait states for a write in T_0 + 1 and three otherwise
      const std::string at_start = name + ": spy " + (first.write ? "write" : "read") +
                                   " in T_0 + " + std::to_string(first.first);
      auto t = access_at(env, first.write, word, ~before, start + first.first, at_start);
      const int64_t due = first.first == 1 ? 4 : 3;
      env.check(t->slverr, at_start + ": PSLVERR");
      env.check(waits(*t) == due, at_start + ": " + std::to_string(due) +
                                      " wait states, seen " + std::to_string(waits(*t)));
      err4(true, at_start);
      std::printf("%s: run from %lld, PSLVERR %d after %lld wait states\n", at_start.c_str(),
                  static_cast<long long>(start), int(t->slverr), static_cast<long long>(waits(*t)));
      const uint32_t kept = capture ? env.model.spy_data[index] : before;

      // Refused in its first access cycle in T_0 + 11·SPY_DEPTH + 10, served a cycle later
      const bool served = last.first == kLast + 1;
      const std::string at_end = name + ": spy " + (last.write ? "write" : "read") +
                                 " in T_0 + 11·SPY_DEPTH + " +
                                 std::to_string(last.first - kLast + 10);
      t = access_at(env, last.write, word, ~kept, start + last.first, at_end);
      env.check(t->slverr != served, at_end + (served ? ": served" : ": PSLVERR"));
      if (served)
        env.check(waits(*t) >= 2, at_end + ": two wait states or more, seen " +
                                      std::to_string(waits(*t)));
      else
        env.check(waits(*t) == (last.write ? 0 : 1),
                  at_end + ": refused in its first access cycle, seen " +
                      std::to_string(waits(*t)) + " wait states");
      if (served && !last.write)
        env.check(t->rdata == kept, at_end + ": read " + hex_of(t->rdata) + ", expected " +
                                        hex_of(kept));
      std::printf("%s: PSLVERR %d after %lld wait states\n", at_end.c_str(), int(t->slverr),
                  static_cast<long long>(waits(*t)));
      err4(!served, at_end);
      env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 3 * kOrbitCycles,
                    name + " done");

      // Only the served write changed the word. It is put back for the runs that follow.
      const uint32_t expected = served && last.write ? ~kept : kept;
      const uint32_t seen = env.apb_read(word);
      env.check(seen == expected, name + ": word 0 of lane 5 reads " + hex_of(seen) +
                                      ", expected " + hex_of(expected));
      if (seen != kept) env.apb_write(word, kept);
    }
  }
  write_at(env, kSpyCtrl, 0, 1);
  err4(false, "after the runs");
}

namespace {

// Spy runs placed by the rule that a request waits for the running capture or playback to
// end, with SPY_CTRL, STATUS and ERR read every few cycles and each read checked against the
// register changes that the writes and runs give. Output frames are kept by launch.
class SpyTable {
 public:
  static constexpr uint32_t kOrbitLen = 32;
  static constexpr int64_t kOrbitCycles = 11 * kOrbitLen;
  static constexpr int64_t kSpan = 11 * SPY_DEPTH + 8;  // lane cycles of a run
  static constexpr int64_t kDone = 11 * SPY_DEPTH + 12;  // first read that shows the end of a run
  static_assert(kOrbitCycles < kSpan, "a run covers the next crossing 0");

  struct Read {
    int64_t first;
    uint32_t address, value;
  };
  struct Run {
    bool capture;
    int64_t requested, start;
  };

  explicit SpyTable(Env& env) : env_(env) {
    env.skew.fill(0);
    env.lanes.quiet_idle = true;
    env.edit_vertex = [this](int64_t launch, uint32_t, int64_t& cycle, uint32_t&, uint32_t&) {
      cycle = launch + env_.rng.uniform(0, 7);
      return env_.rng.chance(0.8);
    };
    env.on_launch = [this](int64_t launch, uint32_t crossing) {
      if (crossing == 0) orbit_starts_.push_back(launch);
    };
    env.on_frame = [this](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
      seen_frames_[expect.launch] = seen;
      model_frames_[expect.launch] = expect.words;
    };
  }

  const std::vector<Run>& runs() const { return runs_; }
  size_t reads() const { return reads_.size(); }

  // Reads of an address whose first access cycle is in [from, to)
  int reads_in(uint32_t address, int64_t from, int64_t to) const {
    int count = 0;
    for (const Read& r : reads_) count += r.address == address && r.first >= from && r.first < to;
    return count;
  }
  int err5_seen() const { return err5_seen_; }

  // A register write, returning its completion cycle, which may be given. A write of SPY_CTRL
  // alone asks for no run.
  int64_t write(uint32_t address, uint32_t data, int64_t end = -1) {
    const std::string what = "write of " + hex_of(data) + " to " + hex_of(address);
    std::shared_ptr<ApbTxn> t;
    if (end < 0) {
      t = env_.apb_post(true, address, data, 0xF, 0);
      env_.run_until([&] { return t->done; }, 50, what);
    } else {
      t = access_at(env_, true, address, data, end, what);
      env_.check(t->end == end, what + " completes in cycle " + std::to_string(end));
    }
    env_.check(!t->slverr, what + " accepted");
    if (address == kSpyCtrl) changes_.push_back({t->end + 1, kSpyCtrl, 3, data});
    if (address == kErr) changes_.push_back({t->end + 1, kErr, data, 0});
    return t->end;
  }

  // ARM or PLAY that starts a run
  int64_t request(uint32_t command, int64_t end = -1) {
    end = write(kSpyCtrl, command, end);
    runs_.push_back({command == 1, end, -1});
    return end;
  }

  // A run starts at the first crossing-0 launch from its write on that comes after the last
  // lane cycle of the run before it
  void place_runs() {
    int64_t free_from = 0;
    for (Run& run : runs_) {
      if (run.start < 0) {
        for (const int64_t x0 : orbit_starts_)
          if (x0 >= run.requested && x0 >= free_from) {
            run.start = x0;
            break;
          }
        if (run.start < 0) return;
        const uint32_t bit = run.capture ? 1 : 2;
        changes_.push_back({run.start + 4, kStatus, 0, run.capture ? 1u << 7 : 1u << 8});
        changes_.push_back({run.start + kDone - 1, kStatus, run.capture ? 1u << 7 : 1u << 8, 0});
        changes_.push_back({run.start + kDone, kSpyCtrl, bit, 0});
        changes_.push_back({run.start + kDone, kErr, 0, 1u << 5});
      }
      free_from = run.start + kSpan;
    }
  }

  int64_t first_launch(int64_t from) const {
    for (const int64_t x0 : orbit_starts_)
      if (x0 >= from) return x0;
    return INT64_MAX / 2;
  }

  // SPY_CTRL, STATUS and ERR read every few cycles until done. A read that shows ERR.5 clears it.
  void poll(const std::string& name, const std::function<bool()>& until,
            const std::function<void(const Read&)>& act) {
    const int64_t limit = env_.cycle + 6 * kOrbitCycles;
    while (!until()) {
      if (env_.cycle > limit) {
        env_.check(false, name + ": stimulus not done by cycle " + std::to_string(limit));
        return;
      }
      for (const uint32_t address : {kSpyCtrl, kStatus, kErr}) {
        auto t = env_.apb_post(false, address, 0, 0xF, 0);
        env_.run_until([&] { return t->done; }, 50, "read of " + hex_of(address));
        env_.check(!t->slverr, "read of " + hex_of(address) + " without PSLVERR");
        reads_.push_back({t->setup + 1, address, t->rdata});
        const Read r = reads_.back();
        if (address == kErr && (r.value >> 5 & 1)) {
          ++err5_seen_;
          write(kErr, 1u << 5);
        }
        act(r);
      }
      env_.run(env_.rng.uniform(1, 6));
    }
  }

  // Start of the last requested run, or -1 while it has not started
  int64_t last_start() {
    place_runs();
    return runs_.back().start;
  }

  // Every read since the last call against the changes before it
  void check_reads(const std::string& name) {
    place_runs();
    std::vector<Change> order = changes_;
    std::stable_sort(order.begin(), order.end(),
                     [](const Change& a, const Change& b) { return a.at < b.at; });
    int wrong = 0;
    for (; checked_ < reads_.size(); ++checked_) {
      const Read& r = reads_[checked_];
      uint32_t value = 0;
      for (const Change& c : order)
        if (c.address == r.address && c.at <= r.first) value = (value & ~c.clear) | c.set;
      const uint32_t mask = r.address == kSpyCtrl ? 3 : r.address == kStatus ? 3u << 7 : 1u << 5;
      if (((r.value ^ value) & mask) == 0) continue;
      if (++wrong <= 8)
        env_.check(false, name + ": read of " + hex_of(r.address) + " with first access cycle " +
                              std::to_string(r.first) + " gives " + hex_of(r.value & mask) +
                              ", the spy table " + hex_of(value & mask));
    }
    env_.check(wrong == 0,
               name + ": " + std::to_string(wrong) + " reads differ from the spy table");
  }

  // Output of the played crossings against the captured orbit
  void check_playback(const std::string& name, int64_t capture, int64_t play) {
    int differ = 0;
    for (int n = 0; n < SPY_DEPTH; ++n) {
      auto live = seen_frames_.find(capture + 11 * n), again = seen_frames_.find(play + 11 * n);
      auto model = model_frames_.find(play + 11 * n);
      if (live == seen_frames_.end() || again == seen_frames_.end() ||
          model == model_frames_.end()) {
        env_.check(false, name + ": frames of crossing " + std::to_string(n) + " seen");
        continue;
      }
      env_.check(model->second == live->second, name + ": model's playback of crossing " +
                                                    std::to_string(n) + " equals the capture");
      differ += again->second != live->second;
    }
    env_.check(differ == 0,
               name + ": " + std::to_string(differ) + " played crossings differ from the capture");
  }

  // Crossings seen whose headers arrive in [from, to), and how many of them miss a frame, or
  // with every_lane, miss frames with every lane masked
  int missing(int64_t from, int64_t to, bool every_lane, int& crossings) const {
    int count = 0;
    crossings = 0;
    for (const auto& [launch, frame] : seen_frames_) {
      if (launch < from || launch + 8 >= to) continue;
      ++crossings;
      const bool all_masked = frame[1][10] == 0xFFFFFFFFu && (frame[2][10] & 0xF) == 0xF;
      if ((frame[2][10] >> 9 & 1) && (all_masked || !every_lane)) ++count;
    }
    return count;
  }

 private:
  // A register change, by the first access cycle of the first read that shows it
  struct Change {
    int64_t at;
    uint32_t address, clear, set;
  };

  Env& env_;
  std::vector<int64_t> orbit_starts_;
  std::map<int64_t, std::array<Frame, kOutLanes>> seen_frames_, model_frames_;
  std::vector<Change> changes_;
  std::vector<Read> reads_;
  std::vector<Run> runs_;
  size_t checked_ = 0;
  int err5_seen_ = 0;
};

}  // namespace

// PLAY written while a capture runs, then ARM while a playback runs. Every read of SPY_CTRL,
// STATUS and ERR is compared with the model by the harness, and here with the spy table.
void test_spy_ctrl_meet(Env& env) {
  constexpr int64_t kOrbitCycles = SpyTable::kOrbitCycles;
  constexpr int64_t kSpan = SpyTable::kSpan, kDone = SpyTable::kDone;
  SpyTable spy(env);
  bring_up(env, SpyTable::kOrbitLen, standard_bank(env));
  env.run(2 * kOrbitCycles);

  // Case 1: PLAY while the capture runs. The crossing 0 inside the capture starts nothing, and
  // after the playback the lanes stay idle until SPY_CTRL is written.
  const int64_t arm = spy.request(1);
  const size_t first_capture = spy.runs().size() - 1;
  int64_t play = -1, release = -1;
  spy.poll(
      "PLAY during a capture",
      [&] {
        return release >= 0 && env.cycle > spy.first_launch(arm) + 4 * kOrbitCycles &&
               env.cycle > release + 11 * 20 + 40;
      },
      [&](const SpyTable::Read& r) {
        if (play < 0 && r.address == kStatus && (r.value >> 7 & 1)) play = spy.request(2);
        // Three crossings of the hold, after the end of the playback that the spy table gives
        spy.place_runs();
        if (play >= 0 && release < 0 && spy.runs().back().start >= 0 &&
            env.cycle > spy.runs().back().start + kDone + 3 * 11)
          release = spy.write(kSpyCtrl, 0);
      });
  spy.check_reads("PLAY during a capture");
  if (spy.runs().size() != first_capture + 2) return;
  const SpyTable::Run capture = spy.runs()[first_capture];
  const SpyTable::Run playback = spy.runs()[first_capture + 1];
  std::printf("case 1: ARM written at %lld, capture from %lld, PLAY written at %lld, playback from "
              "%lld, SPY_CTRL written 0 at %lld\n",
              static_cast<long long>(arm), static_cast<long long>(capture.start),
              static_cast<long long>(play), static_cast<long long>(playback.start),
              static_cast<long long>(release));
  env.check(play >= 0 && play < capture.start + kOrbitCycles,
            "PLAY written before the crossing 0 inside the capture");
  env.check(playback.start == capture.start + 2 * kOrbitCycles,
            "playback at the second crossing 0 after the capture's own");
  spy.check_playback("PLAY during a capture", capture.start, playback.start);
  int held = 0, live = 0, unheld = 0;
  const int held_missing = spy.missing(playback.start + kSpan, release, true, held);
  env.check(held > 0 && held_missing == held,
            "every lane missing in the " + std::to_string(held) + " crossings of the hold, " +
                std::to_string(held_missing) + " seen");
  const int live_missing = spy.missing(release + 11, env.cycle, false, live);
  env.check(live > 0 && live_missing == 0, "no lane held in the " + std::to_string(live) +
                                               " crossings after SPY_CTRL is written");
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0, "live lanes recovered");

  // Case 2: ARM while the playback runs. The capture waits for the playback's end, and no hold
  // follows it.
  const int64_t play_again = spy.request(2);
  const size_t second_play = spy.runs().size() - 1;
  int64_t arm_again = -1;
  spy.poll(
      "ARM during a playback",
      [&] { return arm_again >= 0 && env.cycle > arm_again + 3 * kOrbitCycles + 80; },
      [&](const SpyTable::Read& r) {
        if (arm_again < 0 && r.address == kStatus && (r.value >> 8 & 1))
          arm_again = spy.request(1);
      });
  spy.check_reads("ARM during a playback");
  if (spy.runs().size() != second_play + 2) return;
  const SpyTable::Run replay = spy.runs()[second_play];
  const SpyTable::Run recapture = spy.runs()[second_play + 1];
  std::printf("case 2: PLAY written at %lld, playback from %lld, ARM written at %lld, capture "
              "from %lld\n",
              static_cast<long long>(play_again), static_cast<long long>(replay.start),
              static_cast<long long>(arm_again), static_cast<long long>(recapture.start));
  env.check(arm_again >= 0 && arm_again < replay.start + kOrbitCycles,
            "ARM written before the crossing 0 inside the playback");
  env.check(recapture.start == replay.start + 2 * kOrbitCycles,
            "capture at the second crossing 0 after the playback's own");
  spy.check_playback("ARM during a playback", capture.start, replay.start);
  const int after_missing = spy.missing(replay.start + kSpan, recapture.start, false, unheld);
  env.check(unheld > 0 && after_missing == 0,
            "no lane held in the " + std::to_string(unheld) + " crossings after the playback");
  env.check(spy.err5_seen() == 4, "ERR.5 seen after each of the four runs, " +
                                      std::to_string(spy.err5_seen()) + " times");
  std::printf("spy_ctrl_meet: %zu reads against the spy table, %d crossings held after the first "
              "playback, %d live after SPY_CTRL was written, %d live after the second playback\n",
              spy.reads(), held, live, unheld);
}

// SPY_CTRL written around the lane hold after a playback: the running capture's or playback's
// own bit again during it, PLAY and then ARM in the hold, and 0 during a playback. Reads of
// SPY_CTRL, STATUS and ERR are checked against the spy table, in which only PLAY and ARM
// written in the hold ask for a run.
void test_spy_hold_release(Env& env) {
  constexpr int64_t kOrbitCycles = SpyTable::kOrbitCycles;
  constexpr int64_t kSpan = SpyTable::kSpan, kDone = SpyTable::kDone;
  SpyTable spy(env);
  bring_up(env, SpyTable::kOrbitLen, standard_bank(env));
  env.run(2 * kOrbitCycles);

  // The last requested run, placed and started more than the given cycles ago
  auto past = [&](int64_t cycles) {
    const int64_t start = spy.last_start();
    return start >= 0 && env.cycle > start + cycles;
  };
  // A run of the given command, with one write of SPY_CTRL from a random cycle of it on, well
  // before its end, polled until the given cycles after its start. Returns the write's cycle.
  auto write_during = [&](const std::string& name, uint32_t command, uint32_t data,
                          int64_t until) {
    spy.request(command);
    int64_t written = -1;
    const int64_t offset = env.rng.uniform(200, 300);
    spy.poll(
        name, [&] { return written >= 0 && past(until); },
        [&](const SpyTable::Read&) {
          if (written < 0 && past(offset)) written = spy.write(kSpyCtrl, data);
        });
    spy.check_reads(name);
    return written;
  };

  // Case 1: ARM written again while its own capture runs
  const size_t first = spy.runs().size();
  const int64_t arm_again = write_during("ARM during its capture", 1, 1, 2 * kOrbitCycles + 40);

  // Case 2: PLAY written again while its own playback runs
  const int64_t play_again =
      write_during("PLAY during its playback", 2, 2, 2 * kOrbitCycles + 40);

  // Case 3: PLAY written in the hold, early in an orbit so that live crossings come before the
  // playback it asks for
  env.wait_launch(6);
  const int64_t play_in_hold = spy.request(2);
  spy.poll("PLAY in the hold", [&] { return past(kDone + 3 * 11); }, [](const SpyTable::Read&) {});
  spy.check_reads("PLAY in the hold");

  // Case 4: ARM written in the hold after that playback
  env.wait_launch(6);
  const int64_t arm_in_hold = spy.request(1);
  spy.poll("ARM in the hold", [&] { return past(kDone + 20); }, [](const SpyTable::Read&) {});
  spy.check_reads("ARM in the hold");

  // Case 5: 0 written while a playback of the new capture runs, polled until the frames of the
  // crossings after it are out
  const int64_t cleared =
      write_during("0 during a playback", 2, 0, kSpan + OUT_LATENCY + 11 * 8);

  if (spy.runs().size() != first + 5) return;
  const SpyTable::Run capture = spy.runs()[first], playback = spy.runs()[first + 1];
  const SpyTable::Run replay = spy.runs()[first + 2], recapture = spy.runs()[first + 3];
  const SpyTable::Run last = spy.runs()[first + 4];
  std::printf("capture from %lld, ARM again at %lld\n", static_cast<long long>(capture.start),
              static_cast<long long>(arm_again));
  std::printf("playback from %lld, PLAY again at %lld, PLAY in the hold at %lld\n",
              static_cast<long long>(playback.start), static_cast<long long>(play_again),
              static_cast<long long>(play_in_hold));
  std::printf("playback from %lld, ARM in the hold at %lld, capture from %lld\n",
              static_cast<long long>(replay.start), static_cast<long long>(arm_in_hold),
              static_cast<long long>(recapture.start));
  std::printf("playback from %lld, 0 written at %lld\n", static_cast<long long>(last.start),
              static_cast<long long>(cleared));

  // Writes of the running bit or of 0 completed during their runs, and the crossing 0 after
  // each of those runs was polled where a second run would show in STATUS
  env.check(arm_again > capture.start + 4 && arm_again < capture.start + kSpan,
            "ARM written again during its capture");
  env.check(play_again > playback.start + 4 && play_again <= playback.start + kSpan,
            "PLAY written again during its playback");
  env.check(cleared > last.start + 4 && cleared <= last.start + kSpan,
            "0 written during the playback");
  for (const SpyTable::Run& run : {capture, playback}) {
    const int64_t next = run.start + 2 * kOrbitCycles;
    env.check(spy.reads_in(kStatus, next + 4, next + kDone - 1) > 0,
              "STATUS read where a second " + std::string(run.capture ? "capture" : "playback") +
                  " from " + std::to_string(next) + " would show");
  }

  // The captures took live frames, and each playback reproduces the capture before it
  int crossings = 0;
  const int capture_missing = spy.missing(capture.start, capture.start + 11 * SPY_DEPTH, false,
                                          crossings);
  env.check(crossings == SPY_DEPTH && capture_missing == 0, "first capture of live frames");
  spy.check_playback("PLAY again during its playback", capture.start, playback.start);
  spy.check_playback("PLAY in the hold", capture.start, replay.start);
  spy.check_playback("0 during a playback", recapture.start, last.start);

  // Every lane held from the end of each playback with PLAY set to the next SPY_CTRL write,
  // and live from the crossing after that write, through the capture that ARM asked for
  int held = 0, held_again = 0, live = 0, live_again = 0, unheld = 0;
  const int held_missing = spy.missing(playback.start + kSpan, play_in_hold, true, held);
  env.check(held > 0 && held_missing == held,
            "every lane missing in the " + std::to_string(held) + " crossings of the first hold");
  const int live_missing = spy.missing(play_in_hold + 11, replay.start, false, live);
  env.check(live > 0 && live_missing == 0, "no lane missing in the " + std::to_string(live) +
                                               " crossings from PLAY in the hold to its playback");
  const int again_missing = spy.missing(replay.start + kSpan, arm_in_hold, true, held_again);
  env.check(held_again > 0 && again_missing == held_again,
            "every lane missing in the " + std::to_string(held_again) +
                " crossings of the second hold");
  const int64_t recapture_end = recapture.start + 11 * SPY_DEPTH;
  const int live_again_missing = spy.missing(arm_in_hold + 11, recapture_end, false, live_again);
  env.check(live_again > SPY_DEPTH && live_again_missing == 0,
            "no lane missing in the " + std::to_string(live_again) +
                " crossings from ARM in the hold through its capture");
  const int unheld_missing = spy.missing(last.start + kSpan, env.cycle, false, unheld);
  env.check(unheld > 0 && unheld_missing == 0,
            "no lane missing in the " + std::to_string(unheld) +
                " crossings after the playback that 0 was written during");
  env.check(spy.err5_seen() == 5, "ERR.5 seen after each of the five runs, " +
                                      std::to_string(spy.err5_seen()) + " times");
  std::printf("spy_hold_release: %zu reads against the spy table, %d and %d crossings held, %d "
              "and %d live after the writes in the holds, %d live after the last playback\n",
              spy.reads(), held, held_again, live, live_again, unheld);
}

// One SPY_CTRL write around the end of a playback: by T_0 + 11·SPY_DEPTH + 7 it decides the
// lane hold, after that it ends the hold, and up to + 10 PLAY is the playback's own bit. The
// orbit has SPY_DEPTH + 1 crossings, so the next crossing 0 is launched in + 11, where PLAY
// clears, and a PLAY written in that cycle starts a playback at that launch. Each case asks
// for the playback of the next one as soon as its write has acted, and its frames are
// checked at the end.
void test_spy_hold_edges(Env& env) {
  constexpr uint32_t kOrbitLen = SPY_DEPTH + 1;
  constexpr int64_t kOrbitCycles = 11 * kOrbitLen;
  constexpr int64_t kSpan = SpyTable::kSpan, kDone = SpyTable::kDone;
  static_assert(kOrbitCycles == kDone - 1, "crossing 0 launched where PLAY clears");
  SpyTable spy(env);
  bring_up(env, kOrbitLen, standard_bank(env));
  env.run(kOrbitCycles);

  auto past = [&](int64_t cycles) {
    const int64_t start = spy.last_start();
    return start >= 0 && env.cycle > start + cycles;
  };
  const auto any = [](const SpyTable::Read&) {};
  // LANE_STICKY0 and LANE_STICKY1, checked against the model as every read, and whether every
  // lane is sticky
  auto sticky = [&] {
    const uint32_t low = env.apb_read(kSticky0), high = env.apb_read(kSticky1);
    return low == 0xFFFFFFFFu && high == 0xF;
  };

  spy.request(1);
  const size_t first = spy.runs().size() - 1;
  spy.poll("capture", [&] { return past(kDone + 10); }, any);
  spy.request(2);

  // The second playback of PLAY in + 11 and + 12 is the playback of the case after it. PLAY
  // written in the hold ends it and asks for the next playback.
  struct Case {
    uint32_t data;
    int offset;
    int64_t start, end, release;
  };
  std::vector<Case> cases = {{2, 11}, {2, 12}, {2, 7}, {0, 7}, {2, 8}, {0, 8}, {2, 10}};
  for (Case& c : cases) {
    const std::string name = std::to_string(c.data) + " written at T_0 + 11·SPY_DEPTH + " +
                             std::to_string(c.offset);
    const bool last = &c == &cases.back();
    spy.poll(name, [&] { return past(kSpan - 60); }, any);
    c.start = spy.runs().back().start;
    c.end = c.start + 11 * SPY_DEPTH + c.offset;
    c.release = -1;
    if (c.data == 2 && c.offset >= 11) {
      spy.request(2, c.end);
    } else if (c.data == 2 && c.offset == 7) {
      spy.write(kSpyCtrl, c.data, c.end);
      spy.poll(name, [&] { return past(kDone + 3 * 11); }, any);
      env.check(sticky(), name + ": every lane sticky in the hold");
      c.release = spy.request(2);
    } else {
      spy.write(kSpyCtrl, c.data, c.end);
      spy.poll(name, [&] { return past(kDone + 10); }, any);
      sticky();
      if (!last) spy.request(2);
    }
    spy.check_reads(name);
    std::printf("%s: playback from %lld, write at %lld\n", name.c_str(),
                static_cast<long long>(c.start), static_cast<long long>(c.end));
  }
  spy.poll("last case", [&] { return past(kSpan + 11 * 6 + OUT_LATENCY + 20); }, any);
  sticky();
  spy.check_reads("last case");
  if (spy.runs().size() != first + 1 + cases.size()) {
    env.check(false, std::to_string(spy.runs().size() - first) + " runs placed");
    return;
  }

  // Crossings after each playback, by the frames that the block sent
  const int64_t capture = spy.runs()[first].start;
  for (size_t i = 0; i < cases.size(); ++i) {
    const Case& c = cases[i];
    const std::string name = std::to_string(c.data) + " written at T_0 + 11·SPY_DEPTH + " +
                             std::to_string(c.offset);
    const bool last = i + 1 == cases.size();
    const int64_t next = last ? env.cycle : cases[i + 1].start;
    spy.check_playback(name, capture, c.start);
    int crossings = 0, live = 0;
    if (c.data == 2 && c.offset >= 11) {
      env.check(next == (c.offset == 11 ? c.end : c.start + 2 * kOrbitCycles),
                name + ": second playback from " + std::to_string(next));
    } else {
      const int64_t x0 = c.start + kOrbitCycles;
      env.check(spy.reads_in(kStatus, x0 + 4, x0 + kDone - 1) > 0,
                name + ": STATUS read where a second playback from " + std::to_string(x0) +
                    " would show");
      env.check(last || next == c.start + 2 * kOrbitCycles,
                name + ": next playback from " + std::to_string(next));
    }
    int64_t live_from = c.start + kSpan;
    if (c.release >= 0) {
      const int missing = spy.missing(c.start + kSpan, c.release, true, crossings);
      env.check(crossings > 0 && missing == crossings,
                name + ": every lane missing in the " + std::to_string(crossings) +
                    " crossings of the hold, " + std::to_string(missing) + " seen");
      live_from = c.release + 11;
    }
    if (c.offset == 12) {
      const int missing = spy.missing(c.start + kSpan, c.end + 8, true, crossings);
      env.check(crossings == 1 && missing == 1,
                name + ": every lane missing in the crossing launched in + 11");
      live_from = c.end;
    }
    if (c.offset == 11) continue;
    const int late = spy.missing(live_from, next, false, live);
    env.check(live > 0 && late == 0, name + ": no lane missing in the " + std::to_string(live) +
                                         " crossings before the next playback, " +
                                         std::to_string(late) + " seen");
  }
  env.check(spy.err5_seen() == 8, "ERR.5 seen after each of the eight runs, " +
                                      std::to_string(spy.err5_seen()) + " times");
  std::printf("spy_hold_edges: %zu reads against the spy table\n", spy.reads());
}

// Captures that start while lanes still wait for their next header after a playback, with lane
// skews 0 to 8 and noise on idle link words. Case 1, at ORBIT_LEN 33: ARM written during a
// playback, so that no hold follows and the capture starts at the crossing 0 three cycles after
// it. Case 2, at ORBIT_LEN 40: ARM written in the hold, completing 8 cycles before the
// crossing-0 launch at which the capture starts. In each capture a lane must read idle until its
// crossing-0 header in word skew, unless it took the header of the crossing before live.
void test_spy_capture_not_live(Env& env) {
  SpyTable spy(env);
  for (int lane = 0; lane < kLanes; ++lane) env.skew[lane] = lane % 9;
  env.lanes.quiet_idle = false;

  auto run_started = [&](const std::string& what) {
    env.run_until([&] { return spy.last_start() >= 0; }, 3 * 11 * 40, what);
    return spy.last_start();
  };
  auto run_done = [&](const std::string& what) {
    env.run_until([&] { return env.apb_read(kSpyCtrl) == 0; }, 3 * 11 * 40, what);
  };

  // Words 0 to skew of every lane, up to its crossing-0 header, which the model checks as it
  // checks every read. Each lane waits for a header from lead cycles before the capture's
  // crossing 0, so it takes the header of the crossing before, in word skew − 11, live only if
  // the skew is 11 − lead or more.
  auto read_back = [&](const std::string& name, int lead) {
    struct Word {
      int lane, index;
      std::shared_ptr<ApbTxn> data, flags;
    };
    std::vector<Word> words;
    for (int lane = 0; lane < kLanes; ++lane)
      for (int i = 0; i <= env.skew[lane]; ++i) {
        const uint32_t address = kSpyData + 8 * (512 * lane + i);
        words.push_back({lane, i, env.apb_post(false, address), env.apb_post(false, address + 4)});
      }
    env.apb_wait();
    int differ = 0, wrong = 0, waiting = 0;
    for (const Word& w : words) {
      const uint32_t index = 512 * w.lane + w.index;
      differ += w.data->rdata != env.model.spy_data[index] ||
                w.flags->rdata != env.model.spy_flags[index];
      const int skew = env.skew[w.lane];
      const bool live = skew >= 11 - lead;
      waiting += !live && w.index == 0;
      uint32_t flags = live ? 1 : 0;
      if (w.index == skew) flags = 3;
      const bool idle_wrong = flags == 0 && w.data->rdata != 0;
      if (w.flags->rdata == flags && !idle_wrong) continue;
      if (++wrong <= 6)
        env.check(false, name + ": lane " + std::to_string(w.lane) + " (skew " +
                             std::to_string(skew) + ") word " + std::to_string(w.index) +
                             " reads flags " + std::to_string(w.flags->rdata) + " data " +
                             hex_of(w.data->rdata) + ", expected flags " + std::to_string(flags) +
                             (flags == 0 ? " data 0" : ""));
    }
    env.check(differ == 0, name + ": " + std::to_string(differ) + " of " +
                               std::to_string(words.size()) +
                               " words differ from the model's record");
    env.check(wrong == 0, name + ": " + std::to_string(wrong) + " words wrong ahead of the header");
    std::printf("%s: %zu words read back, %d lanes waiting at the capture's start, %d differ from "
                "the model, %d wrong ahead of the header\n",
                name.c_str(), words.size(), waiting, differ, wrong);
  };

  // Crossing 32, whose frames start in the capture and end after it, must have every lane good
  auto crossing_32 = [&](const std::string& name, int64_t capture) {
    int crossings = 0;
    const int bad = spy.missing(capture + 11 * 32, capture + 11 * 32 + 9, false, crossings);
    env.check(crossings == 1 && bad == 0, name + ": crossing 32 of the capture without error");
  };

  // Each capture is read back and played back, and its crossing 32 checked
  auto replay_case = [&](const std::string& name, int64_t capture, int lead) {
    read_back(name, lead);
    spy.request(2);
    const int64_t play = run_started("playback of " + name);
    run_done("playback of " + name);
    env.run(OUT_LATENCY + 40);
    write_at(env, kSpyCtrl, 0, 1);
    spy.check_playback(name, capture, play);
    crossing_32(name, capture);
    return play;
  };

  // Case 1
  bring_up(env, 33, standard_bank(env));
  env.run(11 * 33);
  spy.request(1);
  const int64_t first = run_started("first capture");
  run_done("first capture");
  spy.request(2);
  const int64_t play = run_started("playback with ARM");
  env.run(100);
  const int64_t arm = spy.request(1);
  env.check(arm <= play + 11 * 32 + 7, "ARM completes by T_0 + 11·SPY_DEPTH + 7");
  const int64_t capture = run_started("capture after a playback with no hold");
  env.check(capture == play + 11 * 33, "capture three cycles after the playback");
  run_done("capture after a playback with no hold");
  const int64_t replay = replay_case("case 1", capture, 3);

  // Case 2
  env.apb_write(kOrbitLen, 40);
  write_at(env, kCtrl, 2, 10);
  finish_resync(env, 0);
  spy.request(2);
  const int64_t held = run_started("playback into the hold");
  run_done("playback into the hold");
  const int64_t launch = held + 11 * 40;
  spy.request(1, launch - 8);
  env.check(run_started("capture after the hold") == launch, "capture at the launch after ARM");
  run_done("capture after the hold");
  const int64_t played = replay_case("case 2", launch, 8);
  std::printf("spy_capture_not_live: captures from %lld and %lld, played from %lld and %lld, first "
              "capture from %lld\n",
              static_cast<long long>(capture), static_cast<long long>(launch),
              static_cast<long long>(replay), static_cast<long long>(played),
              static_cast<long long>(first));
}

}  // namespace tsk
