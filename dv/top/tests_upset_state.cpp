// Upsets in three-copy registers and count RAMs, servo passes over bad words, and reset

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "chip.h"
#include "tests_common.h"
#include "upset_state.h"

namespace tsk {

using namespace addr;

namespace {

uint32_t code_mask(int table) { return (uint32_t(1) << (table_shape(table).field + 6)) - 1; }

std::string place_text(const WordPlace& p) {
  return std::string(table_shape(p.table).name) + " copy " + std::to_string(p.copy) + " word " +
         std::to_string(p.addr);
}

void run_mem_init(Env& env) {
  env.apb_write(kCtrl, 4, 0);
  env.run_until([&] { return !env.model.mem_init_running(); }, 9000, "the end of MEM_INIT");
}

int64_t write_upset_en(Env& env, bool on) {
  auto t = env.apb_post(true, kUpsetCtrl, on ? 1 : 0);
  env.run_until([&] { return t->done; }, 2000, "UPSET_EN write");
  env.check(!t->slverr, "UPSET_EN write accepted");
  return t->end;
}

// Reset, MEM_INIT, ORBIT_LEN 32, the sparse LUT entries in both banks, synchronization and
// UPSET_EN, returning the cycle in which the UPSET_EN write completed
int64_t bring_up_protected(Env& env, const Bank& bank) {
  env.events.sparse_luts = true;
  env.reset();
  env.run(2);
  run_mem_init(env);
  env.apb_write(kOrbitLen, 32);
  env.load_bank(bank);
  env.traffic(true);
  env.bc0_at(env.cycle + 7);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
  return write_upset_en(env, true);
}

int64_t next_orbit(Env& env) {
  const int64_t before = env.model.last_x0_launch();
  env.run_until([&] { return env.model.last_x0_launch() != before; }, 11 * 4096 + 400,
                "a crossing-0 launch");
  return env.model.last_x0_launch();
}

void run_to(Env& env, int64_t cycle) {
  if (cycle > env.cycle) env.run(cycle - env.cycle);
}

void clear_reports(Env& env) {
  env.apb_write(kUpsetCorr, 0, 0);
  env.apb_write(kUpsetUncorr, 0, 0);
  env.apb_write(kUpsetLoc, 0, 0);
}

void expect_count(Env& env, uint32_t address, uint32_t expect, const std::string& what) {
  const uint32_t seen = env.apb_read(address, 0);
  env.check(seen == expect, what + " reads " + std::to_string(seen) + ", expected " +
                                std::to_string(expect));
}

void expect_location(Env& env, const std::vector<WordPlace>& places, const std::string& what) {
  const uint32_t seen = env.apb_read(kUpsetLoc, 0);
  std::string names;
  bool ok = false;
  for (const WordPlace& p : places) {
    ok = ok || seen == upset_loc_value(p);
    names += " " + place_text(p);
  }
  env.check(ok, what + ": UPSET_LOC reads " + hex_of(seen) + ", expected one of" + names);
}

uint32_t stored(Env& env, const WordPlace& place) {
  return uint32_t(env.backdoor().read(place)) & code_mask(place.table);
}

// Channel of a lane, tower and depth cell
int channel_of(int lane, int tower, int depth) { return 128 * lane + 8 * tower + depth; }

WordPlace offset_place(int bank, int channel) {
  return entry_places(kTableOffset, bank, channel).front();
}

WordPlace count_place(int channel) {
  return WordPlace{kTableServoCount, channel / 256, channel % 256};
}

int32_t offset_field(Env& env, const WordPlace& place) {
  return sign_extend(secded_decode(stored(env, place), 16).field, 16);
}

}  // namespace

// Upset rain of the acceptance runs

void UpsetRain::start(int64_t walk_start) {
  walk_start_ = walk_start;
  running_ = true;
}

uint64_t UpsetRain::total() const {
  uint64_t n = 0;
  for (uint64_t h : hits) n += h;
  return n;
}

std::string UpsetRain::text() const {
  std::string t;
  for (int table = 0; table < kLutTables; ++table)
    t += std::string(table ? ", " : "") + table_shape(table).name + " " +
         std::to_string(hits[table]);
  return t;
}

int64_t UpsetRain::repaired_by() const {
  int64_t last = env_.cycle;
  for (const auto& [word, deadline] : pending_) last = std::max(last, deadline);
  return last;
}

// Word that the walk reads next, from its start and its write-back steps so far
int UpsetRain::scrub_position(int scrubber, int64_t at) const {
  const int words = table_shape(scrubber < 4 ? scrubber : kTableThrDelayed).words;
  const int64_t steps = (at - walk_start_) / 11 - env_.model.scrub_writebacks(scrubber) - 1;
  return int(((steps % words) + words) % words);
}

bool UpsetRain::pick(int table, WordPlace& place) {
  const TableShape& shape = table_shape(table);
  const int scrubber = Model::scrubber_of(table);
  const int64_t now = env_.cycle;
  place.table = table;
  place.copy = env_.rng.uniform(0, shape.copies - 1);
  int ahead = 0;
  if (table == kTableOffset) {
    // The active offset bank, while a whole step lies between now and the next pass into it
    if (env_.model.servo().owned && env_.model.servo().phase != 2) return false;
    const int bank = env_.model.offset_bank();
    place.addr = 256 * bank + env_.rng.uniform(0, 255);
    ahead = shape.words;
  } else if (reach_ > 0 && reach_ < shape.words) {
    ahead = 8 + env_.rng.uniform(0, reach_);
    place.addr = (scrub_position(scrubber, now) + ahead) % shape.words;
  } else {
    place.addr = env_.rng.uniform(0, shape.words - 1);
    ahead = shape.words;
  }
  const auto key = std::make_tuple(place.table, place.copy, place.addr);
  auto found = pending_.find(key);
  if (found != pending_.end() && found->second >= now) return false;
  // Write-back steps of the other upsets ahead of it, a pass's lost steps for the offset table
  // and the first step's delay
  int64_t deadline = now + 11 * (int64_t(ahead) + outstanding_[scrubber] + 4) + 27;
  if (table == kTableOffset) deadline += 11 * 520;
  pending_[key] = deadline;
  return true;
}

void UpsetRain::launch(int64_t cycle) {
  for (auto i = pending_.begin(); i != pending_.end();) {
    if (i->second < cycle) {
      --outstanding_[Model::scrubber_of(std::get<0>(i->first))];
      i = pending_.erase(i);
    } else {
      ++i;
    }
  }
  if (!running_ || ++launches_ % spacing_) return;
  for (int tries = 0; tries < kLutTables; ++tries) {
    const int table = next_table_;
    next_table_ = (next_table_ + 1) % kLutTables;
    WordPlace place;
    if (!pick(table, place)) continue;
    const int bit = env_.rng.uniform(0, table_shape(table).field + 5);
    env_.upset_word(place, 1u << bit);
    ++outstanding_[Model::scrubber_of(table)];
    ++hits[table];
    return;
  }
}

// Three-copy registers

void test_upset_registers(Env& env) {
  Bank bank = standard_bank(env);
  set_servo(bank, ServoParams{1, 64, 0, 2, 0, 1});
  env.events.draw_channel_errors(env.rng, kServoErrorRange);
  bring_up_protected(env, bank);
  env.apb_write(kServoCtrl, 1, 0);
  clear_reports(env);
  env.apb_write(kUpsetVote, 0, 0);

  Backdoor& bd = env.backdoor();
  const auto& regs = bd.registers();
  std::printf("upset_registers: %zu three-copy registers found\n", regs.size());
  for (const Backdoor::Register& r : regs)
    std::printf("upset_registers:   %s (%d bits)\n", r.path.c_str(), r.width);

  // Classes of the specification's list, chosen by instance path. The timer, the banks and
  // the hold share one register, and so do the software registers, so every bit of each is hit.
  struct Class {
    const char* name;
    std::vector<const char*> parts;
    std::vector<int> regs;
    size_t next = 0;
  };
  std::vector<Class> classes = {
      {"banked parameters of bank 0", {"u_ctrl.u_cfg.g_bank[0]."}, {}},
      {"banked parameters of bank 1", {"u_ctrl.u_cfg.g_bank[1]."}, {}},
      {"software registers (ORBIT_LEN, IRQ_EN, ERR, UPSET_CTRL)", {"u_ctrl.u_regs."}, {}},
      {"crossing timer, configuration bank, commit and hold", {"u_ctrl.u_timer."}, {}},
      {"exchange strap in force", {"u_xchg."}, {}},
      {"output unit cycle counter and launch queue", {"u_out.", "u_sort_out."}, {}},
      {"servo state", {"u_servo."}, {}},
      {"scrub addresses and write-back flags", {"_scrub", "u_held"}, {}},
      {"snapshot request", {"u_ctrl.u_snap."}, {}},
  };
  Class held{"APB held access", {"u_ctrl.u_apb.u_access", "u_ctrl.u_apb.u_slave"}, {}};
  Class lut{"LUT bus request", {"u_ctrl.u_apb.u_lut_req"}, {}};
  auto select = [&](Class& c) {
    for (size_t i = 0; i < regs.size(); ++i)
      for (const char* part : c.parts)
        if (regs[i].path.find(part) != std::string::npos) {
          c.regs.push_back(int(i));
          break;
        }
    std::string list;
    for (int i : c.regs) list += " " + regs[size_t(i)].path;
    std::printf("upset_registers: %s:%s\n", c.name, list.empty() ? " none" : list.c_str());
    env.check(!c.regs.empty(), std::string("a three-copy register of class ") + c.name);
  };
  for (Class& c : classes) select(c);
  select(held);
  select(lut);
  classes.erase(std::remove_if(classes.begin(), classes.end(),
                               [](const Class& c) { return c.regs.empty(); }),
                classes.end());
  if (held.regs.empty() || lut.regs.empty()) return;

  // One copy of one register per hit. The vote repairs a copy at the next edge, and a register
  // is never hit in two cycles in a row, so that one upset has ended before the next. Each class
  // takes its registers in turn and each register its bits in turn.
  std::set<int64_t> cycles;
  std::map<std::string, uint64_t> per_class;
  std::map<int, int> next_bit;
  std::map<int, int64_t> last_hit;
  auto hit = [&](Class& c) {
    const int reg = c.regs[c.next % c.regs.size()];
    auto found = last_hit.find(reg);
    if (found != last_hit.end() && found->second >= env.cycle - 1) return;
    ++c.next;
    last_hit[reg] = env.cycle;
    const int bit = next_bit[reg]++ % regs[size_t(reg)].width;
    env.upset_register(reg, env.rng.uniform(0, 2), bit);
    cycles.insert(env.cycle);
    ++per_class[c.name];
  };

  // Traffic with upsets in every class in most cycles, until every bit has been hit
  size_t widest = 0;
  for (const Class& c : classes) {
    size_t bits = 0;
    for (int reg : c.regs) bits += size_t(regs[size_t(reg)].width);
    widest = std::max(widest, bits);
  }
  uint64_t swept = 0;
  while (swept < 2 * widest) {
    env.run(1);
    if (!env.rng.chance(0.7)) continue;
    for (Class& c : classes) hit(c);
    ++swept;
  }
  env.run(352);

  // A write held by the swap, hit while it waits
  env.apb_write(kCtrl, 1, 0);
  const int before = env.model.active_bank();
  env.run_until([&] { return env.model.active_bank() != before; }, 11 * 32 + 40, "swap");
  const int shadow = env.model.active_bank() ^ 1;
  auto write = env.apb_post(true, kSeedThr, env.loaded[shadow].seed_thr, 0xF, 0);
  env.run_until([&] { return write->setup > 0; }, 100, "held write setup");
  env.check(env.model.hold(), "the write is held");
  uint64_t held_hits = 0;
  while (!write->done) {
    env.run(1);
    if (!write->done && env.cycle % 3 == 0) {
      hit(held);
      ++held_hits;
    }
  }
  env.check(!write->slverr && held_hits >= 20, "held write completes after " +
                                                   std::to_string(held_hits) + " hits");

  // LUT reads, hit while the request waits
  uint64_t lut_hits = 0;
  for (int n = 0; n < 12; ++n) {
    const uint32_t entry = uint32_t(env.rng.uniform(0, kThrEntries - 1));
    auto read = env.apb_post(false, kThrDelayed + 4 * entry, 0, 0xF, 0);
    while (!read->done) {
      env.run(1);
      if (!read->done && read->setup > 0 && env.cycle > read->setup) {
        hit(lut);
        ++lut_hits;
      }
    }
    env.check(!read->slverr && read->rdata == (env.loaded[shadow].thr_delayed[entry] & 0x3FFFF),
              "THR_DELAYED read during hits");
  }
  env.check(lut_hits >= 12, "LUT requests hit " + std::to_string(lut_hits) + " times");

  // A few more crossings, then the counts
  env.run(400);
  std::string summary;
  for (const auto& [name, n] : per_class) summary += " " + name + " " + std::to_string(n) + ",";
  std::printf("upset_registers: hits by class:%s in %zu cycles\n", summary.c_str(), cycles.size());
  expect_count(env, kUpsetVote, uint32_t(cycles.size()), "UPSET_VOTE");
  expect_count(env, kUpsetCorr, 0, "UPSET_CORR");
  expect_count(env, kUpsetUncorr, 0, "UPSET_UNCORR");
}

// Servo passes over uncorrectable words

void test_upset_servo(Env& env) {
  Bank bank = standard_bank(env);
  const ServoParams params{1, 64, 0, 4, 0, 1};
  set_servo(bank, params);
  env.events.draw_channel_errors(env.rng, kServoErrorRange);

  // The last eight crossings of every orbit carry no cell on one lane, so that no increment of
  // its count words is in flight when one of them is hit ahead of a pass
  const int quiet_lane = env.rng.uniform(0, kLanes - 1);
  env.edit_event = [&](Event& ev, uint32_t crossing) {
    if (crossing < 24) return;
    ev.cells[size_t(quiet_lane)].clear();
    ev.count[size_t(quiet_lane)] = 0;
  };
  bring_up_protected(env, bank);
  env.apb_write(kServoCtrl, 1, 0);
  env.run_until([&] { return env.model.servo().phase == 2; }, 3 * 352 + 100, "first step");

  // Step pass: an uncorrectable active offset on a channel without cells, and an uncorrectable
  // count word on a channel whose counts would move it
  const int64_t pass_orbit = next_orbit(env);
  run_to(env, pass_orbit + 11 * 2);
  env.check(env.model.servo().phase == 2, "pass orbit before m = 5");
  const int active = env.model.offset_bank(), other = active ^ 1;
  const int lane_a = env.rng.uniform(0, kLanes - 1);
  const int channel_a = channel_of(lane_a, env.rng.uniform(0, 15), 3);
  int channel_b = -1;
  for (int tower = 0; tower < 16 && channel_b < 0; ++tower) {
    const int ch = channel_of(quiet_lane, tower, 0);
    const int32_t offset = offset_field(env, offset_place(active, ch));
    if (servo_decide(env.model.servo_count(ch), offset, params.step, params.dead, params.min)
            .move != 0)
      channel_b = ch;
  }
  env.check(channel_b >= 0, "a channel that the pass would move");
  if (channel_b < 0) return;
  clear_reports(env);
  const uint32_t a_other_before = stored(env, offset_place(other, channel_a));
  const int32_t b_offset = offset_field(env, offset_place(active, channel_b));
  std::printf("upset_servo: pass: offset of channel %d and count word of channel %d (L %u H %u) "
              "uncorrectable, offset bank %d\n",
              channel_a, channel_b, env.model.servo_count(channel_b) & 0xFFF,
              env.model.servo_count(channel_b) >> 12 & 0xFFF, active);
  const uint32_t steps = env.model.servo().steps;
  env.upset_word(offset_place(active, channel_a), 0x3);
  env.upset_servo_count(channel_b, 0x5);
  env.run_until([&] { return env.model.servo().steps != steps; }, 20 * 352, "servo swap");
  env.run(20);

  expect_count(env, kUpsetUncorr, 2, "UPSET_UNCORR after the pass");
  expect_count(env, kUpsetCorr, 0, "UPSET_CORR after the pass");
  expect_location(env, {offset_place(active, channel_a), count_place(channel_b)}, "pass");
  env.check(env.apb_read(kErr, 0) >> 7 & 1, "ERR.7 set");
  const uint32_t moves = env.apb_read(kServoMoves, 0), skips = env.apb_read(kServoSkips, 0);
  std::printf("upset_servo: pass: SERVO_MOVES %08x SERVO_SKIPS %08x\n", moves, skips);
  env.check(stored(env, offset_place(other, channel_a)) == a_other_before,
            "channel " + std::to_string(channel_a) + ": the pass left the other bank's word");
  env.check(offset_field(env, offset_place(other, channel_b)) == b_offset,
            "channel " + std::to_string(channel_b) + ": no move from a bad count word");
  env.check(env.model.offset_bank() == other, "swap to the bank the pass wrote");

  // Copy pass after a release, over the same kinds of word
  env.apb_write(kServoCtrl, 0, 0);
  const int64_t copy_orbit = next_orbit(env);
  run_to(env, copy_orbit + 11 * 2);
  env.check(env.model.servo().phase == 2 || env.model.servo().phase == 4,
            "copy orbit before m = 5, phase " + std::to_string(env.model.servo().phase));
  const int now_active = env.model.offset_bank(), now_other = now_active ^ 1;
  int channel_c = channel_of((lane_a + 7) % kLanes, env.rng.uniform(0, 15), 5);
  const int channel_d = channel_of(quiet_lane, env.rng.uniform(0, 15), 0);
  clear_reports(env);
  const uint32_t c_other_before = stored(env, offset_place(now_other, channel_c));
  const int32_t d_active = offset_field(env, offset_place(now_active, channel_d));
  std::printf("upset_servo: copy pass: offset of channel %d and count word of channel %d "
              "uncorrectable, offset bank %d\n",
              channel_c, channel_d, now_active);
  env.upset_word(offset_place(now_active, channel_c), 0x6);
  env.upset_servo_count(channel_d, 0x9);
  env.run_until([&] { return !env.model.servo().owned; }, 20 * 352, "give-back");
  env.run(20);

  expect_count(env, kUpsetUncorr, 2, "UPSET_UNCORR after the copy pass");
  // The walk may also find the first pass's bad word before the copy pass rewrites it
  expect_location(env,
                  {offset_place(now_active, channel_c), count_place(channel_d),
                   offset_place(active, channel_a)},
                  "copy pass");
  expect_count(env, kServoMoves, moves, "SERVO_MOVES after the copy pass");
  expect_count(env, kServoSkips, skips, "SERVO_SKIPS after the copy pass");
  env.check(stored(env, offset_place(now_other, channel_c)) == c_other_before,
            "channel " + std::to_string(channel_c) + ": the copy pass left the other bank's word");
  env.check(offset_field(env, offset_place(now_other, channel_d)) == d_active,
            "channel " + std::to_string(channel_d) + ": copied from the active bank");
  env.check(secded_decode(stored(env, offset_place(active, channel_a)), 16).state ==
                WordState::kClean,
            "channel " + std::to_string(channel_a) + ": the copy pass repaired the bad word");
  for (const WordPlace& p : {offset_place(now_other, channel_c), offset_place(now_other, channel_d),
                             offset_place(active, channel_a)})
    env.check_word(p, "after the copy pass");
}

// Histogram and servo count RAMs

namespace {

// The live histogram RAM of a slice late in an orbit: the only one of the three with counts,
// since the RAM of the orbit before has been cleared by then, and none above the model's.
// The model counts a crossing at its readout, before the block, so it may be ahead.
int live_ram(Env& env, uint32_t orbit, int slice) {
  auto found = env.model.monitor().find(orbit);
  if (found == env.model.monitor().end()) {
    env.check(false, "model counts of orbit " + std::to_string(orbit));
    return -1;
  }
  const auto& part = found->second.part[size_t(slice)];
  std::vector<int> match;
  for (int ram = 0; ram < 3; ++ram) {
    bool any = false, below = true;
    for (int ring = 0; ring < 4; ++ring)
      for (int bin = 0; bin < 64; ++bin) {
        const WordRead r =
            secded_decode(stored(env, WordPlace{kTableHist, slice, 256 * ram + 64 * ring + bin}), 24);
        any = any || r.field != 0;
        below = below && r.state == WordState::kClean && r.field <= part[size_t(ring)][size_t(bin)];
      }
    if (any && below) match.push_back(ram);
  }
  env.check(match.size() == 1, "one live histogram RAM of slice " + std::to_string(slice) +
                                   " in orbit " + std::to_string(orbit) + ", found " +
                                   std::to_string(match.size()));
  return match.size() == 1 ? match[0] : -1;
}

uint32_t hist_address(int row, int bin) { return kHist + 4 * uint32_t(64 * row + bin); }

}  // namespace

void test_upset_counts(Env& env) {
  Bank bank = standard_bank(env);
  const int slice = env.rng.uniform(0, 17);
  const int lane = 2 * slice;
  const int row = 4 * (lane / 6), col = 4 * (lane % 6);
  constexpr uint32_t kEnergy = 3 * kEnergyStep + kEnergyStep / 2;

  // In the quiet window the slice's first lane carries no cell and its second lane cells only
  // in the lower two of the slice's four rings, and one crossing afterwards the first lane
  // brings two pairs of cells that each hit one word of the upper rings, one cycle apart
  int64_t quiet_from = INT64_MAX, pair_at = -1;
  std::map<uint32_t, uint64_t> marked;  // by orbit, frames with the upset bit
  std::map<uint32_t, uint64_t> energies;
  env.edit_event = [&](Event& ev, uint32_t) {
    if (env.cycle >= quiet_from && env.cycle <= pair_at) {
      ev.cells[size_t(lane)].clear();
      ev.count[size_t(lane)] = 0;
      auto& second = ev.cells[size_t(lane + 1)];
      second.erase(std::remove_if(second.begin(), second.end(),
                                  [](const Event::Cell& c) { return c.tower < 8; }),
                   second.end());
      ev.count[size_t(lane + 1)] = uint32_t(second.size());
    }
    if (env.cycle == pair_at) {
      const Bank& b = env.loaded[env.gen_bank];
      add_cell(ev, b, row, col, kEnergy, 0);
      add_cell(ev, b, row, col, kEnergy, 0);
      add_cell(ev, b, row + 1, col, kEnergy, 0);
      add_cell(ev, b, row + 1, col, kEnergy, 0);
    }
    for (const auto& cells : ev.cells)
      for (const Event::Cell& c : cells) ++energies[c.energy];
  };
  env.on_frame = [&](const OutFrame& f, const std::array<Frame, kOutLanes>& seen) {
    if (seen[0][0] >> 14 & 1) ++marked[f.orbit];
  };
  bring_up_protected(env, bank);
  const uint32_t bin = (0u >> (bank.hist_shift & 7)) + 32;

  next_orbit(env);
  const int64_t start_o = next_orbit(env) + 11 * 32;
  quiet_from = start_o;
  pair_at = start_o + 11 * 25;
  run_to(env, start_o + 11);
  const uint32_t orbit_o = env.apb_read(kOrbit, 0);
  clear_reports(env);
  run_to(env, start_o + 11 * 24 + 5);

  // The live RAM has counts only in the lower rings, none above the model's
  const int ram = live_ram(env, orbit_o, slice);
  if (ram < 0) return;
  const WordPlace single{kTableHist, slice, 256 * ram + 64 * (row % 4) + int(bin)};
  const WordPlace twice{kTableHist, slice, 256 * ram + 64 * ((row + 1) % 4) + int(bin)};
  env.check(stored(env, single) == 0 && stored(env, twice) == 0,
            "the live RAM's words are clear before the slice's first cell of the orbit");
  const int bit = env.rng.uniform(0, 29);
  env.upset_hist_word(orbit_o, slice, ram, row, int(bin), 1u << bit);
  env.upset_hist_word(orbit_o, slice, ram, row + 1, int(bin), 1u << bit | 1u << ((bit + 7) % 30));
  std::printf("upset_counts: orbit %u, slice %d, RAM %d: single upset in ring %d bin %u, double "
              "in ring %d bin %u, each word then incremented twice one cycle apart\n",
              orbit_o, slice, ram, row, bin, row + 1, bin);
  run_to(env, start_o + 11 * 27);
  env.apb_write(kMonCtrl, 1, 0);
  env.run_until([&] { return env.model.snapshot_held(); }, 3 * 352, "held snapshot");
  env.run(2);

  // A forwarded read is neither counted nor decoded again
  expect_count(env, kUpsetCorr, 1, "UPSET_CORR after the increments");
  expect_count(env, kUpsetUncorr, 1, "UPSET_UNCORR after the increments");
  expect_location(env, {twice}, "increment");
  const auto& part = env.model.monitor().at(orbit_o).part[size_t(slice)];
  env.check(part[size_t((row + 1) % 4)][bin] >= 2, "restarted word holds its two increments");
  for (const WordPlace& p : {single, twice}) {
    const WordRead r = secded_decode(stored(env, p), 24);
    const uint32_t expect = part[size_t(p.addr / 64 % 4)][size_t(p.addr % 64)];
    env.check(r.state == WordState::kClean && r.field == expect,
              place_text(p) + " holds " + std::to_string(r.field) + ", expected " +
                  std::to_string(expect));
  }
  env.apb_read(hist_address(row, int(bin)), 0);
  env.apb_read(hist_address(row + 1, int(bin)), 0);

  // Upsets in the held snapshot, found by every read
  int bin3 = 0, bin4 = 0;
  for (int b = 0; b < 64; ++b) {
    if (part[size_t((row + 2) % 4)][size_t(b)] > part[size_t((row + 2) % 4)][size_t(bin3)]) bin3 = b;
    if (part[size_t((row + 3) % 4)][size_t(b)] > part[size_t((row + 3) % 4)][size_t(bin4)]) bin4 = b;
  }
  env.check(part[size_t((row + 2) % 4)][size_t(bin3)] > 0 &&
                part[size_t((row + 3) % 4)][size_t(bin4)] > 0,
            "counted words in the snapshot");
  clear_reports(env);
  const WordPlace corrected{kTableHist, slice, 256 * ram + 64 * ((row + 2) % 4) + bin3};
  const WordPlace bad{kTableHist, slice, 256 * ram + 64 * ((row + 3) % 4) + bin4};
  env.upset_hist_word(orbit_o, slice, ram, row + 2, bin3, 1u << env.rng.uniform(0, 29));
  env.upset_hist_word(orbit_o, slice, ram, row + 3, bin4, 0x30000);
  env.apb_write(kErr, 1u << 4, 0);
  env.apb_read(hist_address(row + 2, bin3), 0);
  env.apb_read(hist_address(row + 2, bin3), 0);
  const uint32_t value = env.apb_read(hist_address(row + 3, bin4), 1);
  env.check(value == 0, "a read of an uncorrectable histogram word returns 0");
  env.check(env.apb_read(kErr, 0) >> 4 & 1, "ERR.4 after the uncorrectable read");
  expect_count(env, kUpsetCorr, 2, "UPSET_CORR after two reads of a corrected word");
  expect_count(env, kUpsetUncorr, 1, "UPSET_UNCORR after a read of an uncorrectable word");
  expect_location(env, {bad}, "snapshot read");
  env.check(stored(env, corrected) != secded_encode(part[size_t((row + 2) % 4)][size_t(bin3)], 24),
            "a read leaves the held word as it is");
  env.apb_write(kMonCtrl, 2, 0);

  // An uncorrectable weight word of a common energy in every copy, and the frames it marks
  uint32_t common = 0;
  uint64_t most = 0;
  for (const auto& [e, n] : energies)
    if (n > most && e >= bank.e_min) {
      most = n;
      common = e;
    }
  // The word goes bad in the shadow bank, which no crossing reads until the swap makes it
  // active at the start of orbit q
  next_orbit(env);
  run_to(env, env.model.last_x0_launch() + 11 * 2);
  for (const WordPlace& p : entry_places(kTableWeight, env.model.active_bank() ^ 1, int(common)))
    env.upset_word(p, 0x11);
  env.apb_write(kCtrl, 1, 0);
  const uint32_t orbit_q = env.apb_read(kOrbit, 0) + 1;
  const int64_t start_q = next_orbit(env);
  run_to(env, start_q + 11 * 10);
  env.check(env.apb_read(kOrbit, 0) == orbit_q, "orbit q");
  env.apb_write(kMonCtrl, 1, 0);
  env.run_until([&] { return env.model.snapshot_held(); }, 3 * 352, "held snapshot");
  env.run(OUT_LATENCY);
  const uint32_t snap_upset = env.apb_read(kSnapUpset, 0);
  std::printf("upset_counts: WEIGHT entry %u bad in every copy of the bank that orbit %u runs on, "
              "%llu frames with the upset bit, SNAP_UPSET %u\n",
              common, orbit_q, static_cast<unsigned long long>(marked[orbit_q]), snap_upset);
  env.check(env.apb_read(kSnapOrbit, 0) == orbit_q, "snapshot of orbit q");
  env.check(marked[orbit_q] > 0 && marked[orbit_q - 1] == 0,
            "frames marked from the swap on, none before");
  env.check(snap_upset == marked[orbit_q], "SNAP_UPSET counts the marked frames");
  env.apb_write(kMonCtrl, 2, 0);
}

// Reset with upsets pending

void test_upset_reset(Env& env) {
  Bank bank = standard_bank(env);
  std::map<uint32_t, uint64_t> energies;
  env.edit_event = [&](Event& ev, uint32_t) {
    for (const auto& cells : ev.cells)
      for (const Event::Cell& c : cells) ++energies[c.energy];
  };
  env.events.sparse_luts = true;
  env.reset();
  env.run(2);
  run_mem_init(env);
  env.apb_write(kOrbitLen, 32);
  env.load_bank(bank);
  env.traffic(true);
  env.bc0_at(env.cycle + 7);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
  env.run(3 * 352);

  // Single upsets in the first 40 words of OFFSET copy 0, which the walk reaches first, and an
  // uncorrectable weight word in the shadow bank
  uint32_t common = 0;
  uint64_t most = 0;
  for (const auto& [e, n] : energies)
    if (n > most && e >= bank.e_min) {
      most = n;
      common = e;
    }
  std::vector<WordPlace> words;
  std::map<int, uint32_t> clean;
  for (int a = 0; a < 40; ++a) {
    const WordPlace p{kTableOffset, 0, a};
    clean[a] = stored(env, p);
    env.upset_word(p, 1u << env.rng.uniform(0, 21));
    words.push_back(p);
  }
  // Every copy, since the specification leaves open which copy an APB read decodes
  const std::vector<WordPlace> weight =
      entry_places(kTableWeight, env.model.active_bank() ^ 1, int(common));
  std::vector<uint32_t> weight_words;
  for (const WordPlace& p : weight) {
    env.upset_word(p, 0x41);
    weight_words.push_back(stored(env, p));
  }
  write_upset_en(env, true);
  env.run(11 * 13 + 5);

  // Reset in mid-traffic, with a write-back held or about to be
  env.reset();
  BurstStats stats;
  Burst burst(env, stats);
  burst.read(kUpsetCtrl, 0);
  burst.read(kUpsetCorr, 0);
  burst.read(kUpsetUncorr, 0);
  burst.read(kUpsetLoc, 0);
  burst.read(kUpsetVote, 0);
  burst.read(kErr, 0);
  run_from_edge_3(env, burst, "upset registers after reset");

  // Tables kept: every upset word is either still upset or repaired
  int still = 0, repaired = 0;
  for (const WordPlace& p : words) {
    const uint32_t now = stored(env, p), before = env.model.stored_word(p);
    if (now == clean[p.addr]) {
      ++repaired;
      if (before != now) env.model.set_stored_word(p, now);
    } else {
      ++still;
      env.check(now == before, place_text(p) + " keeps its upset word through reset");
    }
  }
  for (size_t i = 0; i < weight.size(); ++i)
    env.check(stored(env, weight[i]) == weight_words[i], "the uncorrectable weight words are kept");
  std::printf("upset_reset: of 40 single upsets, %d repaired before reset and %d kept\n",
              repaired, still);
  env.check(repaired > 0 && still > 0, "reset cuts the walk short");

  // Synchronize again: the walk restarts at 0 and repairs the rest, and a read of the kept bad
  // word finds it
  env.apb_write(kOrbitLen, 32);
  env.bc0_at(env.cycle + 7);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
  write_upset_en(env, true);
  env.run(11 * 100);
  expect_count(env, kUpsetCorr, uint32_t(still), "UPSET_CORR after the walk");
  for (const WordPlace& p : words) env.check_word(p, "after the walk");
  env.check(env.model.active_bank() == 0, "bank 0 active after reset");
  const uint32_t value = env.apb_read(kWeight + 4 * common, 1);
  env.check(value == 0, "a read of the bad weight entry returns 0");
  expect_count(env, kUpsetUncorr, 1, "UPSET_UNCORR after the read");
  expect_location(env, weight, "after reset");
}

// Four blocks with upsets in each

void test_upset_chip(Chip& chip) {
  constexpr uint64_t kCrossings = 160;
  chip.settings.sparse_luts = true;
  chip.settings.mem_init = true;
  EventSettings& events = chip.settings.events;
  events.tau_rate = events.broad_rate = 1.0;
  events.tau_et_min = events.broad_et_min = int(kTauPhysicsEtLow);
  events.tau_et_max = events.broad_et_max = int(kTauPhysicsEtHigh);
  for (Bank& b : chip.bank) {
    b.tau_core = kTauPhysicsCore;
    b.narrow_frac = kTauPhysicsNarrowFrac;
    b.tau_et_min = kTauPhysicsCoreMin;
    for (int ring = 0; ring < kRows; ++ring)
      for (int bin = 0; bin < 16; ++bin) b.tau_iso[size_t(16 * ring + bin)] = tau_physics_iso(bin);
  }
  chip.bring_up(32);
  chip.run(352);

  // Single upsets in words of bank 0 that the traffic reads, within the first 100 words of each
  // walk, so that the scrubbers repair them within 1,300 cycles of UPSET_EN: two of every table
  // kind in every block
  std::array<std::vector<WordPlace>, kInstances> singles;
  for (int i = 0; i < kInstances; ++i) {
    Env& e = *chip.env[i];
    std::set<std::tuple<int, int, int>> taken;
    for (int table = 0; table < kLutTables; ++table)
      for (int n = 0; n < 2;) {
        WordPlace p{table, 0, 0};
        const int slice = chip.rng.uniform(0, 17);
        const uint32_t energy = uint32_t(chip.rng.uniform(0, 1)) * kEnergyStep + kEnergyStep / 2;
        switch (table) {
          case kTableOffset:
            p.copy = slice;
            p.addr = 8 * chip.rng.uniform(0, 11);
            break;
          case kTableWalk:
            p.copy = slice;
            p.addr = int(energy >> 2);
            break;
          case kTablePath:
            p.copy = slice;
            p.addr = chip.rng.uniform(0, 15);
            break;
          case kTableWeight:
            p.copy = slice;
            p.addr = int(energy);
            break;
          default:
            p.copy = chip.rng.uniform(0, 1);
            p.addr = 16 * chip.rng.uniform(4, 5) + chip.rng.uniform(0, 15);
            break;
        }
        if (!taken.insert({p.table, p.copy, p.addr}).second) continue;
        e.upset_word(p, 1u << chip.rng.uniform(0, table_shape(table).field + 5));
        singles[size_t(i)].push_back(p);
        ++n;
      }
  }
  chip.run(176);

  // UPSET_EN, then one-copy upsets in random three-copy registers of every block throughout
  std::vector<std::shared_ptr<ApbTxn>> enable;
  for (int i = 0; i < kInstances; ++i)
    enable.push_back(chip.env[i]->apb_post(true, kUpsetCtrl, 1, 0xF, 0));
  chip.run_until([&] { return chip.apb_idle(); }, 2000, "UPSET_EN writes");
  int64_t enabled = 0;
  for (const auto& t : enable) enabled = std::max(enabled, t->end);

  // Frames by block: the upset bit only where a crossing used the bad word
  const int bad_block = chip.rng.uniform(0, kInstances - 1);
  WordPlace bad{};
  bool bad_set = false;
  std::array<uint64_t, kInstances> frames{}, marked{}, misplaced{};
  for (int i = 0; i < kInstances; ++i)
    chip.env[i]->on_frame = [&, i](const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
      ++frames[size_t(i)];
      chip.check_towers(i, expect);
      if (expect.launch <= enabled + OUT_LATENCY) return;
      bool used = false;
      for (const UsedWord& u : expect.physics.bad)
        used = used || (bad_set && i == bad_block && u.place.table == bad.table &&
                         u.place.copy == bad.copy && u.place.addr == bad.addr);
      const bool bit = seen[0][0] >> 14 & 1;
      marked[size_t(i)] += bit;
      if (bit != used) ++misplaced[size_t(i)];
    };

  std::array<std::set<int64_t>, kInstances> vote_cycles;
  std::array<std::map<int, int64_t>, kInstances> last_hit;
  const int64_t end = chip.cycle() + 11 * int64_t(kCrossings);
  const int64_t bad_at = chip.cycle() + 11 * 32;
  while (chip.cycle() < end) {
    chip.run(1);
    for (int i = 0; i < kInstances; ++i) {
      if (!chip.rng.chance(0.03)) continue;
      Env& e = *chip.env[i];
      const auto& regs = e.backdoor().registers();
      const int reg = chip.rng.uniform(0, int(regs.size()) - 1);
      int64_t& last = last_hit[size_t(i)][reg];
      if (last >= e.cycle - 1) continue;
      last = e.cycle;
      e.upset_register(reg, chip.rng.uniform(0, 2), chip.rng.uniform(0, regs[size_t(reg)].width - 1));
      vote_cycles[size_t(i)].insert(e.cycle);
    }
    if (!bad_set && chip.cycle() >= bad_at) {
      // A double upset in the weight word of a common energy, in one slice of one block, in its
      // shadow bank, which a commit then makes active
      Env& e = *chip.env[bad_block];
      bad = WordPlace{kTableWeight, chip.rng.uniform(0, 17),
                      4096 * (e.model.active_bank() ^ 1) + int(kEnergyStep / 2)};
      e.upset_word(bad, 0x101);
      chip.post_write(bad_block, kCtrl, 1);
      bad_set = true;
    }
  }
  chip.run(1);
  chip.traffic(false);
  chip.run(OUT_LATENCY + 40);

  for (int i = 0; i < kInstances; ++i) {
    const std::string who(1, chip.inst[i].name);
    const uint32_t corrected = chip.apb_read(i, kUpsetCorr);
    const uint32_t uncorrectable = chip.apb_read(i, kUpsetUncorr);
    const uint32_t location = chip.apb_read(i, kUpsetLoc);
    const uint32_t vote = chip.apb_read(i, kUpsetVote);
    const uint32_t err = chip.apb_read(i, kErr);
    std::printf("upset_chip: %s: %llu frames, %llu with the upset bit, %zu single upsets, "
                "UPSET_CORR %u, UPSET_UNCORR %u, UPSET_LOC %08x, UPSET_VOTE %u in %zu cycles hit\n",
                who.c_str(), static_cast<unsigned long long>(frames[size_t(i)]),
                static_cast<unsigned long long>(marked[size_t(i)]), singles[size_t(i)].size(),
                corrected, uncorrectable, location, vote, vote_cycles[size_t(i)].size());
    chip.check(misplaced[size_t(i)] == 0,
               who + " upset bit exactly in the frames that used the bad word, " +
                   std::to_string(misplaced[size_t(i)]) + " differ");
    chip.check(corrected == singles[size_t(i)].size(), who + " every single upset repaired once");
    chip.check(vote == vote_cycles[size_t(i)].size(), who + " UPSET_VOTE counts the cycles hit");
    for (const WordPlace& p : singles[size_t(i)])
      chip.env[i]->check_word(p, who + " after the walk");
    if (i == bad_block) {
      std::printf("upset_chip: %s: %s uncorrectable\n", who.c_str(), place_text(bad).c_str());
      chip.check(marked[size_t(i)] > 0 && uncorrectable > 0 && location == upset_loc_value(bad) &&
                     (err >> 7 & 1),
                 who + " the bad word is used, counted, located and flagged");
    } else {
      chip.check(marked[size_t(i)] == 0 && uncorrectable == 0 && location == 0 && !(err >> 7 & 1),
                 who + " no frame marked and no uncorrectable word");
    }
  }
}

}  // namespace tsk
