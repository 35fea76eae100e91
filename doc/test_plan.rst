Test plan
=========

The block is verified at two levels. The hardest units have their own SystemVerilog
testbenches, each with an integer reference written from the interface specification.
The whole block is checked by a C++ harness around ``tsk_top`` that drives the lanes, the
vertex port, ``bc0_i`` and APB, and compares every output word against a bit-exact
transaction model and every jet time against a double-precision model. Neither the
references nor the models were written from the RTL. Every test runs on a fixed seed, from a
random initial state, with the RTL assertions on, and ends with a line "N passed, N failed".

Invariants checked on every top-level test
------------------------------------------

* Every output word of every lane equals the model's.
* Each launched crossing gives exactly one frame, at the same latency L on every crossing,
  with its own crossing number, and the lanes are idle otherwise.
* Every jet time lies within one output LSB of the double-precision model, and between the
  smallest and largest corrected time of the timed cells in its window.
* No two reported seeds lie within one window of each other.
* Every APB response, wait state and ``irq_o`` matches the model.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - test
     - cases
   * - ``unit/rx``
     - every skew 0 to 8, skews 9 to 11 rejected, every error kind, long and orphan words,
       a lane stuck with valid high and one silent for longer than an orbit, recovery,
       ORBIT_LEN 32, 33, 34 and 100 with all lanes full, a frame in the first cycle after
       reset, resync gaps, health save and load, lane reset, vertex window and z bins
   * - ``unit/tcorr``
     - every LUT entry of both banks written and read back, broadcast writes, saturation
       at both ends, LUT traffic during crossings
   * - ``unit/weight``
     - energy and time cuts, saturated cells, the split w·t² product at its extremes
   * - ``unit/acc``
     - five cells of a lane on one tower, alternating towers, a repeat at every forwarding
       distance, empty and full crossings of both parities, reset in mid-crossing
   * - ``unit/jetfind``
     - plateaus of several shapes, every window size, seeds at the core edges, masked lanes,
       pile-up on and off, the reciprocal table for every sum and count, 64 seeds
   * - ``unit/sort``
     - ties within and across beats, fewer than 12 candidates, none, 64 and 96
   * - ``unit/jettime``
     - divider and square root on random and corner operands (ties for both signs, S0 = 1,
       widest operands, near-equal times at large offsets), every window size, parity
       buffers with winners in core rows 4 and 5 in consecutive crossings
   * - ``unit/classify``
     - every ET bin, thresholds of both banks through the LUT bus, the fraction test at its
       boundary, untimed jets, counts and HT
   * - ``unit/out``
     - frames against a reference builder with CRC, 0 to 12 jets, error flags, exact start
       cycles for several offsets, launch gaps, late frames
   * - ``unit/monitor``
     - counters across orbit boundaries with late events, snapshot freeze and release,
       one-bin bursts, bank rotation and clearing, spy capture and playback
   * - ``unit/ctrl``
     - every register kind and PSLVERR case, LUT requests for every table, commit and swap
       at ORBIT_LEN 32, writes held across a swap and accepted just before it, writes
       before synchronization, bc0 and APB in the first cycle after reset, reset in
       mid-traffic, resync with its drain and 352-cycle rules, snapshot hold and release
   * - ``unit/ram``
     - RAM wrappers in flop and macro sizes against a reference array

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - cases
   * - ``model_selftest``
     - the model's CRC against a table version and its arithmetic at the specification's
       examples, without the RTL
   * - ``traffic``
     - 2,000 back-to-back crossings from the toy generator at a pile-up of 120, with 95 % of
       the lanes carrying five cell records, random skew, vertices and delayed jets
   * - ``plateau``
     - an equal-energy plateau gives one seed, at its first tower
   * - ``s0_zero``, ``single_cell``, ``saturated_cell``, ``time_range``
     - S0 = 0, one timed cell, a saturated cell, corrected times at both ends of the range
   * - ``thirteen_seeds``
     - more than 12 seeds, with a delayed jet ranked 13th left out of the counts
   * - ``window_lane_error``
     - a window change at the same boundary as a lane error
   * - ``orbit_len_32``, ``_33``, ``_34``, ``_100``
     - the orbit wrap at lengths that are not multiples of 3 or 6
   * - ``core_rows_4_5``
     - winners in core rows 4 and 5 at the same positions in consecutive crossings
   * - ``load_then_traffic``
     - reset, loading before synchronization, then traffic
   * - ``bc0_first_cycle``, ``apb_first_cycle``
     - bc0 and an APB access in the first cycle after reset
   * - ``apb_access``
     - every PSLVERR case and back-to-back and spaced LUT accesses
   * - ``lane_errors``, ``skew``, ``stuck_orbit``
     - every error kind with masks and recovery, skew limits, a lane stuck past an orbit
   * - ``commit_sweep``
     - commits under traffic through every window size, every weight curve, every vertex
       bin and the threshold extremes
   * - ``reset_mid_traffic``
     - reset under traffic and restart
   * - ``monitor``
     - snapshot counters and histograms over APB against the model
   * - ``resync_bc0``
     - a misplaced bc0 and two resyncs under traffic, with no overlapping frames
   * - ``spy_capture``
     - capture, memory readback, playback and return to live lanes
   * - ``snapshot_boundary``
     - snapshot requests placed from just before a crossing-0 launch to the cycles after it
       in which the cell, lane error and flag streams reach the boundary, each snapshot read
       in full at ORBIT_LEN 32
   * - ``health_boundary``
     - a lane error seen only after the capture's first launch (skew 8) saved with the
       health, playback output equal to the capture's, and live frames cut by the switch to
       playback leaving no lane sticky in the playback
   * - ``playback_late_header``
     - live headers in ``T_{-1} + 9`` and ``T_{-1} + 10`` (some with crossing or count errors)
       and one in the last window with a crossing error, all cut by the switch to playback.
       Crossing 0 of the playback must equal the capture's with no lane masked and no error
       kind, and the last live crossing must see missing frames only. ERR.1 (cleared after
       the last live crossing), the sticky bits and the playback orbit's lane error counts
       must stay clear. The same headers on live lanes, which do charge crossing 0, serve as
       a control
   * - ``accept`` (``make accept``)
     - 20,000 back-to-back crossings with five cell records on all 36 lanes and a pile-up
       drawn for each crossing from 0 to 200 interactions, 200 included. The run prints its
       settings and figures, and fails unless every output word equals the model's, every
       crossing gives its frame, one latency of at most 264 cycles holds on every crossing
       and every jet time lies within one output LSB of the double-precision model

Cover points
------------

The events below are the ones the tests are meant to reach. Each is an SVA ``cover property``
in ``dv/coverage/tsk_cover_points.sv``, bound into the RTL module named with it, and is
compiled into the coverage builds only. ``make coverage`` counts every point over all unit and
top-level tests and fails when one of them is never hit. A point is counted in every instance
of its module.

.. list-table::
   :header-rows: 1
   :widths: 28 17 55

   * - cover point
     - module
     - event
   * - ``c_skew_0``
     - ``tsk_rx``
     - a lane header in the launch cycle of its crossing (skew 0)
   * - ``c_skew_8``
     - ``tsk_rx``
     - a lane header 8 cycles after the launch (skew 8)
   * - ``c_lane_recovered``
     - ``tsk_rx``
     - a sticky lane cleared by its recovery count at a readout
   * - ``c_lane_missing``
     - ``tsk_rx``
     - a crossing with the missing-frame error on some lane
   * - ``c_vertex_taken``
     - ``tsk_rx``
     - a vertex taken for its crossing
   * - ``c_time_sat_high``, ``c_time_sat_low``
     - ``tsk_tcorr_slice``
     - a corrected time saturated at the top and at the bottom of its range
   * - ``c_window_3`` to ``c_window_9``
     - ``tsk_jetfind``
     - a crossing found with each of the four window sizes (four points)
   * - ``c_seeds_none``
     - ``tsk_sort``
     - a crossing with no seed
   * - ``c_seeds_twelve``
     - ``tsk_sort``
     - a crossing with exactly 12 seeds
   * - ``c_seeds_over_twelve``
     - ``tsk_sort``
     - a crossing with more than 12 seeds
   * - ``c_jet_untimed``
     - ``tsk_classify``
     - a reported jet that is not timed
   * - ``c_jet_delayed``, ``c_jet_early``
     - ``tsk_classify``
     - a delayed and an early jet
   * - ``c_swap_at_boundary``
     - ``tsk_ctrl_timer``
     - a committed bank swap at the launch of a crossing 0 while synchronized
   * - ``c_resync``
     - ``tsk_ctrl_timer``
     - a resync that ends with a new synchronizing ``bc0_i``
   * - ``c_apb_write_held``
     - ``tsk_ctrl_apb``
     - a banked write held after a swap, released when the hold ends
   * - ``c_snapshot_held_over_orbit``
     - ``tsk_ctrl_snap``
     - an orbit boundary passed while a snapshot is held
   * - ``c_hist_forward_1``, ``c_hist_forward_2``
     - ``tsk_mon_hist_slice``
     - a histogram increment forwarded from the write one and two cells ahead
   * - ``c_playback``
     - ``tsk_mon_spy``
     - the last word of a playback run
