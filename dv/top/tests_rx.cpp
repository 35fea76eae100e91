// Top-level tests of the receiver and timing: lanes, skew, orbit lengths, bc0 and reset

#include "tests_common.h"

#include <algorithm>
#include <array>
#include <string>

namespace tsk {

using namespace addr;

void test_window_lane_error(Env& env) {
  BankSettings s;
  s.window = 1;
  Bank bank = standard_bank(env, s);
  bring_up(env, 40, bank);
  env.wait_launch(5);
  env.apb_write(kWindow, 3);
  Bank next = env.loaded[env.model.active_bank()];
  next.window = 3;
  env.loaded[env.model.active_bank() ^ 1] = next;
  env.apb_write(kCtrl, 1);
  const int old_bank = env.model.active_bank();
  env.edit_frame = [&](LaneFrame& f) {
    if ((f.crossing == 39 || f.crossing == 0) && f.lane == 4) f.words[0] ^= 1u << 24;
  };
  int seen_last = 0, seen_first = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    const uint32_t bank_bit = seen[0][0] >> 16 & 1;
    if (expect.crossing == 39 && !seen_last) {
      ++seen_last;
      env.check(bank_bit == uint32_t(old_bank), "last crossing of the old orbit on the old bank");
      env.check(expect.physics.half == 2, "old window for the last crossing");
      env.check(seen[0][0] >> 23 & 1, "lane error flagged on the last crossing");
    }
    if (expect.crossing == 0 && seen_last && !seen_first) {
      ++seen_first;
      env.check(bank_bit != uint32_t(old_bank), "first crossing of the new orbit on the new bank");
      env.check(seen[0][0] >> 23 & 1, "lane error flagged on the first crossing");
    }
  };
  env.run(11 * 90);
  env.check(seen_last && seen_first, "both boundary crossings seen");
}

void test_orbit_len(Env& env, uint32_t len) {
  bring_up(env, len, standard_bank(env));
  env.check(env.apb_read(kOrbitLenActive) == len, "ORBIT_LEN_ACTIVE");
  uint32_t firsts = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    if (expect.crossing == 0 && (seen[0][0] >> 15 & 1)) ++firsts;
  };
  const uint64_t start = env.model.launches();
  env.run_until([&] { return env.model.launches() - start >= 4 * len + 5; }, 11 * (4 * len + 8),
                "four orbits");
  for (int i = 0; i < 6; ++i) {
    env.apb_read(kCrossing);
    env.apb_read(kOrbit);
  }
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  env.check(firsts >= 4, "first-crossing flag on every orbit");
}

void test_bc0_first_cycle(Env& env) {
  // A pulse at edge 1 or 2 is lost
  env.reset();
  env.bc0_at(env.cycle + 1);
  env.run(1);
  env.bc0_at(env.cycle + 1);
  env.run(20);
  env.check(!env.model.synced(), "bc0 at edges 1 and 2 lost");
  env.check(env.apb_read(kStatus) == 0, "STATUS.SYNC low after a lost bc0");
  Bank bank = standard_bank(env);
  env.load_bank(bank);

  env.reset();
  env.traffic(true);
  env.bc0_at(env.cycle + 3);
  env.run(3);
  env.check(env.model.synced() && env.model.last_launch() == env.cycle, "synchronized at edge 3");
  env.run(11 * 100);
  env.check(env.frames_checked > 50, "frames after the earliest bc0");
}

void test_lane_errors(Env& env) {
  for (int lane = 0; lane < kLanes; ++lane) env.skew[lane] = env.rng.uniform(0, 6);
  env.skew[3] = 2;
  env.skew[5] = 0;
  bring_up(env, 300, standard_bank(env));
  auto header = [](Frame f, uint32_t word0) {
    f[0] = word0;
    return seal_frame(f);
  };
  env.edit_frame = [&](LaneFrame& f) {
    const uint32_t n = f.crossing;
    if (f.lane == 0 && (n == 10 || n == 70)) f.words[0] ^= 0x01000000;
    if (f.lane == 1 && n == 12) f.words = header(f.words, (f.words[0] & ~0x7000u) | 0x6000);
    if (f.lane == 2 && n == 14) f.length = 7;
    if (f.lane == 3 && n == 16) f.length = 12;
    if (f.lane == 3 && n > 16) f.skew = 3;
    if (f.lane == 4 && n == 18) f.words = header(f.words, (f.words[0] & ~0xFFFu) | (n + 5));
    if (f.lane == 5 && n == 20) f.skew = 9;
    if (f.lane == 6 && n >= 22 && n <= 24) f.send = false;
    if (f.lane == 9 && n == 26) f.words[7] ^= 0x40;
    if (f.lane == 12 && n == 28) f.words[0] ^= 0x00008000;  // reserved bit without a new CRC
    if (f.lane == 13 && n == 30) f.words = header(f.words, f.words[0] | 0x00FF8000);
  };
  env.on_launch = [&](int64_t, uint32_t crossing) {
    if (crossing == 32) env.lanes.stuck[7] = Stuck::kGarbage;
    if (crossing == 32) env.lanes.stuck[8] = Stuck::kLow;
    if (crossing == 45) env.lanes.stuck[7] = Stuck::kNone;
    if (crossing == 45) env.lanes.stuck[8] = Stuck::kNone;
  };
  env.skew[7] = 3;
  env.wait_launch(40);
  env.apb_read(kSticky0);
  env.apb_read(kErr);
  env.wait_launch(68);
  env.apb_read(kSticky0);
  env.apb_write(kErr, 0xFF);
  env.apb_write(kRecover, 5);
  env.wait_launch(100);
  env.run(30);
  env.check(env.apb_read(kSticky0) == 0 && env.apb_read(kSticky1) == 0, "every lane recovered");
  for (int kind = 0; kind < 6; ++kind) {
    uint64_t total = 0;
    for (int lane = 0; lane < kLanes; ++lane) total += env.model.lane_kind_total[lane][kind];
    env.check(total > 0, "error kind " + std::to_string(kind) + " exercised");
  }
  env.run(11 * 20);
}

void test_skew(Env& env) {
  for (int lane = 0; lane < kLanes; ++lane) env.skew[lane] = lane % 9;
  env.skew[33] = 9;
  env.skew[34] = 10;
  env.skew[35] = 11;
  bring_up(env, 500, standard_bank(env));
  std::array<int, kLanes> current{}, pause{};
  for (int lane = 0; lane < kLanes; ++lane) current[lane] = env.skew[lane];
  env.edit_frame = [&](LaneFrame& f) {
    if (f.lane >= 33) return;
    int& s = current[f.lane];
    s += pause[f.lane];
    pause[f.lane] = 0;
    f.skew = s;
    if (s < 8 && env.rng.chance(0.15)) {
      pause[f.lane] = env.rng.uniform(1, 8 - s);
      f.pauses.assign(kWords, 0);
      f.pauses[env.rng.uniform(0, 9)] = pause[f.lane];
    }
  };
  uint64_t frames = 0;
  env.on_frame = [&](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
    ++frames;
    env.check((seen[2][10] & 0xE) == 0xE, "lanes 33 to 35 masked");
    if (expect.seq > 2)
      env.check(seen[1][10] == 0 && (seen[2][10] & 1) == 0, "lanes with skew 0 to 8 used");
  };
  env.run(11 * 300);
  env.check(frames > 250, "frames seen");
}

void test_stuck_orbit(Env& env) {
  for (int lane = 0; lane < kLanes; ++lane) env.skew[lane] = env.rng.uniform(0, 7);
  bring_up(env, 40, standard_bank(env));
  env.on_launch = [&](int64_t, uint32_t) {
    const uint64_t n = env.model.launches();
    if (n == 20) env.lanes.stuck[10] = Stuck::kGarbage;
    if (n == 25) env.lanes.stuck[11] = Stuck::kLow;
    if (n == 85) env.lanes.stuck[10] = Stuck::kNone;
    if (n == 90) env.lanes.stuck[11] = Stuck::kNone;
  };
  env.run(11 * 60);
  env.check(env.apb_read(kSticky0) == 0xC00, "stuck lanes sticky");
  env.run(11 * 80);
  env.check(env.apb_read(kSticky0) == 0, "stuck lanes recovered");
}

void test_reset_mid_traffic(Env& env) {
  Bank bank = standard_bank(env);
  bring_up(env, 300, bank);
  env.run(11 * 100 + env.rng.uniform(0, 10));
  env.reset(4);
  env.run(OUT_LATENCY + 40);
  env.check(env.apb_read(kStatus) == 0, "not synchronized after reset");
  env.check(env.apb_read(kWindow) == 0 && env.apb_read(kTMax) == 4096, "registers back to reset");
  // Entry 72 (lane 0, tower 9, depth 0) is one that the sparse load writes
  env.check(env.apb_read(kOffset + 4 * 72) == bank.offset[72], "LUT contents kept");
  env.apb_write(kOrbitLen, 300);
  env.load_bank(bank, true, false);
  env.traffic(true);
  env.bc0_at(env.cycle + 5);
  env.run(11 * 100);
  env.check(env.frames_checked > 150, "frames before and after the reset");
}

void test_resync(Env& env) {
  bring_up(env, 50, standard_bank(env));
  env.phantom_traffic = true;
  env.wait_launch(10);
  env.bc0_at(env.cycle + 5);
  env.run(20);
  env.check(env.apb_read(kErr) & 1, "misplaced bc0 sets ERR.BC0");
  env.apb_write(kErr, 1);
  for (int round = 0; round < 2; ++round) {
    env.wait_launch(20);
    env.run(7);
    auto resync = env.apb_post(true, kCtrl, 2, 0xF, 0);
    env.run(2);
    env.check(resync->done && env.model.waiting(), "resync taken");
    env.check(env.apb_read(kCtrl) == 2, "CTRL.RESYNC reads 1 while waiting");
    env.bc0_at(env.cycle + 100);  // ignored while waiting
    const int64_t ready = std::max(env.model.drain_cycle(), env.model.last_x0_launch() + 352);
    env.run(ready - env.cycle - 30);
    env.phantom_traffic = false;
    env.run(20);
    env.bc0_at(ready + 3 + round * 7);
    env.run_until([&] { return env.model.synced(); }, 200, "resynchronization");
    env.phantom_traffic = true;
    env.apb_read(kOrbit);
    env.apb_read(kCrossing);
    env.run(11 * 60);
  }
  env.check((env.apb_read(kErr) & 1) == 0, "no BC0 error from bc0 while waiting");
}

}  // namespace tsk
