#include "model.h"

#include <algorithm>
#include <cstdio>

namespace tsk {

namespace {

enum AccessKind { kRegister = 0, kWaited = 1 };

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

bool in_range(uint32_t paddr, uint32_t base, uint32_t entries, uint32_t stride = 4) {
  return paddr >= base && paddr < base + entries * stride;
}

}  // namespace

int halo_source(int lane, uint32_t strap) {
  struct Corner {
    int lane, diagonal, diagonal_stream, phi, phi_stream, eta, eta_stream;
  };
  static const Corner corners[] = {
      {0, 4, 24, 0, 0, 2, 12}, {5, 5, 25, 1, 6, 2, 17},
      {30, 6, 26, 0, 5, 3, 18}, {35, 7, 27, 1, 11, 3, 23},
  };
  auto set = [strap](int direction) { return (strap >> direction & 1) != 0; };
  for (const Corner& c : corners) {
    if (c.lane != lane) continue;
    if (set(c.diagonal)) return c.diagonal_stream;
    if (set(c.phi)) return c.phi_stream;
    if (set(c.eta)) return c.eta_stream;
    return -1;
  }
  const int row = lane / 6, col = lane % 6;
  if (col == 0) return set(0) ? row : -1;
  if (col == 5) return set(1) ? 6 + row : -1;
  if (row == 0) return set(2) ? 12 + col : -1;
  if (row == 5) return set(3) ? 18 + col : -1;
  return -1;
}

int out_stream_lane(int stream) {
  static const int diagonals[] = {7, 10, 25, 28};
  if (stream < 6) return 6 * stream + 1;
  if (stream < 12) return 6 * (stream - 6) + 4;
  if (stream < 18) return 6 + stream - 12;
  if (stream < 24) return 24 + stream - 18;
  return diagonals[stream - 24];
}

Model::Model(int out_latency, int spy_depth)
    : latency_(out_latency), spy_depth_(spy_depth) {
  spy_data.assign(kLanes * 512, 0);
  spy_flags.assign(kLanes * 512, 0);
  spy_vtx.assign(spy_depth > 0 ? spy_depth : 1, 0);
  // The tables hold random words at power-up
  for (int table = 0; table < kLutTables; ++table) {
    const int size = table_shape(table).copies * table_shape(table).words;
    stored_[table].assign(size, 0);
    known_[table].assign(size, 0);
    changed_[table].assign(size, -1000000);
  }
  reset_state();
}

void Model::fail(const std::string& text) {
  const std::string line = "cycle " + std::to_string(cycle_) + ": " + text;
  errors.push_back(line);
  if (on_error) on_error(line);
}

void Model::reset_state() {
  state_ = State::kUnsync;
  next_launch_ = -1;
  next_crossing_ = 0;
  last_launch_ = -1000000;
  last_x0_launch_ = -1000000;
  last_crossing_ = 0;
  orbit_ = 0;
  any_orbit_ = false;
  orbit_len_ = orbit_len_active_ = 3564;
  recover_ = 16;
  irq_en_ = err_ = err_events_ = 0;
  active_bank_ = 0;
  commit_armed_ = false;
  hold_from_ = hold_until_ = 0;
  for (Bank& b : banks_) {
    b.reset_registers();
  }
  servo_reset();
  rx_ = {};
  sticky_ = {};
  recover_count_ = {};
  cross_.clear();
  readouts_.clear();
  kept_ = {};
  expected.clear();
  mon_.clear();
  snap_armed_ = snap_pending_ = snap_held_ = false;
  snap_orbit_ = snap_skipped_ = 0;
  spy_ctrl_ = 0;
  capture_start_ = play_start_ = -1;
  capture_x0_ = play_x0_ = spy_x0_ = capture_done_at_ = play_done_at_ = -1;
  capture_seq_ = play_seq_ = ~uint64_t(0);
  live_blocked_ = hold_asked_ = spy_written_ = false;
  capture_taken_ = play_taken_ = unblock_pending_ = false;
  wait_boundary_ = {};
  halo_ = 0;
  ticks_.clear();
  now_ = {};
  next_tick_ = {};
  access_ = {};
  read_checks_.clear();
  upset_reset();
}

Model::Cross& Model::cross(uint64_t seq) { return cross_[seq]; }

uint32_t Model::sticky_word(int word) const {
  uint32_t value = 0;
  for (int lane = 32 * word; lane < kLanes && lane < 32 * word + 32; ++lane)
    if (sticky_[lane]) value |= 1u << (lane - 32 * word);
  return value;
}

int64_t Model::drain_cycle() const { return last_launch_ + latency_ + 11; }

// A hold lasts until the last crossing launched before it has sent its frame. STATUS.HOLD
// shows it from the cycle after the swap or give-back that starts it.
void Model::start_hold(int64_t shown_from) {
  if (!hold()) hold_from_ = shown_from;
  hold_until_ = std::max(hold_until_, last_launch_ + int64_t(latency_) + 11);
}

int Model::peek_launch(const PortsIn& in) const {
  if (!in.rst_n || release_ + 1 < 3) return -1;
  const int64_t k = cycle_ + 1;
  switch (state_) {
    case State::kSync:
      return k == next_launch_ ? int(next_crossing_) : -1;
    case State::kUnsync:
      return in.bc0 && !(mem_init_at_ >= 0 && k <= mem_init_at_ + 8192) ? 0 : -1;
    case State::kWait:
      return (in.bc0 && k >= drain_cycle() && k - last_x0_launch_ >= 352 && !servo_blocks_sync(k))
                 ? 0
                 : -1;
  }
  return -1;
}

void Model::launch(uint32_t crossing) {
  const int64_t k = cycle_;
  if (crossing == 0) {
    if (any_orbit_) ++orbit_;
    any_orbit_ = true;
    if (commit_armed_) {
      active_bank_ ^= 1;
      commit_armed_ = false;
      start_hold(k + 1);
    }
    if (snap_held_ && snap_skipped_ != 0xFFFFFFFFu) ++snap_skipped_;
    if (snap_armed_ && !snap_pending_ && !snap_held_) {
      snap_armed_ = false;
      snap_pending_ = true;
      snap_orbit_ = orbit_ - 1;
      snap_taken_at_ = k;
      snap_held_at_ = k + latency_ + 11;
    }
    last_x0_launch_ = k;
  }

  const uint64_t seq = seq_++;
  next_tick_.launched = true;
  // ARM or PLAY written while the spy runs waits for a crossing 0 after the run's last cycle.
  // A write in the cycle where the run's bit clears comes after the run, so it may start a new
  // run at a launch in that cycle.
  const int64_t last_run = std::max(capture_x0_, play_x0_);
  const bool spy_idle = last_run < 0 || k >= last_run + spy_cycles();
  if (crossing == 0 && spy_depth_ > 0 && spy_idle) {
    if ((spy_ctrl_ & 1) && (!capture_taken_ || (spy_written_ && k == capture_done_at_))) {
      capture_taken_ = true;
      next_tick_.capture = true;
      spy_x0_ = k;
    }
    if ((spy_ctrl_ & 2) && (!play_taken_ || (spy_written_ && k == play_done_at_))) {
      play_taken_ = true;
      play_port_seq_ = seq;
      next_tick_.play = true;
      spy_x0_ = k;
    }
  }
  servo_launch(crossing, seq, next_tick_.capture);
  Cross& c = cross(seq);
  c.launched = true;
  c.launch = k;
  c.crossing = crossing;
  c.orbit = orbit_;
  c.bank = active_bank_;
  c.obank = last_obank_;
  c.marked = servo_owned_ && servo_phase_ == Servo::kAccumulating;
  c.servo_emin = servo_latched_.emin;
  c.servo_win = servo_latched_.win;
  if (play_taken_ && seq - play_port_seq_ < uint64_t(spy_depth_)) {
    const uint32_t v = spy_vtx[seq - play_port_seq_];
    c.vtx_taken = v >> 12 & 1;
    c.z = sign_extend(v, 12);
    c.vtx_t_valid = v >> 25 & 1;
    c.vtx_t = v >> 13 & 0xFFF;
  }
  last_launch_ = k;
  last_crossing_ = crossing;
  ++launch_count_;
  next_launch_ = k + 11;
  next_crossing_ = (crossing + 1) % orbit_len_active_;
}

void Model::charge_error(uint64_t seq, int lane, int kind) {
  if (!readouts_.empty() && seq < readouts_.front().second) return;
  if (readouts_.empty() && seq < now_.seq) return;
  cross(seq).lanes[lane].kinds |= 1u << kind;
}

void Model::finish_frame(int lane) {
  Rx& rx = rx_[lane];
  rx.open = false;
  if (!rx.charged) return;
  const bool read_out =
      (!readouts_.empty() && rx.seq < readouts_.front().second) ||
      (readouts_.empty() && rx.seq < now_.seq);
  if (read_out) return;
  LaneCross& lc = cross(rx.seq).lanes[lane];
  ++lc.complete;
  bool bad = false;
  if (frame_crc(rx.frame) != (rx.frame[0] >> 24)) {
    lc.kinds |= 1u << 0;
    bad = true;
  }
  if (((rx.frame[0] >> 12) & 7) > 5) bad = true;
  if (!bad && lc.complete == 1) {
    lc.have = true;
    lc.frame = rx.frame;
  }
  rx.long_watch = true;
  rx.long_seq = rx.seq;
}

void Model::receive(int lane, bool sof, uint32_t data) {
  Rx& rx = rx_[lane];
  if (sof) {
    if (rx.open && rx.charged) charge_error(rx.seq, lane, 2);
    rx.open = false;
    rx.long_watch = false;
    const int64_t d = now_.cycle - now_.last_launch;
    // After a resync the last launched crossing still takes the headers of its own window
    if (now_.state == State::kUnsync) return;
    if (now_.state == State::kWait && d > 8) return;

    const uint64_t current = now_.seq - 1;
    const bool window = d > 8;
    const uint64_t seq = window ? current + 1 : current;
    const uint32_t number = window ? now_.next_crossing : now_.last_crossing;
    auto found = cross_.find(seq);
    rx.before = found == cross_.end() ? LaneCross{} : found->second.lanes[lane];
    rx.open = true;
    rx.charged = true;
    rx.seq = seq;
    rx.words = 1;
    rx.frame[0] = data;
    if (((data >> 12) & 7) > 5) charge_error(seq, lane, 1);
    if ((data & 0xFFF) != number) charge_error(seq, lane, 3);
    if (window) charge_error(seq, lane, 4);
    return;
  }
  if (rx.open) {
    rx.frame[rx.words++] = data;
    if (rx.words == kWords) finish_frame(lane);
  } else if (rx.long_watch) {
    charge_error(rx.long_seq, lane, 2);
  }
}

void Model::readout(uint64_t seq) {
  Cross& c = cross(seq);
  std::array<bool, kLanes> masked{};
  std::array<Frame, kLanes> frames{};
  uint32_t kinds_any = 0;
  bool any_bad = false, any_masked = false;

  if (seq == capture_seq_) {
    saved_sticky_ = sticky_;
    saved_count_ = recover_count_;
    spy_saved_sticky = 0;
    for (int lane = 0; lane < kLanes; ++lane)
      if (sticky_[lane]) spy_saved_sticky |= uint64_t(1) << lane;
  }
  if (seq == play_seq_) {
    sticky_ = saved_sticky_;
    recover_count_ = saved_count_;
  }
  if (capture_seq_ != ~uint64_t(0) && seq >= capture_seq_ && seq - capture_seq_ < uint64_t(spy_depth_)) {
    spy_vtx[seq - capture_seq_] = spy_vtx_entry(c.vtx_taken, uint32_t(c.z), c.vtx_t_valid, c.vtx_t);
    if (seq - capture_seq_ == uint64_t(spy_depth_) - 1) capture_seq_ = ~uint64_t(0);
  }

  for (int lane = 0; lane < kLanes; ++lane) {
    Rx& rx = rx_[lane];
    if (rx.open && rx.charged && rx.seq == seq) rx.open = false;
    if (rx.long_watch && rx.long_seq == seq) rx.long_watch = false;

    LaneCross& lc = c.lanes[lane];
    if (lc.complete == 0) lc.kinds |= 1u << 5;
    const bool good = lc.complete == 1 && (lc.kinds & 0x1F) == 0 && lc.have;
    kinds_any |= lc.kinds;
    for (int kind = 0; kind < 6; ++kind)
      if (lc.kinds >> kind & 1) ++lane_kind_total[lane][kind];

    if (!good) {
      masked[lane] = true;
      sticky_[lane] = true;
      recover_count_[lane] = 0;
      any_bad = true;
    } else if (sticky_[lane]) {
      masked[lane] = true;
      if (++recover_count_[lane] >= recover_) sticky_[lane] = false;
    } else {
      frames[lane] = lc.frame;
    }
    if (masked[lane]) {
      any_masked = true;
      ++masked_lane_crossings;
    }
  }
  if (any_bad) set_err(1);

  const Bank& bank = banks_[c.bank];
  const uint32_t zbin = z_bin(bank, c.vtx_taken ? c.z : 0);
  OutFrame out;
  out.seq = seq;
  out.launch = c.launch;
  out.crossing = c.crossing;
  out.masked = masked;
  for (int lane = 0; lane < kLanes; ++lane) out.kinds[lane] = c.lanes[lane].kinds;
  out.vtx_taken = c.vtx_taken;
  out.z = c.z;
  out.vtx_t_valid = c.vtx_taken && c.vtx_t_valid;
  out.vtx_t = out.vtx_t_valid ? sign_extend(c.vtx_t, 12) : 0;
  out.time = event_time(bank, c.vtx_taken, c.vtx_t_valid, c.vtx_t);
  out.oot_en = bank.oot_en;
  out.oot_thr = bank.oot_thr;
  out.oot_frac = bank.oot_frac;
  out.tau_core = bank.tau_core;
  out.narrow_frac = bank.narrow_frac;
  out.tau_et_min = bank.tau_et_min;
  out.obank = c.obank;
  out.orbit = c.orbit;
  out.marked = c.marked;

  // The kept map counts only for the crossing launched right after it, and never at crossing 0.
  // Time correction reads the offsets of the crossing's offset bank.
  const bool used = c.crossing != 0 && kept_.valid && kept_.launch + 11 == c.launch;
  out.physics = run_physics(bank, masked, frames, zbin, out.time.e, used ? &kept_.et_sub : nullptr,
                            TableView{this, c.bank, c.obank});
  const Physics& p = out.physics;
  for (const UsedWord& u : p.unknown) {
    ++unknown_reads;
    const TableShape& shape = table_shape(u.place.table);
    fail("crossing " + std::to_string(c.crossing) + " launched at " + std::to_string(c.launch) +
         " reads " + shape.name + " copy " + std::to_string(u.place.copy) + " word " +
         std::to_string(u.place.addr) + ", which was never written");
  }
  for (const UsedWord& u : p.bad) {
    report(ReportKind::kUncorrectable, c.launch + 1, c.launch + latency_, u.place);
    ++bad_reads[u.place.table];
  }
  if (p.upset) ++upset_crossings;
  if (c.marked) servo_count_cells(c, p.times);
  kept_.valid = true;
  kept_.launch = c.launch;
  kept_.et_sub = p.et_sub;

  uint64_t mask = 0;
  for (int lane = 0; lane < kLanes; ++lane)
    if (masked[lane]) mask |= uint64_t(1) << lane;

  for (int k = 0; k < kOutLanes; ++k) {
    Frame& f = out.words[k];
    f.fill(0);
    f[0] = (uint32_t(any_masked) << 23) | (uint32_t(k) << 21) | (uint32_t(p.jets.size()) << 17) |
           (uint32_t(c.bank) << 16) | (uint32_t(c.crossing == 0) << 15) | (c.crossing & 0xFFF);
    for (int j = 0; j < 3; ++j) {
      const size_t rank = 3 * k + j;
      if (rank >= p.jets.size()) continue;
      const Jet& jet = p.jets[rank];
      f[1 + 3 * j] = (1u << 31) | (uint32_t(jet.timed) << 30) | (uint32_t(jet.prompt) << 29) |
                     (uint32_t(jet.delayed) << 28) | (uint32_t(jet.early) << 27) |
                     (uint32_t(jet.row) << 22) | (uint32_t(jet.col) << 17) | (jet.et & 0x1FFFF);
      f[2 + 3 * j] = (uint32_t(jet.vetoed) << 31) | ((jet.e_prev >> 16 & 1) << 30) |
                     (uint32_t(jet.narrow) << 29) | (uint32_t(jet.tau) << 28) |
                     (std::min<uint32_t>(jet.e_iso, 63) << 22) | (jet.et_bin << 18) |
                     (uint32_t(jet.time) & 0x3FFFF);
      f[3 + 3 * j] = ((jet.e_prev & 0xFFFF) << 16) | (jet.spread & 0xFFFF);
    }
    switch (k) {
      case 0:
        f[10] = ((p.delayed & 0xF) << 28) | ((p.early & 0xF) << 24) | (p.ht & 0x1FFFFF);
        break;
      case 1:
        f[10] = static_cast<uint32_t>(mask);
        break;
      case 2:
        f[10] = static_cast<uint32_t>(mask >> 32 & 0xF) | ((kinds_any & 0x3F) << 4) |
                (uint32_t(c.vtx_taken) << 10) | (zbin << 11) |
                (uint32_t(out.time.from_vtx) << 15);
        break;
      default:
        f[10] = (uint32_t(p.seeds.size()) & 0x7F) | ((p.prompt & 0xF) << 7) |
                ((p.vetoed & 0xF) << 11) | (uint32_t(p.prev_used) << 15) |
                ((p.narrow & 0xF) << 16) | ((p.tau & 0xF) << 20) |
                ((p.narrow_delayed & 0xF) << 24);
        break;
    }
    f = seal_frame(f);
  }

  // Monitor
  MonCounts& mon = mon_[c.orbit];
  ++mon.crossings;
  mon.prompt += p.prompt;
  mon.delayed += p.delayed;
  mon.early += p.early;
  mon.vetoed += p.vetoed;
  mon.narrow += p.narrow;
  mon.tau += p.tau;
  mon.narrow_delayed += p.narrow_delayed;
  if (any_masked) ++mon.errxing;
  if (out.time.from_vtx) ++mon.vtxtime;
  for (int lane = 0; lane < kLanes; ++lane)
    for (int kind = 0; kind < 6; ++kind)
      if ((c.lanes[lane].kinds >> kind & 1) && mon.lane_err[lane][kind] < 0xFFFF)
        ++mon.lane_err[lane][kind];
  for (const CellTime& cell : p.times)
    if (cell.counted) hist_increment(mon, c.orbit, cell, c.launch);
  while (mon_.size() > 4 && mon_.begin()->first != snap_orbit_ &&
         mon_.begin()->first + 3 < c.orbit) {
    const uint32_t gone = mon_.begin()->first;
    for (auto i = hist_disturbed_.begin(); i != hist_disturbed_.end();)
      i = std::get<0>(i->first) == gone ? hist_disturbed_.erase(i) : std::next(i);
    mon_.erase(mon_.begin());
  }

  expected.push_back(std::move(out));
  cross_.erase(seq);
}

// A spy memory access whose memory cycles meet the start of a run is refused by the spy when it
// serves it. The specification names every access in T_0 + 2 and T_0 + 3 and a write in
// T_0 + 1, and leaves other accesses in T_0 and T_0 + 1 open. The model serves those.
int Model::spy_start_waits(int64_t first, bool write) const {
  if (spy_x0_ < 0) return 0;
  const int64_t since = first - spy_x0_;
  if (since == 2 || since == 3) return 3;
  if (since == 1 && write) return 4;
  return 0;
}

bool Model::decode(uint32_t paddr, bool write, uint32_t pwdata, uint32_t pstrb, int64_t first,
                   int& kind, bool& error, bool& volatile_reg, bool* word_error,
                   int* spy_waits) const {
  using namespace addr;
  kind = kRegister;
  volatile_reg = false;
  error = false;
  bool spy_memory = false;
  if (paddr & 3) return error = true;
  if (write && pstrb != 0xF) error = true;

  bool known = true, read_only = false;
  if (paddr >= kServoCtrl && paddr <= kServoSkips) {
    read_only = paddr != kServoCtrl;
  } else if (paddr >= kUpsetCtrl && paddr <= kUpsetVote) {
    // A write of any value clears a count or the location
  } else if (paddr <= kOrbitLenActive) {
    read_only = paddr == kId || paddr == kVersion || paddr == kStatus || paddr == kCrossing ||
                paddr == kOrbit || paddr == kSticky0 || paddr == kSticky1 ||
                paddr == kOrbitLenActive;
    volatile_reg = paddr != kId && paddr != kVersion && paddr != kIrqEn && paddr != kOrbitLen &&
                   paddr != kRecover;
    if (write && paddr == kOrbitLen && (pwdata & 0xFFF) < 32) error = true;
    if (write && paddr == kRecover && (pwdata & 0xFFF) == 0) error = true;
    if (write && paddr == kCtrl && (pwdata & 4) &&
        (state_ != State::kUnsync || servo_owns() || mem_init_running()))
      error = true;
  } else if ((paddr >= kWindow && paddr <= kTauEtMin) || in_range(paddr, kZEdge, 15) ||
             in_range(paddr, kEtEdge, 15) || (paddr >= kServoOrbits && paddr <= kServoMin)) {
    if (write && paddr == kFracMin && (pwdata & 0x1FF) > 256) error = true;
    if (write && paddr == kNarrowFrac && (pwdata & 0x1FF) > 256) error = true;
    if (write && paddr == kServoOrbits && ((pwdata & 0x1F) == 0 || (pwdata & 0x1F) > 16))
      error = true;
    if (write && paddr == kServoWin && (pwdata & 0xFFF) == 0) error = true;
    if (write && paddr == kServoStep && (pwdata & 0xFF) == 0) error = true;
  } else if (in_range(paddr, kOffset, kOffsetEntries)) {
    kind = kWaited;
    if (servo_owns() && (write || servo_pass_running())) error = true;
  } else if (in_range(paddr, kWalk, kWalkEntries) ||
             in_range(paddr, kPath, kPathEntries) || in_range(paddr, kWeight, kWeightEntries) ||
             in_range(paddr, kThrDelayed, kThrEntries) || in_range(paddr, kThrEarly, kThrEntries) ||
             in_range(paddr, kTauIso, kTauIsoEntries)) {
    kind = kWaited;
  } else if (paddr == kMonCtrl) {
    volatile_reg = true;
  } else if ((paddr >= kSnapOrbit && paddr <= kSnapUpset) ||
             (in_range(paddr, kSnapLaneErr, 8 * kLanes) && ((paddr - kSnapLaneErr) / 4) % 8 < 6) ||
             in_range(paddr, kHist, 64 * kRows)) {
    // Only the orbit and skipped count are the block's own registers; the monitor serves the rest
    if (paddr != kSnapOrbit && paddr != kSnapSkipped) kind = kWaited;
    read_only = true;
    if (!snapshot_seen()) error = true;
  } else if (paddr == kSpyCtrl) {
    volatile_reg = true;
    if (write && (pwdata & 3) == 3) error = true;
  } else if (paddr == kSpySticky0 || paddr == kSpySticky1) {
    kind = kWaited;
    read_only = true;
  } else if (spy_depth_ > 0 && paddr >= kSpyData && paddr < kSpyVtx &&
             ((paddr - kSpyData) / 8) % 512 < uint32_t(11 * spy_depth_ + 8) &&
             (paddr - kSpyData) / 8 / 512 < uint32_t(kLanes)) {
    kind = kWaited;
    spy_memory = true;
  } else if (spy_depth_ > 0 && in_range(paddr, kSpyVtx, spy_depth_)) {
    kind = kWaited;
    spy_memory = true;
  } else {
    known = false;
  }
  if (!known || (write && read_only)) error = true;
  // While MEM_INIT runs the LUT bus serves nothing
  if (kind == kWaited && mem_init_running()) error = true;
  // The spy memory while STATUS.7 or STATUS.8 reads 1, and then what the spy refuses itself
  if (spy_memory && (spy_flag(capture_x0_, first - 1) || spy_flag(play_x0_, first - 1)))
    error = true;
  const int start_waits = spy_memory && !error ? spy_start_waits(first, write) : 0;
  if (start_waits) {
    error = true;
    if (spy_waits) *spy_waits = start_waits;
  }
  if (!write && !error && lut_read_error(paddr)) {
    error = true;
    if (word_error) *word_error = true;
  }
  return error;
}

static bool is_banked(uint32_t paddr) {
  return (paddr >= addr::kWindow && paddr <= addr::kServoMin) ||
         (paddr >= addr::kOffset && paddr < 0x30000);
}

uint32_t Model::read_register(uint32_t paddr) const {
  using namespace addr;
  const Bank& shadow = banks_[active_bank_ ^ 1];
  const MonCounts* snap = nullptr;
  auto found = mon_.find(snap_orbit_);
  static const MonCounts empty{};
  snap = found == mon_.end() ? &empty : &found->second;
  switch (paddr) {
    case kId:
      return 0x54534B31;
    case kVersion:
      return kVersionValue;
    case kCtrl:
      return uint32_t(commit_armed_) | (uint32_t(state_ == State::kWait) << 1) |
             (uint32_t(mem_init_running()) << 2);
    case kStatus:
      return uint32_t(state_ == State::kSync) | (uint32_t(commit_armed_) << 1) |
             (uint32_t(active_bank_) << 2) | (uint32_t(state_ == State::kWait) << 3) |
             (uint32_t(hold() || (state_ == State::kWait && cycle_ < drain_cycle())) << 4) |
             (uint32_t(snap_armed_ || snap_pending_) << 5) | (uint32_t(snap_held_) << 6) |
             (uint32_t(spy_flag(capture_x0_, cycle_)) << 7) |
             (uint32_t(spy_flag(play_x0_, cycle_)) << 8) |
             (uint32_t(mem_init_running()) << 9) | (halo_ << 16);
    case kErr:
      return err_;
    case kIrqEn:
      return irq_en_;
    case kOrbitLen:
      return orbit_len_;
    case kRecover:
      return recover_;
    case kCrossing: {
      const uint32_t phase = state_ == State::kSync ? uint32_t(cycle_ - last_launch_) : 15;
      return (last_crossing_ & 0xFFF) | (phase << 16);
    }
    case kOrbit:
      return orbit_;
    case kSticky0:
      return sticky_word(0);
    case kSticky1:
      return sticky_word(1);
    case kOrbitLenActive:
      return orbit_len_active_;
    case kServoCtrl:
      return uint32_t(servo_en_);
    case kServoStatus:
      return servo_status();
    case kServoSteps:
      return servo_steps_;
    case kServoMoves:
      return servo_moves_;
    case kServoSkips:
      return servo_skips_;
    case kUpsetCtrl:
      return uint32_t(upset_en_);
    case kUpsetCorr:
      return corr_.range(cycle_).min;
    case kUpsetUncorr:
      return uncorr_.range(cycle_).min;
    case kUpsetVote:
      return vote_.range(cycle_).min;
    case kUpsetLoc:
      return upset_loc(cycle_).empty() ? 0 : upset_loc(cycle_).front();
    case kServoOrbits:
      return shadow.servo_orbits;
    case kServoWin:
      return shadow.servo_win;
    case kServoEmin:
      return shadow.servo_emin;
    case kServoStep:
      return shadow.servo_step;
    case kServoDead:
      return shadow.servo_dead;
    case kServoMin:
      return shadow.servo_min;
    case kWindow:
      return shadow.window;
    case kSeedThr:
      return shadow.seed_thr;
    case kPuEn:
      return shadow.pu_en;
    case kT0:
      return shadow.t0;
    case kEMin:
      return shadow.e_min;
    case kTMax:
      return shadow.t_max;
    case kFracMin:
      return shadow.frac_min;
    case kHistShift:
      return shadow.hist_shift;
    case kVtxTimeEn:
      return shadow.vtx_time_en;
    case kVtxTOffset:
      return shadow.vtx_t_offset;
    case kOotEn:
      return shadow.oot_en;
    case kOotThr:
      return shadow.oot_thr;
    case kOotFrac:
      return shadow.oot_frac;
    case kTauCore:
      return shadow.tau_core;
    case kNarrowFrac:
      return shadow.narrow_frac;
    case kTauEtMin:
      return shadow.tau_et_min;
    case kMonCtrl:
      return uint32_t(snap_armed_ || snap_pending_);
    case kSnapOrbit:
      return snap_orbit_;
    case kSnapSkipped:
      return snap_held_ ? snap_skipped_ : 0;
    case kSnapCrossings:
      return snap->crossings;
    case kSnapPrompt:
      return snap->prompt;
    case kSnapDelayed:
      return snap->delayed;
    case kSnapEarly:
      return snap->early;
    case kSnapErrXing:
      return snap->errxing;
    case kSnapVtxTime:
      return snap->vtxtime;
    case kSnapVetoed:
      return snap->vetoed;
    case kSnapNarrow:
      return snap->narrow;
    case kSnapTau:
      return snap->tau;
    case kSnapNarrowDelayed:
      return snap->narrow_delayed;
    case kSnapUpset:
      return snap->upset;
    case kSpyCtrl:
      return spy_ctrl_;
    case kSpySticky0:
      return static_cast<uint32_t>(spy_saved_sticky);
    case kSpySticky1:
      return static_cast<uint32_t>(spy_saved_sticky >> 32);
    default:
      break;
  }
  if (in_range(paddr, kZEdge, 15)) return shadow.z_edge[(paddr - kZEdge) / 4];
  if (in_range(paddr, kEtEdge, 15)) return shadow.et_edge[(paddr - kEtEdge) / 4];
  if (in_range(paddr, kOffset, kOffsetEntries)) {
    const Bank& source = servo_owns() ? banks_[servo_obank_] : shadow;
    return source.offset[(paddr - kOffset) / 4];
  }
  if (in_range(paddr, kWalk, kWalkEntries)) return shadow.walk[(paddr - kWalk) / 4];
  if (in_range(paddr, kPath, kPathEntries)) return shadow.path[(paddr - kPath) / 4];
  if (in_range(paddr, kWeight, kWeightEntries)) return shadow.weight[(paddr - kWeight) / 4];
  if (in_range(paddr, kThrDelayed, kThrEntries)) return shadow.thr_delayed[(paddr - kThrDelayed) / 4];
  if (in_range(paddr, kThrEarly, kThrEntries)) return shadow.thr_early[(paddr - kThrEarly) / 4];
  if (in_range(paddr, kTauIso, kTauIsoEntries)) return shadow.tau_iso[(paddr - kTauIso) / 4];
  if (in_range(paddr, kSnapLaneErr, 8 * kLanes)) {
    const uint32_t index = (paddr - kSnapLaneErr) / 4;
    return snap->lane_err[index / 8][index % 8];
  }
  if (in_range(paddr, kHist, 64 * kRows)) {
    const uint32_t index = (paddr - kHist) / 4;
    const int row = int(index / 64), bin = int(index % 64);
    uint32_t sum = snap->hist[row][bin];
    for (int slice = 3 * (row / 4); slice < 3 * (row / 4) + 3; ++slice) {
      auto found = hist_disturbed_.find(std::make_tuple(snap_orbit_, slice, row, bin));
      if (found != hist_disturbed_.end())
        sum = sum - snap->part[slice][row % 4][bin] + secded_decode(found->second, 24).field;
    }
    return sum & 0xFFFFFF;
  }
  if (paddr >= kSpyData && paddr < kSpyVtx) {
    const uint32_t index = (paddr - kSpyData) / 8;
    return (paddr & 4) ? spy_flags[index] : spy_data[index];
  }
  if (paddr >= kSpyVtx) return spy_vtx[(paddr - kSpyVtx) / 4];
  return 0;
}

void Model::write_register(uint32_t paddr, uint32_t data, int banks) {
  using namespace addr;
  switch (paddr) {
    case kCtrl:
      if (data & 4) {
        mem_init_at_ = cycle_;
        mem_init_next_ = 0;
        if (upset_en_) reports_unknown_ = true;
        for (Scrub& s : scrub_) s = Scrub{};
      }
      if (data & 1) commit_armed_ = true;
      if ((data & 2) && state_ == State::kSync) {
        state_ = State::kWait;
        next_launch_ = -1;
        servo_resync();
      }
      return;
    case kErr:
      err_ &= ~data | err_events_;
      return;
    case kIrqEn:
      irq_en_ = data & 0xFF;
      return;
    case kUpsetCtrl:
      if ((data & 1) && !upset_en_ && !mem_init_running()) {
        for (Scrub& s : scrub_) {
          s = Scrub{};
          s.running = true;
          s.start = cycle_;
        }
      }
      if (!(data & 1)) {
        for (Scrub& s : scrub_) s = Scrub{};
      }
      set_upset_en(data & 1, cycle_ + 1);
      return;
    case kUpsetCorr:
      corr_.clear(cycle_);
      return;
    case kUpsetUncorr:
      uncorr_.clear(cycle_);
      return;
    case kUpsetVote:
      vote_.clear(cycle_);
      return;
    case kUpsetLoc:
      for (size_t i = 0; i < found_.size();) {
        if (found_[i].hi < cycle_) {
          found_.erase(found_.begin() + i);
          continue;
        }
        if (found_[i].lo < cycle_) found_[i].maybe = true;
        ++i;
      }
      return;
    case kServoCtrl:
      if (data & 1) {
        servo_en_ = true;
        servo_frozen_ = false;
      } else {
        servo_en_ = false;
        if (servo_owned_ && !servo_releasing_) servo_release();
      }
      return;
    case kOrbitLen:
      orbit_len_ = data & 0xFFF;
      return;
    case kRecover:
      recover_ = data & 0xFFF;
      return;
    case kMonCtrl:
      if ((data & 1) && !snap_pending_ && !snap_held_) snap_armed_ = true;
      return;
    case kSpyCtrl:
      spy_ctrl_ = data & 3;
      unblock_pending_ = true;
      return;
    default:
      break;
  }
  if (paddr >= kSpyData && paddr < kSpyVtx) {
    const uint32_t index = (paddr - kSpyData) / 8;
    if (paddr & 4)
      spy_flags[index] = data & 3;
    else
      spy_data[index] = data;
    return;
  }
  if (paddr >= kSpyVtx) {
    spy_vtx[(paddr - kSpyVtx) / 4] = data & 0x03FFFFFF;
    return;
  }
  for (int b = 0; b < 2; ++b) {
    if (!(banks >> b & 1)) continue;
    Bank& bank = banks_[b];
    switch (paddr) {
      case kWindow:
        bank.window = data & 3;
        continue;
      case kSeedThr:
        bank.seed_thr = data & 0x3FF;
        continue;
      case kPuEn:
        bank.pu_en = data & 1;
        continue;
      case kT0:
        bank.t0 = data & 0xFFFF;
        continue;
      case kEMin:
        bank.e_min = data & 0xFFF;
        continue;
      case kTMax:
        bank.t_max = data & 0x1FFF;
        continue;
      case kFracMin:
        bank.frac_min = data & 0x1FF;
        continue;
      case kHistShift:
        bank.hist_shift = data & 7;
        continue;
      case kVtxTimeEn:
        bank.vtx_time_en = data & 1;
        continue;
      case kVtxTOffset:
        bank.vtx_t_offset = data & 0xFFFF;
        continue;
      case kOotEn:
        bank.oot_en = data & 1;
        continue;
      case kOotThr:
        bank.oot_thr = data & 0x1FFFF;
        continue;
      case kOotFrac:
        bank.oot_frac = data & 0x3FF;
        continue;
      case kTauCore:
        bank.tau_core = data & 3;
        continue;
      case kNarrowFrac:
        bank.narrow_frac = data & 0x1FF;
        continue;
      case kTauEtMin:
        bank.tau_et_min = data & 0x7FFF;
        continue;
      case kServoOrbits:
        bank.servo_orbits = data & 0x1F;
        continue;
      case kServoWin:
        bank.servo_win = data & 0xFFF;
        continue;
      case kServoEmin:
        bank.servo_emin = data & 0xFFF;
        continue;
      case kServoStep:
        bank.servo_step = data & 0xFF;
        continue;
      case kServoDead:
        bank.servo_dead = data & 0xFF;
        continue;
      case kServoMin:
        bank.servo_min = data & 0x1FFF;
        continue;
      default:
        break;
    }
    if (in_range(paddr, kZEdge, 15)) bank.z_edge[(paddr - kZEdge) / 4] = data & 0xFFF;
    if (in_range(paddr, kEtEdge, 15)) bank.et_edge[(paddr - kEtEdge) / 4] = data & 0x1FFFF;
    if (in_range(paddr, kOffset, kOffsetEntries)) {
      bank.offset[(paddr - kOffset) / 4] = data & 0xFFFF;
      offset_unknown_[b][(paddr - kOffset) / 4] = false;
    }
    if (in_range(paddr, kWalk, kWalkEntries)) bank.walk[(paddr - kWalk) / 4] = data & 0x1FFF;
    if (in_range(paddr, kPath, kPathEntries)) bank.path[(paddr - kPath) / 4] = data & 0x1FFF;
    if (in_range(paddr, kWeight, kWeightEntries)) bank.weight[(paddr - kWeight) / 4] = data & 0xFFFF;
    if (in_range(paddr, kThrDelayed, kThrEntries))
      bank.thr_delayed[(paddr - kThrDelayed) / 4] = data & 0x3FFFF;
    if (in_range(paddr, kThrEarly, kThrEntries))
      bank.thr_early[(paddr - kThrEarly) / 4] = data & 0x3FFFF;
    if (in_range(paddr, kTauIso, kTauIsoEntries))
      bank.tau_iso[(paddr - kTauIso) / 4] = data & 0x1FFFF;
    int table = 0, entry = 0;
    if (lut_address(paddr, table, entry)) {
      write_entry(table, b, entry, data & ((1u << table_shape(table).field) - 1));
    }
  }
}

void Model::apb_setup(const PortsIn& in) {
  access_ = {};
  access_.active = true;
  access_.setup = cycle_;
  access_.write = in.pwrite;
  access_.paddr = in.paddr;
  access_.pwdata = in.pwdata;
  access_.pstrb = in.pstrb;
  if (!in.pwrite || !is_banked(in.paddr)) return;
  switch (state_) {
    case State::kUnsync:
      access_.banks = 3;
      break;
    case State::kWait:
      access_.banks = 3;
      if (cycle_ < drain_cycle()) {
        access_.held = true;
        access_.held_until = drain_cycle();
      }
      break;
    case State::kSync:
      access_.banks = 1 << (active_bank_ ^ 1);
      if (cycle_ < hold_until_) {
        access_.held = true;
        access_.held_until = hold_until_;
      }
      break;
  }
}

void Model::apb_first() {
  Access& a = access_;
  a.decoded = true;
  a.care = ~0u;
  a.unknown = false;
  a.word_error = false;
  a.spy_waits = 0;
  decode(a.paddr, a.write, a.pwdata, a.pstrb, a.setup + 1, a.kind, a.error, a.volatile_reg,
         &a.word_error, &a.spy_waits);
  a.words.clear();
  a.error_unknown = a.scrub_unsure = false;
  if (!a.write && (!a.error || a.word_error)) {
    a.words = lut_read_words(a.paddr);
    for (const auto& [place, state] : a.words) {
      if (state == WordState::kUnknown) a.unknown = a.error_unknown = true;
      a.scrub_unsure = a.scrub_unsure || scrub_may_have_read(place, cycle_);
    }
  }
  if (a.write || a.error) return;
  a.rdata = read_register(a.paddr);
  // The orbit field between the last accumulation orbit's end and the pass is not specified
  if (a.paddr == addr::kServoStatus && servo_phase_ == Servo::kPassOrbit) a.care = ~0xF00u;
  if (in_range(a.paddr, addr::kOffset, kOffsetEntries)) {
    const int source = servo_owns() ? servo_obank_ : active_bank_ ^ 1;
    a.unknown = offset_unknown_[source][(a.paddr - addr::kOffset) / 4];
  }
  if (a.paddr == addr::kUpsetCorr || a.paddr == addr::kUpsetUncorr ||
      a.paddr == addr::kUpsetVote || a.paddr == addr::kSnapUpset) {
    CountRange r;
    if (a.paddr == addr::kUpsetCorr) r = corr_.range(cycle_);
    if (a.paddr == addr::kUpsetUncorr) r = uncorr_.range(cycle_);
    if (a.paddr == addr::kUpsetVote) r = vote_.range(cycle_);
    if (a.paddr == addr::kSnapUpset) r = {a.rdata, a.rdata + snap_upset_either()};
    if (reports_unknown_ && a.paddr != addr::kSnapUpset) r.max = 0xFFFFFFFFu;
    a.range = true;
    a.rmin = r.min;
    a.rmax = r.max;
  }
  if (a.paddr == addr::kUpsetLoc) {
    a.allowed = upset_loc(cycle_);
    a.any_loc = a.allowed.empty();
  }
}

// Earliest cycle in which an access may complete. Only LUT, histogram and spy accesses may
// complete later than this, and a refusal by the spy at a run's start completes exactly then.
// A read of an uncorrectable word ends with PSLVERR only once the owning unit has read the
// word, so it completes as a LUT access does and not one cycle after its first access cycle as
// other errored reads.
int64_t Model::completion(const Access& a) const {
  const int64_t first = a.setup + 1;
  if (a.spy_waits) return first + a.spy_waits;
  if (a.error && !a.word_error) return a.write ? first : first + 1;
  const int64_t start = a.held ? std::max(first, a.held_until) : first;
  if (a.kind == kWaited) return start + 2;
  return a.write ? start : start + 1;
}

void Model::apb_complete(const ApbOut& apb) {
  Access a = access_;
  access_ = {};
  // A word never written may be uncorrectable
  if (a.error_unknown && apb.pslverr) a.error = a.word_error = true;
  ++apb_completed_;
  const std::string what = std::string(a.write ? "write " : "read ") + hex(a.paddr);
  if (!a.decoded) {
    fail(what + ": completed without an access cycle");
    return;
  }

  if (apb.pslverr != a.error)
    fail(what + ": pslverr " + std::to_string(apb.pslverr) + ", expected " + std::to_string(a.error));

  // Completion cycle by the kind of access
  const int64_t first = a.setup + 1;
  const int64_t due = completion(a);
  std::string timing = " completed in cycle " + std::to_string(cycle_) + " (setup " +
                       std::to_string(a.setup);
  if (a.held) timing += ", hold end " + std::to_string(a.held_until);
  timing += ")";
  if ((a.error && !a.word_error) || a.kind == kRegister || a.spy_waits) {
    if (cycle_ != due)
      fail(what + timing + ", expected cycle " + std::to_string(due));
  } else {
    const int64_t limit = (a.held ? std::max(first, a.held_until) : a.setup) + 32;
    if (cycle_ < due || cycle_ > limit)
      fail(what + timing + ", expected cycles " + std::to_string(due) + " to " +
           std::to_string(limit));
  }

  // A LUT access takes the table's slot, and a scrub step there is lost
  int table = 0, entry = 0;
  const bool served = !(a.error && a.kind == kWaited && mem_init_running());
  if (lut_address(a.paddr, table, entry) && served) scrub_lost_step(scrubber_of(table));
  if (!a.write && served) {
    for (const auto& [place, state] : a.words) {
      if (state == WordState::kCorrected)
        report(ReportKind::kCorrected, first, cycle_, place, a.scrub_unsure);
      if (state == WordState::kUncorrectable)
        report(ReportKind::kUncorrectable, first, cycle_, place);
      if (state == WordState::kUnknown) {
        ++unknown_reads;
        report(ReportKind::kCorrected, first, cycle_, place, true);
        report(ReportKind::kUncorrectable, first, cycle_, place, true);
      }
    }
  }

  if (a.error) {
    set_err(4);
    if (!a.write && apb.prdata != 0) fail(what + ": errored read returned " + hex(apb.prdata));
    return;
  }
  if (!a.write) {
    if (a.range) {
      if (apb.prdata < a.rmin || apb.prdata > a.rmax)
        fail(what + ": read " + std::to_string(apb.prdata) + ", expected " +
             std::to_string(a.rmin) +
             (a.rmax != a.rmin ? " to " + std::to_string(a.rmax) : std::string()) +
             " as of its first access cycle " + std::to_string(first));
    } else if (a.paddr == addr::kUpsetLoc) {
      if (!a.any_loc &&
          std::find(a.allowed.begin(), a.allowed.end(), apb.prdata) == a.allowed.end()) {
        std::string list;
        for (uint32_t v : a.allowed) list += " " + hex(v);
        fail(what + ": read " + hex(apb.prdata) + ", expected one of" + list +
             " as of its first access cycle " + std::to_string(first));
      }
    } else if (a.volatile_reg) {
      read_checks_.push_back({first, a.paddr, apb.prdata});
    } else if (((apb.prdata ^ a.rdata) & a.care) != 0 && !a.unknown) {
      fail(what + ": read " + hex(apb.prdata) + ", expected " + hex(a.rdata) +
           " as of its first access cycle " + std::to_string(first));
    }
    return;
  }
  if (a.paddr == addr::kMonCtrl) {
    // The release was applied ahead of the launch in this cycle
    write_register(a.paddr, a.pwdata & 1, 0);
    return;
  }
  write_register(a.paddr, a.pwdata, a.banks);
}

ApbOut Model::respond(const PortsIn& in) const {
  ApbOut out;
  if (!in.rst_n || !active_) return out;
  if (!(in.psel && in.penable && access_.active)) return out;
  Access a = access_;
  if (!a.decoded && (!a.write || servo_access(a.paddr))) {
    // A read, and the servo's side of a write, is decoded after a launch in its first access
    // cycle
    Model ahead = *this;
    ahead.on_error = nullptr;
    ahead.step(in, ApbOut{});
    a = ahead.access_;
  } else if (!a.decoded) {
    decode(a.paddr, a.write, a.pwdata, a.pstrb, a.setup + 1, a.kind, a.error, a.volatile_reg,
           &a.word_error, &a.spy_waits);
    if (!a.write && !a.error) a.rdata = read_register(a.paddr);
  }
  if (cycle_ + 1 < completion(a)) return out;
  out.pready = true;
  out.pslverr = a.error;
  if (!a.write && !a.error) out.prdata = a.rdata;
  return out;
}

void Model::sample_volatile() {
  Volatile v;
  v.cycle = cycle_;
  v.ctrl = read_register(addr::kCtrl);
  v.status = read_register(addr::kStatus);
  v.err = err_;
  v.crossing = read_register(addr::kCrossing);
  v.orbit = orbit_;
  v.sticky0 = sticky_word(0);
  v.sticky1 = sticky_word(1);
  v.mon_ctrl = read_register(addr::kMonCtrl);
  v.spy_ctrl = spy_ctrl_;
  if (snap_pending_ || (snap_held_ && cycle_ < snap_held_at_ + 3)) {
    v.err_dontcare = 1u << 2;
    v.status_dontcare = 3u << 5;
    v.mon_dontcare = 1;
  }
  if (state_ == State::kWait && cycle_ < drain_cycle() + 3) v.status_dontcare |= 1u << 4;
  // ERR.7 may already be set by a found word that the model takes at the end of its window
  bool finding = reports_unknown_;
  for (const Report& r : found_) finding = finding || (!r.settled && r.lo <= cycle_);
  if (finding) v.err_dontcare |= 1u << 7;
  v.irq = (err_ & irq_en_) != 0;
  v.irq_dontcare = (v.err_dontcare & irq_en_) != 0;
  history_.push_back(v);
  while (history_.size() > 64) history_.pop_front();
}

bool Model::irq_near(int64_t at, bool value) const {
  for (const Volatile& v : history_)
    if (v.cycle >= at - 24 && v.cycle <= at + 3 && (v.irq == value || v.irq_dontcare)) return true;
  return false;
}

void Model::flush_checks(bool final_pass) {
  constexpr int64_t kBefore = 24, kAfter = 3;
  for (size_t i = 0; i < read_checks_.size();) {
    const ReadCheck& rc = read_checks_[i];
    if (!final_pass && cycle_ < rc.first + kAfter) {
      ++i;
      continue;
    }
    bool match = false, have_nearest = false;
    uint32_t nearest = 0;
    // The spy's bits follow an exact rule, so they must match the cycle ahead of the first
    // access cycle, the value the register holds in it
    uint32_t exact = 0;
    if (rc.paddr == addr::kStatus) exact = 3u << 7;
    if (rc.paddr == addr::kErr) exact = 1u << 5;
    if (rc.paddr == addr::kSpyCtrl) exact = 3;
    for (const Volatile& v : history_) {
      if (v.cycle < rc.first - kBefore || v.cycle > rc.first + kAfter) continue;
      uint32_t value = 0, dontcare = 0;
      switch (rc.paddr) {
        case addr::kCtrl:
          value = v.ctrl;
          break;
        case addr::kStatus:
          value = v.status;
          dontcare = v.status_dontcare;
          break;
        case addr::kErr:
          value = v.err;
          dontcare = v.err_dontcare;
          break;
        case addr::kCrossing:
          value = v.crossing;
          break;
        case addr::kOrbit:
          value = v.orbit;
          break;
        case addr::kSticky0:
          value = v.sticky0;
          break;
        case addr::kSticky1:
          value = v.sticky1;
          break;
        case addr::kMonCtrl:
          value = v.mon_ctrl;
          dontcare = v.mon_dontcare;
          break;
        case addr::kSpyCtrl:
          value = v.spy_ctrl;
          break;
        case addr::kOrbitLenActive:
          value = orbit_len_active_;
          break;
      }
      if (v.cycle == rc.first - 1) {
        nearest = value;
        have_nearest = true;
      }
      if (((value ^ rc.value) & ~dontcare & ~exact) == 0) match = true;
    }
    const bool exact_match = !have_nearest || ((nearest ^ rc.value) & exact) == 0;
    if (!match || !exact_match)
      fail("read " + hex(rc.paddr) + " with first access cycle " + std::to_string(rc.first) +
           ": read " + hex(rc.value) + ", expected " + hex(nearest) +
           (exact_match ? " or a value it held within a few cycles"
                        : " with bits " + hex(exact) + " exactly"));
    read_checks_.erase(read_checks_.begin() + i);
  }
}

void Model::spy_lanes(PortsIn& in) {
  auto record = [&] {
    if (!capturing()) return;
    const int64_t i = now_.cycle - capture_start_;
    for (int lane = 0; lane < kLanes; ++lane) {
      spy_data[512 * lane + i] = in.lane_data[lane];
      spy_flags[512 * lane + i] = uint32_t(in.lane_valid >> lane & 1) |
                                  (uint32_t(in.lane_sof >> lane & 1) << 1);
    }
  };
  auto idle = [&](int lane) {
    const uint64_t bit = uint64_t(1) << lane;
    in.lane_valid &= ~bit;
    in.lane_sof &= ~bit;
    in.lane_data[lane] = 0;
  };

  if (playing()) {
    const int64_t i = now_.cycle - play_start_;
    in.lane_valid = in.lane_sof = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      const uint32_t flags = spy_flags[512 * lane + i];
      if (flags & 1) in.lane_valid |= uint64_t(1) << lane;
      if (flags & 2) in.lane_sof |= uint64_t(1) << lane;
      in.lane_data[lane] = spy_data[512 * lane + i];
    }
    in.vtx_valid = false;
    hold_asked_ = now_.play_bit;
    record();
    return;
  }

  // PLAY as it stands after the writes that complete in the playback's last lane cycle,
  // T_0 + 11·SPY_DEPTH + 7, decides the hold, and any later write ends it. A write in the
  // next cycle therefore ends the hold as it begins. Without a hold each lane takes live input
  // only from its next frame boundary.
  if (play_start_ >= 0) {
    play_start_ = -1;
    play_seq_ = ~uint64_t(0);
    live_blocked_ = hold_asked_ && !now_.unblock;
    if (!live_blocked_) wait_boundary_.fill(true);
  }

  // A held or waiting lane is idle to the receiver and to a capture
  for (int lane = 0; lane < kLanes; ++lane) {
    if (live_blocked_) {
      idle(lane);
      continue;
    }
    if (!wait_boundary_[lane]) continue;
    if ((in.lane_valid >> lane & 1) && (in.lane_sof >> lane & 1))
      wait_boundary_[lane] = false;
    else
      idle(lane);
  }
  record();
}

void Model::receive_cycle(const Tick& tick, const PortsIn& in) {
  now_ = tick;
  if (tick.unblock && live_blocked_) {
    live_blocked_ = false;
    wait_boundary_.fill(true);
  }
  if (tick.launched) {
    const uint64_t seq = tick.seq - 1;
    readouts_.push_back({tick.cycle + kReadout, seq});
    if (tick.capture) {
      capture_start_ = capture_x0_ = tick.cycle;
      capture_seq_ = seq;
    }
    if (tick.play) {
      // Each lane starts the playback with no frame open, and a frame cut by the switch
      // takes back what its header charged, such as the window error of a header in T_{-1} + 9
      play_start_ = play_x0_ = tick.cycle;
      play_seq_ = seq;
      for (int lane = 0; lane < kLanes; ++lane) {
        Rx& rx = rx_[lane];
        if (rx.open && rx.charged) cross(rx.seq).lanes[lane] = rx.before;
        rx.open = false;
        rx.long_watch = false;
      }
    }
  }

  // Source select, with the in-streams of this port cycle as the lanes of two cycles ago
  PortsIn lanes = tick.in;
  for (int lane = 0; lane < kLanes; ++lane) {
    const int stream = halo_source(lane, tick.halo);
    if (stream < 0) continue;
    const uint64_t bit = uint64_t(1) << lane;
    lanes.lane_valid = (lanes.lane_valid & ~bit) | (uint64_t(in.xchg_valid >> stream & 1) << lane);
    lanes.lane_sof = (lanes.lane_sof & ~bit) | (uint64_t(in.xchg_sof >> stream & 1) << lane);
    lanes.lane_data[lane] = in.xchg_data[stream];
  }
  if (spy_depth_ > 0) spy_lanes(lanes);
  for (int lane = 0; lane < kLanes; ++lane)
    if (lanes.lane_valid >> lane & 1)
      receive(lane, lanes.lane_sof >> lane & 1, lanes.lane_data[lane]);

  // Vertex
  if (lanes.vtx_valid && tick.state != State::kUnsync && tick.cycle - tick.last_launch <= 10 &&
      tick.seq > 0) {
    Cross& c = cross(tick.seq - 1);
    if (c.launched && !c.vtx_taken && (tick.in.vtx_crossing & 0xFFF) == c.crossing) {
      c.vtx_taken = true;
      c.z = sign_extend(tick.in.vtx_z, 12);
      c.vtx_t_valid = tick.in.vtx_t_valid;
      c.vtx_t = tick.in.vtx_t & 0xFFF;
    }
  }

  // Readouts
  while (!readouts_.empty() && readouts_.front().first == tick.cycle) {
    const uint64_t seq = readouts_.front().second;
    readouts_.pop_front();
    readout(seq);
  }

  // Spy capture and playback end. The registers follow two cycles later.
  if (capture_start_ >= 0 && tick.cycle >= capture_start_ + spy_cycles() - 1) {
    capture_start_ = -1;
    capture_done_at_ = cycle_ + 2;
  }
  if (play_start_ >= 0 && tick.cycle == play_start_ + spy_cycles() - 1)
    play_done_at_ = cycle_ + 2;
}

void Model::step(const PortsIn& in, const ApbOut& apb) {
  ++cycle_;
  err_events_ = 0;
  if (!in.rst_n) {
    if (apb.pready) fail("pready high in reset");
    reset_state();
    release_ = 0;
    active_ = false;
    return;
  }
  if (++release_ < 3) {
    if (apb.pready) fail("pready high before reset is released inside the block");
    active_ = false;
    return;
  }
  active_ = true;
  settle_reports();
  mem_init_cycle();
  scrub_cycle();
  settle_frames();

  const bool completing = access_.active && in.psel && in.penable && apb.pready;
  const bool setup = in.psel && !in.penable;

  // A write is accepted, and decoded, with the state ahead of this cycle's launch. A read is
  // decoded below, after the launch.
  const bool first_access = in.psel && in.penable && access_.active && !access_.decoded;
  if (setup) apb_setup(in);
  if (first_access && access_.write) apb_first();

  // Snapshot release acts ahead of a launch
  if (completing && access_.write && access_.paddr == addr::kMonCtrl && access_.pstrb == 0xF &&
      (access_.paddr & 3) == 0 && (access_.pwdata & 2)) {
    snap_held_ = false;
  }

  // A SPY_CTRL write also acts ahead of a launch, so that ARM or PLAY written in the cycle of
  // a crossing-0 launch starts at that launch
  spy_written_ = completing && access_.write && access_.paddr == addr::kSpyCtrl &&
                 access_.decoded && !access_.error;
  if (spy_written_) spy_ctrl_ = access_.pwdata & 3;

  // The block registers bc0_i at its port, so a read whose first access cycle is the
  // synchronizing launch still sees the state ahead of it
  const bool read_ahead = first_access && !access_.write && in.bc0 && state_ != State::kSync;
  if (read_ahead) apb_first();

  // Timer
  next_tick_ = {};
  int launched = -1;
  switch (state_) {
    case State::kSync:
      if (cycle_ == next_launch_) {
        launched = int(next_crossing_);
        launch(next_crossing_);
      }
      if (in.bc0 && launched != 0) set_err(0);
      break;
    case State::kUnsync:
    case State::kWait:
      if (in.bc0 && !mem_init_running() && (state_ == State::kUnsync ||
                     (cycle_ >= drain_cycle() && cycle_ - last_x0_launch_ >= 352 &&
                      !servo_blocks_sync(cycle_)))) {
        // Frames charged ahead to a crossing that never launched are dropped
        cross_.erase(cross_.lower_bound(seq_), cross_.end());
        for (Rx& rx : rx_)
          if (rx.charged && rx.seq >= seq_) rx.charged = false;
        state_ = State::kSync;
        orbit_len_active_ = orbit_len_;
        halo_ = in.halo_src & 0xFF;
        set_err(3);
        launch(0);
      }
      break;
  }

  // A steady launch, with a swap or the servo's changes at it, is seen by a read whose first
  // access cycle is that launch, and by a servo write in that cycle. A give-back that changes
  // the offset bank holds a write set up in its cycle.
  servo_tick();
  if (first_access && !access_.write && !read_ahead) apb_first();
  if (first_access && access_.write && servo_access(access_.paddr) &&
      (!in_range(access_.paddr, addr::kOffset, kOffsetEntries) || servo_owns()))
    apb_first();
  if (setup && servo_hold_at_ == cycle_ && access_.write && is_banked(access_.paddr) &&
      cycle_ < hold_until_) {
    access_.held = true;
    access_.held_until = hold_until_;
  }

  // Receiver, two cycles behind
  Tick& tick = next_tick_;
  tick.cycle = cycle_;
  tick.state = state_;
  tick.last_launch = last_launch_;
  tick.seq = seq_;
  tick.last_crossing = last_crossing_;
  tick.next_crossing = next_crossing_;
  tick.unblock = unblock_pending_;
  tick.play_bit = (spy_ctrl_ & 2) != 0;
  tick.halo = halo_;
  tick.in = in;
  unblock_pending_ = false;
  ticks_.push_back(tick);
  while (!ticks_.empty() && ticks_.front().cycle < cycle_ - 2) ticks_.pop_front();
  if (!ticks_.empty() && ticks_.front().cycle == cycle_ - 2) {
    const Tick behind = ticks_.front();
    ticks_.pop_front();
    receive_cycle(behind, in);
  }

  // ARM or PLAY clears and ERR.5 is set, so that a read sees it from T_0 + 11·SPY_DEPTH + 12.
  // A SPY_CTRL write in this cycle is applied again after it, and a run that it started at
  // this cycle's launch stays taken.
  if (cycle_ == capture_done_at_) {
    if (!next_tick_.capture) capture_taken_ = false;
    spy_ctrl_ &= ~1u;
    set_err(5);
  }
  if (cycle_ == play_done_at_) {
    if (!next_tick_.play) play_taken_ = false;
    spy_ctrl_ &= ~2u;
    set_err(5);
  }

  // Snapshot held once its last count is in
  if (snap_pending_ && cycle_ >= snap_held_at_) {
    snap_pending_ = false;
    snap_held_ = true;
    snap_skipped_ = 0;
    set_err(2);
  }

  if (completing) apb_complete(apb);
  else if (in.psel && in.penable && !access_.active)
    fail("access phase without a setup phase");

  // A SPY_CTRL write ends the hold in its own cycle, so a header in that lane cycle is taken
  // live
  if (unblock_pending_ && !ticks_.empty() && ticks_.back().cycle == cycle_) {
    ticks_.back().unblock = true;
    unblock_pending_ = false;
  }

  refresh_servo_view();
  sample_volatile();
  flush_checks(false);
}

// Calibration servo

ServoMove servo_decide(uint32_t counts, int32_t offset, uint32_t step, uint32_t dead,
                       uint32_t min) {
  const int64_t low = counts & 0xFFF, high = counts >> 12 & 0xFFF;
  const int64_t n = low + high, d = high - low;
  ServoMove result;
  result.low = n < int64_t(min);
  if (!result.low && 256 * d > int64_t(dead) * n) result.move = 1;
  if (!result.low && -256 * d > int64_t(dead) * n) result.move = -1;
  const int64_t moved = int64_t(offset) + result.move * int64_t(step);
  result.offset = int32_t(std::min<int64_t>(std::max<int64_t>(moved, -32768), 32767));
  result.clamped = result.offset != moved;
  return result;
}

bool Model::servo_access(uint32_t paddr) {
  return (paddr >= addr::kServoCtrl && paddr <= addr::kServoSkips) ||
         in_range(paddr, addr::kOffset, kOffsetEntries);
}

// The launch cycle of a give-back still counts as owned for the APB
bool Model::servo_owns() const { return servo_owned_ || servo_giveback_at_ == cycle_; }

bool Model::servo_pass_running() const {
  if (servo_phase_ == Servo::kPass || servo_phase_ == Servo::kCopy) return true;
  if (servo_copy_start_ >= 0 && cycle_ >= servo_copy_start_) return true;
  return servo_giveback_at_ == cycle_ && servo_giveback_pass_;
}

bool Model::servo_blocks_sync(int64_t k) const {
  return servo_copy_start_ >= 0 && k < servo_copy_start_ + kUnsyncCopyCycles;
}

int Model::servo_phase_code() const {
  switch (servo_phase_) {
    case Servo::kIdle:
      return 0;
    case Servo::kClearing:
      return 1;
    case Servo::kAccumulating:
    case Servo::kPassOrbit:
      return 2;
    case Servo::kPass:
    case Servo::kCopy:
      return 3;
    case Servo::kAbandoned:
      return servo_copy_start_ >= 0 && cycle_ >= servo_copy_start_ ? 3 : 5;
    default:
      return 4;
  }
}

uint32_t Model::servo_status() const {
  uint32_t orbit = 0;
  if (servo_phase_ == Servo::kAccumulating) orbit = servo_orbit_;
  if (servo_phase_ == Servo::kPassOrbit) orbit = servo_latched_.orbits - 1;
  // The freeze holds from the capture's crossing 0, but FROZEN shows from T_0 + 5, the cycle
  // after STATUS.7 rises
  const bool frozen = servo_frozen_ && cycle_ >= servo_frozen_at_ + 5;
  return uint32_t(servo_owned_) | (uint32_t(last_obank_) << 1) | (uint32_t(frozen) << 2) |
         (uint32_t(servo_releasing_) << 3) | (uint32_t(servo_phase_code()) << 4) |
         ((orbit & 0xF) << 8);
}

void Model::refresh_servo_view() {
  ServoState& v = servo_view_;
  v.owned = servo_owned_;
  v.obank = last_obank_;
  v.frozen = servo_frozen_;
  v.release = servo_releasing_;
  v.phase = servo_phase_code();
  v.orbit = int(servo_status() >> 8 & 0xF);
  v.steps = servo_steps_;
  v.up = servo_moves_ & 0x1FFF;
  v.down = servo_moves_ >> 16 & 0x1FFF;
  v.low = servo_skips_ & 0x1FFF;
  v.clamped = servo_skips_ >> 16 & 0x1FFF;
}

// A reset keeps the offsets and the counts. The bank that an interrupted pass was writing
// holds a mix of old and new entries, which the model does not know.
void Model::servo_reset() {
  if (servo_owned_ && servo_pass_running())
    offset_unknown_[servo_obank_ ^ 1].assign(kOffsetEntries, true);
  servo_en_ = servo_owned_ = servo_releasing_ = servo_frozen_ = false;
  servo_obank_ = last_obank_ = 0;
  servo_phase_ = Servo::kIdle;
  servo_latched_ = {};
  servo_orbit_ = 0;
  servo_base_seq_ = 0;
  servo_copy_start_ = servo_giveback_at_ = servo_hold_at_ = -1;
  servo_giveback_pass_ = false;
  servo_was_playing_ = false;
  servo_steps_ = servo_moves_ = servo_skips_ = 0;
  pass_moves_ = pass_skips_ = 0;
  refresh_servo_view();
}

void Model::servo_launch(uint32_t crossing, uint64_t seq, bool capture_starts) {
  const uint64_t m = seq - servo_base_seq_;
  if ((servo_phase_ == Servo::kPassOrbit || servo_phase_ == Servo::kCopyOrbit) && m == 5) {
    const bool copy = servo_phase_ == Servo::kCopyOrbit;
    servo_pass(copy);
    servo_phase_ = copy ? Servo::kCopy : Servo::kPass;
  } else if ((servo_phase_ == Servo::kPass || servo_phase_ == Servo::kCopy) && m == 520) {
    servo_phase_ = servo_phase_ == Servo::kCopy ? Servo::kCopyDone : Servo::kWaiting;
  }
  if (crossing == 0) servo_boundary(seq);

  // The swap of this boundary has happened, so the captured crossings share one offset bank
  if (capture_starts && servo_owned_ && !servo_frozen_) {
    servo_frozen_ = true;
    servo_frozen_at_ = cycle_;
  }
  if (servo_owned_)
    last_obank_ = servo_obank_;
  else
    last_obank_ = servo_obank_ = active_bank_;
}

void Model::servo_boundary(uint64_t seq) {
  if (!servo_owned_) {
    if (!servo_en_) return;
    // Acquisition: this crossing 0 still runs on its configuration bank's offsets
    servo_owned_ = true;
    servo_releasing_ = false;
    servo_obank_ = active_bank_;
    servo_phase_ = Servo::kClearing;
    servo_counts_.assign(kOffsetEntries, 0);
    return;
  }
  switch (servo_phase_) {
    case Servo::kAbandoned:
      servo_phase_ = Servo::kClearing;
      servo_counts_.assign(kOffsetEntries, 0);
      break;
    case Servo::kClearing:
      servo_start_step();
      break;
    case Servo::kAccumulating:
      if (++servo_orbit_ >= servo_latched_.orbits) {
        servo_phase_ = Servo::kPassOrbit;
        servo_base_seq_ = seq;
      }
      break;
    case Servo::kCopyWait:
      servo_phase_ = Servo::kCopyOrbit;
      servo_base_seq_ = seq;
      break;
    case Servo::kWaiting:
      if (servo_releasing_) {
        // A release while frozen drops the swap and copies the frozen bank
        if (!servo_frozen_) servo_swap();
        servo_phase_ = Servo::kCopyOrbit;
        servo_base_seq_ = seq;
      } else if (!servo_frozen_) {
        servo_swap();
        servo_start_step();
      }
      break;
    case Servo::kCopyDone:
      servo_give_back(false, false);
      break;
    default:
      break;
  }
}

void Model::servo_start_step() {
  const Bank& b = banks_[active_bank_];
  servo_latched_ = {b.servo_orbits, b.servo_win, b.servo_emin, b.servo_step, b.servo_dead,
                    b.servo_min};
  servo_phase_ = Servo::kAccumulating;
  servo_orbit_ = 0;
}

// Every channel at once: no crossing reads the bank written until the swap, and the counts
// are complete 55 cycles before m = 5
void Model::servo_pass(bool copy) {
  const int active = servo_obank_, other = active ^ 1;
  // The pass takes the offset table's slot 10 in each of its crossings
  const int64_t lo = cycle_, hi = cycle_ + 11 * 516 + 64;
  scrub_[0].slack += 11 * 512;
  uint32_t up = 0, down = 0, low = 0, clamped = 0;
  for (int channel = 0; channel < kOffsetEntries; ++channel) {
    uint32_t counts = servo_counts_[channel];
    servo_counts_[channel] = 0;
    auto found = servo_disturbed_.find(channel);
    if (found != servo_disturbed_.end()) {
      const WordRead r = secded_decode(found->second, 24);
      const WordPlace place{kTableServoCount, channel / 256, channel % 256};
      if (r.state != WordState::kClean)
        report(r.state == WordState::kCorrected ? ReportKind::kCorrected
                                                : ReportKind::kUncorrectable,
               lo, hi, place);
      counts = r.state == WordState::kUncorrectable ? 0 : r.field;
      servo_disturbed_.erase(found);
    }

    // An uncorrectable active offset leaves the other bank's word as it is
    const WordPlace from = entry_places(kTableOffset, active, channel).front();
    const WordPlace to = entry_places(kTableOffset, other, channel).front();
    const WordRead offset_word = read(from);
    if (offset_word.state == WordState::kUncorrectable) {
      // It counts in none of the moves and clamps, but still below SERVO_MIN by its counts
      report(ReportKind::kUncorrectable, lo, hi, from);
      if (!copy) low += servo_decide(counts, 0, 1, 0, servo_latched_.min).low;
      continue;
    }
    const int32_t offset = sign_extend(offset_word.field, 16);
    int32_t next = offset;
    if (!copy) {
      const ServoMove move = servo_decide(counts, offset, servo_latched_.step,
                                          servo_latched_.dead, servo_latched_.min);
      next = move.offset;
      up += move.move > 0;
      down += move.move < 0;
      low += move.low;
      clamped += move.clamped;
    }
    banks_[other].offset[channel] = uint32_t(next) & 0xFFFF;
    write_word(to, secded_encode(uint32_t(next) & 0xFFFF, 16),
               offset_word.state != WordState::kUnknown);
    if (offset_word.state == WordState::kUnknown) {
      report(ReportKind::kUncorrectable, lo, hi, from, true);
      offset_unknown_[other][channel] = true;
    } else {
      offset_unknown_[other][channel] = offset_unknown_[active][channel];
    }
  }
  if (copy) return;
  pass_moves_ = (up & 0x1FFF) | (down & 0x1FFF) << 16;
  pass_skips_ = (low & 0x1FFF) | (clamped & 0x1FFF) << 16;
}

void Model::servo_swap() {
  servo_obank_ ^= 1;
  ++servo_steps_;
  servo_moves_ = pass_moves_;
  servo_skips_ = pass_skips_;
  set_err(6);
}

// At a boundary, after any commit at it, software writes would now go to the bank that the
// crossings in flight still read, so they wait until those have drained. The give-back at the
// end of an unsynchronized copy pass (pass) comes after the drain and holds nothing.
void Model::servo_give_back(bool set_last_obank, bool pass) {
  if (!pass && servo_obank_ != active_bank_) {
    start_hold(cycle_ + 1);
    servo_hold_at_ = cycle_;
  }
  servo_owned_ = servo_releasing_ = servo_frozen_ = false;
  servo_phase_ = Servo::kIdle;
  servo_obank_ = active_bank_;
  if (set_last_obank) last_obank_ = active_bank_;
  servo_giveback_at_ = cycle_;
  servo_giveback_pass_ = pass;
}

void Model::servo_release() {
  servo_releasing_ = true;
  servo_release_at_ = cycle_;
  switch (servo_phase_) {
    case Servo::kClearing:
    case Servo::kAccumulating:
    case Servo::kPassOrbit:
      servo_phase_ = Servo::kCopyWait;
      break;
    case Servo::kAbandoned:
      servo_copy_start_ = std::max(drain_cycle(), cycle_ + 1);
      break;
    default:
      break;
  }
}

void Model::servo_resync() {
  if (!servo_owned_) return;
  servo_phase_ = Servo::kAbandoned;
  if (servo_releasing_) servo_copy_start_ = std::max(drain_cycle(), servo_release_at_ + 1);
}

void Model::servo_tick() {
  if (servo_copy_start_ >= 0 && cycle_ == servo_copy_start_) servo_pass(true);
  if (servo_copy_start_ >= 0 && cycle_ == servo_copy_start_ + kUnsyncCopyCycles - 1) {
    servo_give_back(true, true);
    servo_copy_start_ = -1;
  }
  // The freeze ends one cycle after STATUS.8 falls, which a SERVO_STATUS read shows in the same
  // first access cycle as the fall of STATUS.8
  const bool now_playing = spy_flag(play_x0_, cycle_ - 1);
  if (servo_was_playing_ && !now_playing) servo_frozen_ = false;
  servo_was_playing_ = now_playing;
}

// A channel's count word is read and written by each increment. The first increment after an
// upset finds it, and an uncorrectable word restarts from zero.
void Model::servo_count_cells(const Cross& c, const std::vector<CellTime>& cells) {
  const int32_t window = int32_t(c.servo_win);
  for (const CellTime& cell : cells) {
    if (!cell.counted || cell.energy < c.servo_emin) continue;
    const bool early = cell.t < 0 && cell.t >= -window, late = cell.t >= 0 && cell.t < window;
    if (!early && !late) continue;
    uint32_t& word = servo_counts_[cell.channel];
    auto found = servo_disturbed_.find(cell.channel);
    if (found != servo_disturbed_.end()) {
      const WordRead r = secded_decode(found->second, 24);
      const WordPlace place{kTableServoCount, cell.channel / 256, cell.channel % 256};
      if (r.state != WordState::kClean)
        report(r.state == WordState::kCorrected ? ReportKind::kCorrected
                                                : ReportKind::kUncorrectable,
               c.launch + 1, c.launch + latency_ + 11, place);
      word = r.state == WordState::kUncorrectable ? 0 : r.field;
      servo_disturbed_.erase(found);
    }
    uint32_t low = word & 0xFFF, high = word >> 12 & 0xFFF;
    if (low == 0xFFF || high == 0xFFF) continue;
    if (early)
      ++low;
    else
      ++high;
    word = low | high << 12;
  }
}

}  // namespace tsk

// Upset protection

namespace tsk {

namespace {

std::vector<int> scrub_tables(int scrubber) {
  if (scrubber < 4) return {scrubber};
  return {kTableThrDelayed, kTableThrEarly, kTableTauIso};
}

}  // namespace

CountRange Model::Tally::range(int64_t at) const {
  uint64_t high = max;
  for (const Report& r : pending)
    if (r.lo <= at) ++high;
  CountRange c;
  c.min = uint32_t(std::min<uint64_t>(min, 0xFFFFFFFFu));
  c.max = uint32_t(std::min<uint64_t>(high, 0xFFFFFFFFu));
  return c;
}

// A report in the cycle of the clearing write counts after the clear, and one that may have
// come before it may or may not count
void Model::Tally::clear(int64_t at) {
  min = max = 0;
  for (Report& r : pending)
    if (r.lo < at) r.maybe = true;
}

WordRead Model::read(const WordPlace& place) const {
  const int index = place.copy * table_shape(place.table).words + place.addr;
  WordRead r = secded_decode(stored_[place.table][index], table_shape(place.table).field);
  if (!known_[place.table][index]) r.state = WordState::kUnknown;
  return r;
}

uint32_t Model::stored_word(const WordPlace& place) const {
  return stored_[place.table][place.copy * table_shape(place.table).words + place.addr];
}

bool Model::word_known(const WordPlace& place) const {
  return known_[place.table][place.copy * table_shape(place.table).words + place.addr] != 0;
}

void Model::write_word(const WordPlace& place, uint32_t word, bool known) {
  const int index = place.copy * table_shape(place.table).words + place.addr;
  stored_[place.table][index] = word;
  known_[place.table][index] = known;
  changed_[place.table][index] = cycle_;
  scrub_cancel(place);
}

void Model::write_entry(int table, int bank, int entry, uint32_t field) {
  const TableShape& shape = table_shape(table);
  for (const WordPlace& place : entry_places(table, bank, entry))
    write_word(place, secded_encode(field, shape.field), true);
}

void Model::flip_word(const WordPlace& place, uint32_t mask) {
  const int index = place.copy * table_shape(place.table).words + place.addr;
  stored_[place.table][index] ^= mask;
  changed_[place.table][index] = cycle_;
}

void Model::clear_tables() {
  for (int table = 0; table < kLutTables; ++table) {
    std::fill(stored_[table].begin(), stored_[table].end(), 0);
    std::fill(known_[table].begin(), known_[table].end(), 1);
  }
}

void Model::set_stored_word(const WordPlace& place, uint32_t word) {
  const int index = place.copy * table_shape(place.table).words + place.addr;
  stored_[place.table][index] = word;
  known_[place.table][index] = 1;
  changed_[place.table][index] = cycle_;
}

void Model::flip_hist_word(uint32_t orbit, int slice, int row, int bin, uint32_t mask) {
  const auto key = std::make_tuple(orbit, slice, row, bin);
  auto found = hist_disturbed_.find(key);
  if (found == hist_disturbed_.end()) {
    const uint32_t part = mon_[orbit].part[slice][row % 4][bin];
    found = hist_disturbed_.emplace(key, secded_encode(part, 24)).first;
  }
  found->second ^= mask;
}

void Model::flip_servo_count(int channel, uint32_t mask) {
  auto found = servo_disturbed_.find(channel);
  if (found == servo_disturbed_.end())
    found = servo_disturbed_.emplace(channel, secded_encode(servo_counts_[channel], 24)).first;
  found->second ^= mask;
}

void Model::note_vote(int64_t at) { report(ReportKind::kVote, at, at + 8, WordPlace{}); }

void Model::report(ReportKind kind, int64_t lo, int64_t hi, const WordPlace& place, bool maybe) {
  Report r{kind, lo, hi, place, maybe};
  switch (kind) {
    case ReportKind::kCorrected:
      corr_.pending.push_back(r);
      break;
    case ReportKind::kUncorrectable:
      uncorr_.pending.push_back(r);
      found_.push_back(r);
      break;
    case ReportKind::kFound:
      found_.push_back(r);
      break;
    case ReportKind::kVote:
      vote_.pending.push_back(r);
      break;
  }
}

int Model::en_over(int64_t lo, int64_t hi) const {
  bool value = false;
  size_t i = 0;
  for (; i < en_history_.size() && en_history_[i].first <= lo; ++i) value = en_history_[i].second;
  for (; i < en_history_.size() && en_history_[i].first <= hi; ++i)
    if (en_history_[i].second != value) return 2;
  return value ? 1 : 0;
}

void Model::set_upset_en(bool on, int64_t from) {
  const bool now = en_history_.empty() ? false : en_history_.back().second;
  if (now != on) en_history_.push_back({from, on});
  // Keep the last change before the longest report window
  while (en_history_.size() > 2 && en_history_[1].first < cycle_ - 40000)
    en_history_.erase(en_history_.begin());
  upset_en_ = on;
}

void Model::settle_reports() {
  for (Tally* t : {&corr_, &uncorr_, &vote_}) {
    auto& list = t->pending;
    for (size_t i = 0; i < list.size();) {
      const Report& r = list[i];
      if (r.hi >= cycle_) {
        ++i;
        continue;
      }
      // The vote count runs whatever UPSET_EN says
      const int en = t == &vote_ ? 1 : en_over(r.lo, r.hi);
      if (en == 1 && !r.maybe) ++t->min;
      if (en != 0) ++t->max;
      list.erase(list.begin() + i);
    }
  }
  int64_t first = INT64_MAX;
  for (size_t i = 0; i < found_.size();) {
    Report& r = found_[i];
    if (!r.settled && r.hi < cycle_) {
      const int en = en_over(r.lo, r.hi);
      if (en == 0) {
        found_.erase(found_.begin() + i);
        continue;
      }
      r.settled = true;
      if (en == 2) r.maybe = true;
      if (!r.maybe) set_err(7);
    }
    if (r.settled && !r.maybe) first = std::min(first, r.hi);
    ++i;
  }
  // Only a word that may have come before the first one certainly found can be located
  found_.erase(std::remove_if(found_.begin(), found_.end(),
                              [first](const Report& r) { return r.lo > first; }),
               found_.end());
}

std::vector<uint32_t> Model::upset_loc(int64_t at) const {
  if (reports_unknown_) return {};
  int64_t first = INT64_MAX;
  for (const Report& r : found_)
    if (r.settled && !r.maybe && r.hi < at) first = std::min(first, r.hi);
  std::vector<uint32_t> allowed;
  if (first == INT64_MAX) allowed.push_back(0);
  for (const Report& r : found_)
    if (r.lo <= at && r.lo <= first) allowed.push_back(upset_loc_value(r.place));
  return allowed;
}

void Model::settle_frames() {
  for (OutFrame& f : expected) {
    if (f.upset_settled) continue;
    if (f.launch + int64_t(latency_) >= cycle_) break;
    f.upset_settled = true;
    if (!f.physics.upset) continue;
    const int en = en_over(f.launch + 1, f.launch + latency_);
    MonCounts& mon = mon_[f.orbit];
    if (en == 2) {
      f.upset_either = true;
      ++mon.upset_either;
    }
    if (en != 1) continue;
    ++mon.upset;
    for (Frame& w : f.words) w = seal_frame({w[0] | 1u << 14, w[1], w[2], w[3], w[4], w[5], w[6],
                                             w[7], w[8], w[9], w[10]});
  }
}

// Scrubbers

void Model::scrub_cycle() {
  for (int i = 0; i < kScrubbers; ++i) {
    Scrub& s = scrub_[i];
    while (s.running && s.hi() <= cycle_) scrub_step(s, i);
  }
}

// A step is taken once its window has passed. A word written or flipped within the window may
// have been read either way, and then the walk is unsure by one step.
void Model::scrub_step(Scrub& s, int index) {
  const int64_t lo = s.lo(), hi = s.hi();
  const int words = table_shape(scrub_tables(index).front()).words;
  if (!s.writing) {
    bool found = false, unsure = false;
    WordPlace bad;
    for (int table : scrub_tables(index)) {
      const TableShape& shape = table_shape(table);
      for (int copy = 0; copy < shape.copies; ++copy) {
        const WordPlace place{table, copy, s.addr};
        const int i = copy * shape.words + s.addr;
        if (!known_[table][i]) reports_unknown_ = true;
        if (changed_[table][i] >= lo - 1) unsure = true;
        const WordRead r = secded_decode(stored_[table][i], shape.field);
        if (r.state == WordState::kCorrected)
          s.held.push_back({place, secded_encode(r.field, shape.field)});
        if (r.state == WordState::kUncorrectable && !found) {
          found = true;
          bad = place;
        }
      }
    }
    if (found) report(ReportKind::kFound, lo, hi, bad, unsure);
    if (!s.held.empty()) {
      s.writing = true;
      for (Scrub::Held& h : s.held) h.maybe = unsure;
    } else {
      s.addr = (s.addr + 1) % words;
    }
    if (unsure) {
      s.unsure = true;
      s.slack += 11;
    }
  } else {
    bool any = false;
    for (const Scrub::Held& h : s.held) {
      if (h.cancelled) continue;
      const int i = h.place.copy * table_shape(h.place.table).words + h.place.addr;
      stored_[h.place.table][i] = h.word;
      changed_[h.place.table][i] = lo;
      report(ReportKind::kCorrected, lo, hi, h.place, h.maybe);
      any = true;
    }
    if (any) ++s.writebacks;
    s.held.clear();
    s.writing = false;
    if (any) s.addr = (s.addr + 1) % words;
  }
  ++s.step;
}

// A newer write stands: the write-back of that word is dropped. A write within the window of
// the write-back step may have come after it, so that write-back may still have counted.
void Model::scrub_cancel(const WordPlace& place) {
  if (place.table >= kLutTables) return;
  Scrub& s = scrub_[scrubber_of(place.table)];
  if (!s.writing) return;
  for (Scrub::Held& h : s.held) {
    if (h.cancelled || h.place.table != place.table || h.place.copy != place.copy ||
        h.place.addr != place.addr)
      continue;
    h.cancelled = true;
    if (cycle_ >= s.lo()) {
      report(ReportKind::kCorrected, s.lo(), s.hi(), place, true);
      s.unsure = true;
      s.slack += 11;
    }
  }
}

void Model::scrub_lost_step(int scrubber) { scrub_[scrubber].slack += 11; }

// Whether the walk may read the word around a cycle, before the model has taken that step
bool Model::scrub_may_have_read(const WordPlace& place, int64_t at) const {
  if (place.table >= kLutTables) return false;
  const Scrub& s = scrub_[scrubber_of(place.table)];
  if (!s.running) return false;
  const int words = table_shape(place.table).words;
  Scrub ahead = s;
  for (int n = 0; n < 8 && ahead.lo() <= at + 40; ++n) {
    if (ahead.addr == place.addr) return true;
    if (!ahead.writing) ahead.addr = (ahead.addr + 1) % words;
    ++ahead.step;
  }
  return false;
}

// Word k in cycle k after the write completes, and bc0_i ignored through cycle 8,191
void Model::mem_init_cycle() {
  if (mem_init_at_ < 0) return;
  const int64_t last = std::min<int64_t>(cycle_ - mem_init_at_ - 1, 8191);
  for (; mem_init_next_ <= last; ++mem_init_next_) {
    const int k = int(mem_init_next_);
    if (k == 0) {
      servo_counts_.assign(kOffsetEntries, 0);
      servo_disturbed_.clear();
      hist_disturbed_.clear();
      for (auto& [orbit, mon] : mon_) {
        for (auto& row : mon.hist) row.fill(0);
        mon.part = {};
      }
    }
    for (int table = 0; table < kLutTables; ++table) {
      const TableShape& shape = table_shape(table);
      if (k >= shape.words) continue;
      for (int copy = 0; copy < shape.copies; ++copy) {
        const WordPlace place{table, copy, k};
        write_word(place, 0, true);
        int bank = 0, entry = 0;
        place_entry(place, bank, entry);
        Bank& b = banks_[bank];
        std::vector<uint32_t>* fields[] = {&b.offset,      &b.walk,      &b.path,   &b.weight,
                                           &b.thr_delayed, &b.thr_early, &b.tau_iso};
        (*fields[table])[entry] = 0;
        if (table == kTableOffset) offset_unknown_[bank][entry] = false;
      }
    }
  }
  if (cycle_ <= mem_init_at_ + 8192) return;
  mem_init_at_ = -1;
  if (!upset_en_) return;
  for (Scrub& s : scrub_) {
    s = Scrub{};
    s.running = true;
    s.start = cycle_ - 1;
  }
}

void Model::upset_reset() {
  // A reset stops MEM_INIT where it stands, and the words about that place are not known
  if (mem_init_at_ >= 0) {
    const int64_t k = cycle_ - mem_init_at_ - 1;
    for (int table = 0; table < kLutTables; ++table) {
      const TableShape& shape = table_shape(table);
      for (int64_t a = std::max<int64_t>(k - 1, 0); a <= k + 1 && a < shape.words; ++a)
        for (int copy = 0; copy < shape.copies; ++copy)
          known_[table][copy * shape.words + a] = 0;
    }
    mem_init_at_ = -1;
  }
  upset_en_ = false;
  en_history_.clear();
  corr_ = uncorr_ = vote_ = Tally{};
  found_.clear();
  reports_unknown_ = false;
  scrub_ = {};
  hist_disturbed_.clear();
}

// The protected words that a LUT-bus read decodes, with what it finds
std::vector<std::pair<WordPlace, WordState>> Model::lut_read_words(uint32_t paddr) const {
  std::vector<std::pair<WordPlace, WordState>> words;
  int table = 0, entry = 0;
  if (lut_address(paddr, table, entry)) {
    const int bank = table == kTableOffset && servo_owns() ? servo_obank_ : active_bank_ ^ 1;
    for (const WordPlace& place : entry_places(table, bank, entry))
      if (place.copy == apb_read_copy(table, entry)) words.push_back({place, read(place).state});
  } else if (in_range(paddr, addr::kHist, 64 * kRows)) {
    const uint32_t index = (paddr - addr::kHist) / 4;
    const int row = int(index / 64), bin = int(index % 64);
    for (int slice = 3 * (row / 4); slice < 3 * (row / 4) + 3; ++slice) {
      auto found = hist_disturbed_.find(std::make_tuple(snap_orbit_, slice, row, bin));
      if (found == hist_disturbed_.end()) continue;
      words.push_back({WordPlace{kTableHist, slice, 64 * (row % 4) + bin},
                       secded_decode(found->second, 24).state});
    }
  }
  return words;
}

bool Model::lut_read_error(uint32_t paddr) const {
  for (const auto& [place, state] : lut_read_words(paddr))
    if (state == WordState::kUncorrectable) return true;
  return false;
}

// An increment of a slice's histogram word. The first increment after an upset reads the
// word and restarts an uncorrectable one from zero.
void Model::hist_increment(MonCounts& mon, uint32_t orbit, const CellTime& cell, int64_t launch) {
  const int slice = cell.lane / 2;
  uint32_t& part = mon.part[slice][cell.row % 4][cell.bin];
  uint32_t& sum = mon.hist[cell.row][cell.bin];
  auto found = hist_disturbed_.find(std::make_tuple(orbit, slice, cell.row, cell.bin));
  if (found != hist_disturbed_.end()) {
    const WordRead r = secded_decode(found->second, 24);
    const WordPlace place{kTableHist, slice, 64 * (cell.row % 4) + cell.bin};
    const uint32_t value = r.state == WordState::kUncorrectable ? 0 : r.field;
    sum = (sum - part + value) & 0xFFFFFF;
    part = value;
    if (r.state != WordState::kClean)
      report(r.state == WordState::kUncorrectable ? ReportKind::kUncorrectable
                                                  : ReportKind::kCorrected,
             launch + 1, launch + latency_ + 11, place);
    hist_disturbed_.erase(found);
  }
  part = (part + 1) & 0xFFFFFF;
  sum = (sum + 1) & 0xFFFFFF;
}

}  // namespace tsk
