Code coverage
=============

We measure line and branch coverage of the RTL with Verilator over every unit testbench and
every top-level test, and count the cover points of the test plan in the same runs. The tests
are built a second time with ``--coverage-line`` and ``--coverage-user`` under
``$(BUILD)/cov/``, so the builds of ``make test`` are left alone, and each test writes its own
coverage data. A chip-level test writes one file for each of its four blocks. The data of all
tests and blocks is then merged with ``verilator_coverage``.

Verilator counts two kinds of points in procedural code, and we report both as it reports them.
A line point is a block of statements that run together, so one point can stand for several
source lines. A branch point is one arm of an ``if``, a ``case`` or a ``?:``, including the arm
of an ``if`` that has no ``else``. Continuous assignments without ``?:`` and the action blocks
of assertions carry no point.

Running it
----------

``make coverage`` builds and runs the tests, ``NPROC`` at a time, and then runs
``dv/coverage/report.sh``. It prints a table with the line and branch figures of each folder of
``rtl/`` and of the whole RTL, the files with the lowest figures, the exclusions and the hit
count of every cover point. It fails when the total is below ``COV_TARGET`` for lines or for
branches, or when a cover point is never hit or missing from the data. The target is 90%, the
customer's figure.

The tests are the testbenches under ``dv/unit/`` with ``SEED`` (1 by default), and the tests of
``dv/top/tests.txt`` with the seed given there. The model self-test of that list runs without the
RTL and is skipped. A test that fails still counts, and the report names it, because
``make test`` is the place that judges the tests. A test that leaves no coverage data, which is
what a crash or a run past ``TEST_TIMEOUT`` does, fails the run, and so does a chip-level test
that leaves out the file of any of its blocks.

The unit models and the simulator's own library in each unit build are compiled without
optimization, because the unit tests run for seconds and the instrumented models are large.
The top model is compiled at ``-O1`` to shorten its build, which is the longest step of the
run.

The report folder ``$(BUILD)/cov/report/`` contains the following files.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - file
     - contents
   * - ``units.txt``
     - the printed table
   * - ``files.txt``
     - the same figures for every RTL file, lowest first
   * - ``excluded.txt``
     - every exclusion with the number of points it removes
   * - ``cover.txt``
     - every cover point with its hit count over all tests
   * - ``annotate/``
     - the RTL sources with the count of every point, where ``%000000`` marks a point never hit
   * - ``rtl.dat``
     - the merged RTL data, which ``verilator_coverage --report summary`` reads
   * - ``rtl.info``
     - the same data in lcov format, for ``genhtml``

For the points of one line, ``verilator_coverage --annotate-points --annotate DIR rtl.dat``
lists each point with its kind and count.

How the data is merged
----------------------

Verilator keeps a point for each instance, named by its hierarchy, and names the module copy of
each parameter set (``tsk_out__O106``). The unit testbench and the top also give the same module
different names (``tb_acc.u_dut`` and ``tsk_top.u_acc``). The script drops the hierarchy and the
parameter suffix before the final merge, so a point of the source counts once, and it is covered
when any instance in any test reaches it. Only points in files under ``rtl/`` are kept.

The top harness owns its ``VerilatedContext`` and never writes coverage, and it reads no
plusargs. For the coverage build we bind ``dv/coverage/tsk_cov_write.sv`` into ``tsk_top``. Its
final block writes the context's counters to the file that the harness names, in the working
folder, and every top test runs in a folder of its own. A block-level test writes
``coverage.dat``. A chip-level test runs four models, each with a context of its own, and the
harness names their files after the blocks (``coverage_A.dat`` to ``coverage_D.dat``). The
Makefile takes the tests whose names begin with ``chip_`` as chip-level tests and expects the
four files from them, and ``coverage.dat`` from every other test, so a test in the wrong group
fails the run on a missing file. Every block is merged like a test of its own.

Cover points
------------

The cover points are listed in the test plan (section Cover points). They are SVA
``cover property`` statements in ``dv/coverage/tsk_cover_points.sv``, one small module per RTL
module, bound into it by a ``bind`` with its port connections taken from the module's own
signals. The file is compiled into the coverage builds only and never into the RTL file lists.
A bind whose target is missing from a unit testbench is ignored, so the same file serves every
build. The report takes the list of points from that file, sums the hits of every instance in
every test, and fails when a point has no hit or does not appear in the data.

Exclusions
----------

``dv/coverage/exclusions`` lists what is left out of the figures, each entry followed by its
reason. An entry is a path prefix, or a file with a line range (``file:first-last``) that drops
the points whose line lies in the range. A line without a reason fails the run, and so does an
entry that matches no point, so a range that has drifted after an edit is noticed. A range must
be moved with the code it names.

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - entry
     - points
     - reason
   * - ``rtl/common/sim/``
     - 16
     - behavioural models of the RAM macros, which stand in for the hard macros and are not
       synthesized
   * - ``rtl/sort_out/tsk_out.sv:88-109``
     - 8
     - ``crc_step``, ``crc_masks`` and ``crc_init_term`` only compute localparams, so they run
       at elaboration and never in simulation
   * - ``rtl/jettime/tsk_jettime_lane.sv:54-54``
     - 2
     - ``Held`` is 1 in this design, so ``slot_of`` never takes its arm for a deeper capture
       buffer
   * - ``rtl/common/tsk_carry_save.sv:17-36``
     - 6
     - ``rows_after`` and ``num_levels`` only compute the localparams of the reducer's
       levels, so they run at elaboration
   * - ``rtl/jettime/tsk_jettime_mom_add.sv:21-35``
     - 7
     - ``field_width`` and ``field_lo`` only give the widths of localparams and generate
       loops and the operand of an elaboration check, so they run at elaboration
   * - ``rtl/acc/tsk_acc_lane.sv:110-124``
     - 7
     - the same two functions in the accumulator lane
   * - ``rtl/common/tsk_secded_dec.sv:59-61``
     - 4
     - the failure actions of the decoder's two immediate assertions, which run only when an
       assertion fails
   * - ``rtl/monitor/tsk_mon_increment.sv:70-93``
     - 4
     - ``unit_code`` and ``run_codes`` only compute the localparam ``RunCodes``, so they run at
       elaboration

Results
-------

The figures below come from the report of ``make coverage`` in a run of ``.ci/run`` on a
clean clone of release 1.6.3 (commit ``720efb7``), over the 15 unit testbenches and 110
top-level tests, six of them on a chip of four blocks, with every block of those six counted.
Every test passed but ``upset_servo``, whose data count as for any other test.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20

   * - folder
     - line points
     - branch points
   * - ``rtl/acc``
     - 100% (30/30)
     - 100% (38/38)
   * - ``rtl/classify``
     - 100% (77/77)
     - 100% (114/114)
   * - ``rtl/common``
     - 100% (34/34)
     - 100% (44/44)
   * - ``rtl/ctrl``
     - 100% (81/81)
     - 98.9% (263/266)
   * - ``rtl/jetfind``
     - 100% (89/89)
     - 100% (60/60)
   * - ``rtl/jettime``
     - 100% (101/101)
     - 100% (118/118)
   * - ``rtl/monitor``
     - 100% (129/129)
     - 99.5% (215/216)
   * - ``rtl/rx``
     - 100% (51/51)
     - 100% (106/106)
   * - ``rtl/servo``
     - 98.1% (53/54)
     - 99.1% (107/108)
   * - ``rtl/sort_out``
     - 100% (104/104)
     - 100% (128/128)
   * - ``rtl/tcorr``
     - 100% (62/62)
     - 100% (66/66)
   * - ``rtl/top``
     - 100% (2/2)
     - 100% (4/4)
   * - ``rtl/weight``
     - 100% (39/39)
     - 100% (66/66)
   * - ``rtl/xchg``
     - 100% (11/11)
     - 100% (16/16)
   * - total
     - 99.9% (863/864)
     - 99.6% (1,345/1,350)

The line point and branch point of ``rtl/servo`` that were never hit are the default of the
case that gives the phase of the software view in ``tsk_servo_ctrl``. The controller's eight
states fill its 3-bit state, so no value reaches it.

Four more branch points were never hit, and all are kept in the figures because they are real
logic. Two are arms of ``lower`` in ``tsk_ctrl_upset``, which picks the lower of two upset
locations. The others are the saturation of ``SNAP_SKIPPED`` at 2³²−1 skipped orbits
(``skipped_inc`` in ``tsk_ctrl_snap``) and the saturation of a histogram read whose slice
counts add up to more than 24 bits (``read_sum`` in ``tsk_mon_hist``). Neither count can be
reached in a simulation of practical length.

Every one of the 97 cover points was hit, the six of the out-of-time veto, the ten of the
calibration servo and the nine of the shape flags among them. The 17 points of the halo exchange take each
lane's source from the strap in force by the rule of the interface specification, so the
cover file needs nothing from the exchange's package, which the builds of the other units do
not compile. The 16 corner points are bound into ``tsk_xchg``. The point
``c_skew_8_exchange`` is bound into ``tsk_top``, because it needs the receiver's window phase
as well, so only the top-level tests can reach it.

In that run ``make coverage`` ran beside ``make test`` on an 8-core machine, and the whole of
``.ci/run`` took 31 minutes 51 s. The coverage tests took 1,352 s of it, 667 s of which went to
the build of the top harness.

Release 1.1 counted only the first block of each chip-level test, because all four blocks
wrote the same coverage file. Each block now writes a file of its own, and the figures above
merge all of them. On the RTL of release 1.1 the merge gave the same line and branch figures
and added hits, most of all to the corner points of the exchange (``c_lane0_eta`` 1,392
against 248 from the first blocks alone, ``c_skew_8_exchange`` 3,780 against 1,438).
