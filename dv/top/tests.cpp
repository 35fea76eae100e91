#include "tests_common.h"

#include <cstdio>

namespace tsk {

using namespace addr;

namespace {

// Existing tests run with the servo on, the offset errors in the traffic and the default
// servo settings, so that every channel with cells on both sides of 0 moves at every step
std::function<void(Env&)> with_servo(std::function<void(Env&)> run) {
  return [run](Env& env) {
    env.events.draw_channel_errors(env.rng, kServoErrorRange);
    servo_at_bring_up = true;
    run(env);
    servo_at_bring_up = false;
    env.clear_hooks();
    const uint32_t steps = env.apb_read(kServoSteps, 0);
    std::printf("servo steps completed during the test: %u\n", steps);
    env.check(steps > 0, "the servo completed a step");
  };
}

// Traffic on the sparse mode, for tests whose purpose does not need the whole range of cell
// depths and energies. Their bring-up then takes about 15,800 cycles instead of 107,000.
std::function<void(Env&)> sparse(std::function<void(Env&)> run) {
  return [run](Env& env) {
    env.events.sparse_luts = true;
    run(env);
  };
}

}  // namespace

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"traffic", 200000, sparse([](Env& e) { test_traffic(e, 2000); })},
      {"accept", 1200000, [](Env& e) { test_accept(e, 20000, 0); }},
      {"accept_300", 200000, [](Env& e) { test_accept(e, 300, 200); }},
      {"vtx_time_physics", 300000, sparse(test_vtx_time_physics)},
      {"plateau", 120000, test_plateau},
      {"s0_zero", 120000, test_s0_zero},
      {"single_cell", 120000, test_single_cell},
      {"saturated_cell", 120000, test_saturated_cell},
      {"time_range", 120000, test_time_range},
      {"thirteen_seeds", 120000, test_thirteen_seeds},
      {"window_lane_error", 150000, sparse(test_window_lane_error)},
      {"orbit_len_32", 150000, sparse([](Env& e) { test_orbit_len(e, 32); })},
      {"orbit_len_33", 150000, sparse([](Env& e) { test_orbit_len(e, 33); })},
      {"orbit_len_34", 150000, sparse([](Env& e) { test_orbit_len(e, 34); })},
      {"orbit_len_100", 160000, sparse([](Env& e) { test_orbit_len(e, 100); })},
      {"core_rows_4_5", 120000, test_core_rows},
      {"load_then_traffic", 150000, test_load_then_traffic},
      {"bc0_first_cycle", 200000, sparse(test_bc0_first_cycle)},
      {"apb_first_cycle", 5000, test_apb_first_cycle},
      {"upset_registers", 60000, test_upset_registers},
      {"upset_servo", 80000, test_upset_servo},
      {"upset_counts", 60000, test_upset_counts},
      {"upset_reset", 60000, test_upset_reset},
      {"lane_errors", 200000, sparse(test_lane_errors)},
      {"skew", 200000, sparse(test_skew)},
      {"stuck_orbit", 200000, sparse(test_stuck_orbit)},
      {"commit_sweep", 600000, sparse(test_commit_sweep)},
      {"reset_mid_traffic", 200000, sparse(test_reset_mid_traffic)},
      {"monitor", 300000, sparse(test_monitor)},
      {"resync_bc0", 200000, sparse(test_resync)},
      {"apb_access", 50000, test_apb_access},
      {"spy_capture", 200000, sparse(test_spy)},
      // The request offsets are split over two tests, so that each half runs in parallel
      {"snapshot_boundary", 500000,
       sparse([](Env& e) { test_snapshot_boundary(e, {-1, 2, 60, 126}); })},
      {"snapshot_boundary_late", 500000,
       sparse([](Env& e) { test_snapshot_boundary(e, {128, 131, 134, 240}); })},
      {"health_boundary", 200000, sparse(test_health_boundary)},
      {"playback_late_header", 300000, sparse(test_playback_late_header)},
      {"spy_play_at_launch", 40000, test_spy_play_at_launch},
      {"spy_play_in_hold", 200000, sparse(test_spy_play_in_hold)},
      {"spy_write_at_start", 200000, sparse(test_spy_write_at_start)},
      {"spy_ctrl_meet", 80000, sparse(test_spy_ctrl_meet)},
      {"spy_hold_release", 80000, sparse(test_spy_hold_release)},
      {"spy_hold_edges", 80000, sparse(test_spy_hold_edges)},
      {"spy_capture_not_live", 80000, sparse(test_spy_capture_not_live)},
      {"halo_source", 400000, sparse(test_halo_source)},
      {"halo_forward", 300000, sparse(test_halo_forward)},
      {"halo_skew", 200000, sparse(test_halo_skew)},
      {"halo_lane_errors", 200000, sparse(test_halo_lane_errors)},
      {"halo_neighbour_reset", 200000, sparse(test_halo_neighbour_reset)},
      {"halo_strap_change", 200000, sparse(test_halo_strap_change)},
      {"halo_playback", 300000, sparse(test_halo_playback)},
      {"apb_back_to_back", 300000, sparse(test_apb_back_to_back)},
      {"apb_after_reset", 30000, test_apb_after_reset},
      {"apb_write_read", 300000, sparse(test_apb_write_read)},
      {"reads_at_launch", 12000, test_reads_at_launch},
      {"apb_read_pwdata", 12000, test_apb_read_pwdata},
      {"vtx_time_fallback", 200000, test_vtx_time_fallback},
      {"vtx_time_window", 200000, test_vtx_time_window},
      {"vtx_time_extremes", 200000, test_vtx_time_extremes},
      {"vtx_time_boundary", 250000, sparse(test_vtx_time_boundary)},
      {"vtx_time_spy", 200000, test_vtx_time_spy},
      {"vtx_time_reset", 300000, sparse(test_vtx_time_reset)},
      {"oot_veto_physics", 300000, sparse(test_oot_veto_physics)},
      {"oot_thr_boundary", 150000, test_oot_thr_boundary},
      {"oot_frac_boundary", 150000, test_oot_frac_boundary},
      {"oot_extremes", 150000, test_oot_extremes},
      {"oot_disabled", 150000, test_oot_disabled},
      {"oot_full_window", 150000, test_oot_full_window},
      {"oot_mask_previous", 150000, test_oot_mask_previous},
      {"oot_mask_current", 150000, test_oot_mask_current},
      {"oot_first_crossings", 150000, test_oot_first_crossings},
      {"oot_boundary_change", 250000, sparse(test_oot_boundary_change)},
      {"oot_playback", 250000, sparse(test_oot_playback)},
      {"oot_snapshot", 250000, sparse(test_oot_snapshot)},
      {"oot_reset_traffic", 300000, sparse(test_oot_reset_traffic)},
      {"oot_apb_after_reset", 30000, test_oot_apb_after_reset},
      {"tau_physics", 200000, sparse([](Env& e) { test_tau_physics(e, 1100, "tau_physics"); })},
      // Outside CI
      {"tau_physics_long", 900000,
       sparse([](Env& e) { test_tau_physics(e, 20000, "tau_physics_long"); })},
      {"tau_rules", 150000, test_tau_rules},
      {"tau_single_tower", 80000, test_tau_single_tower},
      {"tau_reset_value", 150000, sparse(test_tau_reset_value)},
      {"tau_core_window", 150000, test_tau_core_window},
      {"tau_veto", 80000, test_tau_veto},
      {"tau_boundary_change", 150000, sparse(test_tau_boundary_change)},
      {"tau_retune", 250000, sparse(test_tau_retune)},
      {"tau_playback", 150000, sparse(test_tau_playback)},
      {"tau_snapshot", 150000, sparse(test_tau_snapshot)},
      {"tau_reset_traffic", 200000, sparse(test_tau_reset_traffic)},
      {"servo_after_reset", 20000, test_servo_after_reset},
      {"servo_boundaries", 80000, test_servo_boundaries},
      {"servo_retune", 80000, test_servo_retune},
      {"servo_k16", 80000, test_servo_k16},
      {"servo_enable_disable", 150000, sparse(test_servo_enable_disable)},
      {"servo_resync", 150000, sparse(test_servo_resync)},
      {"servo_reset_pass", 80000, test_servo_reset_pass},
      {"servo_playback", 120000, sparse(test_servo_playback)},
      {"servo_monitor", 300000, sparse(with_servo(test_monitor))},
      {"servo_snapshot", 300000,
       sparse(with_servo([](Env& e) { test_snapshot_boundary(e, {-1}); }))},
      {"servo_convergence", 120000,
       [](Env& e) {
         test_servo_convergence(e, {"servo_convergence", 32, {4, 64, 0, 4, 16, 8}, 3, false});
       }},
      {"upset_single", 80000, test_upset_single},
      {"upset_double", 80000, test_upset_double},
      {"upset_tau_masked", 80000, test_upset_tau_masked},
      {"upset_write_race", 40000, test_upset_write_race},
      {"upset_apb_read", 40000, test_upset_apb_read},
      {"upset_mem_init", 40000, test_upset_mem_init},
      {"upset_disabled", 40000, test_upset_disabled},
      {"upset_swap", 40000, test_upset_swap},
      // Long forms, outside CI. Those of the physics tests and traffic load every LUT entry
      // and draw cells over every depth and energy. Cells on every depth cell give each channel
      // about 0.028 counted cells per crossing, so K = 16 orbits of 1,040 crossings give the
      // servo's long run about 460 counts per step, as depth 0 alone had
      {"servo_convergence_long", 3500000,
       [](Env& e) {
         test_servo_convergence(
             e, {"servo_convergence_long", 1040, {16, 64, 0, 4, 8, 100}, 14, true, true});
       }},
      {"traffic_long", 200000, [](Env& e) { test_traffic(e, 2000); }},
      {"vtx_time_physics_long", 300000, test_vtx_time_physics},
      {"oot_veto_physics_long", 300000, test_oot_veto_physics},
      {"snapshot_boundary_long", 500000,
       sparse([](Env& e) { test_snapshot_boundary(e, {-6, -1, 1, 2, 20, 60, 118, 124, 126}); })},
      {"snapshot_boundary_late_long", 500000,
       sparse([](Env& e) {
         test_snapshot_boundary(e, {128, 129, 130, 131, 132, 134, 140, 240, 250});
       })},
  };
  return cases;
}

}  // namespace tsk
