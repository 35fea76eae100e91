Torsk-L1T layout
================

The whole design is about 1.6 million cells after synthesis, far more than one run of the
layout flow takes, so we lay it out one unit at a time. A unit is one of the modules that
``rtl/top/tsk_top.sv`` instantiates, and every unit goes through the same flow settings
(``syn/config.mk``) and the same constraints (``syn/constraints.sdc``) on ASAP7. The
flow is the stock OpenROAD-flow-scripts, with the router running every stage after
synthesis. Which tool runs each step is given in Team tools, section Steps.

Running the layout
------------------

``make pnr`` synthesizes every unit on its own and lays out each unit of at most 40,000
cells. ``make pnr UNIT=classify`` does one unit. The unit names are those of the file
lists: ``acc``, ``classify``, ``ctrl``, ``jetfind``, ``jettime``, ``monitor``, ``out``,
``rx``, ``sort``, ``tcorr`` and ``weight``. Each unit works in ``build/pnr/<unit>/``, and
the target ends with one line per unit. The flow's reports are in
``build/pnr/<unit>/flow/reports/asap7/tsk_<unit>/base/``.

A unit past 40,000 cells is listed as skipped. That does not fail ``make pnr``, but
asking for such a unit with ``UNIT`` does. Any other unit fails the target unless all of
the following hold after routing:

* every net is routed (``design_is_routed``)
* the detailed router leaves no violation, both in its DRC report and in the last
  violation count of its log, and the two agree
* setup and hold slack are at least 0 at both corners, from the parasitics that the
  flow extracts with the platform's RC rules

A figure that is missing, such as a report the flow did not write, also fails the unit.
The flow stops on its own if it cannot place, route or extract, and the unit fails then
too.

How a unit is built
-------------------

Synthesis reads ``rtl/common/common.f`` and the unit's own list, at the slow corner. The
RAMs stay macro instances, timed by their Liberty models (``fakeram7_256x34``,
``fakeram7_2048x39`` and ``fakeregfile_64x64``), and the flow places them with its macro
placer. The netlist goes to the flow as ``SYNTH_NETLIST_FILES``, with ``DESIGN_NAME`` set
to the unit's top.

.. list-table::
   :header-rows: 1

   * - setting
     - value
   * - core utilization
     - 40 %, square core, 2 um margin
   * - placement density
     - 0.60
   * - macro halo
     - 2 um
   * - corners
     - WC (SS cells, 0.63 V, 100 C) and BC (FF cells, 0.77 V, 25 C)
   * - hold repair margin
     - 20 ps
   * - cores per run
     - 3

The hold margin is there because the detailed route shifts short paths by a few ps. With
no margin, ``classify`` ended at -0.1 ps of hold slack at BC.

The constraints hold for the top and for every unit, whose ports are named alike.

.. list-table::
   :header-rows: 1

   * - constraint
     - value
   * - ``clk_i`` period
     - 2,270 ps (440 MHz), 40 ps uncertainty
   * - input delay, every input but ``clk_i``
     - 1,000 ps max, 100 ps min
   * - output delay, every output
     - 1,000 ps max, 100 ps min
   * - input drive and output load
     - ``BUFx2_ASAP7_75t_R``, 2 fF

At the top, ``rst_ni`` only clears the reset synchronizer, so its paths are false there.
A unit takes its reset from that synchronizer, so in a unit ``rst_ni`` is timed like any
other input, including the recovery and removal checks of the registers it clears.

Results
-------

The figures below come from one run of ``make pnr``, which took 37 minutes on three cores,
except those of ``ctrl`` and ``tcorr``. These two units changed after that run and were laid
out again alone (``make pnr UNIT=ctrl`` and ``make pnr UNIT=tcorr``). The rows of the
monitor's tops come from ``make pnr LAYOUT_TOPS="out mon_slice mon_hist mon_spy mon_small"``
and that of ``out`` from ``make pnr LAYOUT_TOPS=out``, both after the RAM wrapper moved to
the 64 x 64 register file and the hold repair after clock tree synthesis
(``syn/cts_hold.tcl``) came in. Cells after layout include the buffers, clock tree and hold
buffers that the flow adds, and leave out fillers, decaps and taps. The area counts the RAM
macros, and the utilization is that area over the core area. Slacks are the worst of each
corner, in ps, and a positive number is met. The time is that of the whole unit, synthesis
included.

.. list-table::
   :header-rows: 1

   * - unit
     - cells, synthesis
     - cells, layout
     - area (um²)
     - utilization
     - die (um)
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - router DRC
     - time (s)
     - verdict
   * - ``classify``
     - 5,179
     - 10,701
     - 5,732
     - 43.9 %
     - 118.5
     - 501.7
     - 40.4
     - 890.5
     - 3.0
     - 0
     - 191
     - passed
   * - ``ctrl``
     - 5,721
     - 8,832
     - 1,158
     - 50.6 %
     - 52.0
     - 54.0
     - 46.6
     - 144.0
     - 18.0
     - 0
     - 180
     - passed
   * - ``sort``
     - 28,402
     - 38,047
     - 5,008
     - 48.2 %
     - 106.1
     - 448.9
     - 70.2
     - 870.2
     - 14.9
     - 0
     - 361
     - passed
   * - ``tcorr``
     - 11,814
     - 37,070
     - 105,527
     - 40.9 %
     - 512.0
     - 17.8
     - 70.2
     - 716.2
     - 3.3
     - 0
     - 412
     - passed
   * - ``out``
     - 12,786
     - 20,426
     - 4,846
     - 46.2 %
     - 106.7
     - 222.9
     - 48.9
     - 627.2
     - 16.1
     - 0
     - 107
     - passed
   * - ``mon_slice``
     - 1,980
     - 4,267
     - 3,263
     - 42.1 %
     - 92.2
     - 67.3
     - 49.0
     - 150.3
     - 15.7
     - 0
     - 86
     - passed
   * - ``mon_hist``
     - 33,613
     - 72,650
     - 58,327
     - 41.9 %
     - 377.4
     - 373.4
     - 52.5
     - 853.8
     - 12.6
     - 0
     - 349
     - passed
   * - ``mon_spy``
     - 4,801
     - 10,947
     - 30,477
     - 40.8 %
     - 277.5
     - 269.1
     - 76.4
     - 638.3
     - 14.6
     - 0
     - 181
     - passed
   * - ``mon_small``
     - 8,455
     - 16,179
     - 19,351
     - 41.4 %
     - 220.4
     - 457.3
     - 62.4
     - 795.2
     - 14.8
     - 0
     - 126
     - passed

Every die is square. Every net was routed in each unit that reached the final report, and
the flow also wrote the merged GDS of each. Neither the flow's KLayout DRC nor LVS was run.

Units not laid out
------------------

These units are past 40,000 cells after synthesis, so ``make pnr`` skips them. The counts
are from the same run, except that of ``weight``, which is from its synthesis for ``make
equiv`` after its last change. ``jettime`` has changed since its count was taken. That of
``monitor`` is from its synthesis after the RAM change, as given in Layout of the monitor.

.. list-table::
   :header-rows: 1

   * - unit
     - cells, synthesis
   * - ``acc``
     - 647,856
   * - ``jettime``
     - 535,805
   * - ``rx``
     - 176,668
   * - ``jetfind``
     - 88,041
   * - ``monitor``
     - 80,660
   * - ``weight``
     - 49,426

No reduced-size build of these units exists yet, and none of
their sub-modules is set up as a layout top, so none of them has been laid out. The top itself is not laid out either.

Layout of the monitor
---------------------

The monitor has 80,660 cells after synthesis with the 64 x 64 register file (``make pnr``
with a row for ``tsk_monitor``, which stops at the cell limit). It is laid out through four
rows of ``syn/layout_tops.txt``, which together hold every module of ``rtl/monitor/``.

.. list-table::
   :header-rows: 1

   * - top
     - module
     - parameters
     - contents
   * - ``mon_slice``
     - ``tsk_mon_hist_slice``
     -
     - one histogram slice, with 12 register-file macros
   * - ``mon_hist``
     - ``tsk_mon_hist``
     -
     - all 18 slices, the bank roles and the clear passes, with 216 register-file macros
   * - ``mon_spy``
     - ``tsk_mon_spy_layout``
     - ``BuiltLanes=2``
     - the spy at its full depth of 32 crossings, with the memories of every lane (78
       macros), and two lanes at the ports
   * - ``mon_small``
     - ``tsk_monitor_layout``
     - ``BuiltLanes=2 SpyDepth=16``
     - the monitor's flag and error counters, snapshots and LUT decode for two lanes, one
       histogram slice and the spy at half depth (51 macros)

``tsk_monitor`` takes a parameter ``BuiltLanes``, 36 by default. Below that, the error
counters of the lanes above it stay at zero and only the histogram slices of the built lanes
exist (``BuiltSlices`` of ``tsk_mon_hist``). Everything else is built at full size.

The spy hands the lane words, the vertex and its playback choice to the receiver in the same
cycle. Laid out alone under the unit constraints, such an input-to-output path gets 230 ps.
``tsk_mon_spy`` alone missed setup at WC by 361.5 ps from ``launch_xing_i`` to
``lane_data_o``. It also missed hold by 224.6 ps, because the same lane inputs need about
340 ps of delay to meet hold at the memory macros, whose clock arrives 350 ps after
``clk_i``.

The monitor alone failed in the same way. We first added wrappers in ``syn/`` that register
the inputs reaching the outputs, as the top's input stage does for the lanes. Before the
hold repair of ``syn/cts_hold.tcl`` came in, with all 36 lanes at the ports the hold repair
had about 1,800 input bits to delay, reached its buffer limit and left the spy with -406.9
ps of hold at WC. With six lanes it still left -108.1 ps. The wrappers now register every
input, so hold repair delays one short path per input bit, and put two lanes at the ports.
Both tops then meet every check. The lanes left out keep their memories, which the LUT bus
reaches, but a capture does not write them and their playback outputs stay open.

Failures and fixes
------------------

``tcorr`` first missed setup at WC by 33.0 ps on a path from the t0 of ``cfg_i`` to a
slice register. The clock reaches the registers 480 ps (WC) after ``clk_i`` while an input
may change 100 ps after the edge, so hold repair delayed every short path from an input
with chains of hold buffers shared between slices. The unit now registers t0 once at its
edge, and the run above meets every check.

``out`` first failed with 456 router violations (449 on M4, 18 shorts) along the pin
edges of the ``fakeregfile_128x64`` macros of ``u_frames``. The extraction then refused the
layout, so the flow stopped in its final report without timing figures. In that macro's LEF
the M4 signal pins end 0.024 um from the macro's own M4 power straps, which are 0.096 um
wide, and 131 of its 210 signal pins lie nearer to a strap than the 0.072 um that the
technology asks between wide M4 and other metal. Every violation was at one of the four
macros that the placer had mirrored (MY). There the router dropped the V4 via of each pin
on an M5 track 2 to 28 nm inside the pin edge, and the via's M4 enclosure came within
0.023 um of a strap or overlapped it. The fifth macro, placed R0, had a track 1 nm outside
its pin edge and routed clean.

We tried the following on the same netlist, with ``make pnr LAYOUT_TOPS=out`` and the
setting given on the command line.

.. list-table::
   :header-rows: 1

   * - attempt
     - router violations
   * - ``MACRO_PLACE_HALO = 5 5``, in an earlier run of the flow by hand
     - 450
   * - ``VIA_IN_PIN_MIN_LAYER`` and ``VIA_IN_PIN_MAX_LAYER`` at M4
     - 456, with 301 vias left standing out of their pins
   * - every macro moved by up to 22 nm after macro placement (``POST_MACRO_PLACE_TCL``), so
       that an M5 track lies 1 nm outside its pin edge
     - between 3 and 21 while routing, all at the pins of one macro, and not closed when we
       stopped the run after 24 minutes (31 iterations)
   * - ``fakeregfile_64x64`` in place of ``fakeregfile_128x64``
     - 0, and the unit passed in 85 s

The 64 x 64 register file keeps every signal pin 0.072 um from its straps, so
``tsk_ram_1r1w`` now tiles it, one word per macro row with the write mask tied high. ``out``
takes ten macros instead of five, and a histogram bank of 256 x 24 bits four instead of two.
We first packed words of 32 bits or less two or more to a row, each written under its own
part of the write mask. Synthesis, which does not buffer, then missed the clock by 3.45 ns
at the mask pins of a histogram slice, because a mask decoded from the address drives every
mask pin of its word slot, so the packing was taken out again. The RAM unit test covers the
new tiling (four and sixteen macros deep, words over two and three macros, and a single tile
of fewer than 64 rows), and the unit tests of ``ram``, ``out`` and ``monitor`` pass. So do
the proofs of ``tsk_out.sby`` and ``tsk_rx.sby``, whose scripts read the model file.

The fakeram7 macros have the same 0.024 um gap at their pin edges, yet they routed clean in
every layout so far, with up to 78 of them in ``mon_spy``. We have not found why, so a new
placement of one of them can still run into this.

Equivalence of the routed netlists
----------------------------------

``make equiv`` proves that the netlist at the end of the flow
(``flow/results/asap7/<module>/base/6_final.v``) does what the RTL of its module says, at
the parameters of its row in ``syn/layout_tops.txt``. It checks every layout top of the
table, or those that ``LAYOUT_TOPS`` names, and reads the layouts in ``PNR_DIR``, which is
``build/pnr`` unless given. A layout made in another build folder is checked in place, for
example with ``make equiv LAYOUT_TOPS=sort PNR_DIR=<folder>/pnr``. A top needs a layout
that has ended and a final netlist. A layout that failed its checks still has one if the
flow reached its last step, and the result line of the check carries the layout's verdict
beside its own.

The checker is guided by the inner stages of synthesis, which ``make pnr`` does not keep.
We synthesize the top again with the settings of ``make pnr``. Synthesis is deterministic,
so that netlist must equal the one the flow was given (``1_2_yosys.v``) byte for byte, and a
top whose netlist differs fails without a proof. That is also what happens when the RTL or
the table row has changed since the layout. Synthesis and the reference read one copy of the
sources, taken as the check starts.

The routed netlist contains the buffers, resized cells, clock tree, hold buffers and tie
cells that the flow adds. These are library cells with a function, so the checker reads them
as they are. Fillers, taps and decaps have no function, and the flow already leaves them out
of the final netlist. One that still turns up is dropped from the checked copy only if its
LEF gives it supply pins alone and the instance connects no signal. Any other cell without a
timing model makes the check refuse the netlist.

The RTL and the netlist are compared on the one clock ``clk_i`` with registers that need
not pair one to one, and every power-up state of the netlist must act as some power-up
state of the RTL. An x in the RTL must be matched whatever value it stands for. With
``EQUIV_X=dont_care`` an x may stand for any value instead, and a pass is then written as
``passed-x-dont_care``, which does not pass the target. The RAM macros are black boxes
compared at their pins.

Only a proof passes. A difference, no answer within the budget of 1,200 s
(``EQUIV_WALL``), a time-out, a missing layout, netlist or source file, a failed synthesis
or reference, or a synthesis netlist that differs from the flow's all fail the target. The
tops run three at a time on one thread each (``SIGNOFF_JOBS``, ``SIGNOFF_THREADS``). Each
top works in ``build/signoff/equiv/<name>/``, and its result line gives the verdict, the
layout's verdict, the cells of synthesis and of the routed netlist, the physical-only cells
dropped and the times. The checker's own words are in Team tools, section Sign-off checks.

The table gives one run of ``make equiv`` for each row of ``syn/layout_tops.txt``, on the
latest layout of that top, checked in place through ``PNR_DIR``. The runs took place one
after another on three threads between 20:10 and 20:16 UTC on 2026-12-20, each on the
sources as they stood when it started. Cells of synthesis are those of the rerun, and
routed cells count every instance of the final netlist. No physical-only cell was found in
any final netlist. Times are wall times on a shared machine.

.. list-table::
   :header-rows: 1

   * - top
     - module and parameters
     - layout
     - cells, synthesis
     - cells, routed
     - synthesis (s)
     - check (s)
     - result
   * - ``classify``
     - ``tsk_classify``
     - passed
     - 5,179
     - 10,701
     - 2
     - 8
     - proved
   * - ``ctrl``
     - ``tsk_ctrl``
     - passed
     - 5,687
     - 8,807
     - 1
     - 12
     - proved
   * - ``out``
     - ``tsk_out``
     - passed
     - 12,786
     - 20,025
     - 3
     - 43
     - proved
   * - ``sort``
     - ``tsk_sort``
     - passed
     - 28,402
     - 38,047
     - 7
     - 12
     - proved
   * - ``tcorr``
     - ``tsk_tcorr``
     - passed
     - 11,814
     - 37,070
     - 3
     - 7
     - proved
   * - ``acc_lane``
     - ``tsk_acc_lane``
     - passed
     - 14,989
     - 24,538
     - 3
     - 13
     - proved
   * - ``acc_small``
     - ``tsk_acc_layout``, ``BuiltLanes=1``
     - passed
     - 21,493
     - 31,763
     - 5
     - 14
     - proved
   * - ``rx_vtx``
     - ``tsk_rx_vtx``
     - passed
     - 505
     - 982
     - 1
     - 1
     - proved
   * - ``rx_lane``
     - ``tsk_rx_lane``
     - passed
     - 4,578
     -
     - 1
     -
     - synthesis differs, layout older than the RTL
   * - ``rx_small``
     - ``tsk_rx_layout``, ``BuiltLanes=4``
     - passed
     - 20,925
     -
     - 5
     -
     - synthesis differs, layout older than the RTL
   * - ``weight_lut``
     - ``tsk_weight_lut``
     - passed
     - 209
     - 405
     - 1
     - 1
     - proved
   * - ``weight_slice``
     - ``tsk_weight_slice``
     - passed
     - 2,822
     -
     - 1
     -
     - synthesis differs, layout older than the RTL
   * - ``weight_small``
     - ``tsk_weight``, ``BuiltSlices=4``
     - passed
     - 13,144
     -
     - 2
     -
     - synthesis differs, layout older than the RTL
   * - ``jetfind_strip``
     - ``tsk_jetfind_strip``
     - passed
     - 26,771
     - 41,492
     - 6
     - 34
     - proved
   * - ``jetfind_seed``
     - ``tsk_jetfind_seed``
     - failed
     -
     -
     -
     -
     - no final netlist
   * - ``jetfind_pileup``
     - ``tsk_jetfind_pileup``
     - failed
     - 18,151
     - 29,336
     - 5
     - 11
     - proved
   * - ``jetfind_compact``
     - ``tsk_jetfind_compact``
     - passed
     - 12,015
     - 20,099
     - 5
     - 13
     - proved
   * - ``jetfind_small``
     - ``tsk_jetfind_layout``, ``LiveCols=8``
     - passed
     - 24,588
     - 34,847
     - 9
     - 25
     - proved
   * - ``jettime_strip``
     - ``tsk_jettime_strip``, ``Cols=2``
     - none
     -
     -
     -
     -
     - no layout
   * - ``jettime_eta``
     - ``tsk_jettime_eta``, ``Cols=2``
     - none
     -
     -
     -
     -
     - no layout
   * - ``jettime_seeds``
     - ``tsk_jettime_seeds_layout``
     - failed
     -
     -
     -
     -
     - layout of another module
   * - ``jettime_calc``
     - ``tsk_jettime_calc``
     - failed
     - 39,850
     - 58,598
     - 10
     - 28
     - proved
   * - ``mon_slice``
     - ``tsk_mon_hist_slice``
     - passed
     - 1,980
     - 4,267
     - 1
     - 3
     - proved
   * - ``mon_hist``
     - ``tsk_mon_hist``
     - passed
     - 33,613
     - 72,650
     - 12
     - 22
     - proved
   * - ``mon_spy``
     - ``tsk_mon_spy_layout``, ``BuiltLanes=2``
     - passed
     - 4,801
     - 12,223
     - 2
     - 5
     - proved
   * - ``mon_small``
     - ``tsk_monitor_layout``, ``BuiltLanes=2``, ``SpyDepth=16``
     - passed
     - 8,455
     - 16,442
     - 3
     - 8
     - proved

Every proof above holds on the routed netlist as a whole, macros at their pins. Four
layouts were made before their RTL last changed, so their synthesis no longer gives the
netlist the flow was given and the check fails without a proof. They need a new layout.
``jetfind_seed`` stopped before routing, ``jettime_seeds`` was laid out when its row named
``tsk_jettime_seeds``, and ``jettime_strip`` and ``jettime_eta`` had not been laid out when
the runs took place, so these four have no routed netlist to check.

The receiver's lane cannot be proved in full as it stands. An earlier run on the layouts
of ``rx_lane`` and ``rx_small``, each from the RTL of its time, ended without an answer (74 s
and 400 s), also when the reset was held for two cycles first. Both trip on the x of the
one-read-one-write RAM built of flops, whose read passes the end of its array at depths of
15 and 3 words (``rtl/common/tsk_ram_1r1w.sv``). In ``tsk_rx_lane`` the read addresses are
ports, so an address past the end is a legal input and the RTL returns x there, while the
netlist returns some value. In ``rx_small`` the addresses come from the receiver's own
logic, and no proof was found there either. With ``EQUIV_X=dont_care`` both layouts were
proved (4 s and about 20 s), so the netlists agree with the RTL wherever the RTL gives a
value. A read that is defined for every address, or arrays of a power-of-two depth, would
let the full claim hold.

To see that the check fails where it should, we ran it on altered copies of the
``classify`` layout, each through ``make equiv LAYOUT_TOPS=classify PNR_DIR=<copy>``.

.. list-table::
   :header-rows: 1

   * - change to the copy
     - result
   * - output buffer of ``summary_valid_o`` made an inverter
     - ``not-equivalent``, difference at ``summary_valid_o``
   * - data inputs of the registers of ``fjet_ctx_o[0]`` and ``fjet_ctx_o[10]`` swapped
     - ``not-equivalent``, difference at ``fjet_ctx_o[0]``
   * - one comment line added to the netlist the flow was given
     - ``synthesis-differs``, no proof run
   * - a tap and a filler cell added, with no connection
     - ``passed``, two physical-only cells dropped
   * - a decap cell added with a signal on a pin it lacks
     - ``refused``, cell kept and not read by the checker
   * - the layout's result line removed
     - ``layout-missing``
   * - the final netlist removed
     - ``netlist-missing``

A reference built at another parameter value (``LiveCols=4`` for ``jetfind_small``,
whose row gives 8) was refused for ports of another width, so the parameters reach the
reference.
