// Testbench environment: DUT, drivers, model and checkers
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <stdexcept>
#include <string>
#include <tuple>
#include <vector>

#include "backdoor.h"
#include "gen.h"
#include "model.h"

class VerilatedContext;
class Vtsk_top;

namespace tsk {

#ifndef OUT_LATENCY
#define OUT_LATENCY 240
#endif
#ifndef SPY_DEPTH
#define SPY_DEPTH 32
#endif

struct Watchdog : std::runtime_error {
  using std::runtime_error::runtime_error;
};

struct ApbTxn {
  bool write = false;
  uint32_t addr = 0, data = 0, strb = 0xF;
  uint32_t prot = 0, filler = 0;
  // A read with vary_pwdata drives a new PWDATA in every cycle of its transfer
  bool vary_pwdata = false;
  uint32_t driven = 0;
  int idle = 0;
  bool done = false;
  uint32_t rdata = 0;
  bool slverr = false;
  int64_t setup = 0, end = 0;
};

class ApbDriver {
 public:
  std::deque<std::shared_ptr<ApbTxn>> queue;
  void drive(PortsIn& in, Rng& rng);
  void observe(int64_t cycle, const ApbOut& out);
  bool idle() const { return !current_ && queue.empty(); }
  void abort() {
    queue.clear();
    current_.reset();
    phase_ = kIdle;
  }

 private:
  enum { kIdle, kSetup, kAccess } phase_ = kIdle;
  std::shared_ptr<ApbTxn> current_;
  int idle_left_ = 0;
};

// One lane frame on its way to the lane driver, open to the test's edits
struct LaneFrame {
  int lane = 0;
  uint32_t crossing = 0;
  int64_t launch = 0;
  Frame words{};
  int skew = 0;
  bool send = true;
  int length = 11;           // words sent; more than 11 sends extra words
  std::vector<int> pauses;   // idle cycles after each word, indexed by word
  int stream = -1;           // in-stream that carries the frame instead of the link
};

enum class Stuck { kNone, kGarbage, kLow };

// Frames on a group of links, the 36 lane inputs or the 28 in-streams. A frame goes on the
// link that its field names, delay cycles after its launch and skew.
template <int kCount, typename Mask>
class LinkDriver {
 public:
  using Data = std::array<uint32_t, kCount>;
  LinkDriver(Mask PortsIn::*valid, Mask PortsIn::*sof, Data PortsIn::*data, int LaneFrame::*link,
             int delay)
      : valid_(valid), sof_(sof), data_(data), link_(link), delay_(delay) {}
  void schedule(const LaneFrame& frame, Rng& rng);
  void drive(int64_t cycle, PortsIn& in, Rng& rng);
  void clear();
  std::array<Stuck, kCount> stuck{};
  Mask noise = 0;  // links with random valid words
  bool quiet_idle = false;

 private:
  Mask PortsIn::*valid_;
  Mask PortsIn::*sof_;
  Data PortsIn::*data_;
  int LaneFrame::*link_;
  int delay_;
  std::array<std::map<int64_t, std::pair<bool, uint32_t>>, kCount> words_;
};

using LaneDriver = LinkDriver<kLanes, uint64_t>;
using StreamDriver = LinkDriver<kStreams, uint32_t>;

// Out-stream checks by the state of the block when the lane words were sampled
enum XchgState { kXchgReset, kXchgRelease, kXchgFirst, kXchgUnsync, kXchgSync, kXchgWait,
                 kXchgCapture, kXchgPlayback, kXchgStates };

// One vertex word. Between words the port carries random crossing, z and time.
struct VertexWord {
  uint32_t crossing = 0, z = 0;
  bool t_valid = false;
  uint32_t t = 0;
};

struct VertexDriver {
  std::map<int64_t, VertexWord> at;  // by cycle
  void drive(int64_t cycle, PortsIn& in, Rng& rng);
};

class Env {
 public:
  Env(const std::string& test, uint64_t seed, int64_t max_cycles);
  ~Env();

  // Clocking
  void step();
  void run(int64_t cycles);
  bool run_until(const std::function<bool()>& done, int64_t limit, const std::string& what);
  void reset(int low_cycles = 5);
  // Reset without running, for harnesses that clock several blocks together. The level is
  // applied with the clock low before the next rising edge.
  void set_reset(bool low);
  XchgOut xchg_out() const;
  bool irq() const;
  // File that a coverage build writes this block's counters to, in the working folder
  void coverage_file(const std::string& name);

  // APB
  std::shared_ptr<ApbTxn> apb_post(bool write, uint32_t addr, uint32_t data = 0,
                                   uint32_t strb = 0xF, int idle = 0);
  uint32_t apb_read(uint32_t addr, int expect_err = 0);
  void apb_write(uint32_t addr, uint32_t data, int expect_err = 0, uint32_t strb = 0xF);
  void apb_wait();
  // A load goes to the shadow bank, or to both banks while the block is not synchronized.
  // With events.sparse_luts, only the LUT entries of the sparse mode are written.
  void load_bank(const Bank& bank, bool registers = true, bool luts = true);
  void load_bank_sparse(const Bank& bank, const std::vector<Event>& events,
                        bool tau_table = true);
  // Writes the given registers and LUT entries of bank
  void load(const Bank& bank, const std::vector<uint32_t>& addresses);
  // Writes the registers and LUT entries in which bank differs from what is loaded where the
  // writes go
  void load_changes(const Bank& bank);
  // Banks that a banked write posted now lands in, bit 0 for bank 0
  int write_banks() const;

  // Traffic
  void traffic(bool on) {
    if (traffic_on_ && !on) traffic_off_at_ = cycle;
    if (on) traffic_off_at_ = INT64_MAX;
    traffic_on_ = on;
  }
  void bc0_at(int64_t cycle) { bc0_cycles_.insert(cycle); }
  void bc0_auto(bool on) { bc0_auto_ = on; }
  int64_t wait_launch(uint32_t crossing, int64_t limit = 200000);

  // Hooks
  std::function<void(LaneFrame&)> edit_frame;
  std::function<void(Event&, uint32_t crossing)> edit_event;
  std::function<void(int64_t launch, uint32_t crossing)> on_launch;
  std::function<void(const OutFrame&, const std::array<Frame, kOutLanes>&)> on_frame;
  std::function<bool(int64_t launch, uint32_t crossing, int64_t& cycle, uint32_t& number,
                     uint32_t& z)>
      edit_vertex;
  // The time of the crossing's vertex word, called ahead of edit_vertex
  std::function<void(int64_t launch, uint32_t crossing, bool& t_valid, uint32_t& t)>
      edit_vertex_time;
  // Last word on the inputs of a cycle, after every driver, such as a neighbour's streams
  std::function<void(PortsIn&)> edit_inputs;
  // Crossings generated with no collision, such as the last of every orbit (the abort gap)
  std::function<bool(uint32_t crossing)> empty_crossing;

  void check(bool ok, const std::string& what);
  void clear_hooks();
  int finish();

  // Upsets, injected through the backdoor into the block and into the model alike between
  // two edges. A histogram word is named by the orbit whose counts its RAM m holds.
  Backdoor& backdoor();
  void upset_word(const WordPlace& place, uint32_t mask);
  void upset_hist_word(uint32_t orbit, int slice, int ram, int row, int bin, uint32_t mask);
  void upset_servo_count(int channel, uint32_t mask);
  // One copy of a three-copy register, which the vote repairs at the next edge
  void upset_register(int reg, int copy, int bit);
  // The code word a macro row holds, without the row's bits above it
  uint32_t stored_code(const WordPlace& place);
  // The block's stored word against the model's, false with a failure when they differ
  bool check_word(const WordPlace& place, const std::string& what);

  Model model;
  Rng rng;
  LaneDriver lanes{&PortsIn::lane_valid, &PortsIn::lane_sof, &PortsIn::lane_data,
                   &LaneFrame::lane, 0};
  // The neighbours' side of the in-streams. A frame is sent two cycles after its lane would
  // send it, so that it counts as a lane word at the lane's own skew.
  StreamDriver streams{&PortsIn::xchg_valid, &PortsIn::xchg_sof, &PortsIn::xchg_data,
                       &LaneFrame::stream, 2};
  VertexDriver vertex;
  ApbDriver apb;
  EventSettings events;
  std::array<int, kLanes> skew{};
  std::array<Bank, 2> loaded;  // what software put in each bank, for the generator
  int gen_bank = 0;            // bank the generator builds times for
  bool apb_random_idle = true;
  int64_t cycle = 0;
  uint64_t frames_checked = 0;
  uint64_t frames_with_jets = 0;
  uint64_t jets_checked = 0;
  uint64_t delayed_seen = 0;
  uint64_t vetoed_seen = 0;
  uint64_t narrow_seen = 0, tau_seen = 0;
  // Jets whose ET, E_core and shape flags the double-precision check took
  uint64_t shapes_compared = 0;
  uint64_t e_prev_compared = 0;  // jets whose E_prev and veto the double-precision model checked
  uint64_t times_compared = 0;    // jet times against the double-precision model
  double worst_time_error = 0;    // in output LSB
  std::set<int64_t> latencies;
  bool in_reset = false;
  bool phantom_traffic = false;
  std::string label;  // prefix of this block's error lines, for harnesses with several

  // Halo exchange stimulus. Frames of a lane taken from an in-stream go on that stream, and
  // with decoy_links its link carries a frame with an error that must be ignored.
  uint32_t halo_src = 0;
  bool decoy_links = true;
  bool stream_noise = true;
  uint64_t xchg_words = 0;  // valid out-stream words compared
  std::array<uint64_t, kXchgStates> xchg_checked{};  // cycles with a forwarded or blocked word

 private:
  void check_output();
  void compare_frame(const OutFrame& expect, const std::array<Frame, kOutLanes>& seen,
                     int64_t start);
  void physics_checks(const OutFrame& expect, const std::array<Frame, kOutLanes>& seen);
  void fail(const std::string& text);
  void check_assertions();
  void check_xchg(const PortsIn& in);

  std::string test_;
  int assertion_cycles_ = 0;
  int assertion_count_ = 0;
  int reset_assertion_cycles_ = 0;
  int64_t max_cycles_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtsk_top> dut_;
  std::unique_ptr<Backdoor> backdoor_;
  int64_t vote_noted_ = -1;

  bool rst_n_ = false;
  std::set<int64_t> bc0_cycles_;

  // The event generated at the last launch, the source of leakage into the next
  Event last_event_;
  int64_t last_event_launch_ = -1000000;

  // ET' of the last frame compared, for the double-precision E_prev
  TowerMap prev_et_sub_{};
  int64_t prev_launch_ = -1000000;
  bool bc0_auto_ = true;
  bool traffic_on_ = false;
  int64_t traffic_off_at_ = INT64_MAX;
  int failures_ = 0;
  int printed_ = 0;

  // Output frame assembly
  int word_ = -1;
  int64_t frame_start_ = 0;
  std::array<Frame, kOutLanes> frame_{};
  std::deque<std::tuple<int64_t, bool, bool>> irq_seen_;

  // Link inputs of the last two edges and whether the block sampled them
  struct Sampled {
    uint64_t valid = 0, sof = 0;
    std::array<uint32_t, kLanes> data{};
    bool active = false;
    XchgState state = kXchgReset;
  };
  std::deque<Sampled> sampled_;
  XchgOut xchg_last_{};
  int64_t released_edges_ = 0;
  Rng stream_rng_{1};
};

}  // namespace tsk
