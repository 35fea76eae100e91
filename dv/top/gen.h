// Toy event generator and configuration contents
#pragma once

#include <cstdint>
#include <functional>
#include <random>
#include <vector>

#include "model.h"

namespace tsk {

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint32_t bits() { return static_cast<uint32_t>(engine_()); }
  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(engine_); }
  double real() { return std::uniform_real_distribution<double>(0, 1)(engine_); }
  double gauss(double mean, double sigma) {
    return std::normal_distribution<double>(mean, sigma)(engine_);
  }
  bool chance(double p) { return real() < p; }
  int poisson(double mean) { return std::poisson_distribution<int>(mean)(engine_); }
  double exponential(double mean) {
    return std::exponential_distribution<double>(1.0 / mean)(engine_);
  }

 private:
  std::mt19937_64 engine_;
};

enum class WeightCurve { kEnergy, kEnergySquared, kInverseVariance, kFlat };

constexpr uint32_t kEnergyStep = 64;  // cell energy grid of the sparse mode

struct BankSettings {
  uint32_t window = 1;
  uint32_t seed_thr = 24;
  uint32_t pu_en = 1;
  int32_t t0 = 1000;
  uint32_t e_min = 4;
  uint32_t t_max = 2000;
  uint32_t frac_min = 64;
  uint32_t hist_shift = 3;
  WeightCurve curve = WeightCurve::kInverseVariance;
  int32_t thr_delayed = 1600;
  int32_t thr_early = -1600;
  // Off by default, with the offset that centres the generator's detector times on T0
  uint32_t vtx_time_en = 0;
  int32_t vtx_t_offset = 1250;
  // Out-of-time veto, off
  uint32_t oot_en = 0;
  uint32_t oot_thr = 0;
  uint32_t oot_frac = 0;
  // Shape flags at their reset values: every jet is narrow and none is tau, because
  // TAU_ET_MIN lies above every core sum. Entry 16 r + bin of the tau table takes
  // tau_iso[bin] + tau_iso_ring_step * r.
  uint32_t tau_core = 1;
  uint32_t narrow_frac = 0;
  uint32_t tau_et_min = 32767;
  std::array<uint32_t, 16> tau_iso = {24,  32,  40,  48,  56,  64,  72,  80,
                                      88,  96,  104, 112, 120, 128, 136, 144};
  uint32_t tau_iso_ring_step = 0;
  void uniform_tau_iso(uint32_t limit) {
    tau_iso.fill(limit);
    tau_iso_ring_step = 0;
  }
};

// Registers and LUTs of one bank with plausible contents
Bank make_bank(Rng& rng, const BankSettings& settings);
void fill_weight(Bank& bank, WeightCurve curve);

// The banked physics registers, with the field the register tables give and where a bank
// keeps it
struct BankedRegister {
  uint32_t addr, mask;
  uint32_t Bank::*field;
};

inline constexpr BankedRegister kBankedRegisters[] = {
    {addr::kWindow, 0x3, &Bank::window},         {addr::kSeedThr, 0x3FF, &Bank::seed_thr},
    {addr::kPuEn, 0x1, &Bank::pu_en},            {addr::kT0, 0xFFFF, &Bank::t0},
    {addr::kEMin, 0xFFF, &Bank::e_min},          {addr::kTMax, 0x1FFF, &Bank::t_max},
    {addr::kFracMin, 0x1FF, &Bank::frac_min},    {addr::kHistShift, 0x7, &Bank::hist_shift},
    {addr::kVtxTimeEn, 0x1, &Bank::vtx_time_en}, {addr::kVtxTOffset, 0xFFFF, &Bank::vtx_t_offset},
    {addr::kOotEn, 0x1, &Bank::oot_en},          {addr::kOotThr, 0x1FFFF, &Bank::oot_thr},
    {addr::kOotFrac, 0x3FF, &Bank::oot_frac},
    {addr::kTauCore, 0x3, &Bank::tau_core},
    {addr::kNarrowFrac, 0x1FF, &Bank::narrow_frac},
    {addr::kTauEtMin, 0x7FFF, &Bank::tau_et_min},
    {addr::kServoOrbits, 0x1F, &Bank::servo_orbits},
    {addr::kServoWin, 0xFFF, &Bank::servo_win},
    {addr::kServoEmin, 0xFFF, &Bank::servo_emin},
    {addr::kServoStep, 0xFF, &Bank::servo_step},
    {addr::kServoDead, 0xFF, &Bank::servo_dead},
    {addr::kServoMin, 0x1FFF, &Bank::servo_min}};

// The field of a bank that a banked register or LUT entry holds, or null
uint32_t* bank_field(Bank& bank, uint32_t address);
const uint32_t* bank_field(const Bank& bank, uint32_t address);

// Addresses of a whole bank in load order: the registers, and the LUT entries. The sparse LUT
// list holds the entries that cells of the sparse mode read, and every threshold and tau
// isolation entry. With all_depths it holds the offset and path entries of every depth cell.
std::vector<uint32_t> bank_registers();
std::vector<uint32_t> lut_entries(bool sparse, bool all_depths = false);

struct EventSettings {
  int pileup = 120;          // interactions per crossing
  int pileup_max = 0;        // above pileup, drawn per crossing from pileup to pileup_max
  double prompt_jets = 2.0;  // mean per crossing
  double delayed_fraction = 0.3;
  int delay_min = 100;  // time LSB, 1 ns
  int delay_max = 400;
  double z_rms = 50;  // mm
  double t_rms = 15;  // time LSB
  double full_lanes = 0.95;  // 1 puts five cell records on every lane
  double saturate = 0.01;
  double vertex_missing = 0.05;
  // Timing detector: a report of the collision time on its own scale, shifted by vtx_t_shift
  // from the calorimeter's and smeared by vtx_t_rms, for all but vtx_t_missing of the vertices
  double vtx_t_rms = 3;  // time LSB, 30 ps
  int vtx_t_shift = -250;
  double vtx_t_missing = 0.1;
  // Cell time resolution in time LSB, cell_sigma + cell_sigma_energy / sqrt(1 + energy)
  double cell_sigma = 8;
  double cell_sigma_energy = 150;
  // Out-of-time leakage: in a crossing drawn with oot_probability, oot_fraction of the towers
  // of every jet of the crossing before comes back in the same towers, late by a delay drawn
  // per jet after this crossing's collision
  double oot_probability = 0;
  double oot_fraction = 0.5;
  int oot_delay_min = 200;  // time LSB, 2 ns
  int oot_delay_max = 500;
  // Cells on depth 0 with energies in the middle of steps of kEnergyStep, as in the chip tests.
  // A bank then needs only the LUT entries of lut_entries(true), 2,240 of 13,952 with the tau
  // isolation table, and the harness loads only those, which saves about 94,000 cycles of
  // bring-up.
  bool sparse_luts = false;
  // Keeps the drawn depth cell of every cell in the sparse mode, so that the servo measures
  // every channel. The bank then needs lut_entries(true, true).
  bool sparse_all_depths = false;
  // Tau-like objects: one to three adjacent towers holding at least tau_share of the object's
  // ET, the rest spread thinly over the 5 x 5 towers around them
  double tau_rate = 0;  // mean per crossing
  int tau_et_min = 40;
  int tau_et_max = 300;
  double tau_share = 0.9;
  double tau_delayed_fraction = 0;
  // Broad QCD-like jets: ET spread as a two-dimensional Gaussian of broad_sigma towers over
  // 7 x 7 towers
  double broad_rate = 0;
  int broad_et_min = 40;
  int broad_et_max = 300;
  double broad_sigma = 1.5;
  double broad_delayed_fraction = 0;
  // Offset error of every channel in time LSB: its cells arrive this much later than the
  // loaded offset table says, which is what the calibration servo corrects
  std::array<int32_t, kOffsetEntries> channel_error{};
  // Draws every channel's error uniformly from -range to +range
  void draw_channel_errors(Rng& rng, int range);
};

// Energies and cells of one crossing, before framing
struct Event {
  std::array<std::array<uint32_t, kCols>, kRows> et{};
  struct Cell {
    int lane, tower, depth;
    uint32_t energy;
    int32_t raw;
    bool saturated;
  };
  std::array<std::vector<Cell>, kLanes> cells;
  std::array<uint32_t, kLanes> count{};
  bool vertex = true;
  int32_t z = 0;
  bool vtx_t_valid = false;
  int32_t vtx_t = 0;  // as sent, random when not valid
  int pileup = 0;
  // Truth: the collision time on the calorimeter's scale and the jets' delays after it
  double collision = 0;
  struct Deposit {
    int row, col;
    double et;
  };
  enum class Kind { kJet, kTau, kBroad };
  struct JetTruth {
    int row, col;  // the seed tower for tau-like and broad objects
    double delay;
    bool leakage = false;  // energy of a jet of the crossing before, at its place
    std::vector<Deposit> towers;
    Kind kind = Kind::kJet;
    bool delayed = false;
    double et = 0;  // sum of the towers
  };
  std::vector<JetTruth> jets;
  // Collision jets and leakage jets of the crossing launched just before, when it was
  // generated, and whether leakage was drawn for this crossing
  bool after_previous = false;
  std::vector<JetTruth> previous_jets;
  bool leakage = false;
  bool empty = false;  // no collision, as in the abort gap
};

// Report of the timing detector for a collision, drawn into valid and time
void draw_vertex_time(Rng& rng, const EventSettings& settings, double collision, bool& valid,
                      int32_t& time);

// Raw time that the bank corrects to the given true time
int32_t raw_time(const Bank& bank, int lane, int tower, int depth, uint32_t energy, uint32_t zbin,
                 int32_t true_time);

// Adds ET to a tower of a crossing's map, at the given time
using DepositFn = std::function<void(int row, int col, double et, double time)>;

// A jet of 5 × 5 towers around row, col, deposited at the given time, and its truth
Event::JetTruth add_jet(Rng& rng, int row, int col, double time, double delay,
                        const DepositFn& deposit);

// A tau-like object or a broad jet of the given ET around row, col
Event::JetTruth add_tau(Rng& rng, const EventSettings& settings, int row, int col, double et,
                        double time, double delay, const DepositFn& deposit);
Event::JetTruth add_broad(Rng& rng, const EventSettings& settings, int row, int col, double et,
                          double time, double delay, const DepositFn& deposit);

// Tau-like objects and broad jets at the settings' rates times scale, seeded from tower 4 to
// size - 5 in both directions. Nothing is drawn for a kind whose rate is 0, so the stimulus of
// every other setting stays as it was.
void add_shape_objects(Rng& rng, const EventSettings& settings, double scale, int size,
                       double vertex_time, const DepositFn& deposit,
                       std::vector<Event::JetTruth>& jets);

// Leakage into the crossing whose collision is at vertex_time: oot_fraction of the towers of
// every collision jet of the crossing before, late by a delay drawn per jet. Leakage jets do
// not leak again.
void add_leakage(Rng& rng, const EventSettings& settings,
                 const std::vector<Event::JetTruth>& previous, double vertex_time,
                 const DepositFn& deposit, std::vector<Event::JetTruth>& jets);

// previous is the event of the crossing launched just before, or null. An empty crossing has
// no collision and carries only leakage.
Event generate_event(Rng& rng, const Bank& bank, const EventSettings& settings,
                     const Event* previous = nullptr, bool empty = false);
Frame build_frame(const Event& event, int lane, uint32_t crossing);
uint32_t cell_record(const Event::Cell& cell);

}  // namespace tsk
