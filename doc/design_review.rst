Design review
=============

Before any RTL was written, the plan was given with the requirements to reviewers who had
no part in it. They worked concrete cases through it by hand and reported only faults they
could show. A second reading of the plan added four more cases (R13 to R16). Every fault
below was fixed in the plan before the RTL, except where the table says otherwise, and
the last column names the test that covers it. Tests are described in the test plan
(doc/test_plan.rst).

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - The spread taken as floor(256·S2/S0) less the squared rounded jet time cancels.
       Three equal-weight cells at 1,000, 1,000 and 1,001 LSB give 103 instead of 7.5
       (in 1/16 LSB), and 1,000, 1,001, 1,001 clamps to 0.
     - high
     - The exact V = S0·S2 − S1² is formed and spread = isqrt(floor(256·V/S0²)).
     - ``unit/jettime`` near-equal cases, ``top/single_cell``
   * - R2
     - Slots chosen by crossing number break at the orbit wrap when ORBIT_LEN is not a
       multiple of 3 or 6. At 100, crossings 99 and 0 share a deskew slot and crossing 99
       is masked on every lane. At 33, crossings 32 and 0 share an accumulator copy. A lane
       whose valid sticks low leaves stale frames that match one orbit later.
     - high
     - A free-running sequence count picks every slot and copy. The header's crossing
       number is only checked, and readout clears the slot.
     - ``unit/rx`` orbit lengths and stuck lanes, ``top/orbit_len_32`` to ``_100``, ``top/stuck_orbit``
   * - R3
     - The jet-timing candidate buffer is overwritten before its winners are read.
       Crossing N+1 captures rows 4 and 5 while crossing N's winners there are still
       waiting for the dividers.
     - high
     - Two candidate buffers by sequence parity.
     - ``unit/jettime`` parity case, ``top/core_rows_4_5``
   * - R4
     - Nothing carried jet ET, position or a valid mark from the sorter to jet timing, or
       held them across the crossings in flight.
     - medium
     - The sorter passes valid, tag, ET and position per rank with the crossing context.
     - ``unit/sort`` fewer than 12 and no seeds, ``top/traffic``
   * - R5
     - Delayed counts and HT cover only the 12 reported jets, so a soft delayed jet ranked
       13th is not counted.
     - medium
     - No change. The block reports 12 jets and the specification states that flags,
       counts and HT cover the reported jets.
     - ``top/thirteen_seeds``
   * - R6
     - Spy and playback cannot reproduce an orbit. A skew-8 frame is cut by a 352-cycle
       capture, the first captured cycles finish live frames, vertices come from the live
       port and the lane health differs at the start.
     - high
     - The capture is 11·SPY_DEPTH + 8 cycles raw with the taken vertices and the lane
       health. Playback restores the health and starts every lane with no frame open.
     - ``top/spy_capture``
   * - R7
     - A resync with a phase jump overlaps two crossings. An ORBIT_LEN written below the
       current crossing lets the counter run to 4,095.
     - high
     - A resync stops launches, drains, and takes the first bc0 at least 11 cycles after
       the last launch. ORBIT_LEN takes effect only at synchronization.
     - ``unit/ctrl`` resync, ``top/resync_bc0``
   * - R8
     - After reset the active bank holds unloaded LUTs, so the first orbit runs on garbage.
       A LUT access before synchronization could wait forever for a free slot.
     - high
     - While not synchronized, writes go to both banks and LUT accesses are served at
       once. A write's bank is fixed when it is accepted.
     - ``unit/ctrl`` writes before sync, ``top/load_then_traffic``
   * - R9
     - A snapshot lives one orbit, too short to read 1,536 histogram words over APB, and
       events of the last crossing of an orbit land in the next one.
     - high
     - Snapshots are requested, held and released, with the orbit number and skipped
       orbits. Every event stream rotates on its own crossings' first-of-orbit mark.
     - ``unit/monitor``, ``unit/ctrl`` snapshot hold, ``top/monitor``
   * - R10
     - Histogram read-modify-write loses counts when back-to-back cells hit one bin.
     - medium
     - Forwarding across every increment in flight, with an assertion.
     - ``unit/monitor`` one-bin burst
   * - R11
     - The bank bit sampled at readout gives the last crossing of an orbit the new bank.
     - medium
     - The timer stamps bank, crossing number and first-of-orbit mark at the launch.
     - ``top/window_lane_error``
   * - R12
     - A bc0 in the first cycles after reset may be lost in the reset synchronizer.
     - medium
     - The specification states that bc0_i is taken from the third rising edge after
       rst_ni rises.
     - ``unit/ctrl`` first-cycle bc0, ``top/bc0_first_cycle``
   * - R13
     - Configuration writes after a resync request go to both banks while crossings
       launched before it are still in flight, so one crossing can see two configurations.
     - high
     - After a resync request, banked and LUT writes are held until the last launched
       crossing's frame has been sent, and only then go to both banks.
     - ``unit/ctrl`` writes held during the drain
   * - R14
     - One snapshot can combine histograms and flag counters from different orbits, because
       the streams see the request at different times.
     - high
     - The timer takes the request once, at the launch of crossing 0, and marks that
       crossing's context. Every stream freezes on the mark.
     - ``top/snapshot_boundary``, ``top/snapshot_boundary_late``, ``unit/monitor`` (streams
       freeze on the mark), ``unit/ctrl`` (the request is taken at the launch)
   * - R15
     - Lane health saved at the orbit boundary misses the last crossing before it, so a
       lane made sticky by that crossing is unmasked on playback.
     - medium
     - The health is saved after the readout of that crossing and restored just before
       the readout of crossing 0.
     - ``top/health_boundary``, ``unit/rx`` health save and load, ``unit/monitor`` health
       capture
   * - R16
     - A resync can start a new orbit before a histogram bank has finished clearing.
     - medium
     - After a resync the new crossing 0 is at least 352 cycles after the last one.
     - ``unit/ctrl`` resync wait

The reviewers also worked these cases through the plan and found that they hold: a skew of
8 accepted and 9 to 11 rejected, S0 = 0, a single timed cell, a saturated cell, times at
both ends of the range, exactly one seed on a plateau, two commits in consecutive orbits at
ORBIT_LEN 32 with L = 264, a window-size change at the same boundary as a lane error, and
the slot budgets of the slices, dividers and accumulator copies.

Halo exchange
-------------

The plan for halo exchange was reviewed the same way, with the requirements, the whole plan
and the interface and architecture documents of release 1.0, by a reviewer who had no part
in it. A, B, C and D are the instances of a 2 × 2 chip: A at low η and low φ, B its φ+
neighbour, C its η+ neighbour and D the diagonal. Every fault was fixed in the plan before
the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - X1
     - The source select was a register reset to all links and applied at synchronization.
       B, reset alone, synchronizes on the next bc0 before software can write, so its nine
       inner halo lanes read links that the chip no longer has. They are missing on every
       crossing, every frame is flagged, a jet at A's edge is reported twice, and recovery
       needs a write and a resync.
     - high
     - The source is a strap input, taken at synchronization and shown in STATUS.
     - ``top/chip_reset_one``, ``top/halo_strap_change``
   * - X2
     - Only the readout moved two cycles later. With the two-cycle link delay a header at
       skew 8 lands in the old gap (a window error on a lane within its skew), skew 9 is
       reported as a crossing error, and the spy misses the last two words of a skew-8
       frame, so playback differs.
     - medium
     - The whole receive side (windows, gap, the unsynchronized rule, slot choice, readout,
       health) and the spy's spans run on the launch delayed by two cycles.
     - ``top/halo_skew``, ``top/halo_playback``
   * - X3
     - Only core lanes were forwarded, so an outer-edge halo block that two instances need
       (A's lane 4 is B's lane 0) still came in on two links, 108 links for the 100 blocks
       of a 2 × 2 chip.
     - medium
     - Side streams carry a whole block column or row, and a corner takes the diagonal,
       then the φ side, then the η side, then its link. Each instance of a 2 × 2 chip has
       25 links.
     - ``top/chip_traffic`` (the generator's check that each block is on one link), ``top/halo_source``, ``top/chip_shared_link_crc``
   * - X4
     - A neighbour's asynchronous reset dropped its out-stream valid between clock edges,
       so the live instance's input register could go metastable.
     - medium
     - The out-stream valid and start bits are cleared synchronously from the synchronized
       reset, with no asynchronous reset. Power isolation is the chip's.
     - ``unit/xchg`` (reset falling at six points within a cycle, out-streams unchanged until the next edge), ``top/chip_reset_one``

Vertex time
-----------

The plan for vertex time was reviewed the same way, with the requirements, the whole plan
and the interface specification and RTL of release 1.1, by a reviewer who had no part in
it. No serious fault was found. The four points below fell short of a fault, and the
specification now states each of them so that the model and the RTL agree.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - V1
     - The plan did not say which registers the two new inputs pass. If they skip the input
       register or the exchange unit's two-cycle delay that the vertex word takes, the time
       lands a cycle away from its ``vtx_valid_i``.
     - low
     - The time and its valid bit take the same registers and delay as the vertex word.
     - ``top/vtx_time_window``, a different time in every cycle of the window
   * - V2
     - The spy's vertex entry is read over APB, and the plan did not give its contents when
       no vertex was taken or its time was not valid.
     - low
     - The time and its valid bit are 0 in both cases, and the whole entry is 0 when no
       vertex was taken.
     - ``top/vtx_time_spy``, capture read with crossings of each kind
   * - V3
     - During the hold after a playback, live vertices still reach the receiver while every
       lane is missing, so the new output bit and counter count those crossings. The plan
       did not say so.
     - low
     - Stated as the behaviour in the specification, and the model does the same.
     - ``top/vtx_time_spy``, the counter read after the hold
   * - V4
     - The time is kept per deskew slot (three slots) between the end of the vertex window
       and the readout, which the plan's cost list left out.
     - low
     - 3 × 13 flops per instance, added to the budget.
     - none needed

The reviewer also checked these and found that they hold: the time cannot come from another
vertex word than the chosen one, it is ready before the readout, an event-time register per
slice is never read by the wrong crossing where the slots of two crossings meet, the 17-bit
event time fits the slice's 18-bit sum with its saturation unchanged, forming it is one add
and two multiplexers in a registered cycle, bank swaps, resync, reset and a vertex in the
first cycle after reset, the reset of one instance alone and the exchange path, the widths
of spy capture and playback, the output bit inside the CRC, the new counter's width and
snapshot, the pipeline depth and ``OUT_LATENCY``, and that both reset values give the
behaviour of release 1.1.


Out-of-time veto
----------------

The plan for the out-of-time veto was reviewed the same way, with the requirements, the whole
plan and the interface specification of release 1.2, by a reviewer who had no part in it,
hunting faults in ordinary operation, at limits, errors, resets and mode changes, and against
the budgets. No serious fault was found. The four points below fell below that bar and were
fixed in the plan before the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 27 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - O1
     - With ``OOT_EN`` set and ``OOT_THR`` and ``OOT_FRAC`` at 0, crossing 0 with a delayed jet
       of ET 300 has ``E_prev`` forced to 0, yet 0 ≥ 0 passes both cuts, so the jet is vetoed
       on a crossing that had no previous map. The same happens on the first crossing after
       reset, after a resync and at the start of a playback.
     - low
     - No jet is vetoed when the previous map does not count, and word 10 of output lane 3
       carries a "previous crossing used" bit.
     - ``top/oot_first_crossings``, crossing 0 and the first crossing after reset,
       synchronization and resync with both thresholds at 0
   * - O2
     - A 9 × 9 window gives ``E_prev`` up to 82,863. Reported saturated to 16 bits (65,535)
       against an ``OOT_THR`` of 70,000, the frame would show a value that does not veto while
       the block vetoed.
     - low
     - All 17 bits of ``E_prev`` are reported.
     - ``top/oot_full_window``, a 9 × 9 window of full towers with ``OOT_THR`` above 65,535
   * - O3
     - Lane 14 fails its CRC in crossing N and carried a jet of 300 in crossing N−1. A genuine
       delayed jet whose window reaches lane 14's towers gets ``E_prev`` ≥ 300 from towers
       that crossing N cannot see, and is vetoed.
     - low
     - The towers of lanes masked in crossing N are zeroed on their way into the second sum
       plane.
     - ``top/oot_mask_current``, a lane masked in the current crossing only, next to a
       genuine delayed jet
   * - O4
     - The physics test's "one window away" was loose (a previous seed 5 towers from a W = 9
       jet still shares 4 columns), and leakage from the last crossing of an orbit into
       crossing 0 is never vetoed by design, about 3 % of leakage jets at ORBIT_LEN 32.
     - low
     - Genuine jets count when their seed lies at a Chebyshev distance of at least W from
       every jet that the generator placed in the previous crossing, and the test keeps the
       last crossing of every orbit empty, as the abort gap is.
     - ``top/oot_veto_physics``

The reviewer also checked these and found that they hold: the store hands crossing N−1's beat
b to the second plane while crossing N's beat b is written, on the jet finder's beat schedule;
the second plane keeps its own row buffers for W = 9 and stays in step; ``E_prev`` fits 17
bits, the fraction product 27 bits and HT 21 bits; bank swap, window-size change, reset,
synchronization and resync all fall at crossing 0; playback of a captured orbit reproduces
``E_prev`` from crossing 1 on with lane health restored; a neighbour in reset leaves zeros in
both models alike; one 10 × 17 multiply per jet lane fits a stage, and a classifier stage
gives a depth of about 138 against ``OUT_LATENCY`` 240 and the limit of 264.

Calibration servo
-----------------

The plan for the calibration servo was reviewed the same way, with the requirements, the whole
plan and the interface specification of release 1.3, by a reviewer who had no part in it,
hunting faults in ordinary operation, at limits, errors, resets and mode changes, and against
the budgets. Three serious faults and four lesser points were found, and all were fixed in the
plan before the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 27 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - The servo gives the table back with the offset bank going from 1 to 0 at boundary G and
       no configuration swap, so no write is held. An offset write whose setup phase is at G
       lands in bank 1 in a slot of G+2 to G+13, while crossing ``ORBIT_LEN`` − 1, launched at
       G−11, still reads bank 1 until about G+21, so one crossing mixes two offset tables.
     - high
     - A give-back that changes the offset bank starts the write hold of a swap, and an offset
       write whose first access cycle is the give-back's launch still ends with PSLVERR.
     - ``top/servo_giveback_hold``, an offset write in the first cycle after a give-back that
       changes the offset bank
   * - S2
     - At ``ORBIT_LEN`` 3,564 and K = 16, a channel with 20,000 cells in the window, 30 % of
       them early, has both 12-bit halves clamped at 4,095, so D = 0 and the channel never
       moves although 70 % of its cells are late.
     - high
     - A channel's counts freeze once either half reaches 4,095, so the decision rests on the
       step's first cells.
     - ``top/servo_frozen`` and ``unit/monitor``, one half reaching 4,095 followed by more
       cells of both kinds
   * - S3
     - An orbit captured while the servo runs is played back after later swaps have moved its
       channels by a step or more, so its output is not reproduced, and the old offsets cannot
       be restored.
     - high
     - A capture taken while the servo owns the table freezes its swaps until a playback has
       ended or EN is written with 1, and a release during the freeze copies the frozen active
       bank.
     - ``top/servo_playback``, a capture and its playback while the servo runs
   * - S4
     - A release while unsynchronized waits for a crossing slot that never comes, so software
       cannot load offsets before the next ``bc0_i`` and the first orbits after
       synchronization run on the servo's values.
     - low
     - While unsynchronized the copy pass runs in free cycles once the last frame has been
       sent, the table is given back at its end, and the block does not synchronize before.
     - ``top/servo_release_unsynced``, a release while unsynchronized followed by offset
       writes before ``bc0_i``
   * - S5
     - A reset in the middle of a pass makes bank 0 active, half old and half new, and
       software cannot read what was active before.
     - low
     - Offset reads while owned return the active bank outside a pass and end with PSLVERR
       during one, and the specification states that a reset which interrupts the servo
       leaves the table to be reloaded.
     - ``top/servo_reset_pass`` and ``top/servo_reads_owned``
   * - S6
     - Clearing EN in mid-accumulation with the copy pass started at once lets the cells of
       marked crossings still in flight increment words that the pass has already cleared.
     - low
     - Marking stops at once, and the copy pass runs in the orbit after the release, from its
       sixth crossing, as a normal pass does.
     - ``top/servo_enable_disable``, a disable under traffic in mid-accumulation
   * - S7
     - Taking a ring-histogram bank for the servo stops the per-ring histograms whenever the
       servo runs, which in operation is always.
     - low
     - The servo's counts get their own 256 × 24 RAM in each histogram slice, and the ring
       histograms do not change.
     - ``top/servo_monitor`` and ``top/servo_snapshot``, the monitor and snapshot tests with
       the servo on

The reviewer also checked these and found that they hold: the sign of the move; the widths of
N, D, ``SERVO_DEAD``·N and the clamp; one 8 × 13 multiply and a 17-bit add per stage at 2.27
ns; the channel index matching the offset table's; 512 slot-10 accesses per pass, which fit
one orbit from an ``ORBIT_LEN`` of about 520 and give K + 17 orbits per step at 32; no
increment arriving during a pass; the pass starting well after the last swap in a normal step;
a software commit at the same boundary as a servo swap or an acquisition; a ``COMMIT`` after a
release leaving the offsets unchanged; an abandoned step on resync; masked lanes, saturated
cells and clamped times kept out of the counts; no effect on ``E_prev``, vertex time or the
pipeline depth.

Two decisions of the specification go beyond the plan. Every start of the servo's steps, at an
acquisition and at a synchronization while owned, begins with a clearing orbit in which no
crossing is marked, because the count RAMs are not reset and an abandoned step leaves partial
counts. The copy pass of a release, and the pass of a step, both run from the sixth crossing of
an orbit, so one schedule serves both.

Narrow-jet and τ classifier
---------------------------

The plan for the narrow-jet and τ classifier was reviewed the same way, with the
requirements, the whole plan and the interface specification of release 1.4, by a reviewer
who had no part in it, hunting faults in ordinary operation, at limits, errors, resets and
mode changes, and against the budgets. No serious fault was found. The three points below
fell below that bar and were fixed in the plan before the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 27 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - The planned case "a seed of ET 0 with the seed threshold at 0" cannot be built. A core
       seed must beat the tower before it in its row strictly, and that tower is always in
       its window, so every seed has ``ET'`` ≥ 1. A test of ET > 0 in the narrow rule could
       never be false and would leave a branch that no test reaches.
     - low
     - The narrow rule has no ET > 0 term. The specification states that every reported jet
       has ET ≥ 1, and an assertion at the classifier input checks it. The case becomes a
       single tower of ET 1 with the seed threshold at 0 and ``NARROW_FRAC`` at 256, and an
       empty rank.
     - ``top/tau_single_tower``, a single tower of ET 1 (narrow, ``E_iso`` 0) and an empty
       rank
   * - T2
     - With the parameters at the planned reset values (``NARROW_FRAC`` and ``TAU_ET_MIN`` at
       0) every jet is narrow and passes the core test, so its τ flag, the τ count, the
       lane's CRC and the monitor's τ counter come from the unloaded isolation table. Every
       test that loads no τ table would read X in simulation, and silicon would report
       random flags.
     - low
     - ``TAU_ET_MIN`` resets to 32,767 in both banks, above the largest ``E_core`` of 25,575,
       so no jet is τ until software lowers it, and a failing core compare masks the table
       bit.
     - ``top/tau_reset_value``, the τ flag at the reset value of ``TAU_ET_MIN`` with no table
       loaded, and every existing test still passing
   * - T3
     - The cost list left out the output unit's frame store, whose stored jet grows from 88
       to 96 bits (384 bits for a row of four jets in its register-file macros), and the hold
       of ``E_core`` for about one beat until the current plane's seed test (about 720
       flops).
     - low
     - Both are in the budget, and the width of the frame store's macros is confirmed on the
       RTL.
     - ``make synth``, and ``make pnr`` of every layout top whose RTL changed, ``out`` and
       the jet finder's tops among them

The reviewer also checked these and found that they hold: the widths of ``E_core`` (15 bits),
``E_iso`` (17 bits), the narrow compare (about 26 bits) and the counts; that ``E_iso`` is never
negative for any C and W, and is 0 where C ≥ W; that a 5 × 5 core reaches rows and columns 2
to 21 only, inside the region; that no crossing mixes two banks at a swap; that the 9 × 17
product ``NARROW_FRAC``·ET is reduced beside the existing fraction products, so no stage gains
a second multiply or carry chain; that the new fields fit the 8 reserved bits of J1 and the
reserved bits of word 10; that the depth of 138 cycles plus a classifier stage stays within
``OUT_LATENCY`` 240; that the new register and table addresses are free; that the isolation
table, a macro with one read per jet lane per cycle, leaves free cycles for the LUT bus; and
that masked lanes, playback and reset need no new state.

Upset protection
----------------

The upset protection plan was reviewed the same way, with the requirements, the whole plan
and the interface specification of release 1.5, by a reviewer who had no part in it, hunting
faults in ordinary operation, at limits, errors, resets and mode changes, and against the
budgets. Five serious faults and five lesser points were found, and all were fixed in the plan
before the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 27 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - U1
     - After power-up software loads every table but the τ isolation table, which τ leaves
       unused at reset. The scrubber walks the random words of that table, most decode as
       uncorrectable, ``ERR.7`` and the interrupt fire, the count saturates and the location
       holds a word that no crossing uses. Jets that read the unloaded word mark their
       frames, and the random count RAMs do the same.
     - serious
     - ``MEM_INIT``, accepted only while unsynchronized, writes the zero code word everywhere,
       and ``UPSET_EN`` (reset 0) turns on the scrubber and every report. A τ isolation word
       counts as used only when the core compare passes.
     - ``top/upset_mem_init``, ``top/upset_disabled``, ``top/upset_tau_masked``
   * - U2
     - Bit 7 of the output unit's own cycle counter flips. Every queued frame looks due,
       launches overrun the queue and the frame slots, and tens of frames are lost or sent at
       the wrong cycle. The timer's end-of-orbit flag, the straps and ``ORBIT_LEN`` in force,
       the servo's step latch and its pass counters are of the same kind, and all were single.
     - serious
     - Every register that lives longer than one crossing is held in three copies, apart from
       the lane health and the monitor and spy state, which the specification lists with the
       reason.
     - ``top/upset_registers``, ``top/upset_chip``, the proof ``tsk_tmr_reg``
   * - U3
     - A scrub write-back waits in its register through a servo pass of about 5,600 cycles. A
       flip there is encoded at the write port into a clean but wrong word, with no count and
       no frame bit. The APB slave's held write data, held through a write hold, has the same
       hole for tables and registers.
     - serious
     - The write-back holds the corrected code word, and every register that holds write data
       or a write address on its way to a table or register is held in three copies.
     - ``top/upset_registers`` (the held write and the LUT request), the unit testbenches of
       time correction and the classifier (a write-back under a newer write)
   * - U4
     - The servo skips a channel whose count word is uncorrectable, leaving in the shadow bank
       the word of two steps or two software loads before. At the swap the channel jumps to
       an old calibration, and a copy pass leaves the banks different.
     - serious
     - An uncorrectable count word is taken as zero, so the move is 0 and the decoded active
       offset is written. Only an uncorrectable active offset leaves the shadow word as it was.
     - ``top/upset_servo``, the servo unit testbench
   * - U5
     - The monitor takes a cell in the cycle in which weighting reads its weight, and decodes
       later in another unit, so a rule that an uncorrectable weight keeps the cell out of the
       histograms cannot be met without delaying every monitor input.
     - serious
     - An uncorrectable weight gives w = 0 only. The cell's time is right and it is counted as
       usual.
     - ``top/upset_double``
   * - U6
     - A copy that writes back in the next free slot misses the next scrub address, and a
       steady LUT load starves the scrubber.
     - minor
     - The walk waits for every write-back, and the bound holds with the LUT bus idle.
     - ``top/upset_single``, which reads the repaired word back within the bound
   * - U7
     - An uncorrectable threshold that leaves a timed jet with no class breaks the rule that a
       timed jet is exactly one of delayed, early, prompt or vetoed.
     - minor
     - The jet is reported untimed.
     - ``top/upset_double``
   * - U8
     - The corrected and uncorrectable counts depend on timing, through forwarded count reads
       and repeated reads of one word.
     - minor
     - The specification defines which reads count, and the tests compare the counts exactly.
     - every upset test reads the counts
   * - U9
     - "A LUT write repairs it" works only in the shadow bank, and offset writes are refused
       while the servo owns the table.
     - minor
     - The specification gives the repair sequence for either bank and for the owned offset
       table.
     - ``top/upset_double`` repairs a word in each bank
   * - U10
     - One strike on adjacent flip-flops or bit cells defeats the vote or the code.
     - minor
     - Spacing the three copies and a word's bits apart is a layout rule that this flow does
       not check.
     - the README's known issues

The reviewer also checked these and found that they hold: the code words of 22, 19, 24, 23
and 30 bits fit the 256 × 34, 2,048 × 39 and 64 × 64 macros as they are tiled today, so no
macro is added; the all-zero word is a code word, so clears still work; the walk of the 8,192
weight words takes about 2.3 orbits at the default ``ORBIT_LEN``; the depth with the decode
stages stays well under ``OUT_LATENCY``; about 150 decoders are needed; a servo decision with
a decode still fits between its strobes; the frame store and the spy words are covered by the
lane CRCs and the length checks; APB writes are whole words, so no partial write meets a code
word; and ``ERR.7`` was free.

Spy commands
------------

Release 1.6.2 changes how control and the spy share the spy commands and the lane hold after
a playback. The change was reviewed by working concrete cases through the control unit, the
spy and the specification: commands written while the other run goes on, while the same run
goes on and during the hold, writes in the cycles around a run's start and end, and the other
commands of control that a done pulse or a shared state could meet (snapshot request and
release, ``COMMIT``, ``RESYNC``, ``MEM_INIT``, ``SERVO_CTRL`` and the upset clears). The spy
cases were run as top-level tests. The other commands were read against the specification
and hold, apart from two cases that the specification left open, a ``SNAP_REL`` while a
snapshot is pending and an ``ERR`` write in the cycle of a new event, which are now rows of
Requests that meet. The faults are below.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - ``PLAY`` written while a capture runs. The capture's done pulse cleared both bits and
       set the lane hold, so ``PLAY`` read 0 from the capture's end while the spy still
       played back at the next crossing 0 and then held the lanes idle.
     - high
     - Control keeps which run the spy reported last and clears only that run's bit.
     - ``unit/ctrl``, ``top/spy_ctrl_meet``
   * - S2
     - ``ARM`` written while a playback runs. The playback's done pulse cleared it, and no
       capture followed.
     - high
     - As S1.
     - ``unit/ctrl``, ``top/spy_ctrl_meet``
   * - S3
     - ``PLAY`` written with 1 in the hold after a playback. Control sent the hold as
       ``PLAY`` held high, so the spy saw no change and stayed in the hold. No playback
       started, and the lanes stayed idle while ``SPY_CTRL`` read 2.
     - high
     - The spy holds the lanes itself, and every ``SPY_CTRL`` write reaches it as a pulse that
       ends the hold.
     - ``unit/monitor``, ``top/spy_play_in_hold``, ``top/spy_hold_release``
   * - S4
     - The specification did not say what a write of the running run's own bit, or of 0,
       does, nor which cycles decide and end the hold.
     - minor
     - The specification states both (Torsk-L1T interface specification, section Spy and
       playback, and the rows of Requests that meet).
     - ``top/spy_hold_release``, ``top/spy_hold_edges``
   * - S5
     - A spy memory write whose first access cycle is ``T_0 + 1`` of a capture or playback
       ends with PSLVERR, while the specification starts the run at the ports at ``T_0 + 2``
       and makes its checks in the first access cycle.
     - minor
     - The specification gives the cycles in which the spy memory refuses an access as the
       block behaves, with the refusals that the spy gives when it serves an access that meets
       the run's start (Torsk-L1T interface specification, sections Spy and playback, and
       Wait states and errors). A write in ``T_0 + 1`` cannot be served by memories that the
       run takes from its start, and it is refused with an error, so the block is unchanged.
     - ``top/spy_write_at_start``
   * - S6
     - A capture that starts in the cycle in which a ``SPY_CTRL`` write ends a hold (``ARM``
       written in a crossing-0 launch cycle) passes on a lane that has not seen a header
       since the hold, where the specification takes live input only from the next frame
       boundary. The same holds for a capture armed during a playback that ends with no
       hold and starts at the next crossing-0 launch. The lane's cut frame is recorded, and
       the lane is cut again at its first header after the capture, so that crossing is
       masked.
     - medium
     - After a playback the spy keeps each lane idle until its next header through a capture
       as well, and a capture records the lanes as the receiver gets them.
     - ``unit/monitor``, ``top/spy_capture_not_live``
