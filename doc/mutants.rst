Mutation testing
================

We measure how well the unit testbenches find real faults by planting faults on purpose and
checking that the tests notice. Every mutant is a deliberate test bug, a one-line change made to
a copy of the RTL under ``build/mutants/``. The product RTL is never changed, and no mutant sits
behind a define or a parameter. Each mutant runs against the unit test named in its row of
``dv/mutants/mutants.tsv``, and it is killed when that test fails a check, an assertion or its
cycle watchdog. A mutant that does not build, or a run that hits the wall-clock limit, is not a
kill.

Running the mutants
-------------------

``dv/mutants/run.sh --all`` runs every row, and ``dv/mutants/run.sh rx acc`` runs the rows of
the named units. A number names a single row, so ``dv/mutants/run.sh 48 49`` runs just those
two. ``make mutants`` runs the units listed in ``dv/mutants/units.txt``, which holds the units
whose own tests pass, so a unit's mutants join CI as soon as its tests do. The jobs run in
parallel, one on each core, and ``MUTANT_JOBS`` sets a smaller number on a shared machine.

For every row the script copies ``rtl/`` and the test's folder into ``build/mutants/<id>/``,
changes the line and runs the test through the Makefile's own unit-test rule, so the simulator
and its options are the ones ``make test`` uses. Each test also runs once on an unchanged copy
(``build/mutants/base-<test>/``). A mutant of a test that fails unchanged is run and reported
but not counted. The wall-clock limit is ``MUTANT_TIMEOUT``, 300 s by default. The results go to
``build/mutants/results.tsv`` and have the following states.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - state
     - meaning
   * - killed
     - the test reported a failed check, a failed assertion of ``tsk_assert.svh`` or its
       watchdog
   * - survived
     - the test passed with the mutant in place
   * - equivalent
     - the test passed, and the proof of ``dv/mutants/equivalent.txt`` shows that the mutant
       cannot change the design's outputs
   * - build error
     - the test failed without any of those reports, which in practice means the copy did not
       compile
   * - timeout
     - the run reached ``MUTANT_TIMEOUT``
   * - line gone
     - no line of the file holds the old text any more
   * - uncounted
     - the row's test fails on the unchanged copy, so its result says nothing about the mutant

Before it changes anything, the script checks that the recorded line still holds the old text.
RTL moves while the team works, so a line found elsewhere in the same file is used and
reported as moved. Where the old text stands on several lines, the one nearest to the recorded
line is taken. ``make mutants`` fails when a counted row is not killed, proved equivalent or
waived, or when a listed unit fails its test unchanged.

Drawing the lines
-----------------

``dv/mutants/draw.py`` collects candidate lines from the files in each unit's file list
(``rtl/<unit>/*.f``) for rx, tcorr, weight, acc, jetfind, sort_out, jettime, classify, monitor,
ctrl and xchg. The unit of a row is the name of its file list, so ``rtl/sort_out`` gives the
units sort and out, and the test is that unit's own testbench ``unit/<unit>``. Every unit has
one.

Comments, declarations, port and parameter lists, instance connections, macro calls, the
``ifndef SYNTHESIS`` blocks and lines that name ``clk_i`` or ``rst_ni`` are left out. A line is a
candidate only if at least one operator below applies to it.

A line is control when one of these holds, and datapath otherwise:

* it begins with ``if``, ``else if`` or ``case``,
* it holds a comparison (``==``, ``!=``, ``<``, ``<=``, ``>``, ``>=``), where the ``<=`` of a
  nonblocking assignment does not count,
* it names a signal with fsm, en, we, re, req, ack or cnt as one of its underscore-separated
  words, or with state, valid, start, enable, ready, done, busy or count inside a word,
* it loads a constant into a ``_q`` or ``_d`` register, which covers reset values and flags that
  are set or cleared.

The script shuffles the control and the datapath candidates of all units with ``shuf``, whose
random source is a stream of SHA-256 digests of a fixed seed, and takes 15 of each. The draw is
therefore the same on every machine for the same RTL. For each line it picks one operator among
those that apply, by the CRC-32 of the file name and line text, and applies it at the first
place on the line where it fits. Operators inside a cast's width are skipped.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - operator
     - change
   * - ``==`` to ``!=``, ``!=`` to ``==``
     - equality test inverted
   * - ``<`` to ``<=``, ``<=`` to ``<``, ``>`` to ``>=``, ``>=`` to ``>``
     - comparison boundary moved by one
   * - ``+`` to ``-``, ``-`` to ``+``
     - sum and difference exchanged
   * - ``&&`` to ``||``, ``||`` to ``&&``, ``&`` to ``|``, ``|`` to ``&``
     - logical or bitwise operator exchanged
   * - invert condition
     - ``if (c)`` becomes ``if (!(c))``
   * - drop ``!``
     - a negation is removed
   * - flip constant bit
     - ``1'b0`` and ``1'b1``, or ``'0`` and ``'1``, exchanged
   * - swap ternary arms
     - ``c ? a : b`` becomes ``c ? b : a``
   * - drop OR term
     - the term after a ``||`` is removed
   * - constant + 1
     - a decimal constant outside an index is raised by one

The table is committed before any run and is never redrawn. A row leaves it only when the
mutant does not build or its line is gone. Running ``draw.py`` again then appends new rows,
with new ids, until each kind has 15 again, and it never changes the rows already there.

A unit that came after the first draw, such as the halo exchange (xchg), gets rows of its own
and stays out of the 15 of each kind. It is named in ``OWN_DRAW`` in ``draw.py`` and drawn
with

.. code-block:: sh

   dv/mutants/draw.py --unit xchg --count 6

which takes candidates from that unit's file lists only, shuffles them with a seed that adds
the unit's name to the fixed one, and appends rows until the unit has half the count of each
kind (here three control and three datapath rows). The operators and the rules for control
and datapath lines are those of the main draw. A second run with the same count adds nothing,
and a larger count only appends, so the rows already there never change.

A feature that came after a release gets rows of its own on the lines it added. It is named in
``FEATURES`` in ``draw.py`` with the release it started from, the paths it changed and the
commits of other changes to those paths, and it is drawn with

.. code-block:: sh

   dv/mutants/draw.py --feature vtxtime --count 6

The candidates are the lines of the units' file lists that ``git diff -U0 <release> -- <paths>``
shows as added, less every line whose text one of the named commits added. For the vertex time
the release is 1.1 (``dd65f50``), and the APB decode of ``tsk_ctrl_apb.sv`` and the CRC valid
copies of ``tsk_out.sv`` are the changes left out. A feature's rows are those on its lines, and
the main and unit draws neither count them nor draw from those lines. The seed adds the
feature's name to the fixed one, and the count, the operators and the rules for control and
datapath lines work as in a unit draw. The draw stops with an error when one of the feature's
lines could be mutated but lies outside every unit's file list, because the runner only runs
unit tests. The top's own lines (``rtl/top/tsk_top.sv``) are ports, declarations and
connections, which are never candidates. The shared modules of ``rtl/common`` are in no unit's
file list either, so ``SHARED`` in ``draw.py`` gives each of them the unit whose testbench runs
its mutants. The SECDED encoder and decoder and the three-copy register go to the upset
testbench (``unit/upset``), which checks the code at every code width of the block and the
vote under upsets, and the two scrubbers go to time correction, the first unit that places
them.

A commit left out of one feature is left out of every feature with an earlier release as well,
because it came after all of their releases and belongs to none of them. Its lines are then
lines of the main draw.

The out-of-time veto is the second feature, drawn with

.. code-block:: sh

   dv/mutants/draw.py --feature oot --count 6

Its release is 1.2, whose RTL is that of ``27216a3``. The paths are the jet finder, the sorter
and output, the jet timing lane and package, the classifier, the monitor's top, the
configuration registers and their package, and the receiver's top (``tsk_rx.sv``). No other
change has touched them since, so no commit is left out. Its mutable lines lie in the jet
finder, the classifier, the configuration registers, the monitor and the receiver, while its
lines in the sorter, the output and the jet timing only carry fields and hold no operator of
the list. Because the vertex time's paths overlap these, a line that a feature with a later
release added is left out of the earlier feature's lines, so every line belongs to one
feature only.

The calibration servo is the third feature, drawn with

.. code-block:: sh

   dv/mutants/draw.py --feature servo --count 6

Its release is 1.3, whose RTL is that of ``0163d77`` (with the jet finder's shared pair-sum
module, which is not part of the feature). The paths are the new servo unit, the monitor, time
correction, the control unit and the receiver's top. The servo is also named in ``OWN_DRAW``,
because its unit came with the feature, so the main draw never takes its lines. Its mutable
lines lie in the servo's controller and pass engines, the count RAM of the monitor, the offset
port of time correction, the control unit's registers, timer and APB checks, and the
receiver's fields.

The narrow-jet and τ classifier is the fourth, drawn with

.. code-block:: sh

   dv/mutants/draw.py --feature tau --count 6

Its release is 1.4, whose RTL is that of ``6c85830``. The paths are the jet finder, the sorter
and output, the jet timing, the classifier, the monitor's top and the control unit. The
commit that moved the jet finder's group shift register into a module of its own
(``tsk_jetfind_shift``) is left out, because it shares code without changing what the jet
finder does, and so are the two commits of the plane merge (``eec064b`` and ``b0f2c5b``), which
built the core plane from the parameterized plane module. The monitor's shared increment
pipeline lies outside the paths for the same reason. The mutable lines lie in the core plane and the candidate compaction of the jet
finder, in the shared pair-sum module and in the classifier's shape flags and counts. The
lines added to the sorter, the jet timing and the output carry fields and hold no operator of
the list, and those of the control unit were not drawn.

Upset protection is the fifth, drawn with

.. code-block:: sh

   dv/mutants/draw.py --feature upset --count 6

Its release is 1.5, and its RTL is that of ``588d4b9``, the parent of the commit that added the
SECDED encoder and decoder and the three-copy register. The paths are those two code modules,
the three-copy register, the two scrubbers, time correction, weighting, the classifier, the
monitor, the servo, the control unit, the output unit (``tsk_out.sv``) and the halo exchange.
The commit that ends a freeze of the servo in the cycle in which the playback ends
(``4aef62c``) is left out, because it changes what the servo reports and not how it is
protected. No commit of the plane merge touches these paths. The feature has 546 mutable
lines, most of them in the classifier, the control unit's registers, timer and upset reports,
the monitor's histogram and increment pipeline, the servo's pass engines, time correction and
weighting. The shared modules hold 26 of them, and the exchange's new lines hold no operator
of the list.

A repair that came after a release gets rows on its lines in the same way. The two repairs of
the spy runs are named ``spyrun`` together and drawn with

.. code-block:: sh

   dv/mutants/draw.py --feature spyrun --count 8

Their release is 1.6.1, whose RTL is that of ``9efc71b``. The first repair clears only the spy
command whose own run has ended, in the control unit's registers (``tsk_ctrl_regs.sv``). The
second lets the spy hold the lanes after a playback until the next ``SPY_CTRL`` write, which
control sends to the spy as a pulse through the halo exchange, so the paths also hold the spy
(``tsk_mon_spy.sv``) and the exchange (``tsk_xchg.sv``). The 13 mutable lines are all control
lines, because each begins with ``if``, names the state, a start or a done pulse, or loads a
register with a constant. Six of them are in the registers, six in the spy, and one is the
reset of the exchange's new delay line. The first draw had only the registers as its path and
a count of 4, and it gave rows 84 and 85. The count of 8 adds two control rows on the spy, 86
and 87, and still no datapath row. The control unit, the monitor and the exchange are also
among the paths of earlier features, whose lines held these until the repairs were named, and
they now belong to the repairs alone.

The third spy repair gates the lanes during a capture as at every other time outside a playback
and the hold, keeps each lane's live flag following the headers through a capture, and has the
capture record the gated words. It is named ``spygate`` and drawn with

.. code-block:: sh

   dv/mutants/draw.py --feature spygate --count 4

Its RTL before the change is that of ``e40d1cf``, and its one path is the spy. The diff since
then gives six mutable lines, five control and one datapath, and the assertion it added sits in
the part that synthesis does not read. The live flag's register and its clear at a playback's
start moved in the file with the change, so the clear is one of those six lines and no longer
belongs to ``spyrun``. The count is that of the first draw of the spy runs, whose path also
held six mutable lines in one file. It gives two control rows, 88 and 89, and one datapath row,
90, on the feature's only datapath line.

Equivalent mutants and waivers
------------------------------

A survivor needs either a test that kills it or a proof that it cannot change the design's
outputs. ``dv/mutants/equivalent.txt`` names the proof of each such survivor, with the top it
is proved on, that top's file list and the modules kept as black boxes. Whenever the mutant
survives, ``run.sh`` repeats the proof on the two copies of the run
(``build/mutants/base-<test>/`` and ``build/mutants/<id>/``, with the work in
``build/mutants/proof/<id>/``), and the row is equivalent only when the proof passes. A black
box is compared at its pins alone, so the script first checks that its source is the same in
both copies. There are three proofs.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - proof
     - method
   * - ``checker``
     - the equivalence checker compares the unchanged copy, read as a reference, with a
       synthesis of the mutated copy, as the sign-off check does (see ``tools/README.rst``)
   * - ``miter``
     - ``dv/mutants/miter.sh`` builds a Yosys miter of the two copies in which each black box
       becomes ports, so both sides share its outputs and the miter compares its inputs. ABC's
       ``dprove`` solves it from the state with every flop at zero, with every input, the reset
       among them, free from the first cycle.
   * - ``shadow``
     - ``dv/mutants/shadow.sh`` requires the two copies to differ in one module, reads the
       mutated one again as ``<module>_mutant`` with the unchanged RTL, and proves the top's
       assertions with SymbiYosys by k-induction at depth 20 (``SHADOW_DEPTH``). The top places
       the module and its mutated copy side by side on the same inputs and asserts that their
       outputs agree wherever the design reads them. The script fails when the top does not
       place the mutated copy, and a timeout (``SHADOW_TIMEOUT``, 300 s) or an undecided
       induction is a failure as well.

We use the checker first. The miter stands in where the checker gives no answer, which it does
when a mutant changes a register value that is never read while it differs, because the
checker then finds no relation between the two copies' registers. The shadow proof is for a
module whose outputs do differ, but only in cycles in which nothing reads them, inside a unit
too large for a miter of two whole copies.

A proof may need a top of its own. When a mutated output is read by one other unit only, the
top is a small harness in ``dv/mutants/`` that connects the two as ``tsk_top`` does and makes
every other output a port, with a file list of the same name.

``dv/mutants/equiv.sh <id> <module> [blackbox...]`` runs eqy on the module from the unchanged
copy and from the mutated one, with assertions left out and the named macros kept as black
boxes. Note that eqy matches registers and RAM pins by name, so it cannot prove a mutant that
changes a reset value or a pin the RAM ignores. Mutant 28 was waived before the proofs above
existed. It is listed in ``dv/mutants/waivers.txt`` with its reason, and at most two rows can
be waived. Mutant 7 was waived as well until its row left the table.

Results
-------

Every row below is from one run of ``make mutants`` (``dv/mutants/run.sh`` on the units of
``dv/mutants/units.txt``) in ``.ci/run`` on a clean clone of release 1.6.3 at commit
``720efb7``, with every core of an 8-core machine. It took 465 s, and the proof of mutant 79
takes most of it. Lines are given as drawn, and most have moved since. Rows 3, 13, 16 and 26 of the first draw left the table because
their lines were rewritten, and a second draw added rows 31 to 34. Rows 35 to 41 are the halo
exchange's own draw, of which row 39 left with its line, rows 42 to 47 are the vertex time's
draw and rows 48 to 53 the out-of-time veto's. Rows 51 and 52 of the veto left with their
lines when the jet finder's window sums moved into one shared module, and a further draw for
the veto added rows 54 and 55. Rows 56 to 62 are the calibration servo's draw, of which row
60 left with its line, rows 63 to 68 the narrow-jet and τ classifier's, and rows 69 to 74 and
82 upset protection's. Rows 75 to 81 replace rows that left in release 1.6, and row 83 the row
that left in release 1.6.1, as described below. Rows 84 to 90 are the draws of the spy repairs.
The classifier joined ``dv/mutants/units.txt`` with its first rows, and the servo with
its own. Release 1.3 had 48 rows, with 43 killed, 3 proved equivalent and 2 waived. Release
1.4 had 54 rows, with 49 killed, and release 1.5 had 60, with 55 killed, 3
proved equivalent and 2 waived, and release 1.6 had 66, of which the 6 servo rows were not
counted because the servo testbench failed unchanged. Rows 86 and 87 moved to lines 215 and 431
with the last spy repair and are still found there. Of the 73 rows now, 67 are killed, 5 are
proved equivalent (46, 47, 49, 75 and 79) and 1 is waived (28).

.. list-table::
   :header-rows: 1
   :widths: 4 8 12 26 25 25 10

   * - id
     - kind
     - test
     - line
     - old
     - new
     - result
   * - 1
     - control
     - unit/ctrl
     - ``ctrl/tsk_ctrl_cfg.sv:52``
     - ``if (write_i.valid) begin``
     - ``if (!(write_i.valid)) begin``
     - killed
   * - 2
     - control
     - unit/jettime
     - ``jettime/tsk_jettime_lane.sv:114``
     - ``pending_q <= 1'b0;``
     - ``pending_q <= 1'b1;``
     - killed
   * - 5
     - control
     - unit/jetfind
     - ``jetfind/tsk_jetfind.sv:200``
     - ``end else if (start) begin``
     - ``end else if (!(start)) begin``
     - killed
   * - 8
     - control
     - unit/monitor
     - ``monitor/tsk_mon_spy.sv:427``
     - ``assign spy_playing_o = state_q == SpyPlay;``
     - ``assign spy_playing_o = state_q != SpyPlay;``
     - killed
   * - 9
     - control
     - unit/rx
     - ``rx/tsk_rx.sv:211``
     - ``if (read_step_q == StepW'(LastSlot)) read_q <= 1'b0;``
     - ``if (read_step_q != StepW'(LastSlot)) read_q <= 1'b0;``
     - killed
   * - 10
     - control
     - unit/acc
     - ``acc/tsk_acc.sv:103``
     - ``select_valid_q <= 1'b0;``
     - ``select_valid_q <= 1'b1;``
     - killed
   * - 11
     - control
     - unit/ctrl
     - ``ctrl/tsk_ctrl_snap.sv:76``
     - ``freezing_d = 1'b1;``
     - ``freezing_d = 1'b0;``
     - killed
   * - 12
     - control
     - unit/monitor
     - ``monitor/tsk_mon_hist.sv:140``
     - ``if (read_row_q == BlockRowW'(r)) begin``
     - ``if (!(read_row_q == BlockRowW'(r))) begin``
     - killed
   * - 14
     - control
     - unit/ctrl
     - ``ctrl/tsk_ctrl_pkg.sv:213``
     - ``end else if (in_window(addr, BaseThrDelayed, ThrEntries)) begin``
     - ``end else if (!(in_window(addr, BaseThrDelayed, ThrEntries))) begin``
     - killed
   * - 15
     - control
     - unit/ctrl
     - ``ctrl/tsk_ctrl_apb.sv:122``
     - ``pready_d = 1'b0;``
     - ``pready_d = 1'b1;``
     - killed
   * - 17
     - datapath
     - unit/rx
     - ``rx/tsk_rx.sv:432``
     - ``assign group_rows[group][row][col] = fill_mask[Lane] ? '0 :``
     - ``assign group_rows[group][row][col] = fill_mask[Lane] ? '1 :``
     - killed
   * - 18
     - datapath
     - unit/monitor
     - ``monitor/tsk_mon_spy.sv:244``
     - ``assign mem_addr = (capture_write || play_read) ? seq_addr : (lut_port ? lut_addr : '0);``
     - ``assign mem_addr = (capture_write) ? seq_addr : (lut_port ? lut_addr : '0);``
     - killed
   * - 19
     - datapath
     - unit/ctrl
     - ``ctrl/tsk_ctrl_pkg.sv:163``
     - ``d = '0;``
     - ``d = '1;``
     - killed
   * - 20
     - datapath
     - unit/out
     - ``sort_out/tsk_out.sv:444``
     - ``out_sof_o   = '0;``
     - ``out_sof_o   = '1;``
     - killed
   * - 21
     - datapath
     - unit/ctrl
     - ``ctrl/tsk_ctrl_timer.sv:80``
     - ``assign flip_steady = boundary && commit_q;``
     - ``assign flip_steady = boundary || commit_q;``
     - killed
   * - 22
     - datapath
     - unit/jetfind
     - ``jetfind/tsk_jetfind_pkg.sv:61``
     - ``scale = longint'(1) << (RingSumW + $clog2(n));``
     - ``scale = longint'(2) << (RingSumW + $clog2(n));``
     - killed
   * - 23
     - datapath
     - unit/rx
     - ``rx/tsk_rx_lane.sv:171``
     - ``assign record_waddr = record_addr(frame_q.slot, 3'(frame_q.words - WordCountW'(FirstRecordWord)));``
     - ``assign record_waddr = record_addr(frame_q.slot, 3'(frame_q.words + WordCountW'(FirstRecordWord)));``
     - killed
   * - 24
     - datapath
     - unit/rx
     - ``rx/tsk_rx_lane.sv:94``
     - ``commit_flags.length = 1'b1;``
     - ``commit_flags.length = 1'b0;``
     - killed
   * - 25
     - datapath
     - unit/jetfind
     - ``jetfind/tsk_jetfind_compact.sv:64``
     - ``eta_q[k] <= RowW'(RowsPerGroup * beat_i.group + k);``
     - ``eta_q[k] <= RowW'(RowsPerGroup * beat_i.group - k);``
     - killed
   * - 28
     - datapath
     - unit/out
     - ``sort_out/tsk_out.sv:226``
     - ``ram_waddr = '0;``
     - ``ram_waddr = '1;``
     - survived, waived
   * - 29
     - datapath
     - unit/out
     - ``sort_out/tsk_out.sv:369``
     - ``4'd6: read_pos = PosW'(2);``
     - ``4'd6: read_pos = PosW'(3);``
     - killed
   * - 30
     - datapath
     - unit/monitor
     - ``monitor/tsk_mon_spy.sv:464``
     - ``lut_rsp_q.err <= 1'b1;``
     - ``lut_rsp_q.err <= 1'b0;``
     - killed
   * - 31
     - control
     - unit/ctrl
     - ``ctrl/tsk_ctrl_regs.sv:72``
     - ``assign write_recover_count = write_i.valid && write_i.regsel == RegRecoverCount;``
     - ``assign write_recover_count = write_i.valid || write_i.regsel == RegRecoverCount;``
     - killed
   * - 32
     - control
     - unit/out
     - ``sort_out/tsk_out.sv:255``
     - ``row_pending_q <= '0;``
     - ``row_pending_q <= '1;``
     - killed
   * - 34
     - datapath
     - unit/monitor
     - ``monitor/tsk_mon_spy.sv:419``
     - ``lane_sof_o   = '0;``
     - ``lane_sof_o   = '1;``
     - killed
   * - 35
     - control
     - unit/xchg
     - ``xchg/tsk_xchg_pkg.sv:74``
     - ``return lane / LaneBlockCols == 0 || lane / LaneBlockCols == LaneBlockRows - 1;``
     - ``return lane / LaneBlockCols == 0 && lane / LaneBlockCols == LaneBlockRows - 1;``
     - killed
   * - 36
     - control
     - unit/xchg
     - ``xchg/tsk_xchg_pkg.sv:58``
     - ``return lane / LaneBlockCols == 0 ? 2 * SideStreams + col : 3 * SideStreams + col;``
     - ``return lane / LaneBlockCols == 0 ? 3 * SideStreams + col : 2 * SideStreams + col;``
     - killed
   * - 37
     - control
     - unit/xchg
     - ``xchg/tsk_xchg.sv:139``
     - ``delay_valid_q <= '0;``
     - ``delay_valid_q <= '1;``
     - killed
   * - 38
     - datapath
     - unit/xchg
     - ``xchg/tsk_xchg_pkg.sv:66``
     - ``return 4 * SideStreams + 2 * high_eta + high_phi;``
     - ``return 5 * SideStreams + 2 * high_eta + high_phi;``
     - killed
   * - 40
     - datapath
     - unit/xchg
     - ``xchg/tsk_xchg_pkg.sv:97``
     - ``source = '0;``
     - ``source = '1;``
     - killed
   * - 41
     - datapath
     - unit/xchg
     - ``xchg/tsk_xchg_pkg.sv:99``
     - ``source.option = NumOptions'(1) << (option - 1);``
     - ``source.option = NumOptions'(1) << (option + 1);``
     - killed
   * - 42
     - control
     - unit/rx
     - ``rx/tsk_rx_vtx.sv:66``
     - ``t_valid_q <= match && vtx_t_valid_i;``
     - ``t_valid_q <= match || vtx_t_valid_i;``
     - killed
   * - 43
     - control
     - unit/rx
     - ``rx/tsk_rx.sv:183``
     - ``if (vtx_done_o) begin``
     - ``if (!(vtx_done_o)) begin``
     - killed
   * - 44
     - control
     - unit/tcorr
     - ``tcorr/tsk_tcorr.sv:49``
     - ``if (cell_start_i) begin``
     - ``if (!(cell_start_i)) begin``
     - killed
   * - 45
     - datapath
     - unit/tcorr
     - ``tcorr/tsk_tcorr_slice.sv:123``
     - ``assign base1 = $signed(TSumW'(rec1_q.time_raw)) - TSumW'(event_time_i);``
     - ``assign base1 = $signed(TSumW'(rec1_q.time_raw)) + TSumW'(event_time_i);``
     - killed
   * - 46
     - datapath
     - unit/monitor
     - ``monitor/tsk_mon_spy.sv:425``
     - ``vtx_t_o = '0;``
     - ``vtx_t_o = '1;``
     - survived, proved equivalent (checker)
   * - 47
     - datapath
     - unit/rx
     - ``rx/tsk_rx.sv:202``
     - ``vtx_t: '0``
     - ``vtx_t: '1``
     - survived, proved equivalent (miter)
   * - 49
     - control
     - unit/jetfind
     - ``jetfind/tsk_jetfind_store.sv:86``
     - ``used_q <= '0;``
     - ``used_q <= '1;``
     - survived, proved equivalent (shadow)
   * - 50
     - control
     - unit/classify
     - ``classify/tsk_classify.sv:91``
     - ``s1_oot_on_q <= cfg_i[tjet_ctx_i.bank].oot_en && tjet_ctx_i.prev_used;``
     - ``s1_oot_on_q <= cfg_i[tjet_ctx_i.bank].oot_en || tjet_ctx_i.prev_used;``
     - killed
   * - 53
     - datapath
     - unit/classify
     - ``classify/tsk_classify.sv:278``
     - ``s3_fjet[j].delayed = s3_late[j] && !s3_oot_cut_q[j];``
     - ``s3_fjet[j].delayed = s3_late[j] || !s3_oot_cut_q[j];``
     - killed
   * - 54
     - datapath
     - unit/classify
     - ``classify/tsk_classify.sv:341``
     - ``s3_fjet[j].vetoed = s3_late[j] && s3_oot_cut_q[j];``
     - ``s3_fjet[j].vetoed = s3_late[j] || s3_oot_cut_q[j];``
     - killed
   * - 55
     - datapath
     - unit/rx
     - ``rx/tsk_rx.sv:436``
     - ``prev_used: 1'b0``
     - ``prev_used: 1'b1``
     - killed
   * - 56
     - control
     - unit/servo
     - ``servo/tsk_servo_ctrl.sv:228``
     - ``free_sub_d   = FreeSubW'(1);``
     - ``free_sub_d   = FreeSubW'(2);``
     - killed
   * - 58
     - control
     - unit/ctrl
     - ``ctrl/tsk_ctrl_timer.sv:269``
     - ``assign servo_drained_o = flight_q == '0;``
     - ``assign servo_drained_o = flight_q == '1;``
     - killed
   * - 59
     - datapath
     - unit/servo
     - ``servo/tsk_servo_ctrl.sv:239``
     - ``ctrl_d.owned = 1'b0;``
     - ``ctrl_d.owned = 1'b1;``
     - killed
   * - 61
     - datapath
     - unit/ctrl
     - ``ctrl/tsk_ctrl_timer.sv:264``
     - ``assign servo_stamp_o = launch_now || sync_launch;``
     - ``assign servo_stamp_o = launch_now;``
     - killed
   * - 62
     - datapath
     - unit/servo
     - ``servo/tsk_servo_ctrl.sv:335``
     - ``assign view_o.locked = ctrl_q.owned || ctrl_s.owned;``
     - ``assign view_o.locked = ctrl_q.owned;``
     - killed
   * - 63
     - control
     - unit/classify
     - ``classify/tsk_classify.sv:254``
     - ``s2_core_ok_q[j] <= s1_jet_q[j].valid && s1_core_ok_q[j];``
     - ``s2_core_ok_q[j] <= s1_jet_q[j].valid || s1_core_ok_q[j];``
     - killed
   * - 65
     - control
     - unit/classify
     - ``classify/tsk_classify.sv:125``
     - ``s1_core_ok_q[j] <= tjet_i[j].e_core >= shape_cfg_i[tjet_ctx_i.bank].tau_et_min;``
     - ``s1_core_ok_q[j] <= tjet_i[j].e_core > shape_cfg_i[tjet_ctx_i.bank].tau_et_min;``
     - killed
   * - 66
     - datapath
     - unit/jetfind
     - ``jetfind/tsk_jetfind_pair_sum.sv:65``
     - ``sum_q <= part_sum[0] + part_sum[1] + part_sum[2];``
     - ``sum_q <= part_sum[0] - part_sum[1] + part_sum[2];``
     - killed
   * - 67
     - datapath
     - unit/classify
     - ``classify/tsk_classify.sv:493``
     - ``run_next.n_narrow_delayed += JetCountW'(fjet_q[j].narrow && fjet_q[j].delayed);``
     - ``run_next.n_narrow_delayed += JetCountW'(fjet_q[j].narrow || fjet_q[j].delayed);``
     - killed
   * - 68
     - datapath
     - unit/jetfind
     - ``jetfind/tsk_jetfind_compact.sv:89``
     - ``cand[j].e_core = cand[j].e_core | ({CoreEW{hit}} & e_core_q[k][i]);``
     - ``cand[j].e_core = cand[j].e_core | ({CoreEW{hit}} | e_core_q[k][i]);``
     - killed
   * - 69
     - control
     - unit/classify
     - ``classify/tsk_classify.sv:391``
     - ``assign scrub_flush = !upset_en_i || mem_init_i.valid || scrub_restart;``
     - ``assign scrub_flush = upset_en_i || mem_init_i.valid || scrub_restart;``
     - killed
   * - 70
     - control
     - unit/servo
     - ``servo/tsk_servo_pass.sv:178``
     - ``diff_q <= count_i.high > count_i.low ? count_i.high - count_i.low : count_i.low - count_i.high;``
     - ``diff_q <= count_i.high > count_i.low ? count_i.high + count_i.low : count_i.low - count_i.high;``
     - killed
   * - 72
     - datapath
     - unit/tcorr
     - ``tcorr/tsk_tcorr.sv:196``
     - ``held = '0;``
     - ``held = '1;``
     - killed
   * - 73
     - datapath
     - unit/monitor
     - ``monitor/tsk_mon_hist.sv:323``
     - ``hist_found[s] = 1'b1;``
     - ``hist_found[s] = 1'b0;``
     - killed
   * - 74
     - datapath
     - unit/ctrl
     - ``ctrl/tsk_ctrl_upset.sv:82``
     - ``pick = '0;``
     - ``pick = '1;``
     - killed
   * - 75
     - control
     - unit/jettime
     - ``jettime/tsk_jettime_seeds.sv:81``
     - ``if (cand_valid_i && (cand_group_i == FirstGroup)) map_seq_q[write_map] <= cand_seq_i;``
     - ``if (cand_valid_i && (cand_group_i != FirstGroup)) map_seq_q[write_map] <= cand_seq_i;``
     - survived, proved equivalent (checker)
   * - 76
     - control
     - unit/monitor
     - ``monitor/tsk_mon_hist.sv:297``
     - ``read_data_q <= '0;``
     - ``read_data_q <= '1;``
     - killed
   * - 77
     - control
     - unit/jettime
     - ``jettime/tsk_jettime_pkg.sv:134``
     - ``return m & slice_mask(en, DoneSliceW);``
     - ``return m | slice_mask(en, DoneSliceW);``
     - killed
   * - 78
     - datapath
     - unit/rx
     - ``rx/tsk_rx_lane.sv:81``
     - ``assign close = cut || dropped;``
     - ``assign close = cut;``
     - killed
   * - 79
     - control
     - unit/jetfind
     - ``jetfind/tsk_jetfind_store.sv:47``
     - ``entry_q <= '0;``
     - ``entry_q <= '1;``
     - survived, proved equivalent (miter)
   * - 80
     - control
     - unit/servo
     - ``servo/tsk_servo_ctrl.sv:202``
     - ``assign stamp_mark = ctrl_s.state == StateAccum && !released;``
     - ``assign stamp_mark = ctrl_s.state == StateAccum && released;``
     - killed
   * - 81
     - control
     - unit/ctrl
     - ``ctrl/tsk_ctrl_cfg.sv:213``
     - ``if (read_sel_i[RegTauEtMin]) read_data_o |= 32'(shape_shadow.tau_et_min);``
     - ``if (!(read_sel_i[RegTauEtMin])) read_data_o |= 32'(shape_shadow.tau_et_min);``
     - killed
   * - 82
     - control
     - unit/servo
     - ``servo/tsk_servo_pass.sv:288``
     - ``else if (take) strobes_q <= strobes_q + 1'b1;``
     - ``else if (take) strobes_q <= strobes_q + 1'b0;``
     - killed
   * - 83
     - datapath
     - unit/ctrl
     - ``ctrl/tsk_ctrl_snap.sv:123``
     - ``assign take_o = take_steady || take_sync;``
     - ``assign take_o = take_steady;``
     - killed
   * - 84
     - control
     - unit/ctrl
     - ``ctrl/tsk_ctrl_regs.sv:160``
     - ``else if (spy_capturing_i) state_d.spy_ran_play = 1'b0;``
     - ``else if (spy_capturing_i) state_d.spy_ran_play = 1'b1;``
     - killed
   * - 85
     - control
     - unit/ctrl
     - ``ctrl/tsk_ctrl_regs.sv:159``
     - ``if (spy_playing_i) state_d.spy_ran_play = 1'b1;``
     - ``if (spy_playing_i) state_d.spy_ran_play = 1'b0;``
     - killed
   * - 86
     - control
     - unit/monitor
     - ``monitor/tsk_mon_spy.sv:213``
     - ``state_q <= spy_play_i ? SpyHold : SpyIdle;``
     - ``state_q <= spy_play_i ? SpyIdle : SpyHold;``
     - killed
   * - 87
     - control
     - unit/monitor
     - ``monitor/tsk_mon_spy.sv:413``
     - ``assign hold = state_q == SpyHold && !spy_write_i;``
     - ``assign hold = state_q == SpyHold && spy_write_i;``
     - killed
   * - 88
     - control
     - unit/monitor
     - ``monitor/tsk_mon_spy.sv:257``
     - ``else if (play_start) live_q <= '0;``
     - ``else if (!(play_start)) live_q <= '0;``
     - killed
   * - 89
     - control
     - unit/monitor
     - ``monitor/tsk_mon_spy.sv:248``
     - ``assign live_valid = lane_valid_i & live_now;``
     - ``assign live_valid = lane_valid_i | live_now;``
     - killed
   * - 90
     - datapath
     - unit/monitor
     - ``monitor/tsk_mon_spy.sv:249``
     - ``assign live_sof   = lane_sof_i & live_now;``
     - ``assign live_sof   = lane_sof_i | live_now;``
     - killed

Mutant 28 changes the default write address of the output frame RAM from 0 to 127. The default
only applies while ``ram_we`` is low, and the RAM takes no address then, so no frame changes.

Row 39 was drawn on the ``stream`` field of a lane's select, which no output used. The field
was then removed from the RTL, so the row left the table with its line, and a further draw
for the unit added row 41.

Mutant 46 sets the spy's vertex time output to all ones instead of zero during a playback, in
the cycles that send no recorded vertex. The time-valid output is low in those cycles. The
receiver's vertex capture is the only reader of that output, and it takes a time only with its
valid bit, so nothing after it changes. The spy's own port does change, but the interface
specification leaves the vertex time open while its valid bit is low, so no monitor test can
rightly expect zero there. The checker proves ``tsk_mutant_spy_vtx``, the spy with the capture
behind it, equivalent in a few seconds, and on ``tsk_mon_spy`` alone it reports the
difference.

Mutant 47 loads all ones instead of zero into a slot's vertex time at a launch. The same load
clears the slot's time-valid bit, and the only write that sets that bit, at the end of the
crossing's window, also writes the time. The event time reads the slot's time only while the
bit is set, so the loaded value never reaches it. The slot registers of the two copies do
differ while the bit is low, and the checker gave no answer, from reset or from any start, on
all of ``tsk_rx`` or with the lanes as black boxes, within budgets of 600 s to 1,200 s. The
miter of ``tsk_rx``, with the 36 lanes as black boxes, is proved in about 30 s. The same miter
reports the killed mutants 42 and 43 as not equivalent.

The three classifier mutants are killed by the testbench's own checks of the jet flags and the
summary counts, and the classifier's assertions fail on them as well.

Row 60 of the servo's draw cleared the copy flag that the controller set when an unsynchronized
copy pass started. The engines take the copy mode from the start pulse itself, and nothing read
the flag during that pass, so the mutant survived and the checker found a difference only at
the controller's own ports. The assignment was removed from the RTL as dead, the row left the
table with its line, and a further draw added row 62. Row 62 first survived as well, because
the servo testbench did not yet check the offset lock of its view, and the testbench now checks
it in every cycle.

Seven rows left the table in release 1.6 because their lines are gone. Upset protection
rewrote the lines of rows 6, 33, 48 and 57. The output unit's head load flag (row 6) and the
control timer's flight count (row 33) became fields of state kept in three copies, the
classifier's early flag (row 48) now takes its time-valid bit from a local signal, and the
servo's offset address in time correction (row 57) became one branch of a choice among the
servo, the LUT port, memory initialization and the scrubber. Rows 4 and 7 had been moved by
hand into the monitor's shared increment pipeline (``tsk_mon_increment.sv``), and row 64 into
the merged plane module (``tsk_jetfind_plane.sv``), when their code was reorganized. A row
follows its line only within its own file, so these three went back to the lines they were
drawn on, which are gone, and they left the table as well. Row 4's statement is also gone
from the increment pipeline, which gained a stage for the decoder. Row 7 was waived, and its
waiver left with it.

A main draw added rows 75 to 78 in place of rows 4, 6, 7 and 33, so the main draw has 15 rows
of each kind again. The main draw cannot be held to one unit, so these rows lie in jet timing,
the monitor and the receiver. Rows 48, 57 and 64 belonged to the veto, the servo and the
narrow-jet draws, and further draws of those features added rows 79, 80 and 81.

The rows of upset protection are 69 to 74 and 82. Mutant 69
flushes the classifier's scrubber while upset protection is on instead of off, and the
classifier testbench reports a write-back that the scrubber never held and words that are
never repaired. Mutant 70 adds the two counts of the servo pass engine's difference instead of
subtracting them, and the servo testbench finds wrong offsets written. Mutant 72 makes time correction see every scrubber as holding
its write-back, and the time correction testbench finds words repaired after 0 cycles. Mutant
73 no longer reports a histogram word with a double upset, and the monitor testbench finds no
word where it expects one. Mutant 74 starts the choice of the lowest upset word at all ones,
so ``UPSET_LOC`` reads ``0x807fffff`` after reset and the control testbench expects 0.
Mutant 71 inverted the key compare of the increment pipeline's second forward and failed its
assertion ``a_inc_chain2`` in the monitor testbench. A timing change then replaced that compare
with a one-hot forward select, so the row left the table with its line and a further draw
added row 82. Mutant 82 stops the servo pass engine's strobe count, and the assertion
``a_pass_covers`` fails at the end of every pass.

Row 27 left the table in release 1.6.1 because its line is gone. It dropped the flip term from
the timer's view of COMMIT, and that view now also clears at a steady swap, so the line reads
differently. A main draw added row 83 in its place, on the snapshot unit of control. Mutant 83
takes no snapshot at a synchronizing launch, and the control testbench finds the snapshot bit
missing from the context of that crossing 0.

Mutants 84 and 85 break the flag that keeps which run the monitor reported last
(``spy_ran_play``). Mutant 84 sets it during a capture as well, so every done pulse ends a
playback, and the control testbench finds ARM still set after a capture's done. Mutant 85 never sets it, so every done pulse ends a capture, and the testbench finds
PLAY still set after the playback's done.

Mutants 86 and 87 break the lane hold after a playback. Mutant 86 swaps the states that follow
a playback, so one that PLAY still asks for at its end leaves no hold and one that it no longer
asks for leaves a hold. Mutant 87 inverts the write term of the hold, so during the hold a lane
passes every header it sees, and in the cycle of the write that ends the hold every lane is
idle. The monitor testbench finds both in the hold after its first playback, where a lane shows
a header although every lane must be idle.

Mutants 88 to 90 break the live gating of the lanes. Mutant 88 clears every live flag in each
cycle but a playback's start, so outside a playback a lane passes only the words that carry a
header. Mutants 89 and 90 mark every word of a live lane as valid, or as a start of frame,
whatever the lane sends. The monitor testbench finds all three in its lane check in the first
cycles after reset, where the lanes it passes do not match the lane inputs.

The servo rows (56, 59, 62, 70, 80 and 82) are killed by the servo testbench, which passes
on the unchanged RTL since its view check expects the freeze to end in the cycle in which a
playback ends.

Mutant 75 loads the sequence count of a jet timing seed map with every candidate beat but the
first of its crossing, instead of the first alone. Every beat of a crossing carries the same
count, and the crossing's last beat comes before its lookup, so the map holds the right count
whenever it is looked up. Only an assertion reads that register, so synthesis removes it and
the seed maps' outputs cannot change. The checker proves ``tsk_jettime_seeds`` equivalent in
a few seconds, and it reports a copy in which a map row takes the wrong group as not proved.

Mutant 79 resets the entry bits of the jet finder store's beat pipeline to one instead of zero.
The same reset clears the valid bits that travel beside them, and every read of an entry bit
(the tag, the used bits, the map read and its lane mask) is qualified by the valid bit of its
stage, which is set only together with an entry taken from a beat. The reset value therefore
never reaches an output. The checker gave no answer on ``tsk_jetfind_store`` within ten
minutes, because it found no relation between the two copies' registers. The miter of the
store alone proves it in 135 s to 160 s, after about five minutes of reading the two copies
and building the miter. The same miter reports a copy that inverts the entry bit taken from a
beat as not equivalent.

Mutant 49 sets both previous-crossing-used bits of the jet finder's store to one at reset
instead of zero. A bit is written by the first beat of each crossing of its entry, a cycle
before that crossing's first read of the store. At the jet finder's own ports the mutant does
differ, since the candidates' context shows the bit of an unwritten entry while no candidate
is valid. The specification leaves the context open in those cycles, and the unit test checks
it only with valid candidates, so no test can rightly kill the mutant.

The shadow proof places the unchanged store and the mutated one side by side in
``dv/mutants/tsk_mutant_jetfind_prev.sv``, next to a whole jet finder whose beats and contexts
both stores take. The store's inputs never depend on its outputs, and the used bits are read
in two places only: by the map read (``read_used``) and through ``prev_used_o`` into the
candidates' context. The top asserts that ``read_used`` is the same in both stores in every
cycle, and that the bit of the outgoing beat's entry is the same whenever a candidate beat is
valid. The previous map therefore reaches the second sum plane unchanged, and the context
differs only while no candidate is valid. The sorter takes the context with its first
candidate beat, and jet timing reads only its sequence count, so nothing after the jet finder
changes.

The jet finder's beats come from a source in the top. A crossing is groups 0 to 7 in
consecutive cycles, and the next one may start in any cycle after group 7. Rows, contexts and
settings are free, and so are the rows written to the two stores. This covers what the
receiver sends, which its own proof shows to be groups 0 to 7 in the eight cycles from each
readout and no other beat (``a_et_beats`` in ``dv/formal/tsk_rx_formal.sv``, with its twin in
``dv/formal/tsk_rx_props.sv``), with readouts at least 11 cycles apart. The source matters:
when it may follow group 7 with any other group, the proof finds a difference at step 15,
where a crossing of the other entry reads the map before its bit was written.

Reset is asserted in the first cycle and free afterwards. Five more assertions state that the
beat position and tag registers agree in the two stores. The proof passes by k-induction at
depth 20 with yices in about 40 s, most of it spent reading the jet finder. The induction
fails at depth 12, because a candidate beat leaves the jet finder 14 cycles after it arrives,
and passes from depth 16. A copy of the store that writes the inverted bit fails the base case
at step 7.

We first tried a miter of the receiver, jet finder and sorter with the receiver's lanes, the
second sum plane and the sorter's beat sort and merges as black boxes. It has about 66,500
flops, and ``dprove`` gave no answer within 1,800 s. Without the receiver, Yosys still takes
about six minutes to read each copy, because the whole datapath stays in the miter, which is
too long for ``make mutants``.
