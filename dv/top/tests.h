#pragma once

#include <functional>
#include <string>
#include <vector>

#include "env.h"

namespace tsk {

// Veto thresholds for the generator's leakage, which brings back a fraction f of every jet of
// a crossing in the next one, late. A jet made by it has about f times the ET that the crossing
// before left in its window, so E_prev / ET is about 1/f, 2 at the generator's f = 0.5 and
// above 1 for any f below 1. A genuine delayed jet away from the jets of the crossing before
// sees only what pile-up subtraction left of that crossing, a small part of its own ET. We veto
// from E_prev = ET on (OOT_FRAC 256), a factor of 1/f below the leakage. A leakage seed needs
// SEED_THR (24) in a tower that held at least 24 / f = 48 in the crossing before, and that
// tower lies in its window. OOT_THR 40 stays below that with room for the pile-up that the seed
// tower adds, and keeps small genuine jets from being vetoed by pile-up left in their window.
constexpr uint32_t kOotPhysicsThr = 40;
constexpr uint32_t kOotPhysicsFrac = 256;

// Shape settings for the generator's τ-like objects and broad jets at W = 9 and C = 3 with a
// pile-up of 120, chosen from the generator's shapes before any run on the design. Over objects
// of ET 100 to 300, 95 % of the τ-like ones keep 256 E_core / ET at 153 or more and 95 % of the
// broad ones stay at 125 or less, so NARROW_FRAC lies at 150. The τ-like objects' E_iso stays at
// 97 or less for 95 % of them and grows with ET (their share outside the core is up to a tenth),
// so the isolation limit of a bin is 80 counts of pile-up plus a sixth of its upper ET edge.
// A broad jet's central tower holds about 7 % of its ET, so SEED_THR 8 is needed for it to seed
// near its centre at all. Delayed objects are late by 500 to 800 time LSB, which the window's
// prompt pile-up cells pull down to a jet time of 130 LSB or more for 95 % of them, well above a
// THR_DELAYED of 50 LSB (800 in 1/16).
constexpr uint32_t kTauPhysicsWindow = 3, kTauPhysicsCore = 1, kTauPhysicsNarrowFrac = 150;
constexpr uint32_t kTauPhysicsCoreMin = 40, kTauPhysicsSeedThr = 8;
constexpr uint32_t kTauPhysicsEtLow = 100, kTauPhysicsEtHigh = 300;
constexpr int kTauPhysicsDelayMin = 500, kTauPhysicsDelayMax = 800;
constexpr int32_t kTauPhysicsThrDelayed = 800;
inline uint32_t tau_physics_iso(int bin) {
  // Upper ET edge of each bin as make_bank sets the edges, 16 (i + 1) + 2 i^2
  const uint32_t upper = bin < 15 ? uint32_t(16 * (bin + 1) + 2 * bin * bin) : 700;
  return 80 + upper / 6;
}

struct TestCase {
  std::string name;
  int64_t max_cycles;
  std::function<void(Env&)> run;
};

// Every single-block test, registered in tests.cpp
const std::vector<TestCase>& test_cases();

// Calibration servo settings of a bank
struct ServoParams {
  uint32_t orbits = 1, win = 64, emin = 0, step = 1, dead = 0, min = 1;
};

// Prompt traffic with pile-up and every channel's offset off by up to 40 LSB. After each step
// the test takes the active offsets from the model, whose every output word and offset read
// is compared with the block, and measures them against the true offsets (the loaded table
// plus the channel's error).
struct ConvergenceRun {
  const char* name;
  uint32_t orbit_len;
  ServoParams params;
  int steps;
  bool figures;  // the 99 % and factor-5 requirements
  bool all_depths = false;  // cells on all eight depth cells, so every channel is measured
};

// Datapath
void test_traffic(Env& env, int crossings);
void test_accept(Env& env, uint64_t crossings, int reach);
void test_plateau(Env& env);
void test_s0_zero(Env& env);
void test_single_cell(Env& env);
void test_saturated_cell(Env& env);
void test_time_range(Env& env);
void test_thirteen_seeds(Env& env);
void test_core_rows(Env& env);
void test_load_then_traffic(Env& env);
void test_commit_sweep(Env& env);

// Upsets in three-copy registers and count RAMs, servo passes and reset
void test_upset_registers(Env& env);
void test_upset_servo(Env& env);
void test_upset_counts(Env& env);
void test_upset_reset(Env& env);

// Receiver and timing
void test_window_lane_error(Env& env);
void test_orbit_len(Env& env, uint32_t len);
void test_bc0_first_cycle(Env& env);
void test_lane_errors(Env& env);
void test_skew(Env& env);
void test_stuck_orbit(Env& env);
void test_reset_mid_traffic(Env& env);
void test_resync(Env& env);

// APB
void test_apb_first_cycle(Env& env);
void test_apb_access(Env& env);
void test_apb_back_to_back(Env& env);
void test_apb_after_reset(Env& env);
void test_apb_write_read(Env& env);
void test_reads_at_launch(Env& env);
void test_apb_read_pwdata(Env& env);

// Monitor, snapshots, spy capture and playback
void test_monitor(Env& env);
void test_spy(Env& env);
void test_snapshot_boundary(Env& env, const std::vector<int>& offsets);
void test_health_boundary(Env& env);
void test_playback_late_header(Env& env);
void test_spy_play_at_launch(Env& env);
void test_spy_play_in_hold(Env& env);
void test_spy_write_at_start(Env& env);
void test_spy_ctrl_meet(Env& env);
void test_spy_hold_release(Env& env);
void test_spy_hold_edges(Env& env);
void test_spy_capture_not_live(Env& env);

// Halo exchange
void test_halo_source(Env& env);
void test_halo_forward(Env& env);
void test_halo_skew(Env& env);
void test_halo_lane_errors(Env& env);
void test_halo_neighbour_reset(Env& env);
void test_halo_strap_change(Env& env);
void test_halo_playback(Env& env);

// Vertex time
void test_vtx_time_physics(Env& env);
void test_vtx_time_fallback(Env& env);
void test_vtx_time_window(Env& env);
void test_vtx_time_extremes(Env& env);
void test_vtx_time_boundary(Env& env);
void test_vtx_time_spy(Env& env);
void test_vtx_time_reset(Env& env);

// Out-of-time veto
void test_oot_thr_boundary(Env& env);
void test_oot_frac_boundary(Env& env);
void test_oot_extremes(Env& env);
void test_oot_disabled(Env& env);
void test_oot_full_window(Env& env);
void test_oot_mask_previous(Env& env);
void test_oot_mask_current(Env& env);
void test_oot_first_crossings(Env& env);
void test_oot_boundary_change(Env& env);
void test_oot_playback(Env& env);
void test_oot_snapshot(Env& env);
void test_oot_reset_traffic(Env& env);
void test_oot_apb_after_reset(Env& env);
void test_oot_veto_physics(Env& env);

// Narrow-jet and tau classifier
void test_tau_rules(Env& env);
void test_tau_single_tower(Env& env);
void test_tau_reset_value(Env& env);
void test_tau_core_window(Env& env);
void test_tau_veto(Env& env);
void test_tau_physics(Env& env, int crossings, const char* name);
void test_tau_playback(Env& env);
void test_tau_snapshot(Env& env);
void test_tau_retune(Env& env);
void test_tau_boundary_change(Env& env);
void test_tau_reset_traffic(Env& env);

// Calibration servo
void test_servo_after_reset(Env& env);
void test_servo_boundaries(Env& env);
void test_servo_retune(Env& env);
void test_servo_k16(Env& env);
void test_servo_enable_disable(Env& env);
void test_servo_resync(Env& env);
void test_servo_reset_pass(Env& env);
void test_servo_playback(Env& env);
void test_servo_convergence(Env& env, const ConvergenceRun& run);

// Upset protection
void test_upset_single(Env& env);
void test_upset_double(Env& env);
void test_upset_tau_masked(Env& env);
void test_upset_write_race(Env& env);
void test_upset_apb_read(Env& env);
void test_upset_mem_init(Env& env);
void test_upset_disabled(Env& env);
void test_upset_swap(Env& env);

}  // namespace tsk
