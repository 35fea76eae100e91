#include "env.h"

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <stdexcept>

#include "Vtsk_top.h"
#include "verilated.h"

namespace tsk {

namespace {

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "%08x", value);
  return text;
}

}  // namespace

// APB master

void ApbDriver::drive(PortsIn& in, Rng& rng) {
  if (phase_ == kIdle) {
    if (!current_ && !queue.empty()) {
      current_ = queue.front();
      queue.pop_front();
      idle_left_ = current_->idle;
    }
    if (current_ && idle_left_-- <= 0) {
      phase_ = kSetup;
      current_->prot = rng.bits() & 7;
      current_->filler = rng.bits();
    }
  }
  if (phase_ == kIdle) {
    in.psel = in.penable = false;
    in.pwrite = rng.chance(0.5);
    in.paddr = rng.bits() & 0xFFFFF;
    in.pwdata = rng.bits();
    in.pstrb = rng.bits() & 0xF;
    in.pprot = rng.bits() & 7;
    return;
  }
  in.psel = true;
  in.penable = phase_ == kAccess;
  in.pwrite = current_->write;
  in.paddr = current_->addr;
  in.pwdata = current_->write ? current_->data : current_->filler;
  if (!current_->write && current_->vary_pwdata) in.pwdata ^= ++current_->driven * 0x9E3779B9u;
  in.pstrb = current_->write ? current_->strb : 0;
  in.pprot = current_->prot;
}

void ApbDriver::observe(int64_t cycle, const ApbOut& out) {
  if (phase_ == kSetup) {
    current_->setup = cycle;
    phase_ = kAccess;
  } else if (phase_ == kAccess && out.pready) {
    current_->end = cycle;
    current_->rdata = out.prdata;
    current_->slverr = out.pslverr;
    current_->done = true;
    current_.reset();
    phase_ = kIdle;
  }
}

// Lanes and vertex

template <int kCount, typename Mask>
void LinkDriver<kCount, Mask>::schedule(const LaneFrame& f, Rng& rng) {
  auto& queue = words_[f.*link_];
  int64_t at = f.launch + f.skew + delay_;
  for (int i = 0; i < f.length; ++i) {
    queue[at] = {i == 0, i < kWords ? f.words[i] : rng.bits()};
    ++at;
    if (i < int(f.pauses.size())) at += f.pauses[i];
  }
}

template <int kCount, typename Mask>
void LinkDriver<kCount, Mask>::clear() {
  for (auto& w : words_) w.clear();
}

template <int kCount, typename Mask>
void LinkDriver<kCount, Mask>::drive(int64_t cycle, PortsIn& in, Rng& rng) {
  in.*valid_ = in.*sof_ = 0;
  for (int link = 0; link < kCount; ++link) {
    auto& queue = words_[link];
    while (!queue.empty() && queue.begin()->first < cycle) queue.erase(queue.begin());
    bool valid = false, sof = !quiet_idle && rng.chance(0.5);
    uint32_t data = quiet_idle ? 0 : rng.bits();
    if (!queue.empty() && queue.begin()->first == cycle) {
      valid = true;
      sof = queue.begin()->second.first;
      data = queue.begin()->second.second;
      queue.erase(queue.begin());
    }
    if (noise >> link & 1) {
      valid = rng.chance(0.7);
      sof = rng.chance(0.2);
      data = rng.bits();
    }
    if (stuck[link] == Stuck::kGarbage) {
      valid = true;
      sof = false;
      data = rng.bits();
    } else if (stuck[link] == Stuck::kLow) {
      valid = false;
    }
    if (valid) in.*valid_ |= Mask(1) << link;
    if (sof) in.*sof_ |= Mask(1) << link;
    (in.*data_)[link] = data;
  }
}

template class LinkDriver<kLanes, uint64_t>;
template class LinkDriver<kStreams, uint32_t>;

void VertexDriver::drive(int64_t cycle, PortsIn& in, Rng& rng) {
  while (!at.empty() && at.begin()->first < cycle) at.erase(at.begin());
  auto hit = at.find(cycle);
  in.vtx_valid = hit != at.end();
  const VertexWord word = in.vtx_valid ? hit->second
                                       : VertexWord{rng.bits(), rng.bits(), rng.chance(0.5),
                                                    rng.bits()};
  in.vtx_crossing = word.crossing & 0xFFF;
  in.vtx_z = word.z & 0xFFF;
  in.vtx_t_valid = word.t_valid;
  in.vtx_t = word.t & 0xFFF;
}

// Environment

Env::Env(const std::string& test, uint64_t seed, int64_t max_cycles)
    : model(OUT_LATENCY, SPY_DEPTH), rng(seed), test_(test), max_cycles_(max_cycles) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(int(seed % 0x7FFFFFFF) + 1);
  context_->fatalOnError(false);
  context_->errorLimit(1 << 30);
  dut_ = std::make_unique<Vtsk_top>(context_.get(), "tsk_top");
  model.on_error = [this](const std::string& text) { fail(text); };
  BankSettings defaults;
  Rng config_rng(seed ^ 0x5A5A);
  loaded[0] = loaded[1] = make_bank(config_rng, defaults);
  for (int lane = 0; lane < kLanes; ++lane) skew[lane] = rng.uniform(0, 8);
  stream_rng_ = Rng(seed ^ 0x7E57);
  // A falling rst_ni at time zero gives the simulator the edge that applies the asynchronous
  // reset, as the pin would in silicon
  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->eval();
  dut_->rst_ni = 0;
  dut_->eval();
}

Env::~Env() { dut_->final(); }

void Env::coverage_file(const std::string& name) {
#if VM_COVERAGE
  context_->coverageFilename(name);
#else
  (void)name;
#endif
}

// A test's hooks may capture its locals, so none may run once the test has returned
void Env::clear_hooks() {
  edit_frame = nullptr;
  edit_event = nullptr;
  on_launch = nullptr;
  on_frame = nullptr;
  edit_vertex = nullptr;
  edit_vertex_time = nullptr;
  edit_inputs = nullptr;
  empty_crossing = nullptr;
}

void Env::fail(const std::string& text) {
  // Errors printed, 40 unless TSK_MAX_ERRORS sets another number
  static const int limit = std::getenv("TSK_MAX_ERRORS") ? std::atoi(std::getenv("TSK_MAX_ERRORS")) : 40;
  ++failures_;
  if (printed_ < limit) {
    std::printf("ERROR %s%s\n", label.c_str(), text.c_str());
    ++printed_;
  } else if (printed_ == limit) {
    std::printf("ERROR further errors not printed\n");
    ++printed_;
  }
}

void Env::check_assertions() {
  const int count = context_->errorCount();
  if (count == assertion_count_ && !context_->gotError()) return;
  assertion_count_ = count;
  context_->gotError(false);
  // Assertions firing while rst_ni is low are reported but not counted against the test
  if (!rst_n_) {
    if (reset_assertion_cycles_++ == 0)
      std::printf("NOTE cycle %lld: RTL assertion failed during reset, message above\n",
                  static_cast<long long>(cycle));
    return;
  }
  ++assertion_cycles_;
  if (assertion_cycles_ <= 5)
    fail("cycle " + std::to_string(cycle) + ": RTL assertion failed, message above");
}

void Env::check(bool ok, const std::string& what) {
  if (!ok) fail("cycle " + std::to_string(cycle) + ": check failed: " + what);
}

void Env::step() {
  if (cycle >= max_cycles_) throw Watchdog("watchdog expired at cycle " + std::to_string(cycle));
  ++cycle;

  PortsIn in;
  in.rst_n = rst_n_;
  in.bc0 = bc0_cycles_.count(cycle) > 0;
  int launch = model.peek_launch(in);
  if (bc0_auto_ && model.synced() && launch == 0) in.bc0 = true;

  // Stimulus for a crossing launched at this edge
  if (launch >= 0 && traffic_on_) {
    const uint32_t crossing = uint32_t(launch);
    const int bank = model.active_bank() ^ ((crossing == 0 && model.commit_armed()) ? 1 : 0);
    gen_bank = bank;
    const bool follows = last_event_launch_ == cycle - 11;
    const bool empty = empty_crossing && empty_crossing(crossing);
    Event ev = generate_event(rng, loaded[bank], events, follows ? &last_event_ : nullptr, empty);
    if (edit_event) edit_event(ev, crossing);
    last_event_ = ev;
    last_event_.previous_jets.clear();
    last_event_launch_ = cycle;
    // A synchronizing launch takes the strap on the pins
    const uint32_t strap = model.synced() ? model.halo() : halo_src & 0xFF;
    for (int lane = 0; lane < kLanes; ++lane) {
      LaneFrame f;
      f.lane = lane;
      f.crossing = crossing;
      f.launch = cycle;
      f.words = build_frame(ev, lane, crossing);
      f.skew = skew[lane];
      f.stream = halo_source(lane, strap);
      if (edit_frame) edit_frame(f);
      if (!f.send) continue;
      if (f.stream < 0) {
        lanes.schedule(f, rng);
        continue;
      }
      streams.schedule(f, rng);
      if (!decoy_links) continue;
      LaneFrame decoy = f;
      decoy.pauses.clear();
      decoy.length = kWords;
      decoy.skew = stream_rng_.uniform(0, 8);
      switch (crossing % 3) {
        case 0:
          decoy.words[0] ^= 1u << 24;
          break;
        case 1:
          decoy.words[0] |= 7u << 12;
          decoy.words = seal_frame(decoy.words);
          break;
        default:
          decoy.words[0] = (decoy.words[0] & ~0xFFFu) | ((crossing + 7) & 0xFFF);
          decoy.words = seal_frame(decoy.words);
          break;
      }
      lanes.schedule(decoy, stream_rng_);
    }
    int64_t at = cycle + rng.uniform(0, 10);
    uint32_t number = crossing, z = uint32_t(ev.z) & 0xFFF;
    bool t_valid = ev.vtx_t_valid;
    uint32_t t = uint32_t(ev.vtx_t) & 0xFFF;
    if (edit_vertex_time) edit_vertex_time(cycle, crossing, t_valid, t);
    bool send = ev.vertex;
    if (edit_vertex) send = edit_vertex(cycle, crossing, at, number, z);
    if (send) vertex.at[at] = {number, z, t_valid, t};
  }
  if (launch >= 0 && on_launch) on_launch(cycle, uint32_t(launch));

  // Lanes keep sending on the old phase while the block waits after a resync
  if (phantom_traffic && model.waiting() && (cycle - model.last_launch()) % 11 == 0) {
    const uint32_t crossing = (model.last_crossing() + uint32_t((cycle - model.last_launch()) / 11)) &
                              0xFFF;
    Event ev = generate_event(rng, loaded[model.active_bank()], events);
    for (int lane = 0; lane < kLanes; ++lane) {
      LaneFrame f;
      f.lane = lane;
      f.crossing = crossing;
      f.launch = cycle;
      f.words = build_frame(ev, lane, crossing);
      f.skew = skew[lane];
      lanes.schedule(f, rng);
    }
  }

  lanes.drive(cycle, in, rng);
  vertex.drive(cycle, in, rng);
  apb.drive(in, rng);
  in.halo_src = halo_src & 0xFF;
  streams.noise = 0;
  if (stream_noise) {
    uint32_t used = 0;
    for (int lane = 0; lane < kLanes; ++lane)
      for (uint32_t strap : {model.halo(), halo_src & 0xFF}) {
        const int stream = halo_source(lane, strap);
        if (stream >= 0) used |= 1u << stream;
      }
    streams.noise = ~used & ((1u << kStreams) - 1);
  }
  streams.drive(cycle, in, stream_rng_);
  if (edit_inputs) edit_inputs(in);

  // Inputs settle with the clock low, then the rising edge
  dut_->rst_ni = in.rst_n;
  dut_->bc0_i = in.bc0;
  dut_->lane_valid_i = in.lane_valid;
  dut_->lane_sof_i = in.lane_sof;
  for (int lane = 0; lane < kLanes; ++lane) dut_->lane_data_i[lane] = in.lane_data[lane];
  dut_->vtx_valid_i = in.vtx_valid;
  dut_->vtx_crossing_i = in.vtx_crossing;
  dut_->vtx_z_i = in.vtx_z;
  dut_->vtx_t_valid_i = in.vtx_t_valid;
  dut_->vtx_t_i = in.vtx_t;
  dut_->halo_src_i = in.halo_src;
  dut_->xchg_valid_i = in.xchg_valid;
  dut_->xchg_sof_i = in.xchg_sof;
  for (int stream = 0; stream < kStreams; ++stream) dut_->xchg_data_i[stream] = in.xchg_data[stream];
  dut_->psel_i = in.psel;
  dut_->penable_i = in.penable;
  dut_->pwrite_i = in.pwrite;
  dut_->paddr_i = in.paddr;
  dut_->pwdata_i = in.pwdata;
  dut_->pstrb_i = in.pstrb;
  dut_->pprot_i = in.pprot;
  dut_->clk_i = 0;
  dut_->eval();
  context_->timeInc(1);

  // Out-streams hold between edges, whatever rst_ni and the inputs do
  if (cycle > 1) {
    const XchgOut held = xchg_out();
    uint32_t moved = (held.valid ^ xchg_last_.valid) | (held.sof ^ xchg_last_.sof);
    for (int stream = 0; stream < kStreams; ++stream)
      if ((xchg_last_.valid >> stream & 1) && held.data[stream] != xchg_last_.data[stream])
        moved |= 1u << stream;
    if (moved)
      fail("cycle " + std::to_string(cycle) + ": out-streams " + hex(moved) +
           " changed between rising edges");
  }

  ApbOut apb_out;
  // Before the first clock edge the block still holds its random initial state, because the
  // simulator sees no reset edge on a register that starts at 0
  apb_out.pready = dut_->pready_o && cycle > 1;
  apb_out.prdata = dut_->prdata_o;
  apb_out.pslverr = dut_->pslverr_o;

  dut_->clk_i = 1;
  dut_->eval();
  context_->timeInc(1);

  check_assertions();
  // Port trace for 40 cycles from the cycle in TSK_TRACE
  static const char* trace = std::getenv("TSK_TRACE");
  if (trace && cycle >= std::atoll(trace) && cycle < std::atoll(trace) + 40)
    std::printf("trace %lld valid %09llx sof %09llx psel %d pen %d addr %05x wr %d ready %d\n",
                static_cast<long long>(cycle), static_cast<unsigned long long>(in.lane_valid),
                static_cast<unsigned long long>(in.lane_sof), in.psel, in.penable, in.paddr,
                in.pwrite, apb_out.pready);
  model.step(in, apb_out);
  apb.observe(cycle, apb_out);
  check_output();
  check_xchg(in);

  irq_seen_.push_back({cycle, bool(dut_->irq_o), model.active()});
  if (irq_seen_.size() > 6) {
    const auto [at, value, active] = irq_seen_.front();
    irq_seen_.pop_front();
    if (active && model.active() && !model.irq_near(at, value))
      fail("cycle " + std::to_string(at) + ": irq_o " + std::to_string(value) +
           " disagrees with ERR and IRQ_EN");
  }

  dut_->clk_i = 0;
  dut_->eval();
}

void Env::run(int64_t cycles) {
  for (int64_t i = 0; i < cycles; ++i) step();
}

bool Env::run_until(const std::function<bool()>& done, int64_t limit, const std::string& what) {
  for (int64_t i = 0; i < limit; ++i) {
    if (done()) return true;
    step();
  }
  if (done()) return true;
  fail("cycle " + std::to_string(cycle) + ": timed out waiting for " + what);
  return false;
}

void Env::reset(int low_cycles) {
  set_reset(true);
  run(low_cycles);
  set_reset(false);
}

void Env::set_reset(bool low) {
  rst_n_ = !low;
  in_reset = low;
  if (!low) return;
  apb.abort();
  lanes.clear();
  vertex.at.clear();
  bc0_cycles_.clear();
  streams.clear();
  dut_->rst_ni = 0;
  dut_->eval();
  word_ = -1;
  for (Bank& b : loaded) {
    b.reset_registers();
  }
  last_event_launch_ = prev_launch_ = -1000000;
}

// An out-stream in cycle k carries its lane's link input of cycle k - 2, and is low unless the
// block sampled inputs at both edges k - 2 and k - 1
void Env::check_xchg(const PortsIn& in) {
  released_edges_ = in.rst_n ? released_edges_ + 1 : 0;
  Sampled now;
  now.valid = in.lane_valid;
  now.sof = in.lane_sof;
  now.data = in.lane_data;
  now.active = model.active();
  if (!in.rst_n)
    now.state = kXchgReset;
  else if (released_edges_ < 3)
    now.state = kXchgRelease;
  else if (released_edges_ == 3)
    now.state = kXchgFirst;
  else if (model.spy_playing())
    now.state = kXchgPlayback;
  else if (model.spy_capturing())
    now.state = kXchgCapture;
  else if (model.synced())
    now.state = kXchgSync;
  else if (model.waiting())
    now.state = kXchgWait;
  else
    now.state = kXchgUnsync;
  sampled_.push_back(now);
  const XchgOut seen = xchg_out();
  xchg_last_ = seen;
  if (sampled_.size() < 3) return;
  sampled_.pop_front();

  const Sampled& source = sampled_[0];
  const bool forward = source.active && sampled_[1].active;
  uint32_t wrong = 0;
  int words = 0;
  bool offered = false;
  for (int stream = 0; stream < kStreams; ++stream) {
    const int lane = out_stream_lane(stream);
    const bool valid = source.valid >> lane & 1, sof = source.sof >> lane & 1;
    offered |= valid;
    const bool expect_valid = forward && valid, expect_sof = forward && sof;
    if (bool(seen.valid >> stream & 1) != expect_valid ||
        bool(seen.sof >> stream & 1) != expect_sof)
      wrong |= 1u << stream;
    else if (expect_valid && seen.data[stream] != source.data[lane])
      wrong |= 1u << stream;
    if (expect_valid) ++words;
  }
  xchg_words += words;
  if (source.state == kXchgReset || source.state == kXchgRelease) {
    if (offered) ++xchg_checked[source.state];
  } else if (words) {
    ++xchg_checked[source.state];
  }
  if (wrong) {
    const int stream = __builtin_ctz(wrong);
    const int lane = out_stream_lane(stream);
    fail("cycle " + std::to_string(cycle + 1) + ": out-streams " + hex(wrong) + " differ, stream " +
         std::to_string(stream) + " valid " + std::to_string(seen.valid >> stream & 1) + " sof " +
         std::to_string(seen.sof >> stream & 1) + " data " + hex(seen.data[stream]) +
         ", expected lane " + std::to_string(lane) + " of cycle " + std::to_string(cycle - 1) +
         (forward ? "" : " blocked") + " valid " + std::to_string(source.valid >> lane & 1) +
         " sof " + std::to_string(source.sof >> lane & 1) + " data " + hex(source.data[lane]));
  }
}

bool Env::irq() const { return dut_->irq_o; }

XchgOut Env::xchg_out() const {
  XchgOut out;
  out.valid = dut_->xchg_valid_o;
  out.sof = dut_->xchg_sof_o;
  for (int stream = 0; stream < kStreams; ++stream) out.data[stream] = dut_->xchg_data_o[stream];
  return out;
}

std::shared_ptr<ApbTxn> Env::apb_post(bool write, uint32_t addr, uint32_t data, uint32_t strb,
                                      int idle) {
  auto t = std::make_shared<ApbTxn>();
  t->write = write;
  t->addr = addr;
  t->data = data;
  t->strb = strb;
  t->idle = idle >= 0 ? idle : 0;
  if (idle < 0 && apb_random_idle) t->idle = rng.chance(0.5) ? 0 : rng.uniform(1, 4);
  apb.queue.push_back(t);
  return t;
}

void Env::apb_wait() { run_until([this] { return apb.idle(); }, 2000000, "APB queue to drain"); }

uint32_t Env::apb_read(uint32_t addr, int expect_err) {
  auto t = apb_post(false, addr, 0, 0xF, -1);
  run_until([&] { return t->done; }, 20000, "APB read of 0x" + hex(addr));
  if (expect_err >= 0)
    check(t->slverr == bool(expect_err), "pslverr of read 0x" + hex(addr) + " is " +
                                             std::to_string(t->slverr));
  return t->rdata;
}

void Env::apb_write(uint32_t addr, uint32_t data, int expect_err, uint32_t strb) {
  auto t = apb_post(true, addr, data, strb, -1);
  run_until([&] { return t->done; }, 20000, "APB write of 0x" + hex(addr));
  if (expect_err >= 0)
    check(t->slverr == bool(expect_err), "pslverr of write 0x" + hex(addr) + " is " +
                                             std::to_string(t->slverr));
}

int Env::write_banks() const { return model.synced() ? 1 << (model.active_bank() ^ 1) : 3; }

// Writes every address with its value in bank, and records it in the banks written
void Env::load(const Bank& b, const std::vector<uint32_t>& addresses) {
  const int banks = write_banks();
  const bool saved = apb_random_idle;
  for (uint32_t a : addresses) {
    // LUT entries go back to back, registers with random idle cycles
    apb_random_idle = saved && a < addr::kOffset;
    apb_post(true, a, *bank_field(b, a), 0xF, -1);
    for (int bank = 0; bank < 2; ++bank)
      if (banks >> bank & 1) *bank_field(loaded[bank], a) = *bank_field(b, a);
  }
  apb_random_idle = saved;
  apb_wait();

  // The generator builds times from loaded, so it must hold what the writes left in each bank
  check(write_banks() == banks, "no swap, synchronization or resync during a load");
  for (int bank = 0; bank < 2; ++bank) {
    if (!(banks >> bank & 1)) continue;
    int wrong = 0;
    for (uint32_t a : addresses)
      wrong += *bank_field(loaded[bank], a) != *bank_field(model.bank(bank), a);
    check(wrong == 0, "bank " + std::to_string(bank) + " holds what was loaded, " +
                          std::to_string(wrong) + " locations differ");
  }
}

void Env::load_bank(const Bank& b, bool registers, bool luts) {
  std::vector<uint32_t> addresses;
  if (registers) addresses = bank_registers();
  if (luts) {
    const std::vector<uint32_t> entries =
        lut_entries(events.sparse_luts, events.sparse_all_depths);
    addresses.insert(addresses.end(), entries.begin(), entries.end());
  }
  load(b, addresses);
}

void Env::load_bank_sparse(const Bank& b, const std::vector<Event>& sample, bool tau_table) {
  using namespace addr;
  load(b, bank_registers());
  std::set<uint32_t> entries;
  for (const Event& ev : sample) {
    for (int lane = 0; lane < kLanes; ++lane) {
      for (const Event::Cell& c : ev.cells[lane]) {
        const int ring = 4 * (lane / 6) + c.tower / 4;
        entries.insert(kOffset + 4 * (128 * lane + 8 * c.tower + c.depth));
        entries.insert(kWalk + 4 * (c.energy >> 2));
        entries.insert(kWeight + 4 * c.energy);
        for (int zbin = 0; zbin < 16; ++zbin)
          entries.insert(kPath + 4 * (128 * ring + 16 * c.depth + zbin));
      }
    }
  }
  for (int i = 0; i < kThrEntries; ++i) {
    entries.insert(kThrDelayed + 4 * i);
    entries.insert(kThrEarly + 4 * i);
    if (tau_table) entries.insert(kTauIso + 4 * i);
  }
  load(b, std::vector<uint32_t>(entries.begin(), entries.end()));
}

void Env::load_changes(const Bank& next) {
  const int banks = write_banks();
  std::vector<uint32_t> changed;
  std::vector<uint32_t> addresses = bank_registers();
  const std::vector<uint32_t> entries =
        lut_entries(events.sparse_luts, events.sparse_all_depths);
  addresses.insert(addresses.end(), entries.begin(), entries.end());
  for (uint32_t a : addresses) {
    bool differs = false;
    for (int bank = 0; bank < 2; ++bank)
      differs |= (banks >> bank & 1) && *bank_field(loaded[bank], a) != *bank_field(next, a);
    if (differs) changed.push_back(a);
  }
  load(next, changed);
}

int64_t Env::wait_launch(uint32_t crossing, int64_t limit) {
  run_until(
      [&] { return model.last_launch() == model.cycle() && model.last_crossing() == crossing; },
      limit, "launch of crossing " + std::to_string(crossing));
  return model.last_launch();
}

// Output lanes

void Env::check_output() {
  const uint32_t valid = dut_->out_valid_o & 0xF;
  const uint32_t sof = dut_->out_sof_o & 0xF;
  std::array<uint32_t, kOutLanes> data;
  for (int k = 0; k < kOutLanes; ++k) data[k] = dut_->out_data_o[k];

  if (!rst_n_) {
    word_ = -1;
    if (valid || sof || data[0] || data[1] || data[2] || data[3])
      fail("cycle " + std::to_string(cycle) + ": output lanes not idle in reset");
    return;
  }

  if (word_ < 0) {
    if (valid == 0) {
      if (sof || data[0] || data[1] || data[2] || data[3])
        fail("cycle " + std::to_string(cycle) + ": idle output lanes carry sof or data");
      while (!model.expected.empty() &&
             cycle > model.expected.front().launch + OUT_LATENCY + 64) {
        const OutFrame& lost = model.expected.front();
        fail("cycle " + std::to_string(cycle) + ": no frame for crossing " +
             std::to_string(lost.crossing) + " launched at " + std::to_string(lost.launch));
        model.expected.pop_front();
      }
      return;
    }
    if (valid != 0xF || sof != 0xF)
      fail("cycle " + std::to_string(cycle) + ": frame start with valid " + std::to_string(valid) +
           " sof " + std::to_string(sof));
    // Outputs that change at edge k are sampled at edge k + 1, so they belong to cycle k + 1
    word_ = 0;
    frame_start_ = cycle + 1;
  } else if (valid != 0xF || sof != 0) {
    fail("cycle " + std::to_string(cycle) + ": word " + std::to_string(word_) +
         " of a frame has valid " + std::to_string(valid) + " sof " + std::to_string(sof));
    if (valid == 0) {
      word_ = -1;
      return;
    }
  }
  for (int k = 0; k < kOutLanes; ++k) frame_[k][word_] = data[k];
  if (++word_ < kWords) return;
  word_ = -1;

  if (model.expected.empty()) {
    fail("cycle " + std::to_string(frame_start_) + ": output frame for crossing " +
         std::to_string(frame_[0][0] & 0xFFF) + " with no launched crossing due");
    return;
  }
  const OutFrame expect = std::move(model.expected.front());
  model.expected.pop_front();
  compare_frame(expect, frame_, frame_start_);
}

static std::string decode_word(int k, int word, uint32_t v) {
  char text[160];
  if (word == 0) {
    std::snprintf(text, sizeof text,
                  "crc %02x err %u lane %u jets %u bank %u first %u upset %u crossing %u", v >> 24,
                  v >> 23 & 1, v >> 21 & 3, v >> 17 & 15, v >> 16 & 1, v >> 15 & 1, v >> 14 & 1,
                  v & 0xFFF);
  } else if (word == 10 && k == 3) {
    std::snprintf(text, sizeof text, "seeds %u prompt %u vetoed %u previous used %u", v & 0x7F,
                  v >> 7 & 15, v >> 11 & 15, v >> 15 & 1);
  } else if (word == 10) {
    std::snprintf(text, sizeof text, "word 10 of lane %d", k);
  } else if ((word - 1) % 3 == 0) {
    std::snprintf(text, sizeof text, "J0 v%u t%u p%u d%u e%u eta %u phi %u et %u", v >> 31,
                  v >> 30 & 1, v >> 29 & 1, v >> 28 & 1, v >> 27 & 1, v >> 22 & 31, v >> 17 & 31,
                  v & 0x1FFFF);
  } else if ((word - 1) % 3 == 1) {
    std::snprintf(text, sizeof text, "J1 vetoed %u e_prev16 %u bin %u time %d", v >> 31,
                  v >> 30 & 1, v >> 18 & 15, sign_extend(v, 18));
  } else {
    std::snprintf(text, sizeof text, "J2 e_prev15:0 %u spread %u", v >> 16, v & 0xFFFF);
  }
  return text;
}

void Env::compare_frame(const OutFrame& expect, const std::array<Frame, kOutLanes>& seen,
                        int64_t start) {
  ++frames_checked;
  const int64_t latency = start - expect.launch;
  if (latencies.insert(latency).second) {
    std::printf("measured latency %lld cycles (crossing %u launched at %lld)\n",
                static_cast<long long>(latency), expect.crossing,
                static_cast<long long>(expect.launch));
    if (latency != OUT_LATENCY)
      fail("latency " + std::to_string(latency) + " differs from OUT_LATENCY " +
           std::to_string(OUT_LATENCY));
  }
  // A crossing in flight at a write of UPSET_EN may have the upset bit either way
  std::array<Frame, kOutLanes> words = expect.words;
  if (expect.upset_either && ((seen[0][0] ^ words[0][0]) >> 14 & 1))
    for (Frame& f : words) {
      f[0] ^= 1u << 14;
      f = seal_frame(f);
    }
  int wrong = 0;
  std::string detail;
  for (int k = 0; k < kOutLanes; ++k) {
    for (int i = 0; i < kWords; ++i) {
      if (seen[k][i] == words[k][i]) continue;
      ++wrong;
      if (wrong <= 8)
        detail += "\n    lane " + std::to_string(k) + " word " + std::to_string(i) + ": seen " +
                  hex(seen[k][i]) + " (" + decode_word(k, i, seen[k][i]) + "), expected " +
                  hex(words[k][i]) + " (" + decode_word(k, i, words[k][i]) + ")";
    }
  }
 if (wrong) {
    std::string lanes;
    for (int lane = 0; lane < kLanes; ++lane)
      if (expect.kinds[lane] || expect.masked[lane])
        lanes += " " + std::to_string(lane) + (expect.masked[lane] ? "m" : "") + ":" +
                 std::to_string(expect.kinds[lane]);
    if (!lanes.empty()) detail += "\n    model lanes masked (m) or with error kinds:" + lanes;
  }
  if (wrong)
    fail("frame of crossing " + std::to_string(expect.crossing) + " launched at " +
         std::to_string(expect.launch) + ": " + std::to_string(wrong) + " words differ" + detail);
  if (!expect.physics.jets.empty()) ++frames_with_jets;
  physics_checks(expect, seen);
  prev_et_sub_ = expect.physics.et_sub;
  prev_launch_ = expect.launch;
  if (on_frame && expect.launch < traffic_off_at_) on_frame(expect, seen);
}

void Env::physics_checks(const OutFrame& expect, const std::array<Frame, kOutLanes>& seen) {
  const Physics& p = expect.physics;
  const int half = p.half;
  std::vector<std::pair<int, int>> seeds;

  // The previous map counts after a launch 11 cycles earlier, except at crossing 0
  const bool used = expect.crossing != 0 && prev_launch_ == expect.launch - 11;
  const uint32_t word10 = seen[3][10];
  uint32_t vetoed_count = 0;
  check((word10 >> 15 & 1) == uint32_t(used),
        "crossing " + std::to_string(expect.crossing) + ": previous crossing used bit " +
            std::to_string(word10 >> 15 & 1) + ", expected " + std::to_string(used));

  for (int k = 0; k < kOutLanes; ++k) {
    for (int j = 0; j < 3; ++j) {
      const uint32_t j0 = seen[k][1 + 3 * j];
      if (!(j0 >> 31)) continue;
      const int row = j0 >> 22 & 31, col = j0 >> 17 & 31;
      const uint32_t j1 = seen[k][2 + 3 * j], j2 = seen[k][3 + 3 * j];
      const int32_t time = sign_extend(j1, 18);
      const uint32_t spread = j2 & 0xFFFF;
      ++jets_checked;
      if (j0 >> 28 & 1) ++delayed_seen;
      if (j1 >> 31) ++vetoed_seen;
      narrow_seen += j1 >> 29 & 1;
      tau_seen += j1 >> 28 & 1;
      seeds.push_back({row, col});
      const std::string where = "crossing " + std::to_string(expect.crossing) + " jet at " +
                                std::to_string(row) + "," + std::to_string(col);

      // E_prev and the veto from the ET' map of the frame before, in double precision
      double e_prev = 0;
      if (used) {
        for (int r = row - half; r <= row + half; ++r)
          for (int c = col - half; c <= col + half; ++c)
            if (r >= 0 && r < kRows && c >= 0 && c < kCols && !expect.masked[6 * (r / 4) + c / 4])
              e_prev += prev_et_sub_[r][c];
      }
      const uint32_t e_prev_seen = (j1 >> 30 & 1) << 16 | j2 >> 16;
      const bool vetoed_seen_bit = j1 >> 31, late_seen = vetoed_seen_bit || (j0 >> 28 & 1);
      const double et = j0 & 0x1FFFF;
      const bool veto = late_seen && (expect.oot_en & 1) && used &&
                        e_prev >= double(expect.oot_thr & 0x1FFFF) &&
                        (et == 0 || e_prev / et >= double(expect.oot_frac & 0x3FF) / 256);
      vetoed_count += vetoed_seen_bit;
      ++e_prev_compared;
      check(double(e_prev_seen) == e_prev, where + ": E_prev " + std::to_string(e_prev_seen) +
                                               " vs double " + std::to_string(e_prev));
      check(vetoed_seen_bit == veto, where + ": vetoed " + std::to_string(vetoed_seen_bit) +
                                         " vs double " + std::to_string(veto));

      // Jet ET, E_core and the shape flags from the crossing's ET' map, in double precision
      const int core = std::min({int(expect.tau_core & 3), 2, half});
      double window_et = 0, e_core = 0;
      for (int r = std::max(0, row - half); r <= std::min(kRows - 1, row + half); ++r)
        for (int c = std::max(0, col - half); c <= std::min(kCols - 1, col + half); ++c) {
          window_et += p.et_sub[r][c];
          if (std::abs(r - row) <= core && std::abs(c - col) <= core) e_core += p.et_sub[r][c];
        }
      const bool narrow_bit = j1 >> 29 & 1, tau_bit = j1 >> 28 & 1;
      const uint32_t iso_field = j1 >> 22 & 63;
      const bool narrow = et > 0 && e_core / et >= double(expect.narrow_frac & 0x1FF) / 256;
      ++shapes_compared;
      check(window_et == et, where + ": ET " + std::to_string(et) + " vs window sum " +
                                 std::to_string(window_et));
      check(double(iso_field) == std::min(63.0, et - e_core),
            where + ": E_iso field " + std::to_string(iso_field) + " vs double " +
                std::to_string(et - e_core));
      check(narrow_bit == narrow, where + ": narrow " + std::to_string(narrow_bit) +
                                      " vs double " + std::to_string(narrow));
      check(!tau_bit || (narrow && e_core >= double(expect.tau_et_min & 0x7FFF)),
            where + ": tau with E_core " + std::to_string(e_core) + " and TAU_ET_MIN " +
                std::to_string(expect.tau_et_min & 0x7FFF));

      // Double-precision moments from the corrected cells of the window
      double s0 = 0, s1 = 0;
      int32_t low = 1 << 30, high = -(1 << 30);
      for (const CellTrace& c : p.cells) {
        if (c.w == 0 || std::abs(c.row - row) > half || std::abs(c.col - col) > half) continue;
        s0 += c.w;
        s1 += double(c.w) * c.t;
        low = std::min(low, c.t);
        high = std::max(high, c.t);
      }
      if (s0 == 0) {
        check(time == 0 && spread == 0, where + ": no timed cell but time " +
                                            std::to_string(time) + " spread " +
                                            std::to_string(spread));
        continue;
      }
      const double mean = s1 / s0;
      double s2 = 0;
      for (const CellTrace& c : p.cells) {
        if (c.w == 0 || std::abs(c.row - row) > half || std::abs(c.col - col) > half) continue;
        s2 += double(c.w) * (c.t - mean) * (c.t - mean);
      }
      const double time_d = 16 * mean;
      const double spread_d = 16 * std::sqrt(std::max(0.0, s2 / s0));
      ++times_compared;
      worst_time_error = std::max(worst_time_error, std::abs(time - time_d));
      check(std::abs(time - time_d) <= 1.0,
            where + ": time " + std::to_string(time) + " vs double " + std::to_string(time_d));
      check(std::abs(double(spread) - spread_d) <= 1.0,
            where + ": spread " + std::to_string(spread) + " vs double " + std::to_string(spread_d));
      check(time >= 16 * low && time <= 16 * high,
            where + ": time " + std::to_string(time) + " outside the timed cells " +
                std::to_string(16 * low) + " to " + std::to_string(16 * high));
    }
  }
  check((word10 >> 11 & 15) == vetoed_count,
        "crossing " + std::to_string(expect.crossing) + ": vetoed count " +
            std::to_string(word10 >> 11 & 15) + " but " + std::to_string(vetoed_count) +
            " vetoed jets");
  for (size_t a = 0; a < seeds.size(); ++a)
    for (size_t b = a + 1; b < seeds.size(); ++b)
      check(std::abs(seeds[a].first - seeds[b].first) > half ||
                std::abs(seeds[a].second - seeds[b].second) > half,
            "crossing " + std::to_string(expect.crossing) + ": seeds " +
                std::to_string(seeds[a].first) + "," + std::to_string(seeds[a].second) + " and " +
                std::to_string(seeds[b].first) + "," + std::to_string(seeds[b].second) +
                " within one window");
}

// Upsets

Backdoor& Env::backdoor() {
  if (!backdoor_) {
    backdoor_ = std::make_unique<Backdoor>(context_.get());
    backdoor_->scan();
  }
  return *backdoor_;
}

void Env::upset_word(const WordPlace& place, uint32_t mask) {
  backdoor().flip(place, mask);
  model.flip_word(place, mask);
}

void Env::upset_hist_word(uint32_t orbit, int slice, int ram, int row, int bin, uint32_t mask) {
  backdoor().flip(WordPlace{kTableHist, slice, 256 * ram + 64 * (row % 4) + bin}, mask);
  model.flip_hist_word(orbit, slice, row, bin, mask);
}

void Env::upset_servo_count(int channel, uint32_t mask) {
  backdoor().flip(WordPlace{kTableServoCount, channel / 256, channel % 256}, mask);
  model.flip_servo_count(channel, mask);
}

void Env::upset_register(int reg, int copy, int bit) {
  backdoor().flip_copy_bit(reg, copy, bit);
  // UPSET_VOTE counts cycles, so upsets between the same two edges make one report
  if (vote_noted_ != cycle + 1) model.note_vote(cycle + 1);
  vote_noted_ = cycle + 1;
}

uint32_t Env::stored_code(const WordPlace& place) {
  const int width = table_shape(place.table).field + 6;
  return uint32_t(backdoor().read(place) & ((uint64_t(1) << width) - 1));
}

bool Env::check_word(const WordPlace& place, const std::string& what) {
  const uint32_t stored = stored_code(place);
  const uint32_t expect = model.stored_word(place);
  const bool ok = stored == expect;
  if (!ok)
    fail("cycle " + std::to_string(cycle) + ": " + what + ": " + backdoor().where(place) +
         " holds " + hex(stored) + ", expected " + hex(expect));
  return ok;
}

int Env::finish() {
  // Let every launched crossing's frame out
  traffic(false);
  const int64_t drain = model.cycle() + OUT_LATENCY + 80;
  try {
    while (cycle < drain) step();
  } catch (const Watchdog& w) {
    fail(w.what());
  }
  model.flush_checks(true);
  for (const OutFrame& f : model.expected)
    if (f.launch + OUT_LATENCY + 64 < cycle)
      fail("no frame for crossing " + std::to_string(f.crossing) + " launched at " +
           std::to_string(f.launch));

  std::printf("%s: %llu cycles, %llu crossings launched, %llu frames checked, %llu with jets, "
              "%llu jets, %llu delayed, %llu APB accesses\n",
              test_.c_str(), static_cast<unsigned long long>(cycle),
              static_cast<unsigned long long>(model.launches()),
              static_cast<unsigned long long>(frames_checked),
              static_cast<unsigned long long>(frames_with_jets),
              static_cast<unsigned long long>(jets_checked),
              static_cast<unsigned long long>(delayed_seen),
              static_cast<unsigned long long>(model.apb_completed()));
  for (int64_t l : latencies) std::printf("latency L = %lld\n", static_cast<long long>(l));
  if (reset_assertion_cycles_)
    std::printf("%s: RTL assertions failed in %d cycles of reset\n", test_.c_str(),
                reset_assertion_cycles_);
  if (assertion_cycles_)
    std::printf("%s: RTL assertions failed in %d cycles\n", test_.c_str(), assertion_cycles_);
  if (failures_) std::printf("%s: %d errors\n", test_.c_str(), failures_);
  std::printf("%s: %d passed, %d failed\n", test_.c_str(), failures_ ? 0 : 1, failures_ ? 1 : 0);
  return failures_ ? 1 : 0;
}

}  // namespace tsk
