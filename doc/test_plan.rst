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
* Every reported jet's ET equals the sum of the model's ``ET'`` over its window, and its
  ``E_iso`` field, narrow flag and τ flag agree with ``E_core`` summed over its core in double
  precision. A τ jet must be narrow with ``E_core`` of at least ``TAU_ET_MIN``.
* Every APB response, wait state and ``irq_o`` matches the model. A register write, or any
  write that ends with PSLVERR, must complete in its first access cycle, and a register read,
  or any read that ends with PSLVERR, in the second. A LUT, histogram or spy access must take
  at least two wait states and complete within 32 cycles of its setup phase. A held write
  counts from the first cycle with ``STATUS.HOLD`` low instead, so a held register write
  completes in that cycle and a held LUT write 2 to 32 cycles after it. A read must return
  the register as it stands in its first access cycle, after a launch in that cycle and a
  swap at it. Registers that change on their own (``STATUS``, ``ERR``, ``CROSSING`` and the
  like) are compared with the values the model gave them within a few cycles of that cycle.
* Every out-stream carries its lane's link input of two cycles before, in every state of the
  block, and is low from the first edge in reset until the inputs of the first sampled cycle
  arrive. It holds between rising edges. Unless a test sets the strap, every in-stream carries
  random words that the block must ignore.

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
       one-bin bursts, bank rotation and clearing, spy capture and playback, captures that
       start while lanes still wait for their first header after a playback
   * - ``unit/ctrl``
     - every register kind and PSLVERR case, LUT requests for every table, commit and swap
       at ORBIT_LEN 32, writes held across a swap and accepted just before it, writes
       before synchronization, bc0 and APB in the first cycle after reset, reset in
       mid-traffic, resync with its drain and 352-cycle rules, snapshot hold and release
   * - ``unit/ram``
     - RAM wrappers in flop and macro sizes against a reference array
   * - ``unit/xchg``
     - all 28 out-streams against the link two cycles earlier, the source of all 36 lanes
       for every one of the 256 straps, a strap that changes without a sync, a sync in the
       first cycle after reset, reset falling at six points within a cycle, the vertex
       delayed as the links, and the launch, context and spy commands by two cycles

Top-level tests
---------------

The toy generator draws a collision time for each crossing (15 LSB RMS unless a test sets
it), and every jet and cell of the crossing is timed from it. It also draws the timing
detector's report of that time, as the vertex port carries it. The report is the collision
time on the detector's own scale (250 LSB earlier than the calorimeter's) plus a Gaussian
error of 30 ps, rounded to the 10 ps LSB. By default 5 % of the crossings send no vertex,
and 10 % of the vertices are sent with ``vtx_t_valid_i`` low and a random time. Between
vertex words the driver puts random values on every vertex input, time and time-valid
included. The generator's banks set ``VTX_T_OFFSET`` to T0 + 250, so the two event times
are centred alike, and leave ``VTX_TIME_EN`` at 0. Only the tests that say so below
enable vertex time.

The generator can also bring back half of the energy of every jet of the crossing before,
in the same towers and 2 to 5 ns late (leakage), and can leave a crossing empty as the
abort gap is. The tests of the out-of-time veto that use it set ``OOT_THR`` to 40 and
``OOT_FRAC`` to 256, as the physics test explains. Every veto test also recomputes, for
each reported jet, ``E_prev`` from the towers it sent for the crossing before, with the
pile-up rule and the masks of both crossings, and the jet's flags from its reported time and
its bank's thresholds. It checks the "previous crossing used" bit and the counts and HT of
word 10 the same way, independently of the transaction model.

The generator can also place τ-like objects, which keep at least 90 % of their ET in one to
three adjacent towers, and broad jets, spread as a Gaussian of 1.5 towers over 7 × 7 towers,
each prompt or delayed. Every test of the shape flags, and every veto test, also recomputes
for each reported jet its jet ET and ``E_core`` from the towers it sent, with the pile-up rule,
the masks and the ``TAU_CORE`` and window of its bank, and from them ``E_iso``, both flags and
the three counts of word 10. An empty rank must carry 0 in J1.

For the calibration servo the generator can make the cells of every channel late by an error
of that channel's own, which the loaded offset table does not know, so the true offset of a
channel is its loaded offset plus its error. The servo tests draw the errors uniformly within
±40 LSB. The directed servo tests instead place each cell at a corrected time of their choice.
They keep their own account of the acquisition, the step schedule, the counts of every channel
and each decision, written from the specification, and compare the offsets read back over APB
and the step counts with it. The counts themselves cannot be read over APB, so they are seen
only through the decisions.

Bringing up the block with every LUT entry loaded takes about 107,000 cycles, because each
LUT access waits for a cycle in which the datapath does not read that LUT. The simulator runs
the harness at about 600 cycles per second, so a full load costs three minutes in every test
that does one, which keeps CI far from its half hour. Most tests therefore run the generator
in its sparse mode, as the chip tests do. Every cell is then on depth 0 and its energy lies
in the middle of a step of 64 (32, 96 and so on up to 4,064). Such cells read only 1,088 of
the 12,800 OFFSET, WALK, PATH and WEIGHT entries, and bring-up loads those with every
register and the whole threshold and τ isolation tables, 2,240 LUT writes in about 15,800
cycles. The model still takes its banks from the APB writes and the outputs are compared word
for word, so the sparse mode narrows the cells that the test sends and changes no check. The
tests that use it are ``traffic``, ``vtx_time_physics``, ``oot_veto_physics``,
``window_lane_error``, the four ``orbit_len`` tests, ``bc0_first_cycle``, ``lane_errors``,
``skew``, ``stuck_orbit``, ``commit_sweep``, ``reset_mid_traffic``, ``monitor``,
``resync_bc0``, ``spy_capture``, both ``snapshot_boundary`` tests, ``health_boundary``,
``playback_late_header``, ``spy_play_at_launch``, ``spy_play_in_hold``, ``spy_write_at_start``,
``spy_ctrl_meet``, ``spy_hold_release``, ``spy_hold_edges``, ``spy_capture_not_live``,
the seven ``halo_`` tests, ``apb_back_to_back``, ``apb_write_read``, ``vtx_time_boundary``, ``vtx_time_reset``,
``oot_boundary_change``, ``oot_playback``, ``oot_snapshot``, ``oot_reset_traffic``,
``servo_enable_disable``, ``servo_resync``, ``servo_playback``, ``servo_monitor``,
``servo_snapshot``, ``tau_physics``, ``tau_reset_value``, ``tau_boundary_change``, ``tau_retune``,
``tau_playback``, ``tau_snapshot`` and ``tau_reset_traffic``. Apart from ``traffic`` and the
physics tests, none of them is about the contents of the tables or about the physics of
cell times. The sparse mode changes only the cell records, so the tower energies, jets,
``E_prev`` and ``E_core`` of every crossing stay those of the full draw, and only the weights
of the jet times come from energies on the grid. The long forms of ``traffic``,
``vtx_time_physics`` and ``oot_veto_physics`` load every entry and draw cells over every
depth and energy (section Long forms). ``servo_convergence`` also uses the sparse mode, which
confines the servo to the 576 channels of depth 0, each of which then collects cells eight
times faster than with every depth in use. Its long run keeps the drawn depth of every cell
in the sparse mode and loads the offset and path entries of all eight depths, so it measures
all 4,608 channels.

In CI only ``load_then_traffic`` loads every entry and draws cells over every depth and
energy, so the full tables are read on every run. ``accept`` and the long forms of
``traffic``, ``vtx_time_physics`` and ``oot_veto_physics`` do the same outside CI. The
directed tests load only the entries that their own cells use.

A test that commits a new configuration (``commit_sweep``, and the retunes of the vertex-time
and veto tests) writes only the registers and LUT entries in which it differs from what the
shadow bank holds. The harness keeps the contents of each bank from the rule that a write
goes to the shadow bank, or to both banks while the block is not synchronized. After every
load it checks that no swap, synchronization or resync fell within the load and that the
model's banks hold what the harness recorded.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - cases
   * - ``model_selftest``
     - the model's CRC against a table version and its arithmetic at the specification's
       examples, and its halo routing against the specification's tables, with an exchange
       lane and a link lane at the same skews giving the same error kinds, without the RTL.
       The event time is checked at the specification's three examples (E = 34,814,
       −34,816 and 75) and at each case that falls back to T0. Vertex words through the
       model's ports cover a time, no time, no vertex, a later word with a time after one
       without, a time-valid word of another crossing and random time inputs with
       ``vtx_valid_i`` low. The model answers APB accesses of each kind in the cycle the
       specification gives, flags an access that completes one cycle early or late, and
       expects a read whose first access cycle is a swap cycle to return the bank that was
       active before the swap, with ``STATUS.HOLD`` rising in the cycle after it. ARM or
       PLAY that completes in the cycle of a crossing-0 launch, or one or two cycles before
       it, must start at that launch, and one that completes a cycle after it at the next
       crossing 0. A write of 0, ARM or PLAY is placed in each cycle from
       ``T_0 + 11·SPY_DEPTH + 7`` to ``T_0 + 11·SPY_DEPTH + 11`` of a playback, and the lane
       hold is checked in every cycle around it. Only PLAY written by ``+ 7`` may leave a hold,
       and a later write must end it in its own cycle. ARM, and PLAY written in ``+ 11``, must
       start a run at the next crossing 0. With ORBIT_LEN 33 that crossing 0 is launched in
       ``+ 11`` itself, and PLAY written in that cycle must start its playback there, while
       PLAY written in ``+ 10`` starts none. A spy memory read and write are placed, each in a
       capture and a playback of its own, with their first access cycle in ``T_0`` to
       ``T_0 + 4``, in ``T_0 + 11·SPY_DEPTH + 10`` and in ``+ 11``, and each must end with the
       PSLVERR, wait states, ``ERR.4`` and memory word that the specification gives. An access
       in ``T_0`` and a read in ``T_0 + 1``, which the specification leaves open, are served
       by the model. The model must flag a block that serves a write in ``T_0 + 1`` or
       ``T_0 + 3``, refuses a read in ``T_0 + 1`` or ``T_0 + 11·SPY_DEPTH + 11``, or ends a
       refusal in ``T_0 + 1`` or ``T_0 + 2`` a cycle early. A write of 1 to ``ERR.5`` that
       completes in the cycle in which a capture's end sets it must leave it set, and one a
       cycle later must clear it. ``SNAP_REL`` before the launch that takes a snapshot, and
       after it while the snapshot is not yet held, must leave the snapshot to be held as
       usual. A capture that ARM asks for during a playback at ORBIT_LEN 33 must record a lane
       as idle (flags and data 0) until its next header, whether its link carries the rest of
       a cut frame or idle noise, and as the link carries it from that header on
   * - ``traffic``
     - 2,000 back-to-back crossings from the toy generator at a pile-up of 120, with 95 % of
       the lanes carrying five cell records, random skew, vertices and delayed jets, on the
       sparse tables
   * - ``vtx_time_physics``
     - prompt jets only, with collisions spread by 200 ps, no pile-up and cells timed to 20
       ps. 1,500 crossings run on T0 and then, after a commit, 1,500 with vertex time on. The
       test prints the RMS of the reported jet times about the true time (0 after the
       collision) for both halves. It fails unless the RMS on T0 is at least 150 ps and the
       RMS falls by a factor of 4 or more with vertex time. We expect about 6.3, from
       200 ps against the 30 ps of the detector and about 10 ps of jet error, and a jet error
       of up to 40 ps would still pass. The event-time bit must be clear on every crossing
       of the first half and set on every crossing of the second. The cells are those of the
       sparse mode, whose energies on a grid of 64 leave the cell time resolution unchanged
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
     - bc0 and an APB access in the first cycle after reset. A read set up at edge 3 must
       complete at edge 5 and a write at edge 4
   * - ``apb_access``
     - every PSLVERR case, LUT writes with a bad strobe or address among them, and
       back-to-back and spaced LUT accesses, each timed by its kind
   * - ``apb_back_to_back``
     - accesses with PSEL held high, each setup phase in the cycle after the previous access
       completes. Reads and writes of plain registers, banked registers and LUT entries are
       mixed under traffic, with accesses ending with PSLVERR next to good ones and ERR.4 read
       between them. The PSLVERR cases are those of the specification other than a spy memory
       access during a capture or playback. A banked write that completes in a swap cycle and
       a LUT write accepted in the cycle before a swap must land in the bank that was the
       shadow bank. Writes after a swap must be held with ``pready_o`` low until the old
       bank's last frame has been sent (``OUT_LATENCY`` cycles after the swap), with
       ``STATUS.HOLD`` high before them and low after. A ``T0`` read whose first access cycle
       is three cycles before a swap must return the shadow bank, and the next one, whose
       first access cycle is the swap cycle, the bank that was active before it. Every access
       is timed by its kind, as above. A LUT entry read without a write ahead of it is one
       that the sparse load wrote
   * - ``apb_after_reset``
     - a read, a register write, a banked write, a LUT write, a LUT read and an access ending
       with PSLVERR, each with its setup phase at edge 3 after reset and followed back to back
       by reads of reset values and of the data written. Reset also falls between the setup
       and access edges of a register write and of a LUT read, in the wait states of a LUT
       read after its first access cycle, and during held writes to a LUT entry and to
       ``SEED_THR``. The held LUT write must not land
   * - ``apb_write_read``
     - a write followed at once by a read of the same location, with PSEL held high between
       them, some after a second write, for every read-write register, the first, last and
       four random entries of each LUT, and spy memory words, before synchronization and
       under traffic. Each read must return the field of the last write with the other bits 0
   * - ``reads_at_launch``
     - reads placed exactly on launches at ``ORBIT_LEN`` 32, without traffic. A ``CROSSING``
       read whose first access cycle is ``T_N`` must give N with phase 0, for crossings 1, 12
       and 31 and the crossing 0 of a later orbit, and one cycle earlier N − 1 with phase 10.
       At the synchronizing launch ``T_0`` it must still read 0x000F0000, since that launch is
       seen from ``T_0 + 1``. ``ORBIT`` must give the new orbit number at
       a crossing-0 launch and the old one in the cycle before. Ten commits follow, each
       with new ``SEED_THR`` and ``WALK`` values written to the shadow bank ahead of it, and
       one access placed at each swap. At the swap ``STATUS`` must show the new bank with
       COMMIT and HOLD low, ``CTRL.COMMIT`` must read 0, and ``SEED_THR`` and the ``WALK``
       entry must return the old active bank. One cycle earlier the four reads must give the
       state before the swap. A ``SEED_THR`` write set up in the swap cycle must complete
       unheld in its first access cycle and land in the bank that becomes active, and a
       ``STATUS`` read one cycle after the swap must show HOLD. Both values are read back
       after every swap. The test checks every setup cycle and launch it relies on
   * - ``apb_read_pwdata``
     - reads of ``ID``, ``IRQ_EN`` and a ``WALK`` entry in which PWDATA changes in every
       cycle from the setup phase to the completion, some with PSEL held high from a write
       ahead of them, before synchronization and after it. Each read must return its value
       with no RTL assertion firing, and the test checks from the port values that PWDATA
       did change in every cycle
   * - ``lane_errors``, ``skew``, ``stuck_orbit``
     - every error kind with masks and recovery, skew limits, a lane stuck past an orbit
   * - ``commit_sweep``
     - commits under traffic through every window size, every weight curve, every vertex
       bin and the threshold extremes, with leakage into half of the crossings. Four of the
       six banks set ``VTX_TIME_EN``, the two extreme ones with ``VTX_T_OFFSET`` at −32,768
       and 32,767, and the vertex times alternate between 2,047, −2,048 and the generator's,
       with one vertex in five sent without a time. Four banks set ``OOT_EN``. The two
       extreme banks take opposite ends of every range, ``OOT_THR`` and ``OOT_FRAC`` at 0 and
       at 131,071 and 1,023 among them, and the others take thresholds near the physics
       settings. Every banked parameter of the new release is read back from the shadow bank,
       and a ``VTX_T_OFFSET`` and an ``OOT_FRAC`` write after each swap must be held like the
       other banked writes. The event-time bit must be set on some crossings of the banks
       with ``VTX_TIME_EN`` set and on none of the others, and jets must be vetoed on the
       banks with ``OOT_EN`` set only. The cells are those of the sparse mode, so each weight
       curve is seen through the 64 WEIGHT entries that they read, and each step writes only
       what differs from the shadow bank (the threshold tables only on the steps to and from
       the extremes)
   * - ``reset_mid_traffic``
     - reset under traffic and restart
   * - ``monitor``
     - snapshot counters and histograms over APB against the model
   * - ``resync_bc0``
     - a misplaced bc0 and two resyncs under traffic, with no overlapping frames
   * - ``spy_capture``
     - capture, memory readback, playback and return to live lanes
   * - ``snapshot_boundary``, ``snapshot_boundary_late``
     - snapshot requests placed from just before a crossing-0 launch to the cycles after it
       in which the cell, lane error and flag streams reach the boundary, each snapshot read
       in full at ORBIT_LEN 32. The first test places the requests up to 126 cycles after
       the launch and the second from 128 cycles on, so that the two halves run side by side.
       In CI each places four of its requests (section Long forms)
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
   * - ``spy_play_at_launch``
     - five captures at ORBIT_LEN 40 with frames on every lane, each followed by its first
       playback. In three of them the PLAY write completes in ``T_0 − 1``, in ``T_0`` and in
       ``T_0 − 2``, where ``T_0`` is the launch of the next crossing 0. The playback must
       start at ``T_0`` (``STATUS.8`` read in ``T_0 + 4``) and all 32 played crossings must
       equal their capture. In the other two, PLAY is written about 68 cycles ahead, and then
       word 0 of one lane (the header of crossing 0, written back with a bad CRC) and
       ``SPY_VTX`` entry 0 (a vertex with a time, in another z bin) are written back to back,
       the last write ending in ``T_0 − 1``. Played crossing 0 must mask that lane with a CRC
       error and take the written vertex, its z bin and its time. The test measures the
       completion cycle of each of these writes. Cells go on block row 0 only, so that
       bring-up loads just 480 LUT entries, and the test takes about 12 s of CPU time on the
       simulator's harness and 9 s on Verilator
   * - ``spy_play_in_hold``
     - a capture and its playback at ORBIT_LEN 40, after which PLAY reads 0 and the lanes are
       held. PLAY written with 1 in the hold, early in an orbit, must start a new playback at
       the next crossing 0, with ``STATUS.8`` set in a read whose first access cycle is
       ``T_0 + 4``, and the model checks every frame of it and of the live crossings before
       it. ``SPY_CTRL`` written with 0 then ends the second hold, and the sticky bits must be
       clear an orbit later
   * - ``spy_write_at_start``
     - five captures and then five playbacks at ORBIT_LEN 40, one in each orbit, each with
       two accesses to word 0 of lane 5 in the spy memory. The first has its first access
       cycle at the run's start: a write in ``T_0 + 1``, a read or a write in ``T_0 + 2`` or
       ``T_0 + 3``. It must end with PSLVERR after four wait states for the write in
       ``T_0 + 1`` and three for the others. The second is a read or a write in
       ``T_0 + 11·SPY_DEPTH + 10``, which must end with PSLVERR in its first access cycle (one
       wait state for a read), or in ``+ 11``, which must be served. A served read must return
       the word. ``ERR.4`` must be set after each refusal and clear after each served access.
       After each run the word must read as the capture recorded it, or as it was before a
       playback, unless the write in ``+ 11`` was served, when it must read as written. A
       capture records word 0 in ``T_0 + 2``, so a refused write that landed at the start
       would show after it. The test takes about 18 s of CPU time on the simulator's harness
   * - ``spy_ctrl_meet``
     - PLAY written while a capture runs, then ARM while a playback runs, at ORBIT_LEN 32
       with frames on every lane. ``SPY_CTRL``, ``STATUS`` and ``ERR`` are read every few
       cycles, about 780 reads in all, and each read is checked by the model and against the
       spy table for runs that start at the first crossing-0 launch after the running one has
       ended. A run covers the next crossing 0, so the second run of each pair must start two
       orbits after the first, and each bit must stay set until its own run is done.
       ``ERR.5`` must be seen after each of the four runs. The playback after the capture must
       equal it, and every crossing of the hold that follows must carry the missing kind with
       all 36 lanes masked. No frame may be missing after ``SPY_CTRL`` is written with 0, and
       the sticky bits must be clear about 20 crossings later. The second playback must equal
       the same capture, and no frame may be missing from its end to the capture that ARM
       started, because no hold follows it. The test takes about 25 s on the simulator's
       harness and 15 s on Verilator
   * - ``spy_hold_release``
     - five runs at ORBIT_LEN 32 with frames on every lane, and about 1,100 reads of
       ``SPY_CTRL``, ``STATUS`` and ``ERR`` checked as in ``spy_ctrl_meet``. ARM is written
       again late in its own capture, and PLAY late in its own playback. Neither may start a
       run at the crossing 0 after its own run, where ``STATUS`` is read, and each bit must
       clear at the end of its run. Every crossing of the hold after that playback must have
       all 36 lanes masked. PLAY written with 1 in the hold must start a playback at the next
       crossing 0 that equals the first capture, and ARM written in the hold that follows it
       must start a capture at the next crossing 0. No frame may be missing from the crossing
       after each of these two writes through the run that it asked for. Last, 0 is written
       late in a playback of the new capture. The playback must equal that capture, ``ERR.5``
       must be seen after it as after each of the other four runs, and no frame may be missing
       after it. The test takes about 26 s on the simulator's harness and 16 s on Verilator
   * - ``spy_hold_edges``
     - seven playbacks of one capture at ORBIT_LEN 33, so that the crossing 0 after a
       playback is launched in ``T_0 + 11·SPY_DEPTH + 11``, the cycle in which PLAY clears.
       In each playback one ``SPY_CTRL`` write completes at a set offset from
       ``T_0 + 11·SPY_DEPTH``. PLAY written at offset 7 must leave a hold in which every
       crossing has all 36 lanes masked and every lane is sticky, and 0 written there must
       leave none. Writes of 0 or PLAY at offset 8 and of PLAY at offset 10 end the hold, so
       no frame may be missing after those playbacks, and none of these writes may start a
       playback at the next crossing 0, where ``STATUS`` is read. PLAY written at offset 11
       must start a playback at the launch in that cycle. PLAY written at offset 12 must
       start one at the crossing 0 after it, and the crossing launched at offset 11 must miss
       every lane. Every playback must equal the capture. About 1,300 reads of ``SPY_CTRL``,
       ``STATUS`` and ``ERR`` are checked as in ``spy_ctrl_meet``, ``LANE_STICKY0`` and
       ``LANE_STICKY1`` are read after each write, and the model checks every read and frame.
       The test takes about 27 s on the simulator's harness and 16 s on Verilator
   * - ``spy_capture_not_live``
     - two captures that start while lanes still wait for their next header after a
       playback, with lane skews 0 to 8 (the lane number modulo 9) and noise on idle link
       words. At ORBIT_LEN 33 ARM is written during a playback, so no hold follows and the
       capture starts at the crossing-0 launch three cycles after its end. At ORBIT_LEN 40,
       after a resync, a playback ends in the hold and ARM ends it 8 cycles before the
       crossing-0 launch at which the capture starts. After each capture, words 0 to skew of
       every lane are read back. A lane that took no header between the start of its wait
       and the capture must read idle (flags and data 0) up to its crossing-0 header in word
       skew, and every word must equal the model's record. Crossing 32, whose frames start
       in the capture and end after it, must have no error, and the playback of each capture
       must equal it. The model checks every frame and read. The test takes about 26 s on
       the simulator's harness
   * - ``halo_source``
     - fourteen straps in turn, each taken at a resync: every direction alone, every
       diagonal alone, and straps that give each corner its diagonal, φ side, η side and
       link. The selected source carries the frame, every other in-stream random words, and
       the link of an exchanged lane a frame with a CRC, count or crossing error. No lane may
       be masked and no error kind seen, and ``STATUS.HALO_SRC`` must show the strap
   * - ``halo_forward``
     - random link words in reset, during the release, in the first cycles after it, while
       unsynchronized and while waiting after a resync, then traffic, capture, playback and
       a reset at a random phase, with the strap pins changing. The out-stream check must
       have compared words in each of these states, and the test prints how many
   * - ``halo_skew``
     - skew 0, 8, 9 and 10 on two link lanes and two exchange lanes each. Only the lanes at
       skew 9 and 10 are masked, with crossing and window errors on every crossing after the
       first, which sees them missing
   * - ``halo_lane_errors``
     - a CRC error and a count error on exchange lanes, an in-stream stuck with valid high
       and one stuck low for ten crossings. Each crossing must mask exactly the lanes that
       the rule of RECOVER_COUNT gives, flag the frame and show the expected error kind
   * - ``halo_neighbour_reset``
     - the φ+ in-streams go silent in the middle of a frame and come back in the middle of
       another, 30 crossings later. Their six lanes must be missing and masked from the cut
       frame on, and used again 16 clean crossings after the first whole frame
   * - ``halo_strap_change``
     - the strap pins change around the synchronizing ``bc0_i`` and while synchronized.
       ``STATUS.HALO_SRC`` must read 0 before the first synchronization, the pins' value of
       the ``bc0_i`` cycle in every read with SYNC high and the old strap in every read with
       it low, also while waiting after a resync, and 0 after reset. Traffic routed by the
       strap in force must stay clean, while the streams that the pins would select stay
       idle. The resync completes at launch + 5, so the lanes at skew 6 to 8 must miss that
       crossing (headers are ignored while waiting) and recover after the synchronization
   * - ``halo_playback``
     - capture of an orbit with every exchange lane at skew 8 (in-stream headers in
       ``T_N + 10``), the header of a corner lane found at word 8 of the spy memory, and a
       playback over live in-streams with CRC errors. The playback's frames must equal the
       capture's word for word. PLAY is then cleared at launch + 1, so the lanes at skew 0
       and 1 must miss that crossing and stay masked one crossing longer than the others
   * - ``vtx_time_fallback``
     - three jets of one cell each, so that each jet time is 16 times the cell's corrected
       time, on crossings that cycle through eight vertex cases: no vertex, a vertex without
       a time, one with a time, words only for the crossings before and after (in ``T_N``
       and ``T_N + 10``), a word without a time and then one with, a word with a time and
       then one with another, a word of another crossing with a time and then the crossing's
       own without, and a word with a time and then one without. The two words of a
       crossing differ in z bin and time. The run goes on with ``VTX_TIME_EN`` cleared, and
       then set again with other values of ``VTX_T_OFFSET`` and T0. On every crossing the
       vertex-taken bit, the z bin, the event-time bit and the three jet times must follow
       the first word for the crossing in its window, which the test finds among the words
       it sent
   * - ``vtx_time_window``
     - a different vertex time and z on every cycle, with ``vtx_valid_i`` high in exactly one
       cycle per crossing. That cycle moves from ``T_N − 1`` to ``T_N + 11`` over 13
       consecutive crossings, and the words in ``T_N − 1`` and ``T_N + 11`` lie in the
       neighbouring windows and must be ignored. The idle cycles carry the crossing's own
       number, and their time-valid bit is high while the taken word's is low in one group
       of crossings in three, and low while it is high in another. A time or valid bit taken
       one cycle off therefore changes the jet times or the event-time bit, which are
       checked on every crossing as in ``vtx_time_fallback``. Every offset must be checked
       on at least 10 crossings
   * - ``vtx_time_extremes``
     - the lone-cell jets of ``vtx_time_fallback`` with offset, walk and flight 0 on two
       cells, whose raw times alternate between 0 and 4,095, and the specification's
       middle example (offset 20, walk 5, flight 300, raw time 1,000) on the third. Vertex
       times of 2,047, −2,048, −25 and 0, one not valid and no vertex, on seven banks in
       turn: ``VTX_T_OFFSET`` 32,767 and −32,768, the example's 100, and T0 at 32,767 and
       −32,768 with ``VTX_TIME_EN`` clear and with it set. Every jet time must be 16 times
       the saturated time, and the test counts the crossings that showed E = 34,814 with
       t = −4,096 on raw 4,095, E = −34,816 with t = 4,095 on raw 0, E = 75 with t = 600, and
       each T0 extreme with the feature off. Each count must reach 3
   * - ``vtx_time_boundary``
     - ``VTX_TIME_EN`` changed at the same orbit boundary as a CRC error on lane 4 in the last
       and first crossings and a window change, four times, with vertices with a time on the
       crossings around each boundary. The last crossing of the old bank and the first of
       the new must each show its own bank, window and event-time bit, with the error flag,
       and every other crossing the event-time bit of its bank and vertex
   * - ``vtx_time_spy``
     - a capture of an orbit whose crossings have no vertex, a vertex without a time (with a
       non-zero ``vtx_t_i``), a vertex with a time, or only a word for the next crossing.
       Every ``SPY_VTX`` entry read back must equal the test's own entry for the vertex
       taken. The playback must reproduce the capture's output word for word while the live
       vertex port carries other words, and the first hold after it runs past a whole orbit,
       whose crossings take live vertices with every lane missing. Snapshots of the capture,
       playback and hold orbits must give ``SNAP_VTXTIME`` equal to the test's count of
       event times from the vertex, with ``SNAP_ERRXING`` 0, 0 and 32. A second playback
       runs from edited entries: a new time, the taken bit cleared under a valid time, the
       valid bit cleared under a time, and times of 2,047 and −2,048. Each played crossing
       must show the vertex-taken bit, z bin, event-time bit and jet times of its entry
   * - ``vtx_time_reset``
     - traffic with vertex time on, and a reset at a random phase of a crossing. ``bc0_i``
       then synchronizes the block at edge 3 with a vertex word for crossing 0 in the same
       cycle, which must be taken, while both parameters read 0 and no crossing may take
       its time from the vertex. A second reset under traffic is followed by vertex words
       for crossing 0 with a time on edges 1 to 6, before synchronization, which crossing 0
       must ignore, and vertex time is loaded before ``bc0_i``. Every crossing must show the
       vertex-taken and event-time bits of the vertex it was sent and its bank
   * - ``oot_veto_physics``
     - the same 1,280 crossings (20 orbits of 64) run with ``OOT_EN`` clear and then, after a
       commit, set. Every crossing takes leakage from the one before, the last of every orbit
       is empty, and half the crossings carry a genuine delayed jet. A late jet counts as made
       by leakage when a leakage jet lies within one tower of its seed and no collision jet
       within W, and as genuine when a delayed collision jet lies within one tower of its
       seed and every jet that the generator placed in the crossing before lies at a
       Chebyshev distance of at least W. The test prints the settings and both figures, and
       fails unless the veto removes at least 90 % of the jets made by leakage and at least
       95 % of the genuine ones keep their delayed flag. Both halves must report the same
       jets, and none may be vetoed with ``OOT_EN`` clear. The cells are those of the sparse
       mode, which leaves the tower energies, and so the jets and ``E_prev``, as drawn.

       We set the thresholds from the leakage model. Leakage brings back a fraction f of a
       jet's energy, so a jet made by it has about f times the ET that the crossing before
       left in its window, and ``E_prev`` / ET is about 1/f (2 at f = 0.5). A genuine jet away
       from the jets of the crossing before sees only pile-up left over by the subtraction.
       ``OOT_FRAC`` 256 vetoes from ``E_prev`` = ET on, a factor 1/f below the leakage. A
       leakage seed needs ``SEED_THR`` (24) in a tower that held at least 24 / f = 48 in the
       crossing before, so ``OOT_THR`` 40 passes every leakage jet and keeps small genuine
       jets whose window holds some pile-up of the crossing before
   * - ``oot_thr_boundary``
     - a delayed jet of one cell at 10,10 after a crossing that left ``OOT_THR`` or one less
       in its window, for ``OOT_THR`` of 300, 1 and 9,207 (nine full towers). The jet must
       report that ``E_prev``, and be vetoed at ``OOT_THR`` and kept as delayed one below
   * - ``oot_frac_boundary``
     - ``OOT_THR`` 0 and 256·``E_prev`` exactly ``OOT_FRAC``·ET (ET 512 with ``E_prev`` 200 at
       ``OOT_FRAC`` 100, and ET 768 with 3,069 at 1,023), alternating with one count of
       ``E_prev`` less, which must not veto. The specification's example (ET 300,
       ``E_prev`` 90, ``OOT_THR`` 50) must be vetoed at ``OOT_FRAC`` 76 and kept at 77
   * - ``oot_extremes``
     - four delayed jets at W = 9 whose windows held 0, 400, 399 and 81 full towers (82,863)
       in the crossing before, against ETs of 100, 100, 100 and 1,023, with ``OOT_THR`` and
       ``OOT_FRAC`` at 0 and at their largest values (131,071 and 1,023) in all four pairs.
       The largest values are written with every bit set and must read back as their fields.
       Both at 0 veto all four, 131,071 none, and ``OOT_FRAC`` 1,023 alone the jets with 400
       and 82,863
   * - ``oot_disabled``
     - ``OOT_EN`` clear with both thresholds at 0, which would veto every late jet. No jet may
       be vetoed, and the delayed jets must report their ``E_prev`` (300 and more, and 0 for a
       jet far away) with the "previous crossing used" bit set. A commit then sets
       ``OOT_EN``, which must veto every late jet, and another clears it again
   * - ``oot_full_window``
     - a 9 × 9 window of full towers (1,023) in crossing N−1 and a delayed jet at its centre
       in crossing N, W = 9. The jet must report ``E_prev`` 82,863 with bit 16 in J1 and bits
       15:0 in J2, and be vetoed at ``OOT_THR`` 70,000 and 82,863 and kept at 82,864. A round
       at 65,536 covers the bit 16 boundary of the threshold
   * - ``oot_mask_previous``
     - the specification's example: crossing N−1 leaves 200 at 10,11 (lane 14) and 100 at
       10,12 (lane 15), and the delayed jet of N at 11,11 must report ``E_prev`` 300, and be
       vetoed at ``OOT_THR`` 250. A CRC error every eight crossings, with ``RECOVER_COUNT``
       2, masks lane 15 for three crossings, so the first crossing that uses it again follows
       one that had it masked, and there ``E_prev`` must be 200 and the jet kept
   * - ``oot_mask_current``
     - a genuine delayed jet at 11,12 (lane 15) whose window reaches 300 that crossing N−1
       left at 10,11 (lane 14) and 40 at 10,13. Lane 14 fails its CRC in crossing N every
       eight crossings (``RECOVER_COUNT`` 1). With lane 14 good the jet must report 340 and
       be vetoed at ``OOT_THR`` 250. With lane 14 masked in N, or in N−1, it must report 40
       and keep its delayed flag
   * - ``oot_first_crossings``
     - every crossing full of energy (600 on every tower and a delayed jet of 1,023 at 10,10)
       with ``OOT_EN`` set and both thresholds at 0. Crossing 0 must report ``E_prev`` 0,
       no veto and the "previous crossing used" bit clear, and crossing 1 ``E_prev`` 5,823
       and the veto. Both are checked at the orbit wraps, after the first synchronization,
       after a reset under traffic (with the veto loaded again before ``bc0_i``) and after a
       resync in the middle of an orbit
   * - ``oot_boundary_change``
     - ``OOT_EN`` and the window changed at the same orbit boundary as a CRC error on lane 4
       in the last and first crossings, four times, under generator traffic with leakage and
       both thresholds at 0. A delayed jet of its own in the last two and first two crossings
       of every orbit must be vetoed on the last crossing of a bank with ``OOT_EN`` set and
       never on crossing 0. Both boundary crossings must show their own bank, window and
       error flag, and only the last the "previous crossing used" bit
   * - ``oot_playback``
     - capture of an orbit with leakage and the veto on, and its playback while the live
       lanes carry other crossings. Every output word of the played orbit must equal the
       capture's, and the capture must hold vetoed jets and jets with ``E_prev``. The veto
       checks of played crossings use the towers of the captured ones
   * - ``oot_snapshot``
     - ``SNAP_VETOED`` and ``SNAP_DELAYED`` of a snapshot against the vetoed and delayed jets of
       its orbit's frames, the snapshot held over two orbit boundaries with both unchanged and
       ``SNAP_SKIPPED`` counting, a read with PSLVERR after the release, a second snapshot of a
       later orbit, and one of an orbit on a bank with ``OOT_EN`` clear, which must give 0
   * - ``oot_reset_traffic``
     - a reset at a random phase under traffic with leakage and the veto on. The three
       registers must read 0 after it, and the veto is loaded again before ``bc0_i``. A second
       reset is followed by ``bc0_i`` at edge 3 with the reset values, so no jet may be vetoed
       while ``E_prev`` is still reported. The first frame after each reset must be crossing 0
       without the previous crossing, and vetoes must occur in the first two phases
   * - ``oot_apb_after_reset``
     - reads and writes of ``OOT_EN``, ``OOT_THR`` and ``OOT_FRAC``, some with every bit set, and
       a read and a write of ``SNAP_VETOED`` (PSLVERR while no snapshot is held), each burst
       with its setup phase at edge 3 after reset, followed back to back by reads of reset
       values and of the data written. Reset also falls between the setup and access edges of
       a write to each register, and during a held write to ``OOT_THR``, which must not land
   * - ``tau_physics``
     - 1,100 crossings of generator traffic with a pile-up of 120, one τ-like object and one broad
       jet per crossing of ET 100 to 300 and no other jets, at W = 9 and C = 3. The settings were
       taken from the generator's shapes before the first run. ``NARROW_FRAC`` is 150, between the
       ``256·E_core/ET`` of 153 or more of 95 % of the τ-like objects and the 125 or less of 95 % of
       the broad jets. The isolation limit of a bin is 80 plus a sixth of its upper ET edge, above
       the ``E_iso`` of 97 or less of 95 % of the τ-like objects, and ``TAU_ET_MIN`` is 40.
       ``SEED_THR`` is 8, because a broad jet's central tower holds only about 7 % of its ET.
       Delayed objects are 500 to 800 time LSB late and ``THR_DELAYED`` is 800 (50 LSB), well below
       the jet time of 130 LSB or more that 95 % of them reach with the window's prompt pile-up.
       Over the objects whose seed lies at least W from every other generated object and that a
       reported jet is seeded within one tower of, at least 90 % of the τ-like objects must be τ, at
       most 10 % of the broad jets, and at least 90 % of the delayed τ-like objects narrow and
       delayed. The test prints its settings and the three figures. A long form with 20,000
       crossings, ``tau_physics_long``, runs outside CI
   * - ``tau_rules``
     - nine placed jets five towers apart (W = 5) in five banks: ``256·E_core`` equal to
       ``NARROW_FRAC·ET`` and one below, ``E_iso`` at its limit and one above, ``E_core`` at
       ``TAU_ET_MIN`` and one below, ``NARROW_FRAC`` of 0 and of 256, ``E_iso`` of 62, 63, 64
       and far above (field saturated), a row plateau and a square plateau with a core of one
       tower, and ``TAU_CORE`` 3, which must act as 2, so that the core is the window. Every
       fourth crossing is empty
   * - ``tau_single_tower``
     - a single tower of ET 1 with ``SEED_THR`` 0 and ``NARROW_FRAC`` 256: one jet of ET 1,
       narrow and τ with ``E_iso`` 0, and every other rank, like every rank of the empty
       crossings between, zero in all three words
   * - ``tau_reset_value``
     - generator traffic with τ-like objects on a block whose three shape registers were never
       written and whose ``TAU_ISO`` table was never loaded. Every jet must be narrow and none
       τ
   * - ``tau_core_window``
     - every ``TAU_CORE`` against every window size, on four jets seeded on the four edges of
       the core region, so that their cores reach into the halo. A lane of halo towers inside
       the upper jet's core is masked in crossings 2 to 18 of every orbit
   * - ``tau_veto``
     - a narrow delayed jet, vetoed and kept in turn, must be counted as narrow and, only when
       kept, as narrow and delayed
   * - ``tau_boundary_change``
     - ``TAU_CORE`` and the window changed at the same orbit boundary as a CRC error on lane 4
       in the last and first crossings, four times. A jet whose core reaches lane 4 must lose
       that lane's towers from ``E_core`` and its ET, with the C and W of its own bank
   * - ``tau_retune``
     - six commits under traffic, each with new ``TAU_CORE``, ``NARROW_FRAC`` and
       ``TAU_ET_MIN`` and a whole new ``TAU_ISO`` table, written and read back entry by entry
       while crossings run. ``NARROW_FRAC`` above 256 ends with PSLVERR, and ``TAU_ISO`` and
       ``TAU_CORE`` writes after each swap are held until the old bank drains
   * - ``tau_playback``
     - the capture of an orbit with τ-like objects and its playback, which must give every
       output word of the captured orbit
   * - ``tau_snapshot``
     - ``SNAP_NARROW``, ``SNAP_TAU`` and ``SNAP_NARROWDLY`` against the orbit's frames, held
       over two boundaries, released and taken again, and ``SNAP_TAU`` 0 for an orbit whose
       bank has ``TAU_ET_MIN`` back at 32,767
   * - ``tau_reset_traffic``
     - a reset at a random phase under traffic with τ objects, followed by a ``TAU_ISO`` write
       and reads of the shape registers from edge 3. After the bank is loaded again a second
       reset is followed by accesses from edge 3 and traffic on the reset values, when every
       jet must be narrow and none τ
   * - ``servo_after_reset``
     - the servo registers read with the setup phase at edge 3 after reset: ``SERVO_CTRL``,
       ``SERVO_STATUS``, ``SERVO_STEPS``, ``SERVO_MOVES`` and ``SERVO_SKIPS`` at 0, the six
       banked parameters at their reset values and ``VERSION`` 0x00010005. Writes at edge 3
       check each field and the value rules on the field: ``SERVO_ORBITS`` of 0 and 17 and
       a word whose field is 0, ``SERVO_WIN`` and ``SERVO_STEP`` of 0 and words whose field is
       0, and writes to the four read-only registers must end with PSLVERR. EN written before
       the first ``bc0_i`` must hand the table to the servo at the synchronizing crossing 0,
       with offset bank 0 and a clearing orbit, and a reset in the next orbit must clear every
       servo register again
   * - ``servo_boundaries``
     - two steps at ORBIT_LEN 32 and K = 1 on directed cells, each case on a lane of its own.
       The first step runs at ``SERVO_WIN`` 100, ``SERVO_EMIN`` 480, ``SERVO_STEP`` 3,
       ``SERVO_DEAD`` 64 and ``SERVO_MIN`` 20. It covers 256·D exactly ``SERVO_DEAD``·N in
       both directions (L 15 and H 25, which must not move) and one count past it, N of 19
       and 20, cells at t = −101, −100, −1, 0, 99 and 100, energies of 479 and 480, saturated
       cells, five cells of one channel in one crossing, channels 0 and 4,607, and a lane
       masked in five crossings of every orbit by a CRC error with ``RECOVER_COUNT`` 4, whose
       cells there must not count. The acquisition meets a commit that changes one offset,
       which must be in use from that crossing 0 on. A commit at the first servo swap brings
       ``SERVO_STEP`` 255, ``SERVO_WIN`` 4,095, T0 −32,768 and ``VTX_T_OFFSET`` 32,767, so
       that the second step moves offsets of 32,700, 32,513, 32,512 and 32,767 and their
       mirrors, clamped where the sum leaves the range (32,512 + 255 lands on 32,767 and is
       not counted as clamped), and cells whose time saturates at −4,096 and 4,095 must not
       count. After each swap the offsets read back while the servo owns the table, and
       ``SERVO_STEPS``, ``SERVO_MOVES`` and ``SERVO_SKIPS``, must equal the test's own
       account, and ERR.6 must be set. Offset reads whose first access cycle is the cycle
       before m = 5 or the launch of m = 520 must be served from the active offset bank, and
       those at m = 5, within the pass and in the cycle before m = 520 must end with PSLVERR,
       as must an offset write while owned. A WALK write while owned is served. The test
       prints the counts of every case
   * - ``servo_retune``
     - every servo parameter changed twice by commits that fall inside a step, between the
       two accumulation orbits of a K = 2 step and in the pass orbit of the next step. Seven
       probe channels decide differently under the two settings (``SERVO_WIN`` 100 and 200,
       ``SERVO_EMIN`` 200 and 600, ``SERVO_DEAD`` 0 and 128, ``SERVO_MIN`` 10 and 30, K 2 and
       1, ``SERVO_STEP`` 3 and 7), and each step must decide on the values it latched at its
       first boundary, as the offsets read back and the step counts show. Each parameter is
       read back from the shadow bank, and the third step must count three accumulation
       orbits in ``SERVO_STATUS.ORBIT``
   * - ``servo_k16``
     - K = 16 at ORBIT_LEN 56, the shortest orbit at which one channel can collect 4,095
       cells in a step. Channel X receives late cells until its H count reaches 4,095 in the
       last accumulation orbit and cells of both kinds after that, and Y the same with its L
       count. ``SERVO_MIN`` is one above their frozen N (4,321), so any cell counted after the
       freeze would move them. A channel exactly at ``SERVO_MIN`` must move and one below it
       must not, and two others move up and down. ``SERVO_STATUS.ORBIT`` must count 0 to 15
       through the accumulation orbits
   * - ``servo_enable_disable``
     - acquisition and release under generator traffic with offset errors, at ORBIT_LEN 32
       and K = 1. An uncommitted offset in the shadow bank must not be read while owned and
       must be rewritten by the first pass. The release comes in an accumulation orbit, EN
       is written with 1 again during the copy pass, and the give-back changes the offset
       bank, so an offset write set up in its launch cycle must be held until the old bank's
       last frame has been sent. The table must be taken again one orbit later, released in
       its clearing orbit and given back at the same boundary as a commit, where an offset
       write whose first access cycle is the give-back ends with PSLVERR and the offset bank
       must equal the new configuration bank. The offsets of the first step must then read
       back from both banks, across another commit. EN written with 1 and then 0 within one
       orbit must take nothing. Last, the table is taken again and released at the launch of
       a crossing between the pass orbit's crossing 0 and its m = 5, drawn from the seed. The
       pass has not started then, so the phase must be waiting with no pass from m = 5 and
       offset reads served, no swap or step may follow, and the copy pass must run in the next
       orbit. At the give-back the offset bank must equal the configuration bank with
       ``SERVO_STEPS`` unchanged, the active bank must keep its offsets, and the other bank
       must hold the same offsets, including one entry written there uncommitted before the
       acquisition
   * - ``servo_resync``
     - resync with EN set in an accumulation orbit and in a pass (phase abandoned, then a
       clearing orbit at the synchronization with the offset bank kept), and in the copy pass
       of a release, which must then run unsynchronized from the cycle in which the last
       frame has been sent and give the table back 5,631 cycles later. Three ``bc0_i`` pulses
       in that time must be ignored without ``ERR.BC0``. As no step completed, both banks must
       hold the loaded offsets, although the abandoned pass wrote part of one of them.
       Offsets loaded after the give-back must reach both banks before ``bc0_i``. A release
       written while unsynchronized, after the last frame, must start its copy pass in the
       next cycle, with the same checks
   * - ``servo_reset_pass``
     - a reset in the middle of a pass. The servo registers, ``STATUS`` and ``ERR`` must read
       their reset values at edge 3, with offset bank 0. The offsets are loaded again, and
       the next acquisition's clearing orbit must clear the counts that the reset kept: the
       channels, spread over the lanes, had 20 early cells per orbit before the reset and 12
       late ones after it, so each must move up by ``SERVO_STEP``
   * - ``servo_playback``
     - a capture armed in the orbit before a servo swap starts at it. The swap must happen
       and the servo must be frozen, which a read of ``SERVO_STATUS`` after one that saw
       ``STATUS.7`` high must show. At the next step's swap boundary
       the servo must wait with the offset bank unchanged, and the playback that follows must
       give every output word of the captured orbit. The freeze ends when ``STATUS.8`` falls,
       10 cycles after the next boundary, so the waiting swap must happen one orbit later
   * - ``servo_monitor``, ``servo_snapshot``
     - ``monitor``, and ``snapshot_boundary`` with one request one cycle before a crossing-0
       launch, with the servo enabled at bring-up at its default settings and offset errors
       in the traffic, so that its counts and passes share the histogram slices with the
       snapshots and their full reads. Each must complete at least one servo step
   * - ``servo_convergence``
     - prompt traffic at a pile-up of 120 with offset errors within ±40 LSB, ORBIT_LEN 32,
       K = 4, ``SERVO_STEP`` 4, ``SERVO_DEAD`` 16 and ``SERVO_MIN`` 8, for three steps. After
       each step the test takes the active offsets from the model, whose outputs and offset
       reads are compared with the block, and prints how many channels moved, the share of
       those at least ``SERVO_STEP`` from their true offset that moved towards it, and the RMS
       error over the 576 channels. It fails unless 75 % of those moves go towards the true
       offset and the RMS error falls. It also prints the two figures of the long run
   * - ``servo_convergence_long`` (``make servo-convergence``)
     - the same traffic with cells on all eight depth cells, so that all 4,608 channels are
       measured, at ORBIT_LEN 1,040 (one orbit from a pass to its swap), K = 16,
       ``SERVO_DEAD`` 8 and ``SERVO_MIN`` 100 for 14 steps, outside CI. A channel then counts
       about 0.028 cells per crossing, so a step gives it about 460 counts, as depth 0 alone
       had in four orbits of 520. After each step the test prints the share of channels that
       reached ``SERVO_MIN`` and the counts of the 1 %, 10 % and 50 % quantiles. It fails
       unless at least 99 % of the channels that reached ``SERVO_MIN`` in each of the last two
       steps lie within 2·``SERVO_STEP`` of their true offset and the RMS error over all 4,608
       channels falls by a factor of 5 or more. From errors uniform within ±40 LSB the RMS
       starts near 23 LSB. The run takes about 2.8 million cycles, about two hours of the
       simulator
   * - ``accept`` (``make accept``)
     - 20,000 back-to-back crossings with five cell records on all 36 lanes and a pile-up
       drawn for each crossing from 0 to 200 interactions, 200 included. The run prints its
       settings and figures, and fails unless every output word equals the model's, every
       crossing gives its frame, one latency of at most 264 cycles holds on every crossing
       and every jet time lies within one output LSB of the double-precision model. Vertex
       time is on, with the generator's default fractions, and the event-time bit must be
       set on exactly the crossings that were sent a vertex with a valid time. Every
       crossing takes leakage from the one before, the veto is on with the physics settings,
       and jets must be vetoed. One τ-like object and one broad jet of ET 100 to 300 come in
       every crossing, with the shape settings of ``tau_physics`` at W = 5, and narrow and τ
       jets must be reported. The servo runs at K = 1, ``SERVO_STEP`` 2, ``SERVO_DEAD`` 16
       and ``SERVO_MIN`` 8 against offset errors within ±40 LSB, and must complete steps.
       The tables are initialized with ``MEM_INIT`` before the load, ``UPSET_EN`` is set after
       it, and from then on one single-bit upset lands every four launches, in the seven table
       kinds in turn, at a random copy and word. A word is hit again only after the
       scrubber's bound has passed since its last upset, and offset words only in the active
       offset bank while the servo accumulates, so that the walk reaches them before a pass
       writes that bank. The run then waits for the last bound, prints the upsets per table
       kind, and fails unless ``UPSET_CORR`` equals their number, ``UPSET_UNCORR`` and
       ``UPSET_LOC`` read 0 and ``ERR.7`` is clear. ``accept_300`` is the same run over 300
       crossings, each upset placed within 200 words ahead of its walk, to show that the run
       works

Upset tests
-----------

The upset tests inject upsets the way a particle would, into the stored state, and never
through a port or a register of the block. The harness is built with a configuration file,
``dv/top/upset.vlt``, that makes two variables public: ``mem`` of the three RAM macro models
and ``copy_q`` of ``tsk_tmr_reg``. A Verilator harness reaches them through its scope table at
no measurable cost. The simulator's harness reaches them only over VPI, which makes every test
of that harness about 2.7 times slower, so there the upset tests run on a second harness built
with VPI and every other test keeps the first. The harness finds every macro instance and
every three-copy register by that variable, maps a word (table, copy and address, as in the
location table of the specification) to its macro row by the RAM wrappers' tiling, and throws
when a copy of a table or count RAM has no macro in one of its depth tiles.

A test flips bits of a stored word between two edges, in the block and in the transaction
model alike, and reads words back through the same path to see what the scrubber or a write
left there. The model keeps the stored code word of every word of every table copy, decodes it
on every read that the specification says uses the word, and gives an uncorrectable word's
result to its reader. A word that was never written since power-up is unknown to it, and a
crossing that uses one is an error of the model. The double-precision checks take the cells
and jets as the model leaves them, so every output word of every crossing is still compared.

The specification fixes when a read is reported only within bounds: a crossing's reads fall
within ``OUT_LATENCY`` of its launch, an APB read within its access, and scrub step j of a walk
within cycles 11 (j − 1) + 1 to 11 j + 16 of its start, each LUT access to the table delaying
the later steps by up to one step. The model therefore gives every report a window of cycles,
compares a read of a count with the range those windows allow and a read of ``UPSET_LOC`` with
the words that may have come first, and leaves ``ERR.7`` open while a window is. The tests read
the counts only where the range is one value and check that it is. For the same reason a word
that a crossing may read is upset only after the lanes have been quiet for ``OUT_LATENCY`` +
22 cycles, so that no crossing in flight reads it.

Every upset test brings the block up with ``MEM_INIT``, ``ORBIT_LEN`` 32 and ``RECOVER_COUNT``
1, and loads only the registers and the weights of the sparse mode's energies, so that the
tables hold zero code words elsewhere. The tests pick the words to upset from the words that
the traffic of their first 48 crossings read. Each of them took 6 to 12 s of CPU time on the
Verilator harness and 14 to 35 s on the simulator's VPI harness.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - cases
   * - ``upset_single``
     - one bad bit in the three or four most used words of every table, in copies of
       different slices or jet lanes, alternately in both banks for ``OFFSET`` and the jet
       tables and in bank 0 for the others, τ isolation words chosen by the test. The traffic reads the words corrected for 40 crossings, then ``UPSET_EN``
       is set and the banks are swapped, so that 32 crossings read the bank-1 words too,
       and the lanes go quiet while the walk goes on. Every frame must equal the model's and
       none may carry the upset bit. Each word must
       hold its clean code word again by 11 (a + R + 1) + 27 cycles after the ``UPSET_EN``
       write, with R the injected words that the walk meets before it, and ``UPSET_CORR``
       must count one write-back for each word, with nothing uncorrectable
   * - ``upset_double``
     - two bad bits in the most used word of every cell table (in different slices, so that
       a bad ``WALK`` word does not hide the ``WEIGHT`` word), in every threshold and τ
       isolation entry that the jets read in one lane, and in the early thresholds of the
       shadow bank, with ``UPSET_EN`` and ``IRQ_EN.7`` set. The frames must carry the defined
       results and the upset bit on exactly the crossings that used a bad word, and none on
       the crossings before, ``ERR.7`` and ``irq_o`` must rise, ``UPSET_LOC`` must name one of
       the words and ``UPSET_UNCORR`` must count every datapath read of one. The shadow words
       are then repaired by a write of their entries, and the active ones by a write into the
       shadow bank, a swap, the fall of ``STATUS.HOLD`` and a second write. No crossing from
       that swap on, on either bank, may carry the upset bit, and after a clear of
       ``UPSET_LOC`` and ``ERR.7`` nothing may be found again
   * - ``upset_tau_masked``
     - two bad bits in every τ isolation entry of both banks that the jets would read. At
       the reset ``TAU_ET_MIN`` no jet reads one, so no frame may be marked and nothing
       counted, while the scrubber's walk must locate one and set ``ERR.7``. A bank with
       ``TAU_ET_MIN`` of 60 then marks exactly the crossings whose jets pass the core
       compare, and ``UPSET_UNCORR`` must count their reads
   * - ``upset_write_race``
     - one bad bit in shadow-bank ``OFFSET`` word 296 of copies 0 and 1, and in word 290 of
       copy 2. The test watches word 290 being rewritten to learn the walk's step cycles and
       writes lane 0's entry just after the scrubber has read word 296. The written value
       must stand, copy 1's word must be rewritten, and ``UPSET_CORR`` must count 2
   * - ``upset_apb_read``
     - APB reads of shadow-bank words: a corrected ``OFFSET`` word must return its field, an
       uncorrectable one 0 with PSLVERR, setting ``ERR.4``, ``ERR.7`` and ``irq_o``, and
       ``UPSET_LOC`` must name it. An uncorrectable threshold entry, bad in both jet lanes,
       must read the same way. The counts must be one corrected and two uncorrectable, and
       stay so after both entries have been written again and read clean
   * - ``upset_mem_init``
     - after power-up most table and count words must hold random values. ``MEM_INIT``
       must read 1 in ``CTRL`` and ``STATUS.INIT`` while it runs, a second ``MEM_INIT``, a
       LUT write, a LUT read and a monitor register read must end with PSLVERR, and two
       ``bc0_i`` pulses, the last in its last cycle, must be ignored with no BC0 error. Then
       every word of every copy of every table and count RAM, in all banks, must be the zero
       code word and sampled entries of every table must read 0. After a load the block
       must synchronize at the next ``bc0_i`` and refuse ``MEM_INIT`` with PSLVERR, keeping
       its tables
   * - ``upset_disabled``
     - ``UPSET_EN`` clear, two bad bits in the most used word of every cell table, in every
       threshold and τ isolation entry that the jets read in one lane, and one bad bit in a
       further word of every table. The defined results must apply, an APB read of a bad
       word must still end with PSLVERR, but no frame may carry the upset bit, the counts
       and ``UPSET_LOC`` must read 0, ``ERR.7`` and ``irq_o`` must stay low with
       ``IRQ_EN.7`` set, and no word may be rewritten
   * - ``upset_swap``
     - two bad bits in the most used ``OFFSET`` and ``WEIGHT`` words of the shadow bank, then
       a swap. No crossing before the swap may carry the upset bit, the last crossing of the
       old bank included, and the crossings from its crossing 0 on that read a bad word
       must carry it

Upsets in registers and count RAMs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests also use the backdoor, and tell the model of every table and count word they
change. Each brings the block up with ``MEM_INIT``, ORBIT_LEN 32 and the sparse LUT
entries, and sets ``UPSET_EN`` before its first upset. Every output word is compared with the
model throughout. A table word that the datapath could read goes bad only in the shadow bank,
which a commit then makes active, and a count word only while no increment of it can be in
flight, so that the model and the block see the upset from the same read on. Times are those
of one run of the harness on this machine.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - cases
   * - ``upset_registers``
     - every ``tsk_tmr_reg`` below the top is found by its definition name and printed with
       its width, and the classes of the specification's list are chosen by instance path:
       both banks of the banked parameters, the software registers, the crossing timer with
       the banks, commit and hold, the exchange strap in force, the output unit, the servo,
       the scrub addresses, the APB slave's held access and the LUT bus request. A class with
       no register fails. Under traffic with the servo on, one copy of one register of every
       class is flipped in 70 % of the cycles until every bit of every register has been hit
       twice, never the same register in two cycles in a row. The held access is hit every
       third cycle of a banked write held by a swap, and the LUT request in every wait state
       of twelve ``THR_DELAYED`` reads. ``UPSET_VOTE`` must equal the number of cycles with an
       upset, and ``UPSET_CORR`` and ``UPSET_UNCORR`` must read 0
   * - ``upset_servo``
     - at K = 1 and ``SERVO_STEP`` 4, two cycles into the pass orbit, two bad bits go into the
       active offset of a depth-3 channel, which no cell uses, and into the count word of a
       channel whose counts would move it. One lane carries no cell in the last eight
       crossings of every orbit, and that channel is on it. After the swap ``UPSET_UNCORR``
       must read 2 and ``UPSET_LOC`` one of the two words, the other bank's word of the first
       channel must be unchanged, the second channel must not move, and ``SERVO_MOVES`` and
       ``SERVO_SKIPS`` must equal the model's. After a release, the same two kinds of word go
       bad ahead of the copy pass. ``UPSET_UNCORR`` must read 2 again, ``UPSET_LOC`` one of the
       two words or the first pass's bad offset, which the walk may find before the copy pass
       rewrites it, both step counts must
       be unchanged at the give-back, the bad channel's other word must be unchanged, the
       count channel's must equal its active offset, and the bad word of the first pass must
       have been rewritten
   * - ``upset_counts``
     - for 25 crossings a slice's first lane carries no cell and its second lane cells only
       in the lower two of the slice's four rings. The live histogram RAM is then the only one
       with counts, none above the model's, and the words of the upper rings are clear. One
       bit flips in one such word and two in another, and the next crossing sends two cells to
       each word, one cycle apart, so that the second read of each is replaced by forwarding.
       ``UPSET_CORR`` and ``UPSET_UNCORR`` must read 1 each, ``UPSET_LOC`` the uncorrectable
       word, and both words must hold the model's counts, the bad one restarted from zero.
       In the held snapshot of that orbit, a corrected word read twice over ``HIST`` must add
       2 to ``UPSET_CORR`` and leave the word as it was, and an uncorrectable one must end
       with PSLVERR, data 0, ``ERR.4``, one uncorrectable count and its location. Last, a
       weight entry goes bad in every copy of the shadow bank and a commit makes it active,
       and ``SNAP_UPSET`` of the next orbit must equal the frames seen with the upset bit
   * - ``upset_reset``
     - single upsets in the first 40 words of one ``OFFSET`` copy and two bad bits in every
       copy of one weight entry of the shadow bank, then ``UPSET_EN`` and a reset 148 cycles
       later under traffic, while the walk holds or is about to hold a write-back. From edge 3
       a burst must read 0 from ``UPSET_CTRL``, the four counts and ``ERR``. Each upset word
       must hold either its upset or its clean code word, with at least one of each, and the
       bad weight words must be kept. After synchronization and ``UPSET_EN`` the walk starts
       again at 0, ``UPSET_CORR`` must count exactly the words still upset, and a read of the
       bad entry must end with PSLVERR and data 0, counted and located
   * - ``upset_chip``
     - four blocks at ORBIT_LEN 32 with τ-like objects and broad jets. Every block takes two
       single-bit upsets of every table kind in words of bank 0 that the traffic reads, within
       the first 100 words of each walk, and then ``UPSET_EN``. In 160 crossings every block
       takes one-copy upsets in random three-copy registers in 3 % of the cycles, and one
       block a weight word with two bad bits in its shadow bank, made active by a commit.
       Every output word of every block is compared, and the upset bit must be set in exactly
       the frames of that block whose crossing used the word. Every block must count each
       single upset once in ``UPSET_CORR`` and every cycle with an upset in ``UPSET_VOTE``,
       and hold the clean words again. Only the block with the bad word may count, locate and
       flag an uncorrectable word

.. list-table:: Time of one run, with other jobs on the machine
   :header-rows: 1
   :widths: 30 14 28 28

   * - test
     - seed
     - Verilator
     - the simulator
   * - ``upset_registers``
     - 111
     - 22 s
     - 124 s
   * - ``upset_servo``
     - 112
     - 28 to 65 s
     - 192 s
   * - ``upset_counts``
     - 113
     - 18 to 23 s
     - 121 s
   * - ``upset_reset``
     - 114
     - 18 to 23 s
     - 99 s
   * - ``upset_chip``
     - 115
     - 81 to 89 s
     - 512 s

About 25,000 cycles of each single-block test are its bring-up: ``MEM_INIT`` takes 8,192 and
the sparse load about 15,800. ``upset_chip`` brings up four blocks.

Chip-level tests
----------------

A chip carries four blocks in a 2 × 2 arrangement, and the chip tests run them together in
the top harness. Each block has its own RTL instance, model, drivers and checkers, as in the
top-level tests, and the four are clocked in lockstep and share ``bc0_i``. Before every
rising edge we read the out-streams of each block and drive them onto the in-streams of its
neighbours, each direction onto the opposite one, stream for stream. In-streams that face
the edge of the chip carry random words, which the strap must keep out.

.. list-table::
   :header-rows: 1
   :widths: 10 20 20 50

   * - block
     - chip rows
     - chip columns
     - ``halo_src_i``
   * - A
     - 0 to 23
     - 0 to 23
     - 0x8A (φ+, η+, η+φ+)
   * - B
     - 0 to 23
     - 16 to 39
     - 0x49 (φ−, η+, η+φ−)
   * - C
     - 16 to 39
     - 0 to 23
     - 0x26 (φ+, η−, η−φ+)
   * - D
     - 16 to 39
     - 16 to 39
     - 0x15 (φ−, η−, η−φ−)

One generator covers the 40 × 40 towers of the chip, so a jet near an inner boundary is seen
by every block whose region it reaches. It brings back leakage of the chip crossing before
into every crossing, as the block's generator does, and every block runs with the veto on
at the physics settings, in every chip test. Pile-up and jet rates are given per region, as in the
top-level tests, and scaled to the chip's area. Each of the 100 blocks of 4 × 4 towers enters
the chip on exactly one link. The harness finds that link from the source-select rule, and
fails when a block has no link or two, or when an exchange lane does not lead to the link of
its own block. It also compares the rule with the model's routing for all 256 straps. Cells
are timed through the calibration of the block that owns the link. The OFFSET and PATH
tables of the four blocks are filled from one chip calibration, by chip channel and chip row,
so a shared cell corrects to the same time in every block. A link that a block has replaced
by an in-stream carries frames it must ignore, drawn from a wrong CRC, a wrong crossing,
random words, no frame, a long or short frame and a header outside the window.

A full LUT load takes about 94,000 cycles per block, which is too slow for four blocks in the
simulator. The tests below other than ``chip_accept`` therefore put every cell on depth 0,
with its energy on a grid of 64, and load only the 2,240 LUT entries that such cells use.
``chip_accept`` loads every entry and draws cells freely.

The simulator clocks one block alone about four times faster per block than four in
lockstep, so each block takes its configuration on its own. Until the last block has drained
its APB writes, the blocks are clocked one after the other, with their in-streams quiet, and
the ones that finished first are then clocked idle until all four reach the same cycle. No
block is synchronized in that time, so no frame crosses between them, and every check of a
single block still runs. From there on the four are clocked in lockstep as above, before the
first ``bc0_i``. A chip test's bring-up then costs about as much as four single-block ones.

Besides the invariants of the top-level tests, which hold on each block, every chip test
checks that the tower energies each model worked on equal the chip's event on every
unmasked lane. A stream joined to the wrong lane fails this check even though the block and
its model agree.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - cases
   * - ``chip_traffic``
     - 300 crossings with jets centred in chip rows or columns 16 to 23, so that window
       sums and pile-up use exchanged towers, with vertex time on. Every block must show its
       strap in ``STATUS.HALO_SRC``, mask no lane, and report a jet whose window holds
       exchanged towers in at least one crossing in ten. The test prints how many jets did.
       Every block gets the same vertex and time, and must set the event-time bit on exactly
       the crossings that were sent a vertex with a valid time. Every block must veto jets,
       some of them with exchanged towers in the window
   * - ``chip_reset_one``
     - one block, drawn from the seed, is reset for 60 to 100 cycles from a random phase of
       crossing 10, with ``rst_ni`` falling between edges, at ORBIT_LEN 64 and RECOVER_COUNT
       12. Its links keep running. Each neighbour must mask every lane it takes from that
       block, and no other, from the fall until RECOVER_COUNT crossings after the first
       crossing whose words were all lost, and use them again from RECOVER_COUNT crossings
       after the first crossing forwarded whole. The block must read ``STATUS.HALO_SRC`` = 0
       before its next ``bc0_i``, launch crossing 0 at that ``bc0_i`` with its strap in
       force, and mask no lane afterwards
   * - ``chip_shared_link_crc``
     - a CRC error on lane 4 of A, which B takes as its lane 0. Both blocks must set the
       error flag on all four output lanes of that crossing, with the lane masked and the
       CRC kind, and keep the lane masked for the next 16 crossings. Every other crossing,
       and every crossing of C and D, must show no flag, mask or error kind
   * - ``chip_accept`` (``make accept``)
     - 20,000 back-to-back crossings with five cell records on all 100 links and a pile-up
       drawn for each crossing from 0 to 200 interactions per region. The run prints its
       settings and the figures of each block, and fails unless every output word of the
       four blocks equals its model's, every crossing gives its frame, one latency of at
       most 264 cycles holds on every crossing, no lane is masked and every jet time lies
       within one output LSB of the double-precision model. Vertex time is on, and every
       block must veto jets. The servo runs in every block as in ``accept``, each block with
       offset errors of its own, and every block must complete steps. τ-like objects and broad
       jets come in the traffic as in ``accept``, and every block must report narrow and τ
       jets. Every block takes ``MEM_INIT``, ``UPSET_EN`` and single upsets as in ``accept``,
       with the same checks of its counts. ``chip_accept_300`` is its 300-crossing form
   * - ``chip_tau``
     - 200 crossings with one τ-like object and one broad jet of ET 100 to 300 per region
       and crossing, seeded anywhere in the chip's core towers, at W = 9 with the shape
       settings of ``tau_physics``. Every block's frames are compared with its model, and
       every block must report τ jets, some of them with exchanged towers in the window,
       narrow jets that are not τ and jets that are not narrow, and narrow delayed jets
       exactly as many as word 10 counts
   * - ``chip_servo``
     - the servo in all four blocks for one step at ORBIT_LEN 32, K = 2, ``SERVO_STEP`` 4,
       ``SERVO_DEAD`` 32 and ``SERVO_MIN`` 6, each block with offset errors of its own
       against the one chip calibration, so that a block and its neighbour start from
       different offsets for a shared link. Every block must complete its step with the
       offset bank flipped, and at least 70 % of its moves that can be judged must go towards
       the calibration, some of them on lanes taken from a neighbour

Every block writes the same coverage file when the harness ends, so ``make coverage``
counts the chip tests through block A only.

Long forms
----------

Some tests run in CI in a shorter form, so that ``.ci/run`` keeps within its budget. Each
keeps every check of its long form, and the long form runs outside CI under the same seed
with the suffix ``_long``. ``make long`` runs all of them, ``NPROC`` at a time, and ends with
the same summary as ``make test``. A release runs it beside ``make accept``. Each long form is
the test as CI ran it in release 1.4, so its figures are those of that release.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - test
     - in CI
     - the long form adds
   * - ``traffic``
     - 2,000 crossings on the sparse tables
     - every LUT entry loaded, and cells over every depth and energy
   * - ``vtx_time_physics``
     - 1,500 crossings in each half on the sparse tables
     - every LUT entry loaded, and cells over every depth and energy
   * - ``oot_veto_physics``
     - 20 orbits of 64 in each half on the sparse tables
     - every LUT entry loaded, and cells over every depth and energy
   * - ``snapshot_boundary``
     - requests at −1, +2, +60 and +126 cycles from the launch
     - requests at −6, +1, +20, +118 and +124 as well
   * - ``snapshot_boundary_late``
     - requests at +128, +131, +134 and +240
     - requests at +129, +130, +132, +140 and +250 as well
   * - ``chip_traffic``
     - 300 crossings, so at least 30 jets with exchanged towers in the window on each block
     - 1,000 crossings, and at least 100 such jets on each block
   * - ``servo_convergence``
     - three steps at ``ORBIT_LEN`` 32
     - ``servo_convergence_long``, 14 steps at ``ORBIT_LEN`` 520 (also ``make
       servo-convergence``)

Cover points
------------

The events below are the ones the tests are meant to reach. Each is an SVA ``cover property``
in ``dv/coverage/tsk_cover_points.sv``, bound into the RTL module named with it, and is
compiled into the coverage builds only. ``make coverage`` counts every point over all unit and
top-level tests and fails when one of them is never hit. A point is counted in every instance
of its module, and a point named with several modules is bound into each of them and counted
over all.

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
   * - ``c_prev_lane_masked_now``
     - ``tsk_jetfind``
     - a crossing other than 0 that follows the one before, with a lane masked that was
       unmasked and had a tower with energy in the crossing before (its towers must leave the
       previous map)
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
   * - ``c_jet_vetoed``
     - ``tsk_classify``
     - a vetoed jet
   * - ``c_oot_kept_by_thr``, ``c_oot_kept_by_frac``
     - ``tsk_classify``
     - a delayed jet on a crossing with ``OOT_EN`` set and the previous map used, kept because
       ``E_prev`` is below ``OOT_THR``, and kept by the fraction cut alone
   * - ``c_e_prev_over_16_bits``
     - ``tsk_classify``
     - a jet with ``E_prev`` above 65,535
   * - ``c_oot_prev_unused``
     - ``tsk_classify``
     - a crossing with ``OOT_EN`` set whose previous map does not count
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
   * - ``c_hist_forward_1`` to ``c_hist_forward_3``
     - ``tsk_mon_hist_slice``
     - a histogram increment forwarded from the write one, two and three cells ahead
   * - ``c_playback``
     - ``tsk_mon_spy``
     - the last word of a playback run
   * - ``c_playback_no_hold``
     - ``tsk_mon_spy``
     - the last word of a playback whose ``PLAY`` was written with 0 during it, so no hold
       follows
   * - ``c_hold_end_start``
     - ``tsk_mon_spy``
     - a capture or playback that starts in the cycle in which a ``SPY_CTRL`` write ends the
       hold
   * - ``c_lane0_diagonal`` to ``c_lane35_link``
     - ``tsk_xchg``
     - a header on each corner lane (0, 5, 30 and 35) from each of its sources: the
       diagonal, the φ side, the η side and its own link (16 points)
   * - ``c_skew_8_exchange``
     - ``tsk_top``
     - a header from an in-stream reaching the receiver in the last phase of its window
       (skew 8 on an exchange lane)
   * - ``c_servo_frozen_word``
     - ``tsk_mon_servo_count``
     - a cell of a marked crossing for a channel whose L or H count has reached 4,095
       (``servo_k16``)
   * - ``c_servo_up``, ``c_servo_down``
     - ``tsk_servo_pass``
     - a step's decision moving a channel's offset up and down
   * - ``c_servo_dead_band``
     - ``tsk_servo_pass``
     - a channel at or above ``SERVO_MIN`` kept by the dead band (``servo_boundaries``)
   * - ``c_servo_below_min``, ``c_servo_clamp``
     - ``tsk_servo_pass``
     - a channel below ``SERVO_MIN``, and a clamped offset (``servo_boundaries``)
   * - ``c_servo_giveback_change``
     - ``tsk_servo_ctrl``
     - a give-back that changes the offset bank (``servo_enable_disable``)
   * - ``c_servo_freeze``, ``c_servo_freeze_end``
     - ``tsk_servo_ctrl``
     - the servo frozen by a capture, and the freeze ending while the servo keeps the table
       (``servo_playback``)
   * - ``c_servo_release_unsynced``
     - ``tsk_servo_ctrl``
     - a copy pass that starts while the block is not synchronized (``servo_resync``)
   * - ``c_jet_narrow``
     - ``tsk_classify``
     - a reported jet that is narrow
   * - ``c_jet_not_narrow``
     - ``tsk_classify``
     - a reported jet that is not narrow
   * - ``c_jet_tau``
     - ``tsk_classify``
     - a reported τ jet
   * - ``c_tau_fail_narrow``
     - ``tsk_classify``
     - a jet that passes the core and isolation tests but is not τ because it is not narrow
   * - ``c_tau_fail_core``
     - ``tsk_classify``
     - a narrow jet within its isolation limit that is not τ because ``E_core`` is below ``TAU_ET_MIN``
   * - ``c_tau_fail_iso``
     - ``tsk_classify``
     - a narrow jet whose core reaches ``TAU_ET_MIN`` that is not τ because ``E_iso`` is above its limit
   * - ``c_core_whole_window``
     - ``tsk_classify``
     - a reported jet whose core is the whole window (C ≥ W)
   * - ``c_e_iso_saturated``
     - ``tsk_classify``
     - a reported jet whose ``E_iso`` field saturates at 63
   * - ``c_jet_narrow_delayed``
     - ``tsk_classify``
     - a reported jet that is both narrow and delayed
   * - ``c_cell_corrected``, ``c_cell_uncorrectable``
     - ``tsk_tcorr_slice``
     - a cell that uses a corrected ``OFFSET``, ``WALK`` or ``PATH`` word, and one that uses an
       uncorrectable word
   * - ``c_weight_corrected``, ``c_weight_uncorrectable``
     - ``tsk_weight_slice``
     - a cell that uses a corrected ``WEIGHT`` word, and one that uses an uncorrectable word
   * - ``c_thr_corrected``, ``c_thr_uncorrectable``
     - ``tsk_classify``
     - a timed jet whose ``THR_DELAYED`` or ``THR_EARLY`` word is corrected, and one whose word
       is uncorrectable
   * - ``c_tau_iso_corrected``, ``c_tau_iso_uncorrectable``
     - ``tsk_classify``
     - a narrow jet whose core reaches ``TAU_ET_MIN``, with a corrected and with an
       uncorrectable ``TAU_ISO`` word
   * - ``c_count_corrected``, ``c_count_uncorrectable``
     - ``tsk_mon_increment``
     - an increment of a histogram or servo count word that reads a corrected word, and one
       that reads an uncorrectable word and restarts it from zero
   * - ``c_servo_offset_corrected``, ``c_servo_offset_uncorrectable``
     - ``tsk_tcorr_slice``
     - a pass or copy pass that reads a corrected active offset, and one that reads an
       uncorrectable offset
   * - ``c_servo_count_corrected``, ``c_servo_count_uncorrectable``
     - ``tsk_mon_servo_count``
     - a pass or copy pass that reads a corrected servo count word, and one that reads an
       uncorrectable word
   * - ``c_apb_corrected``, ``c_apb_uncorrectable``
     - ``tsk_tcorr_slice``
     - an APB read of a corrected ``OFFSET``, ``WALK`` or ``PATH`` word, and of an
       uncorrectable one (``upset_apb_read``)
   * - ``c_scrub_write_back``
     - ``tsk_scrub_copy``, ``tsk_classify``
     - a scrubber write-back written
   * - ``c_scrub_cancelled``
     - ``tsk_scrub_copy``, ``tsk_classify``
     - a held write-back cancelled by a newer write to its word (``upset_write_race``)
   * - ``c_scrub_step_lost``
     - ``tsk_tcorr``, ``tsk_weight``, ``tsk_classify``
     - a scrub step lost because the LUT bus takes its table
   * - ``c_mem_init_done``
     - ``tsk_ctrl_regs``
     - the last cycle of a ``MEM_INIT`` run
   * - ``c_mem_init_refused``
     - ``tsk_ctrl_apb``
     - a ``MEM_INIT`` write refused with PSLVERR (``upset_mem_init``)
   * - ``c_vote_ctrl``, ``c_vote_out``, ``c_vote_servo``, ``c_vote_xchg``
     - ``tsk_ctrl``, ``tsk_out``, ``tsk_servo``, ``tsk_xchg``
     - a cycle in which one copy of a three-copy register differs from the other two, in
       control, the output unit, the servo and the exchange unit (``upset_registers``)
   * - ``c_frame_upset``
     - ``tsk_out``
     - a frame sent with the upset bit (header bit 14)
   * - ``c_upset_loc_taken``
     - ``tsk_ctrl_upset``
     - ``UPSET_LOC`` taking the location of a word
   * - ``c_upset_count_saturated``
     - ``tsk_ctrl_upset``
     - ``UPSET_CORR``, ``UPSET_UNCORR`` or ``UPSET_VOTE`` at 2³²−1, which only the control
       testbench reaches
