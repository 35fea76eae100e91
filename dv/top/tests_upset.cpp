// Top-level tests of upset protection

#include "tests_common.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <tuple>

namespace tsk {

using namespace addr;

namespace {

// LUT window of each table, in UPSET_LOC numbering
constexpr uint32_t kTableBase[kLutTables] = {kOffset, kWalk,      kPath,  kWeight,
                                             kThrDelayed, kThrEarly, kTauIso};

struct Injected {
  WordPlace place;
  uint32_t mask = 0;
};

std::string name_of(const WordPlace& p) {
  return std::string(table_shape(p.table).name) + " copy " + std::to_string(p.copy) + " word " +
         std::to_string(p.addr);
}

// The field that software loaded into a stored word
uint32_t loaded_field(const Env& env, const WordPlace& place) {
  int bank = 0, entry = 0;
  place_entry(place, bank, entry);
  return *bank_field(env.loaded[bank], kTableBase[place.table] + 4 * uint32_t(entry));
}

uint32_t clean_word(const Env& env, const WordPlace& place) {
  return secded_encode(loaded_field(env, place), table_shape(place.table).field);
}

// One or two distinct bits of a code word
uint32_t upset_mask(Env& env, int table, int bits) {
  const int width = table_shape(table).field + 6;
  const int a = env.rng.uniform(0, width - 1);
  if (bits == 1) return 1u << a;
  int b = env.rng.uniform(0, width - 2);
  if (b >= a) ++b;
  return 1u << a | 1u << b;
}

void inject(Env& env, const Injected& w) {
  env.upset_word(w.place, w.mask);
  env.check(env.stored_code(w.place) == env.model.stored_word(w.place),
            "backdoor reads the upset " + name_of(w.place) + " as the model holds it");
}

// Upsets of words that crossings in flight may still read. The datapath reads a crossing's
// words at times of its own within OUT_LATENCY of its launch, so the lanes go quiet first and
// no crossing in flight has a cell or a jet. The lanes miss their frames meanwhile and are
// masked for RECOVER_COUNT crossings after the traffic returns.
void quiet_inject(Env& env, const std::vector<Injected>& words) {
  env.traffic(false);
  env.run(OUT_LATENCY + 22);
  for (const Injected& w : words) inject(env, w);
  env.traffic(true);
}

void mem_init(Env& env) {
  env.apb_write(kCtrl, 4, 0);
  env.check(env.model.mem_init_running(), "MEM_INIT runs");
  env.run_until([&] { return !env.model.mem_init_running(); }, 9000, "the end of MEM_INIT");
}

// A bank of the standard registers whose tables hold zero, as MEM_INIT leaves them, except
// the weights of the sparse mode's energies and, with tau, the τ isolation table. Cells are then
// corrected by T0 alone and every jet is late, early or, at time 0, prompt, and a bring-up loads
// 64 LUT entries instead of 2,240.
Bank upset_bank(Env& env, const BankSettings& settings, bool tau) {
  Bank bank = standard_bank(env, settings);
  const Bank full = bank;
  for (auto* table : {&bank.offset, &bank.walk, &bank.path, &bank.weight, &bank.thr_delayed,
                      &bank.thr_early, &bank.tau_iso})
    std::fill(table->begin(), table->end(), 0);
  for (uint32_t energy = kEnergyStep / 2; energy < 4096; energy += kEnergyStep)
    bank.weight[energy] = full.weight[energy];
  if (tau) bank.tau_iso = full.tau_iso;
  return bank;
}

// Reset, MEM_INIT, ORBIT_LEN 32, the bank's registers and non-zero LUT entries into both banks,
// and synchronization
void load_upset_bank(Env& env, const Bank& bank) {
  env.loaded[0] = env.loaded[1] = Bank{};
  std::vector<uint32_t> addresses = bank_registers();
  for (uint32_t a : lut_entries(false))
    if (*bank_field(bank, a) != 0) addresses.push_back(a);
  env.apb_write(kOrbitLen, 32);
  env.apb_write(kRecover, 1);
  env.load(bank, addresses);
  env.loaded[0] = env.loaded[1] = bank;
  env.traffic(true);
  env.bc0_at(env.cycle + 7);
  env.run_until([&] { return env.model.synced(); }, 100, "synchronization");
}

void bring_up_upset(Env& env, const Bank& bank) {
  env.events.sparse_luts = true;
  env.reset();
  env.run(2);
  mem_init(env);
  load_upset_bank(env, bank);
}

// UPSET_EN written with 1, returning the cycle in which the write completed
int64_t enable_upsets(Env& env) {
  auto t = env.apb_post(true, kUpsetCtrl, 1);
  env.run_until([&] { return t->done; }, 2000, "UPSET_EN write");
  env.check(!t->slverr, "UPSET_EN write accepted");
  return t->end;
}

// How often the traffic's cells and jets read each table word, by table, copy and entry, from
// the model's crossings
class Usage {
 public:
  explicit Usage(Env& env) : env_(env) {}

  void frame(const OutFrame& f) {
    const Bank& bank = env_.model.bank(int(f.words[0][0] >> 16 & 1));
    const uint32_t zbin = z_bin(bank, f.vtx_taken ? f.z : 0);
    for (const CellTime& c : f.physics.times) {
      const int slice = c.lane / 2;
      add(kTableOffset, slice, c.channel);
      add(kTableWalk, slice, int(c.energy >> 2));
      add(kTablePath, slice, 128 * c.row + 16 * (c.channel % 8) + int(zbin));
      if (c.energy >= bank.e_min && std::abs(c.t) <= int32_t(bank.t_max)) {
        add(kTableWeight, slice, int(c.energy));
      }
    }
    for (size_t rank = 0; rank < f.physics.jets.size(); ++rank) {
      const Jet& j = f.physics.jets[rank];
      const int entry = 16 * j.row + int(j.et_bin);
      if (j.m.s0 > 0) {
        add(kTableThrDelayed, int(rank % 2), entry);
        add(kTableThrEarly, int(rank % 2), entry);
      }
      if (j.narrow && j.e_core >= bank.tau_et_min) add(kTableTauIso, int(rank % 2), entry);
    }
  }

  // The most used words of a table in distinct copies, as copy and entry
  std::vector<std::pair<int, int>> top(int table, size_t n) const {
    std::vector<std::tuple<int, int, int>> list;
    for (const auto& [key, count] : counts_)
      if (std::get<0>(key) == table) list.push_back({count, std::get<1>(key), std::get<2>(key)});
    std::sort(list.rbegin(), list.rend());
    std::vector<std::pair<int, int>> picks;
    std::set<int> copies;
    for (const auto& [count, copy, entry] : list) {
      if (picks.size() >= n) break;
      if (!copies.insert(copy).second) continue;
      picks.push_back({copy, entry});
    }
    return picks;
  }

  // Entries of a table that some copy read
  std::set<int> entries(int table) const {
    std::set<int> list;
    for (const auto& [key, count] : counts_)
      if (std::get<0>(key) == table) list.insert(std::get<2>(key));
    return list;
  }

  int count(int table, int copy, int entry) const {
    auto found = counts_.find({table, copy, entry});
    return found == counts_.end() ? 0 : found->second;
  }

 private:
  void add(int table, int copy, int entry) { ++counts_[{table, copy, entry}]; }

  Env& env_;
  std::map<std::tuple<int, int, int>, int> counts_;
};

// The most used word of each table. The cell tables take distinct slices, because a bad WALK
// word saturates the cells that would read the WEIGHT word of their energy in the same slice.
std::vector<std::pair<int, int>> distinct_picks(const Usage& usage) {
  std::vector<std::pair<int, int>> picks(kLutTables, {-1, -1});
  std::set<int> slices;
  for (int table = 0; table < kLutTables; ++table) {
    for (const auto& [copy, entry] : usage.top(table, 18)) {
      if (table < kTableThrDelayed && !slices.insert(copy).second) continue;
      picks[table] = {copy, entry};
      break;
    }
  }
  return picks;
}

WordPlace place_of(int table, int bank, int copy, int entry) {
  for (const WordPlace& p : entry_places(table, bank, entry))
    if (p.copy == copy) return p;
  return entry_places(table, bank, entry).front();
}

// Frames by the upset bit that the block set, and the launches of the frames with it
struct UpsetFrames {
  uint64_t with = 0, without = 0;
  int64_t first_with = -1, last_with = -1;
  std::vector<int64_t> launches;
  void frame(const OutFrame& f, const std::array<Frame, kOutLanes>& seen) {
    if (seen[0][0] >> 14 & 1) {
      ++with;
      if (first_with < 0) first_with = f.launch;
      last_with = f.launch;
      launches.push_back(f.launch);
    } else {
      ++without;
    }
  }
};

// The cycle by which the scrubber has rewritten a word, counted from the start of its walk:
// word a is read within 11 (a + R + 1) + 16 cycles, R the write-back steps before it, and
// written back 11 cycles later. Only the injected words hold corrected code words.
int64_t repair_deadline(const std::vector<Injected>& words, const Injected& w, int64_t start) {
  std::set<int> before;
  for (const Injected& o : words)
    if (Model::scrubber_of(o.place.table) == Model::scrubber_of(w.place.table) &&
        o.place.addr < w.place.addr)
      before.insert(o.place.addr);
  return start + 11 * (int64_t(w.place.addr) + int64_t(before.size()) + 1) + 16 + 11;
}

void print_counts(Env& env, const char* test) {
  std::printf("%s: datapath reads of uncorrectable words by table:", test);
  for (int t = 0; t < kLutTables; ++t)
    std::printf(" %s %llu", table_shape(t).name,
                static_cast<unsigned long long>(env.model.bad_reads[t]));
  std::printf(", crossings with one %llu\n",
              static_cast<unsigned long long>(env.model.upset_crossings));
}

// Counts and the location, read while nothing is in flight, against the model's exact values
void check_reports(Env& env, uint32_t corr, uint32_t uncorr, const std::string& when) {
  const CountRange c = env.model.upset_corr(env.cycle + 1);
  const CountRange u = env.model.upset_uncorr(env.cycle + 1);
  env.check(c.exact() && u.exact(), when + ": the model's counts are exact, corrected " +
                                        std::to_string(c.min) + " to " + std::to_string(c.max) +
                                        ", uncorrectable " + std::to_string(u.min) + " to " +
                                        std::to_string(u.max));
  const uint32_t seen_corr = env.apb_read(kUpsetCorr, 0);
  const uint32_t seen_uncorr = env.apb_read(kUpsetUncorr, 0);
  env.check(seen_corr == corr, when + ": UPSET_CORR " + std::to_string(seen_corr) + ", expected " +
                                   std::to_string(corr));
  env.check(seen_uncorr == uncorr, when + ": UPSET_UNCORR " + std::to_string(seen_uncorr) +
                                       ", expected " + std::to_string(uncorr));
}

}  // namespace

// A single bad bit in words of every table kind, in both banks and several copies, read by the
// traffic before and after the scrubber rewrites them. Every frame is compared with the model,
// which reads the corrected fields, and no frame may carry the upset bit.
void test_upset_single(Env& env) {
  const Bank bank = upset_bank(env, standard_settings(), false);
  bring_up_upset(env, bank);
  Usage usage(env);
  UpsetFrames frames;
  env.on_frame = [&](const OutFrame& f, const std::array<Frame, kOutLanes>& seen) {
    usage.frame(f);
    frames.frame(f, seen);
  };
  env.run(11 * 48);

  // The most used words of each table in several copies each, alternately in bank 0 and bank 1
  // for OFFSET and the jet tables. The bank-1 words of the other tables lie past 1,024 in
  // their walks, which would lengthen the test by ten thousand cycles or more. TAU_ISO is not
  // read at the reset TAU_ET_MIN, so the scrubber alone finds its words.
  std::vector<Injected> words;
  for (int table = 0; table < kLutTables; ++table) {
    std::vector<std::pair<int, int>> picks = usage.top(table, table == kTableWeight ? 3 : 4);
    if (table == kTableTauIso) picks = {{0, 16 * 6 + 2}, {1, 16 * 12 + 5}, {1, 16 * 9 + 1}};
    env.check(!picks.empty(), std::string("traffic reads ") + table_shape(table).name);
    for (size_t i = 0; i < picks.size(); ++i) {
      const int b = table == kTableOffset || table >= kTableThrDelayed ? int(i % 2) : 0;
      const WordPlace p = place_of(table, b, picks[i].first, picks[i].second);
      words.push_back({p, upset_mask(env, table, 1)});
    }
  }
  for (const Injected& w : words) inject(env, w);

  // Corrected reads on bank 0 with no scrubbing, then the walk starts and bank 1 becomes active
  env.run(11 * 40);
  const int64_t start = enable_upsets(env);
  env.check(env.model.scrub_start(0) == start, "the model's walk starts at the UPSET_EN write");
  env.apb_write(kCtrl, 1, 0);
  const int bank0 = env.model.active_bank();
  env.run_until([&] { return env.model.active_bank() != bank0; }, 1000, "swap to bank 1");

  // Each word is rewritten with the code word of its loaded field by its deadline. The lanes go
  // quiet after 32 crossings on bank 1, which keeps the walk cheap to simulate.
  std::vector<std::pair<int64_t, size_t>> due;
  for (size_t i = 0; i < words.size(); ++i)
    due.push_back({repair_deadline(words, words[i], start), i});
  std::sort(due.begin(), due.end());
  const int64_t quiet_at = env.cycle + 11 * 32;
  bool quiet = false;
  for (const auto& [deadline, i] : due) {
    while (env.cycle < deadline) {
      if (!quiet && env.cycle >= quiet_at) {
        env.traffic(false);
        quiet = true;
      }
      env.run((quiet ? deadline : std::min(deadline, quiet_at)) - env.cycle);
    }
    const Injected& w = words[i];
    const uint32_t seen = env.stored_code(w.place);
    env.check(seen == clean_word(env, w.place),
              name_of(w.place) + " rewritten by cycle " + std::to_string(deadline) + ", holds " +
                  hex_of(seen) + ", expected " + hex_of(clean_word(env, w.place)));
    env.check_word(w.place, "model and block agree on " + name_of(w.place));
  }
  std::printf("upset_single: %zu words, last rewritten by cycle %lld, %lld cycles after the walk "
              "started\n",
              words.size(), static_cast<long long>(due.back().first),
              static_cast<long long>(due.back().first - start));

  // One count for each word's write-back, and nothing else reported
  env.run(40);
  check_reports(env, uint32_t(words.size()), 0, "after the walk");
  env.check(env.apb_read(kUpsetLoc, 0) == 0, "UPSET_LOC holds nothing");
  env.check((env.apb_read(kErr, 0) >> 7 & 1) == 0, "ERR.7 clear");
  env.check(env.model.scrub_writebacks(0) > 0 && !env.model.scrub_unsure(0) &&
                !env.model.scrub_unsure(3),
            "the model's walks were sure");
  env.clear_hooks();
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  env.check(frames.with == 0, std::to_string(frames.with) + " frames carry the upset bit");
  env.check(frames.without > 100, "frames compared");
  print_counts(env, "upset_single");
}

// Two bad bits in a word of each table kind. The crossings that read one have the defined
// result and the upset bit, UPSET_UNCORR counts every such read, UPSET_LOC names one of the
// words, and ERR.7 raises irq_o. The words are then repaired as the specification says: the
// shadow bank's by a write, the active bank's by a write, a swap and a second write.
void test_upset_double(Env& env) {
  BankSettings settings = standard_settings();
  settings.tau_et_min = 0;  // every reported jet reads TAU_ISO
  const Bank bank = upset_bank(env, settings, false);
  bring_up_upset(env, bank);
  env.apb_write(kIrqEn, 0x80, 0);
  enable_upsets(env);
  Usage usage(env);
  UpsetFrames before, during, after;
  int phase = 0;
  env.on_frame = [&](const OutFrame& f, const std::array<Frame, kOutLanes>& seen) {
    usage.frame(f);
    (phase == 0 ? before : phase == 1 ? during : after).frame(f, seen);
  };
  env.run(11 * 48);

  // The most used word of each cell table in the active bank 0. A jet's row and ET bin vary
  // more, so every entry that the jets read is upset in one lane: THR_DELAYED in lane 0 and
  // TAU_ISO in lane 1 of bank 0, and THR_EARLY in both lanes of the shadow bank 1.
  std::vector<Injected> words;
  const std::vector<std::pair<int, int>> picks = distinct_picks(usage);
  for (int table = 0; table < kTableThrDelayed; ++table) {
    env.check(picks[table].first >= 0, std::string("traffic reads ") + table_shape(table).name);
    if (picks[table].first < 0) continue;
    words.push_back({place_of(table, 0, picks[table].first, picks[table].second),
                     upset_mask(env, table, 2)});
  }
  for (int table = kTableThrDelayed; table < kLutTables; ++table) {
    const std::set<int> entries = usage.entries(table);
    env.check(!entries.empty(), std::string("traffic reads ") + table_shape(table).name);
    for (int entry : entries)
      for (int lane = 0; lane < 2; ++lane) {
        if (table == kTableThrDelayed && lane == 1) continue;
        if (table == kTableTauIso && lane == 0) continue;
        const int b = table == kTableThrEarly ? 1 : 0;
        words.push_back({place_of(table, b, lane, entry), upset_mask(env, table, 2)});
      }
  }
  phase = 1;
  quiet_inject(env, words);
  const int64_t injected_at = env.cycle;
  env.run(11 * 40);

  for (int table = 0; table < kLutTables; ++table)
    if (table != kTableThrEarly)
      env.check(env.model.bad_reads[table] > 0,
                std::string("the traffic read the bad ") + table_shape(table).name + " word");
  env.check(env.model.bad_reads[kTableThrEarly] == 0, "no crossing reads the shadow bank");
  const uint32_t err = env.apb_read(kErr, 0);
  env.check(err >> 7 & 1, "ERR.7 set");
  env.check(env.irq(), "irq_o high with IRQ_EN.7");
  const uint32_t loc = env.apb_read(kUpsetLoc, 0);
  bool named = false;
  for (const Injected& w : words) named = named || loc == upset_loc_value(w.place);
  env.check(named, "UPSET_LOC " + hex_of(loc) + " names one of the bad words");

  // Counts once every crossing that read a bad word has left
  env.traffic(false);
  env.run(OUT_LATENCY + 60);
  const uint32_t uncorr = env.model.upset_uncorr(env.cycle + 1).min;
  uint64_t reads = 0;
  for (uint64_t r : env.model.bad_reads) reads += r;
  env.check(uncorr == reads, "UPSET_UNCORR counts every datapath read of a bad word");
  check_reports(env, 0, uncorr, "after the traffic");
  env.check(during.with > 0 && during.with == env.model.upset_crossings,
            std::to_string(during.with) + " frames with the upset bit, " +
                std::to_string(env.model.upset_crossings) + " crossings read a bad word");
  env.check(before.with == 0 && before.without > 20, "no upset bit before the upsets");
  env.check(during.first_with >= injected_at - OUT_LATENCY, "upset bits only after the upsets");

  // Repair, with the lanes quiet until the swap. The shadow bank's word takes one write of its
  // entry.
  auto entry_address = [](const WordPlace& p) {
    int b = 0, entry = 0;
    place_entry(p, b, entry);
    return kTableBase[p.table] + 4 * uint32_t(entry);
  };
  std::set<uint32_t> shadow_entries, active_entries;
  for (const Injected& w : words)
    (w.place.table == kTableThrEarly ? shadow_entries : active_entries).insert(entry_address(w.place));
  auto write_entries = [&](const std::set<uint32_t>& list) {
    for (uint32_t a : list) env.apb_write(a, *bank_field(env.loaded[0], a), 0);
  };
  write_entries(shadow_entries);
  for (const Injected& w : words)
    if (w.place.table == kTableThrEarly)
      env.check(env.stored_code(w.place) == clean_word(env, w.place),
                "a write of its entry repairs " + name_of(w.place));
  // The active bank's: the entry into the shadow bank, a swap, the hold, the entry again
  write_entries(active_entries);
  env.traffic(true);
  env.apb_write(kCtrl, 1, 0);
  const int active = env.model.active_bank();
  env.run_until([&] { return env.model.active_bank() != active; }, 1000, "the swap");
  const int64_t swap = env.model.last_x0_launch();
  env.run_until([&] { return (env.apb_read(kStatus, 0) >> 4 & 1) == 0; }, 2000, "HOLD to fall");
  write_entries(active_entries);
  for (const Injected& w : words)
    env.check(env.stored_code(w.place) == clean_word(env, w.place) &&
                  env.check_word(w.place, "after the repair"),
              name_of(w.place) + " repaired");

  // Crossings from the swap on read good words, on bank 1 and then back on bank 0
  env.run(11 * 24);
  env.apb_write(kCtrl, 1, 0);
  env.run_until([&] { return env.model.active_bank() == active; }, 1000, "the swap back");
  const int64_t back = env.model.last_x0_launch();
  phase = 2;
  env.run(11 * 24);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);
  env.check(during.last_with < swap, "no upset bit from the swap to the repaired bank on");
  env.check(after.with == 0 && after.without > 20, "no upset bit after the repair");
  env.check(env.model.last_x0_launch() >= back, "crossings ran on the repaired bank");

  // Nothing is found any more once the reports are cleared
  env.apb_write(kUpsetLoc, 0, 0);
  env.apb_write(kErr, 0x80, 0);
  env.run(600);
  env.check(env.apb_read(kUpsetLoc, 0) == 0, "UPSET_LOC stays clear");
  env.check((env.apb_read(kErr, 0) >> 7 & 1) == 0, "ERR.7 stays clear");
  env.check(!env.irq(), "irq_o low");
  env.clear_hooks();
  print_counts(env, "upset_double");
}

// A bad TAU_ISO word is read only by a narrow jet whose E_core reaches TAU_ET_MIN. At the reset
// value no jet reads it, so no frame is marked and nothing is counted, though the scrubber
// finds and locates it. A bank with a lower TAU_ET_MIN then marks exactly the crossings whose
// jets pass the core compare.
void test_upset_tau_masked(Env& env) {
  const Bank bank = upset_bank(env, standard_settings(), true);
  bring_up_upset(env, bank);
  const int64_t start = enable_upsets(env);
  Usage usage(env);
  UpsetFrames masked, open;
  bool opened = false;
  env.on_frame = [&](const OutFrame& f, const std::array<Frame, kOutLanes>& seen) {
    usage.frame(f);
    (opened ? open : masked).frame(f, seen);
  };
  env.run(11 * 48);

  // Every TAU_ISO entry that the jets of the traffic would read, both lanes, in both banks
  std::vector<Injected> words;
  std::set<std::pair<int, int>> entries;
  for (int rank = 0; rank < 2; ++rank)
    for (int row = 4; row < 20; ++row)
      for (int bin = 0; bin < 16; ++bin)
        if (usage.count(kTableThrDelayed, rank, 16 * row + bin) > 0)
          entries.insert({rank, 16 * row + bin});
  env.check(entries.size() > 4, "jets of the traffic on several rows and bins");
  for (const auto& [lane, entry] : entries)
    for (int b = 0; b < 2; ++b)
      words.push_back({place_of(kTableTauIso, b, lane, entry), upset_mask(env, kTableTauIso, 2)});
  for (const Injected& w : words) inject(env, w);
  env.run(11 * 60);
  env.traffic(false);
  env.run(OUT_LATENCY + 60);
  env.check(masked.with == 0 && env.model.bad_reads[kTableTauIso] == 0,
            "no jet reads TAU_ISO at the reset TAU_ET_MIN, no upset bit");
  check_reports(env, 0, 0, "at the reset TAU_ET_MIN");
  // The classifier's walk has passed the first bad word
  int first = 768;
  for (const Injected& w : words) first = std::min(first, w.place.addr);
  const int64_t found_by = start + 11 * (first + 1) + 16 + 8;
  if (env.cycle < found_by) env.run(found_by - env.cycle);
  const uint32_t loc = env.apb_read(kUpsetLoc, 0);
  bool named = false;
  for (const Injected& w : words) named = named || loc == upset_loc_value(w.place);
  env.check(named, "the scrubber locates a bad TAU_ISO word, UPSET_LOC " + hex_of(loc));
  env.check(env.apb_read(kErr, 0) >> 7 & 1, "ERR.7 set by the scrubber");

  // A bank whose TAU_ET_MIN lets some jets through, with the same bad words
  env.traffic(true);
  Bank next = bank;
  next.tau_et_min = 60;
  opened = true;
  retune(env, next, 2000);
  env.run(11 * 60);
  env.traffic(false);
  env.run(OUT_LATENCY + 60);
  env.check(env.model.bad_reads[kTableTauIso] > 0, "jets past the core compare read TAU_ISO");
  env.check(open.with == env.model.upset_crossings && open.with > 0 && open.without > 0,
            "upset bit on the " + std::to_string(open.with) + " crossings whose jets read it, " +
                std::to_string(open.without) + " without");
  check_reports(env, 0, uint32_t(env.model.bad_reads[kTableTauIso]), "at TAU_ET_MIN 60");
  env.clear_hooks();
  print_counts(env, "upset_tau_masked");
}

// A LUT write to a word whose write-back the scrubber holds: the write stands and that
// write-back is neither written nor counted. The walk's step cycles are taken from the
// write-back of an earlier word, which the test watches through the backdoor.
void test_upset_write_race(Env& env) {
  const Bank bank = upset_bank(env, standard_settings(), false);
  bring_up_upset(env, bank);
  env.traffic(false);
  env.run(OUT_LATENCY + 40);

  // Shadow bank OFFSET words of lanes 0 (copy 0) and 2 (copy 1) at word 296, and copy 2 at
  // word 290, which the walk reaches first
  const int word = 296, early = 290;
  const Injected marker{WordPlace{kTableOffset, 2, early}, 1u << 3};
  const Injected target{WordPlace{kTableOffset, 0, word}, 1u << 5};
  const Injected other{WordPlace{kTableOffset, 1, word}, 1u << 17};
  for (const Injected& w : {marker, target, other}) inject(env, w);
  const int64_t start = enable_upsets(env);

  // The marker's write-back lands in a step; word 40 is read 11 (40 - 10) cycles later and its
  // write-backs are due one step after that
  const int64_t limit = start + 11 * (early + 1) + 16 + 11;
  while (env.stored_code(marker.place) != clean_word(env, marker.place) && env.cycle <= limit)
    env.run(1);
  const int64_t marked = env.cycle;
  env.check(marked <= limit, "the marker word rewritten by cycle " + std::to_string(limit));
  const int64_t read_step = marked + 11 * (word - early);
  std::printf("upset_write_race: walk started %lld, marker rewritten %lld, word %d read in %lld\n",
              static_cast<long long>(start), static_cast<long long>(marked), word,
              static_cast<long long>(read_step));

  // A LUT write of lane 0's entry whose first access cycle follows that read
  int b = 0, entry = 0;
  place_entry(target.place, b, entry);
  const uint32_t value = (loaded_field(env, target.place) + 0x111) & 0xFFFF;
  env.run(read_step + 2 - env.cycle - 1);
  auto t = env.apb_post(true, kOffset + 4 * uint32_t(entry), value, 0xF, 0);
  env.run_until([&] { return t->done; }, 200, "LUT write");
  std::printf("upset_write_race: LUT write set up in %lld, completed in %lld\n",
              static_cast<long long>(t->setup), static_cast<long long>(t->end));
  env.check(!t->slverr, "LUT write accepted");
  *bank_field(env.loaded[b], kOffset + 4 * uint32_t(entry)) = value;
  env.run(11 * 6);

  env.check(env.stored_code(target.place) == secded_encode(value, 16),
            "the LUT write stands in " + name_of(target.place));
  env.check(env.stored_code(other.place) == clean_word(env, other.place),
            "the other copy's write-back landed");
  env.check_word(target.place, "model and block agree on the written word");
  // The marker and lane 2's word count, lane 0's dropped write-back does not
  const uint32_t corr = env.apb_read(kUpsetCorr, 0);
  env.check(corr == 2, "UPSET_CORR " + std::to_string(corr) + ", expected 2");
  env.check(env.apb_read(kUpsetUncorr, 0) == 0 && env.apb_read(kUpsetLoc, 0) == 0,
            "nothing uncorrectable");
}

// APB reads of protected words: a corrected one returns its field and counts, an
// uncorrectable one ends with PSLVERR and 0, sets ERR.4 and ERR.7, counts and is located
void test_upset_apb_read(Env& env) {
  const Bank bank = upset_bank(env, standard_settings(), false);
  bring_up_upset(env, bank);
  env.apb_write(kErr, 0xFF, 0);
  env.apb_write(kIrqEn, 0x80, 0);

  // Shadow bank 1 words, far from the start of the walks. THR_DELAYED has two copies, and both
  // hold the same bad bits, so that a read of either copy finds them.
  const int lane = 9, channel = 128 * lane + 8 * 7;
  const WordPlace bad_offset = place_of(kTableOffset, 1, lane / 2, channel);
  const WordPlace good_offset = place_of(kTableOffset, 1, lane / 2, channel + 8);
  const int thr = 16 * 11 + 3;
  const WordPlace bad_thr0 = place_of(kTableThrDelayed, 1, 0, thr);
  const WordPlace bad_thr1 = place_of(kTableThrDelayed, 1, 1, thr);
  inject(env, {bad_offset, 0x3u << 4});
  inject(env, {good_offset, 1u << 20});
  inject(env, {bad_thr0, 0x5u << 2});
  inject(env, {bad_thr1, 0x5u << 2});
  const int64_t start = enable_upsets(env);

  env.check(env.apb_read(kOffset + 4 * uint32_t(channel + 8), 0) ==
                loaded_field(env, good_offset),
            "a corrected word reads its field");
  const uint32_t bad = env.apb_read(kOffset + 4 * uint32_t(channel), 1);
  env.check(bad == 0, "an uncorrectable word reads 0");
  const uint32_t err = env.apb_read(kErr, 0);
  env.check((err >> 4 & 1) && (err >> 7 & 1), "ERR.4 and ERR.7 after the read, ERR " + hex_of(err));
  env.check(env.irq(), "irq_o high with IRQ_EN.7");
  env.check(env.apb_read(kUpsetLoc, 0) == upset_loc_value(bad_offset),
            "UPSET_LOC names the word that the read found");
  env.check(env.apb_read(kThrDelayed + 4 * uint32_t(thr), 1) == 0,
            "an uncorrectable threshold reads 0 with PSLVERR");
  env.run(40);
  env.check(env.cycle < start + 11 * 256, "the reads came before the walk reached the words");
  check_reports(env, 1, 2, "after the reads");

  // A write of each repairs it; reads are then clean and not counted
  env.apb_write(kOffset + 4 * uint32_t(channel), loaded_field(env, bad_offset), 0);
  env.apb_write(kThrDelayed + 4 * uint32_t(thr), loaded_field(env, bad_thr0), 0);
  env.check(env.apb_read(kOffset + 4 * uint32_t(channel), 0) == loaded_field(env, bad_offset),
            "the written word reads its field");
  env.check(env.apb_read(kThrDelayed + 4 * uint32_t(thr), 0) == loaded_field(env, bad_thr0),
            "the written threshold reads its field");
  env.run(40);
  check_reports(env, 1, 2, "after the repair");
}

// MEM_INIT after power-up: the random words become zero code words in every table and count
// RAM, LUT accesses end with PSLVERR while it runs, a bc0_i during it is ignored, and a
// MEM_INIT is refused while another runs and while the block is synchronized
void test_upset_mem_init(Env& env) {
  env.events.sparse_luts = true;
  env.reset();
  env.run(2);

  // Power-up contents: random, most of them not code words
  int random = 0, sampled = 0;
  for (int table = 0; table < kUpsetTables; ++table) {
    const TableShape& shape = table_shape(table);
    for (int copy = 0; copy < shape.copies; copy += 5)
      for (int a = 0; a < shape.words; a += 97) {
        ++sampled;
        random += env.stored_code({table, copy, a}) != 0;
      }
  }
  env.check(random > sampled / 2, "power-up words are random, " + std::to_string(random) +
                                       " of " + std::to_string(sampled) + " not zero");

  auto t = env.apb_post(true, kCtrl, 4);
  env.run_until([&] { return t->done; }, 100, "MEM_INIT write");
  env.check(!t->slverr, "MEM_INIT accepted after reset");
  const int64_t at = t->end;
  env.check(env.apb_read(kCtrl, 0) >> 2 & 1, "CTRL.MEM_INIT reads 1 while it runs");
  env.check(env.apb_read(kStatus, 0) >> 9 & 1, "STATUS.INIT while it runs");
  env.apb_write(kCtrl, 4, 1);
  env.apb_write(kWalk + 4 * 5, 0x123, 1);
  env.apb_read(kThrEarly + 4 * 7, 1);
  env.apb_read(kSnapCrossings, 1);
  env.check(env.apb_read(kErr, 0) >> 4 & 1, "ERR.4 after the refused accesses");
  env.apb_write(kErr, 0xFF, 0);
  env.bc0_at(env.cycle + 300);
  env.bc0_at(at + 8192);
  env.run_until([&] { return !env.model.mem_init_running(); }, 9000, "the end of MEM_INIT");
  env.check(!env.model.synced() && (env.apb_read(kStatus, 0) & 1) == 0,
            "bc0_i during MEM_INIT ignored");
  env.check((env.apb_read(kErr, 0) & 1) == 0, "no BC0 error");

  // Every word of every copy, both banks, through the backdoor, and entries over the APB
  int nonzero = 0;
  for (int table = 0; table < kUpsetTables; ++table) {
    const TableShape& shape = table_shape(table);
    int here = 0;
    for (int copy = 0; copy < shape.copies; ++copy)
      for (int a = 0; a < shape.words; ++a) {
        const uint32_t w = env.stored_code({table, copy, a});
        if (w != 0 && here++ < 2)
          env.check(false, name_of({table, copy, a}) + " holds " + hex_of(w) + " after MEM_INIT");
      }
    if (here)
      env.check(false, std::string(shape.name) + ": " + std::to_string(here) + " of " +
                           std::to_string(shape.copies * shape.words) + " words not zero");
    nonzero += here;
  }
  env.check(nonzero == 0, std::to_string(nonzero) + " words not zero after MEM_INIT");
  for (int table = 0; table < kLutTables; ++table)
    for (int entry : {0, 1, 200, 383})
      env.check(env.apb_read(kTableBase[table] + 4 * uint32_t(entry), 0) == 0,
                std::string(table_shape(table).name) + " entry reads 0");

  // Loads, synchronization at a bc0_i, traffic, and a refused MEM_INIT
  const Bank bank = upset_bank(env, standard_settings(), false);
  load_upset_bank(env, bank);
  env.run(11 * 30);
  env.apb_write(kCtrl, 4, 1);
  env.check(!env.model.mem_init_running(), "MEM_INIT refused while synchronized");
  env.check(env.apb_read(kWeight + 4 * 96, 0) == (bank.weight[96] & 0xFFFF), "tables kept");
  env.run(11 * 30);
}

// UPSET_EN at 0: an uncorrectable word still gives the defined result, but no frame carries
// the upset bit and nothing is counted, located or flagged
void test_upset_disabled(Env& env) {
  BankSettings settings = standard_settings();
  settings.tau_et_min = 0;
  const Bank bank = upset_bank(env, settings, false);
  bring_up_upset(env, bank);
  env.apb_write(kIrqEn, 0x80, 0);
  Usage usage(env);
  UpsetFrames frames;
  env.on_frame = [&](const OutFrame& f, const std::array<Frame, kOutLanes>& seen) {
    usage.frame(f);
    frames.frame(f, seen);
  };
  env.run(11 * 48);

  // One word of each cell table with two bad bits, in distinct slices, every entry that the
  // jets read in one lane of each jet table, and one word of each table with a single bad bit
  std::vector<Injected> words;
  const std::vector<std::pair<int, int>> picks = distinct_picks(usage);
  for (int table = 0; table < kTableThrDelayed; ++table) {
    env.check(picks[table].first >= 0, std::string("traffic reads ") + table_shape(table).name);
    if (picks[table].first < 0) continue;
    words.push_back({place_of(table, 0, picks[table].first, picks[table].second),
                     upset_mask(env, table, 2)});
  }
  for (int table = kTableThrDelayed; table < kLutTables; ++table) {
    const std::set<int> entries = usage.entries(table);
    env.check(!entries.empty(), std::string("traffic reads ") + table_shape(table).name);
    for (int entry : entries)
      words.push_back({place_of(table, 0, table == kTableThrEarly ? 1 : 0, entry),
                       upset_mask(env, table, 2)});
  }
  for (int table = 0; table < kLutTables; ++table) {
    for (const auto& [copy, entry] : usage.top(table, 4)) {
      const WordPlace p = place_of(table, 0, copy, entry);
      bool taken = false;
      for (const Injected& w : words)
        taken = taken || (w.place.table == p.table && w.place.copy == p.copy && w.place.addr == p.addr);
      if (taken) continue;
      words.push_back({p, upset_mask(env, table, 1)});
      break;
    }
  }
  quiet_inject(env, words);
  env.run(11 * 60);
  for (int table = 0; table < kLutTables; ++table)
    env.check(env.model.bad_reads[table] > 0,
              std::string("the traffic read the bad ") + table_shape(table).name + " word");

  // An uncorrectable word read over the APB still ends with PSLVERR. Reads find the shadow
  // bank, so the same entry is upset there too.
  int b = 0, entry = 0;
  place_entry(words.front().place, b, entry);
  const Injected shadow{place_of(kTableOffset, 1, words.front().place.copy, entry),
                        upset_mask(env, kTableOffset, 2)};
  inject(env, shadow);
  words.push_back(shadow);
  env.check(env.apb_read(kOffset + 4 * uint32_t(entry), 1) == 0,
            "an uncorrectable word read over the APB gives 0 with PSLVERR");
  env.traffic(false);
  env.run(OUT_LATENCY + 60);
  env.check(frames.with == 0, std::to_string(frames.with) + " frames carry the upset bit");
  check_reports(env, 0, 0, "with UPSET_EN clear");
  env.check(env.apb_read(kUpsetLoc, 0) == 0, "UPSET_LOC clear");
  const uint32_t err = env.apb_read(kErr, 0);
  env.check((err >> 7 & 1) == 0 && (err >> 4 & 1), "ERR.7 clear, ERR.4 set, ERR " + hex_of(err));
  env.check(!env.irq(), "irq_o low");
  // Nothing was scrubbed
  for (const Injected& w : words)
    env.check(env.stored_code(w.place) == (clean_word(env, w.place) ^ w.mask),
              name_of(w.place) + " left as it was");
  env.clear_hooks();
  print_counts(env, "upset_disabled");
}

// An uncorrectable word in the shadow bank and the swap that makes that bank active: the last
// crossing of the old orbit is not affected, and the crossings from crossing 0 on that read
// the word have the upset bit
void test_upset_swap(Env& env) {
  const Bank bank = upset_bank(env, standard_settings(), false);
  bring_up_upset(env, bank);
  enable_upsets(env);
  Usage usage(env);
  UpsetFrames frames;
  std::map<int64_t, bool> marked;
  env.on_frame = [&](const OutFrame& f, const std::array<Frame, kOutLanes>& seen) {
    usage.frame(f);
    frames.frame(f, seen);
    marked[f.launch] = seen[0][0] >> 14 & 1;
  };
  env.run(11 * 48);

  // The most used OFFSET and WEIGHT words, in shadow bank 1
  std::vector<Injected> words;
  for (int table : {kTableOffset, kTableWeight}) {
    const std::vector<std::pair<int, int>> picks = usage.top(table, 1);
    env.check(!picks.empty(), std::string("traffic reads ") + table_shape(table).name);
    if (picks.empty()) continue;
    words.push_back({place_of(table, 1, picks[0].first, picks[0].second), upset_mask(env, table, 2)});
  }
  for (const Injected& w : words) inject(env, w);
  env.run(11 * 20);
  env.check(env.model.upset_crossings == 0, "no crossing reads the shadow bank");
  env.apb_write(kCtrl, 1, 0);
  env.run_until([&] { return env.model.active_bank() == 1; }, 1000, "the swap");
  const int64_t swap = env.model.last_x0_launch();
  env.run(11 * 60);
  env.traffic(false);
  env.run(OUT_LATENCY + 60);
  uint64_t before = 0, after = 0;
  for (const auto& [launch, bit] : marked) (launch < swap ? before : after) += bit;
  env.check(before == 0, "no crossing before the swap has the upset bit");
  env.check(marked.count(swap - 11) && !marked[swap - 11], "the last crossing of the old bank");
  env.check(after > 0 && after == env.model.upset_crossings,
            std::to_string(after) + " crossings from the swap with the upset bit, " +
                std::to_string(env.model.upset_crossings) + " read a bad word");
  env.clear_hooks();
  print_counts(env, "upset_swap");
}

}  // namespace tsk
