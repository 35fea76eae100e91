Torsk-L1T layout
================

The whole design is about 2.0 million cells after synthesis, far more than one run of the
layout flow takes, so we lay it out in pieces. Each piece is a layout top, a row of
``syn/layout_tops.txt`` that names a module, its file list and its parameters. A unit of at
most 40,000 cells is a layout top of its own. A larger unit is laid out through its
sub-modules and through a reduced-size build of the unit that keeps its own logic live. Every
top goes through the same flow settings (``syn/config.mk``) and the same constraints
(``syn/constraints.sdc``) on ASAP7, and only the design name and the parameters change, apart
from the few exceptions given below for ``tsk_jettime_edge``, ``tsk_xchg``, ``tsk_mon_hist``
and the two jet-timing tops laid out whole. The flow is the stock OpenROAD-flow-scripts, with
the router running every stage after synthesis. Which tool runs each step is given in Team
tools, section Steps.

Running the layout
------------------

``make pnr`` synthesizes every layout top on its own and lays it out, and ``make pnr
LAYOUT_TOPS="sort out"`` does the tops named. ``make -j3 pnr`` runs three tops side by side,
each on three cores (``PNR_CORES``). Each top works in ``build/pnr/<top>/``, the flow's
reports are in ``build/pnr/<top>/flow/reports/asap7/<module>/base/``, and the target ends
with one line per top. A top fails the target unless all of the following hold after
routing:

* it has at most 40,000 cells after synthesis, or the limit of its own row
* every net is routed (``design_is_routed``)
* the detailed router leaves no violation, both in its DRC report and in the last
  violation count of its log, and the two agree
* setup and hold slack are at least 0 at both corners, from the parasitics that the
  flow extracts with the platform's RC rules

A figure that is missing, such as a report the flow did not write, also fails the top.
The flow stops on its own if it cannot place, route or extract, and the top fails then too.

How a top is built
------------------

Synthesis reads ``rtl/common/common.f`` and the top's own list, at the slow corner, with the
parameters of its row. The RAMs stay macro instances, timed by their Liberty models
(``fakeram7_256x34``, ``fakeram7_2048x39`` and ``fakeregfile_64x64``), and the flow places
them with its macro placer. The netlist goes to the flow as ``SYNTH_NETLIST_FILES``, with
``DESIGN_NAME`` set to the top's module.

.. list-table::
   :header-rows: 1

   * - setting
     - value
   * - core utilization
     - 40 %, square core, 2 um margin (12 % for ``tsk_jettime_edge``)
   * - placement density
     - 0.60 (0.50 for ``tsk_mon_hist``)
   * - macro halo
     - 2 um
   * - pin placement
     - every routing track (``-min_distance 1 -min_distance_in_tracks``)
   * - pin layers
     - M4 and M5, and M6 and M7 as well for ``tsk_jettime_edge``
   * - corners
     - WC (SS cells, 0.63 V, 100 C) and BC (FF cells, 0.77 V, 25 C)
   * - hold repair margin
     - 20 ps
   * - hold repair after clock tree synthesis
     - ``syn/cts_hold.tcl``, up to 60 % of the design in buffers
   * - cores per top
     - 3

The hold margin is there because the detailed route shifts short paths by a few ps. With
no margin, ``classify`` ended at -0.1 ps of hold slack at BC. The flow's own hold repair
stops once a fifth of the design is buffers, which left ``jetfind_pileup`` at -10.5 ps and
``jettime_calc`` at -7.2 ps of hold at BC, so ``syn/cts_hold.tcl`` repairs hold once more
after clock tree synthesis with a higher cap. Pins go on every track because a sub-module
top has thousands of ports on a small die. ``acc_lane`` has 4,136 pins, and
``jetfind_seed`` 6,086, and with the flow's default spacing their dies had room for 3,240
and 3,980.

``tsk_jettime_edge`` registers the 8,928 bits of the moment rows on their way to the strips,
so it has 20,339 port bits on 19,274 cells. At 40 % its die edge holds only 7,652 pins on
M4 and M5. On a die large enough for all of them on those two layers (4 %), the clock tree
reached 370 ps and hold repair stopped at its buffer cap with -295.6 ps of hold. This top
therefore gets 12 % and pins on M6 and M7 as well, which keeps the die smaller.

The histogram unit ``tsk_mon_hist`` is placed at a density of 0.50. At 0.60 its layout of
release 1.3 stopped in global routing, which found about 2 % of the die short of tracks, with
a demand of up to 140 % of what detailed routing can fill. With its cells spread further it
routes with no violation (see Results). Its row now builds ten of the 18 slices (see Layout
of the monitor), at the same density.

The constraints hold for the top and for every layout top, whose ports are named alike.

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
   * - input and output delay of the exchange streams (``xchg_*_i``, ``xchg_*_o``)
     - 1,770 ps max, 100 ps min
   * - port clock of ``tsk_jettime_edge`` and ``tsk_xchg``
     - ``clk_ports``, a copy of ``clk_i`` 150 ps late, 40 ps uncertainty
   * - input drive and output load
     - ``BUFx2_ASAP7_75t_R``, 2 fF

At the top, ``rst_ni`` only clears the reset synchronizer, so its paths are false there.
A layout top takes its reset from that synchronizer, so there ``rst_ni`` is timed like any
other input, including the recovery and removal checks of the registers it clears.

The exchange streams run from a register of one instance to a register of its neighbour on
the chip, with no register between them. Each block keeps 500 ps of the cycle at its end of
the path, and the wiring between the instances gets the rest.

``tsk_jettime_edge`` and ``tsk_xchg`` register thousands of input bits straight from their
ports (about 9,000 and 2,300), and their clock trees are deep, 250 ps at WC in the edge top
and 165 ps in the exchange. Timed against ``clk_i``, every input bit of the edge top needed
about 185 ps of hold buffers, far more than hold repair may insert. Even with the settings
above it stopped at its buffer cap with -180.1 ps of hold. In the design these bits come
from registers on the same clock tree, so the ports of both tops are timed against
``clk_ports``, whose 150 ps is about the 143 ps in which the edge top's tree reaches its
registers at BC. With 130 ps the repair again ran out of buffers. A path from port to port
keeps its 230 ps budget, because both of its ends move together. The tightest setup path of
the edge top is such a path, from ``lane_start_i[1]`` to ``ring_raddr_o[2]``.

Layout tops
-----------

A reduced-size build keeps the unit's own logic and its first lanes, slices or columns, and
leaves the rest constant. The units take a size parameter whose default is the full size
(``BuiltLanes`` of ``tsk_acc``, ``tsk_rx`` and ``tsk_monitor``, ``BuiltSlices`` of
``tsk_weight`` and ``tsk_mon_hist``, ``Cols`` of ``tsk_jettime_strip`` and
``tsk_jettime_eta``). A unit whose ports are too many for a small die is wrapped by a
module in ``syn/`` that brings only the built part to its ports. Some wrappers also register
inputs where a path would otherwise run from a port of the layout top to another port, or
where hold repair at a port would undo setup. In the top these paths start and end at
registers of the neighbouring units. The wrappers are linted and format-checked with the RTL
(``make lint``), but no test runs a reduced-size build.

A row built at full size can carry a cell limit of its own, as a ``cell_limit:N`` word
after its file list. The word reaches neither synthesis nor the equivalence check, and a row
that has both the word and parameters fails. Three rows have one, each with its reason above
it, since no parameter makes these modules smaller. The jet-timing calculation, whose divider
stages register their segment sums and carries, has 44,677 cells and a limit of 45,000. The
jet-timing lane holds such a calculation and carries ``E_prev`` and ``E_core`` with every
rank, so it has 95,802 cells and a limit of 100,000. Since release 1.5 the sorter carries
``E_core`` beside ``E_prev`` with every candidate and rank, which takes it to 45,809 cells, so
it is laid out whole under a limit of 48,000. Every other top keeps the limit of 40,000.

.. list-table::
   :header-rows: 1

   * - top
     - module and parameters
     - contents
   * - ``classify``, ``ctrl``, ``xchg``, ``out``
     - the unit
     - the whole unit
   * - ``sort``
     - ``tsk_sort``, ``cell_limit:48000``
     - the whole sorter, its ranks carrying ``E_prev`` and ``E_core``
   * - ``tcorr``
     - ``tsk_tcorr_layout``
     - the whole time-correction unit, with every input registered
   * - ``acc_lane``
     - ``tsk_acc_lane``
     - one accumulator lane bank
   * - ``acc_small``
     - ``tsk_acc_layout``, ``BuiltLanes=1``
     - the accumulator with one lane, its read-out select and copy control
   * - ``rx_lane``, ``rx_vtx``
     - ``tsk_rx_lane``, ``tsk_rx_vtx``
     - one receiver lane, and the vertex capture
   * - ``rx_small``
     - ``tsk_rx_layout``, ``BuiltLanes=4``
     - the receiver with four lanes, its slot control, readout and lane health
   * - ``weight_slice``, ``weight_lut``
     - ``tsk_weight_slice``, ``tsk_weight_lut``
     - one weighting slice, and the table agent
   * - ``weight_small``
     - ``tsk_weight``, ``BuiltSlices=4``
     - the weighting unit with four slices
   * - ``jetfind_strip``, ``jetfind_seed``, ``jetfind_pileup``, ``jetfind_compact``
     - the four stages
     - every stage of the jet finder at full size
   * - ``jetfind_store``
     - ``tsk_jetfind_store``
     - the store of the previous crossing's corrected map, eight row-group entries of flops,
       with its tag, the tag compare and the registered read
   * - ``jetfind_plane``
     - ``tsk_jetfind_plane``
     - the second window-sum plane, which repeats the strip sums, the group shift register
       and the eta sums over the stored map to give ``E_prev``
   * - ``jetfind_core``
     - ``tsk_jetfind_plane``, ``MinHalf=0``, ``Half=2``, ``SumW=15``
     - the core plane, whose strip sums, group shift register and eta sums over the current
       map give ``E_core``
   * - ``jetfind_small``
     - ``tsk_jetfind_layout``, ``LiveCols=7``
     - the jet finder with ET columns 0 to 6 live, and a store that keeps those seven
       columns
   * - ``jettime_strip``
     - ``tsk_jettime_strip``, ``Cols=1``
     - the strip sums of jet timing over one core column
   * - ``jettime_eta``
     - ``tsk_jettime_eta``, ``Cols=2``
     - the eta sums and seed pick of jet timing over two core columns
   * - ``jettime_seeds``
     - ``tsk_jettime_seeds_layout``
     - the seed maps, with the lookup registered on both sides
   * - ``jettime_calc``
     - ``tsk_jettime_calc``, ``cell_limit:45000``
     - the time and spread calculation of one jet lane, with both dividers and the square
       root
   * - ``jettime_edge``
     - ``tsk_jettime_edge``
     - the unit-level logic of jet timing: the edge registers of the moment beats with the
       window decode and term enables, the choice of lane by the low sequence bit, the ring
       read at the start of a crossing's pair beats and the output registers
   * - ``jettime_lane``
     - ``tsk_jettime_lane``, ``cell_limit:100000``
     - one jet-timing lane with its calculation, its ranks carrying ``E_prev`` and ``E_core``
   * - ``mon_slice``, ``mon_hist``, ``mon_spy``, ``mon_small``
     - see Layout of the monitor
     - every module of the monitor
   * - ``servo``
     - ``tsk_servo_layout``
     - the whole calibration servo, with every input registered, its controller, the 18 pass
       engines and the step
       counts

Outside every layout
--------------------

Only the top level lies in no layout top. That is ``tsk_top`` with its reset synchronizer,
whose own logic is the bc0 register, the output registers and the wiring between the units.
The input stage now sits in the exchange unit, which is laid out whole. The jet-timing unit
top ``tsk_jettime`` holds only instances and wiring, since its own logic moved to
``tsk_jettime_edge``. Of its instances, only the ring of crossing contexts, a flop RAM of
eight words, is in no layout top. The strip sums are laid out only at ``Cols=1`` and the eta
sums at ``Cols=2``.
What the reduced-size builds leave out is the full width of the unit-level logic: the
read-out of accumulator lanes 1 to 35, the health of receiver lanes 4 to 35, weighting slices
4 to 17 with the 18-way table fan-out, jet-finder columns 7 to 23, jet-timing strip columns 1 to
15 and eta columns 2 to 15, the monitor's lanes past the second, and the histogram read-out
of slices 10 to 17 (the last two slices of the fourth block row, and the fifth and sixth
rows).

Whole-design synthesis
----------------------

``make synth`` synthesizes ``tsk_top`` at the slow corner with the same script, constraints
and libraries as the layout tops. We ask two things of it. The requirement is no negative
setup slack at 2.27 ns. On top of that, this block keeps a synthesis margin of +100 ps, about
4 % of the cycle, on every endpoint. The synthesis draws its cells anew for every change of
the RTL, and runs of nearly the same RTL have moved a path by 50 to 100 ps, so a stage that
only just meets the clock fails again after an unrelated change. With 100 ps in hand such a
move leaves the design met, and the layouts, whose clock trees and wires the synthesis only
estimates, start from stages with room.

The figures below come from the synthesis that ``make gates`` ran (``make synth`` with
``NPROC=2``) on the RTL of release 1.6.3 (commit 53d182c). It meets 2.27 ns with a worst setup
slack of +143.6 ps and TNS 0, on 1,995,802 cells and an area of 743,062.6 µm². No endpoint has
less than 100 ps of slack, and no net on a path within 100 ps of failing drives more than 32
loads (``fanout.rpt``). The count of three-copy registers (``tmr.rpt``) finds 111 instances
with 3,746 bits and reads ``verdict passed``. The synthesis's own estimate of the layout
(wires, clock tree and port buffers) misses the clock by 47 ps, on the path from a copy of the
APB slave's held access (``u_ctrl.u_apb.u_access.copy_q[1][45]``) to ``pslverr_o``. That path
lies in the layout of ``ctrl``, which meets it at WC, where its worst setup slack is +45.9 ps.

Seven of the ten worst endpoints are bits of the low products of jet-finder rows 0 to 2 in the
pile-up stage, and each path starts at bit 5 of the reciprocal of its own row. The worst
(``u_jetfind.u_pileup.g_row[2].product_low_q[21]``) runs through 28 gates, 16 of them full
adders, on nets of at most 18 loads. Two are done bits of the jet-timing eta sums
(``u_jettime.u_eta.done_q``), whose paths start at window controls of the strip sums
(``u_jettime.u_strip.window_ctl_q``), and the last is a bit of the histogram read-out
(``u_monitor.u_hist.read_data_q[1]``). Release 1.6.3 changed only the spy, which lies on none of
these paths, yet the worst slack moved from +165.9 ps in release 1.6.2 to +143.6 ps. The ten
worst endpoints (``endpoints.rpt``):

.. list-table::
   :header-rows: 1

   * - endpoint
     - start
     - slack (ps)
   * - ``u_jetfind.u_pileup.g_row[2].product_low_q[21]``
     - ``u_jetfind.u_pileup.g_row[2].reciprocal_q[5]``
     - 143.6
   * - ``u_jetfind.u_pileup.g_row[2].product_low_q[22]``
     - ``u_jetfind.u_pileup.g_row[2].reciprocal_q[5]``
     - 158.8
   * - ``u_jetfind.u_pileup.g_row[2].product_low_q[20]``
     - ``u_jetfind.u_pileup.g_row[2].reciprocal_q[5]``
     - 217.5
   * - ``u_jettime.u_eta.done_q[1328]``
     - ``u_jettime.u_strip.window_ctl_q[1756]``
     - 220.4
   * - ``u_jetfind.u_pileup.g_row[1].product_low_q[21]``
     - ``u_jetfind.u_pileup.g_row[1].reciprocal_q[5]``
     - 222.5
   * - ``u_jettime.u_eta.done_q[1605]``
     - ``u_jettime.u_strip.window_ctl_q[2116]``
     - 227.9
   * - ``u_jetfind.u_pileup.g_row[0].product_low_q[21]``
     - ``u_jetfind.u_pileup.g_row[0].reciprocal_q[5]``
     - 232.7
   * - ``u_jetfind.u_pileup.g_row[1].product_low_q[22]``
     - ``u_jetfind.u_pileup.g_row[1].reciprocal_q[5]``
     - 232.8
   * - ``u_jetfind.u_pileup.g_row[0].product_low_q[22]``
     - ``u_jetfind.u_pileup.g_row[0].reciprocal_q[5]``
     - 235.3
   * - ``u_monitor.u_hist.read_data_q[1]``
     - ``u_monitor.u_hist.row_data_q[49]``
     - 243.5

The cells of each unit in the same run are given below (``instances.rpt``). A gate is counted
under the first unit, in name order, whose registers it feeds, and a gate that feeds no
register under the top level. These counts are not those of the layout tops, whose synthesis
sees a unit alone (``u_ctrl`` has 25,070 cells here, and the layout top ``ctrl`` 23,865).

.. list-table::
   :header-rows: 1

   * - unit
     - cells
   * - jet timing (``u_jettime``)
     - 654,517
   * - accumulator (``u_acc``)
     - 652,606
   * - jet finder (``u_jetfind``)
     - 167,084
   * - receiver (``u_rx``)
     - 162,993
   * - monitor (``u_monitor``)
     - 111,937
   * - weighting (``u_weight``)
     - 56,716
   * - sorter (``u_sort``)
     - 46,080
   * - time correction (``u_tcorr``)
     - 31,881
   * - calibration servo (``u_servo``)
     - 31,004
   * - output (``u_out``)
     - 26,980
   * - control (``u_ctrl``)
     - 25,070
   * - classifier (``u_classify``)
     - 13,852
   * - halo exchange (``u_xchg``)
     - 9,585
   * - top level (``tsk_top``)
     - 5,494
   * - reset synchronizer (``u_rst_sync``)
     - 3
   * - total
     - 1,995,802

The margin was first met in release 1.2.1. It took these changes to that release's RTL, each
one register where a cycle held too much or a copy of a register that drove too many loads:

* The APB address, controls and data are registered in the setup phase with no decode, and
  decoded in the first access cycle. Reads take one wait state (Torsk-L1T interface
  specification, section Wait states and errors).
* Jet timing registers the finished eta sums with their seeds, and picks each block's seed a
  cycle later, so the pipeline depth grows from 137 to 138 cycles. Its four-term adds take
  two carry-save rows into 8-bit carry-select segments, the dividers register each stage's
  segment sums and carries, and a lane's bank select is kept once per slice of the moment
  word.
* The accumulator writes its towers from a registered sum a cycle after the add, with a read
  bypass for a cell two behind on the same tower, keeps a copy of the forward select per
  16-bit slice and adds in 12-bit carry-select segments.
* The weighting and the classifier's fraction product reduce their partial products to two
  carry-save rows in one stage and resolve them in the next.
* The jet finder's pile-up stage registers rho before the subtract.
* The exchange unit gives every lane its own kept copies of the strap in force, one per byte
  of the lane word.

In release 1.2.1 these took six whole-design runs, because each change of the RTL redrew cells
elsewhere. One step only added copies of the strap that synthesis merged back into one
register, so the exchange netlist stayed the same, yet the worst slack moved from +90.6 ps
to +143.2 ps. In release 1.4 the first run gave +44.0 ps on APB read-data bits
(``u_ctrl.u_apb.prdata_q[29]`` to ``[31]``), whose paths ran from the timer's orbit length
through its end-of-orbit compare into the servo's view of the launch, with a net of 54 loads
on the way. The timer now registers that compare a cycle ahead, as the ``wrap`` bit of its
state register. The next two runs gave +222.8 ps and +103.4 ps, the last on a path that the
servo does not touch.

Results
-------

Every row of the table comes from one run of ``make -j2 pnr`` on the RTL of release 1.6.3
(commit 53d182c), with ``LAYOUT_TOPS`` unset, so that it laid out all 33 tops of
``syn/layout_tops.txt``, and ``PNR_CORES=2``, so two tops ran at a time on two cores each, in
one build folder. The run took 22 min 50 s. Every top passed at its first attempt, with every
net routed and no router violation, and each routed netlist was proved (see Equivalence of the
routed netlists).

Release 1.6.3 changed logic only in the spy, which ``mon_spy`` and ``mon_small`` hold, and the
other 31 tops came out with the figures of release 1.6.2, apart from their times.
``mon_small`` builds the spy at ``SpyDepth=16``, where each spy RAM is a single tile, so
synthesis drops the 39 tile-select flops (``tile_sel_q``) that only ever load 0 there. The
equivalence check still passes on that top.

``ctrl`` has 23,865 cells after synthesis, most of them the three copies kept apart. Team
tools, section Three-copy registers, gives 8,267 cells with the copies joined and 22,903 with
them kept, measured on an earlier RTL of control. That is well under 40,000, so its row needs
no limit of its own. The count of every three-copy bit (``tmr.rpt`` of ``make pnr``) reads
``verdict passed`` in the five tops below, with one flop in each copy of every bit, and the
routed netlists hold the same flops, counted by their names.

.. list-table::
   :header-rows: 1

   * - top
     - instances
     - bits
     - copy flops, synthesis and routed
   * - ``classify``
     - 1
     - 14
     - 42
   * - ``ctrl``
     - 9
     - 1,650
     - 4,950
   * - ``xchg``
     - 1
     - 8
     - 24
   * - ``out``
     - 2
     - 1,441
     - 4,323
   * - ``servo``
     - 20
     - 510
     - 1,530

The monitor has no three-copy register, since the specification keeps its counters, bank
roles, snapshot, spy and playback state single (Torsk-L1T interface specification, section
Three-copy registers). The count of ``make pnr`` (``tmr.rpt``) therefore finds no instance in
any of the four monitor tops and ends ``verdict failed``. For these tops that means there were
no three-copy registers to check. It is not a pass.

Cells after layout include the buffers, clock tree and hold buffers that the flow adds, and
leave out fillers, decaps and taps. The area counts the RAM macros, and the utilization is
that area over the core area. Area, die edge, utilization and slacks are given as the
layout's result file has them. Slacks are the worst of each corner, in ps, and a positive
number is met. The time is that of the whole top, synthesis included, in wall seconds on an
8-core machine that was running other jobs as well.

.. list-table::
   :header-rows: 1

   * - top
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
     - 13,128
     - 21,869
     - 9,303.8
     - 43.4 %
     - 150.65
     - 416.9
     - 62.6
     - 848.5
     - 14.6
     - 0
     - 69
     - passed
   * - ``ctrl``
     - 23,865
     - 28,805
     - 4,105.3
     - 44.6 %
     - 100.10
     - 45.9
     - 63.4
     - 139.6
     - 18.6
     - 0
     - 80
     - passed
   * - ``xchg``
     - 14,044
     - 22,351
     - 3,017.7
     - 57.1 %
     - 76.83
     - 72.8
     - 41.2
     - 151.0
     - 15.1
     - 0
     - 58
     - passed
   * - ``out``
     - 23,616
     - 32,530
     - 7,733.3
     - 44.4 %
     - 136.18
     - 279.0
     - 63.6
     - 639.6
     - 16.6
     - 0
     - 93
     - passed
   * - ``sort``
     - 45,809
     - 67,291
     - 8,756.2
     - 50.8 %
     - 135.39
     - 383.3
     - 38.8
     - 848.3
     - 14.9
     - 0
     - 155
     - passed
   * - ``tcorr``
     - 34,511
     - 75,754
     - 110,461.2
     - 41.4 %
     - 520.80
     - 352.0
     - 35.3
     - 825.8
     - 5.0
     - 0
     - 317
     - passed
   * - ``rx_lane``
     - 4,629
     - 6,610
     - 834.7
     - 50.1 %
     - 44.93
     - 25.2
     - 35.4
     - 129.5
     - 18.8
     - 0
     - 46
     - passed
   * - ``rx_vtx``
     - 542
     - 1,068
     - 114.6
     - 62.2 %
     - 17.72
     - 170.8
     - 50.4
     - 202.3
     - 19.6
     - 0
     - 41
     - passed
   * - ``acc_lane``
     - 15,351
     - 25,167
     - 3,092.5
     - 53.5 %
     - 80.20
     - 532.3
     - 66.9
     - 894.9
     - 17.0
     - 0
     - 73
     - passed
   * - ``acc_small``
     - 21,803
     - 32,669
     - 4,162.4
     - 51.0 %
     - 94.58
     - 587.7
     - 76.9
     - 938.1
     - 15.6
     - 0
     - 74
     - passed
   * - ``rx_small``
     - 21,374
     - 33,682
     - 4,262.7
     - 52.5 %
     - 94.32
     - 274.1
     - 41.9
     - 793.4
     - 16.5
     - 0
     - 68
     - passed
   * - ``weight_slice``
     - 3,328
     - 5,107
     - 14,172.4
     - 40.6 %
     - 191.16
     - 64.6
     - 87.0
     - 151.0
     - 19.7
     - 0
     - 43
     - passed
   * - ``weight_lut``
     - 254
     - 469
     - 53.2
     - 60.9 %
     - 13.61
     - 719.8
     - 21.4
     - 986.9
     - 20.6
     - 0
     - 28
     - passed
   * - ``weight_small``
     - 15,526
     - 25,734
     - 57,181.7
     - 40.7 %
     - 379.14
     - 179.7
     - 68.3
     - 763.4
     - 13.7
     - 0
     - 98
     - passed
   * - ``jetfind_strip``
     - 26,790
     - 41,457
     - 5,136.1
     - 53.0 %
     - 102.64
     - 150.5
     - 58.4
     - 728.2
     - 18.6
     - 0
     - 76
     - passed
   * - ``jetfind_seed``
     - 23,737
     - 35,050
     - 4,381.3
     - 50.7 %
     - 97.14
     - 249.0
     - 36.8
     - 774.8
     - 8.9
     - 0
     - 70
     - passed
   * - ``jetfind_pileup``
     - 17,316
     - 29,992
     - 3,742.9
     - 57.2 %
     - 85.10
     - 695.4
     - 60.2
     - 1004.8
     - 13.8
     - 0
     - 51
     - passed
   * - ``jetfind_compact``
     - 26,063
     - 50,583
     - 5,925.8
     - 60.9 %
     - 102.72
     - 784.2
     - 64.9
     - 1034.0
     - 20.0
     - 0
     - 125
     - passed
   * - ``jetfind_store``
     - 22,028
     - 37,690
     - 4,654.5
     - 56.7 %
     - 94.80
     - 859.7
     - 63.4
     - 1054.9
     - 19.4
     - 0
     - 62
     - passed
   * - ``jetfind_plane``
     - 28,695
     - 38,214
     - 5,567.7
     - 47.0 %
     - 113.08
     - 339.7
     - 30.9
     - 805.5
     - 15.2
     - 0
     - 65
     - passed
   * - ``jetfind_core``
     - 17,951
     - 28,059
     - 3,834.8
     - 51.8 %
     - 90.26
     - 377.3
     - 39.4
     - 826.5
     - 15.8
     - 0
     - 53
     - passed
   * - ``jetfind_small``
     - 35,855
     - 51,845
     - 7,040.3
     - 50.0 %
     - 122.80
     - 695.2
     - 63.5
     - 974.6
     - 13.2
     - 0
     - 78
     - passed
   * - ``jettime_strip``
     - 30,082
     - 34,770
     - 4,258.5
     - 47.5 %
     - 98.92
     - 260.1
     - 49.9
     - 775.7
     - 20.6
     - 0
     - 62
     - passed
   * - ``jettime_eta``
     - 35,319
     - 42,658
     - 5,041.8
     - 45.9 %
     - 109.01
     - 14.1
     - 60.8
     - 119.1
     - 18.0
     - 0
     - 70
     - passed
   * - ``jettime_seeds``
     - 5,680
     - 7,638
     - 932.9
     - 49.2 %
     - 47.73
     - 524.7
     - 44.1
     - 893.9
     - 19.4
     - 0
     - 39
     - passed
   * - ``jettime_calc``
     - 44,677
     - 71,608
     - 9,504.5
     - 54.7 %
     - 135.98
     - 770.2
     - 73.2
     - 1008.6
     - 17.0
     - 0
     - 78
     - passed
   * - ``jettime_edge``
     - 19,274
     - 65,976
     - 6,947.3
     - 26.0 %
     - 167.72
     - 111.0
     - 53.8
     - 172.3
     - 88.8
     - 0
     - 85
     - passed
   * - ``jettime_lane``
     - 95,802
     - 183,410
     - 22,306.3
     - 60.7 %
     - 195.88
     - 488.7
     - 69.1
     - 885.6
     - 9.1
     - 0
     - 171
     - passed
   * - ``mon_slice``
     - 3,530
     - 7,370
     - 4,564.9
     - 42.8 %
     - 107.44
     - 69.2
     - 77.3
     - 152.0
     - 18.2
     - 0
     - 40
     - passed
   * - ``mon_hist``
     - 37,048
     - 75,372
     - 45,647.9
     - 42.6 %
     - 331.42
     - 178.6
     - 63.9
     - 734.7
     - 14.3
     - 0
     - 138
     - passed
   * - ``mon_spy``
     - 6,411
     - 13,121
     - 30,791.6
     - 40.9 %
     - 278.66
     - 395.5
     - 87.8
     - 735.0
     - 18.7
     - 0
     - 67
     - passed
   * - ``mon_small``
     - 11,894
     - 21,835
     - 21,049.9
     - 41.7 %
     - 228.81
     - 483.9
     - 73.1
     - 814.4
     - 16.2
     - 0
     - 70
     - passed
   * - ``servo``
     - 21,007
     - 31,379
     - 4,263.1
     - 50.8 %
     - 95.74
     - 208.3
     - 54.0
     - 726.2
     - 10.5
     - 0
     - 62
     - passed

Every die is square. Every top meets every check, every net is routed, and the flow wrote
the merged GDS of each. The top nearest its cell limit is ``jettime_calc``, 323 cells under
its own 45,000, followed by ``sort``, 2,191 under its own 48,000, and ``mon_hist``, 2,952
under 40,000. Neither the flow's KLayout DRC nor LVS was run, and the top level is not laid
out.

``tcorr`` has 34,511 cells after synthesis and 75,754 after layout, up from 15,811 and
57,639 before the upset protection of its three tables. With the three copies joined,
synthesis gave 33,936 cells where it now gives 34,511 (Team tools, section Three-copy
registers), so keeping the copies apart costs 575 cells. The 88 bits of its 58 three-copy
registers are 264 flops after synthesis, one in each copy of every bit (``tmr.rpt`` of ``make
pnr``), and the routed netlist holds the same 264. ``weight_slice`` holds 1 such bit and
``weight_small`` 21, as 3 and 63 flops in both netlists. ``tsk_weight_lut`` has no three-copy
register, so its count finds no instance and ends ``verdict failed``, which here means that
there was nothing to count.

The hold slack of ``tcorr`` at BC is +5.0 ps. The path runs from a decoded field of the path
table's copy to the next register of the slice
(``u_tcorr.g_slice[1].u_slice.u_path_copy.data_q[3]`` to ``flight4_q[3]`` of the same slice),
through one inverter, and the clock reaches the end register about 19 ps later than the start.
That is under the 20 ps margin that hold repair works to, but it is not negative, and the top
passes. Its worst setup path at WC (+352.0 ps) runs from the registered servo request
(``servo_req_q[188]``) through 30 cells, two of them hold buffers, to the held code word of
slice 1's offset copy (``u_offset_copy.held_code_q[1]``).

In ``weight_slice`` the worst setup path at WC (+64.6 ps) runs from port to port, from
``report_en_i`` through two gates to ``report_found_o``, with the 230 ps that the constraints
leave such a path. In the unit both ends are registers, ``report_en3_q`` and the
upset report of ``tsk_weight`` (``upset_o``), and ``weight_small`` meets that path inside the
top. The worst setup path of ``weight_small`` at WC (+179.7 ps) runs from the port
``mem_init_i[13]`` through 14 hold buffers, an input buffer, 15 gates and 8 more hold buffers
to a copy of slice 2's held flag (``g_slice[2].u_slice.u_weight_copy.u_held.copy_q[2]``). Its
hold slack at BC is +13.7 ps, and that of ``weight_slice`` +19.7 ps, both under the 20 ps
margin and not negative.

The worst setup path of ``mon_hist`` at WC (+178.6 ps) runs from the port
``servo_count_i[19]`` to a read address pin of a servo count macro of slice 1
(``g_slice[1].u_slice.u_servo_count.u_counts.g_macro.g_depth[3].g_width[0].u_macro``). Of its
33 cells, 27 are hold buffers, which hold repair adds because the clock reaches that macro
about 297 ps after ``clk_i``. In the design the servo's count requests come from the
registers of its pass engines.

The worst setup path of ``mon_slice`` at WC (+69.2 ps) runs from port to port, from
``read_bank_i[1]`` to ``read_port_busy_o``, with the 230 ps that the constraints leave such a
path. In ``tsk_mon_hist`` the bank comes from ``snap_q`` and the busy flag goes to the read
issue, and ``mon_hist`` meets that path inside the top. The hold slack of the monitor tops at
BC lies between +14.3 ps (``mon_hist``) and +18.7 ps (``mon_spy``), under the 20 ps margin
and not negative. The path of ``mon_hist`` runs from ``r1_key_q[8]`` to ``r2_key_q[8]`` of
slice 0's increment pipeline through an inverter and one hold buffer. That of ``mon_small``
(+16.2 ps) lies in the same pipeline of its one slice, from
``u_monitor.u_hist.g_slice[0].u_slice.u_increment.w1_code_q[22]`` to ``w2_code_q[22]``, also
through an inverter and one hold buffer. That of ``mon_spy`` (+18.7 ps) runs from the tile
select of lane 19's data memory back to itself (``u_spy.g_lane[19].u_data.g_macro.tile_sel_q``)
through an inverter and one gate.

Up to release 1.5 the synthesis of ``servo`` alone missed the clock by up to 73.5 ps on paths
from ``count_i`` and ``stamp_i`` into the first stage of the pass engines, because the
constraints give every input of a layout top its 1,000 ps of input delay. Through
``tsk_servo_layout`` these paths start at registers, as in the design, and its synthesis meets
the clock with +196.6 ps. Its worst setup path at WC (+208.3 ps) runs from a copy of the
controller's kept state (``u_servo.u_ctrl.u_keep.copy_q[1][92]``) to ``view_o[82]``.

``make pnr`` judges a top after routing, so a miss in the report of a top's own synthesis
does not fail it. Thirteen tops pass although that report misses the clock (``slack.rpt``
and ``paths.rpt`` of each top's synthesis). In ten of them the worst path starts at an input
port, with its 1,000 ps of input delay, and in the other three it runs between registers.

.. list-table::
   :header-rows: 1

   * - top
     - worst slack (ps)
     - TNS (ps)
     - start
     - end
   * - ``xchg``
     - -386.2
     - -3,089.3
     - ``sync_launch_i``
     - ``halo_src_o[0]``
   * - ``weight_slice``
     - -62.7
     - -1,205.5
     - ``lut_en_i``
     - ``u_weight_copy.held_code_q[16]``
   * - ``weight_small``
     - -183.5
     - -12,431.1
     - ``mem_init_i[13]``
     - ``g_slice[1].u_slice.u_weight_copy.held_code_q[16]``
   * - ``jetfind_strip``
     - -147.3
     - -31,041.8
     - ``et_rows_i[583]``
     - ``g_row[2].g_col[3].part_max_q[10]``
   * - ``jetfind_plane``
     - -71.7
     - -2,867.6
     - ``center_half_i[2]``
     - ``g_eta_row[2].g_col[13].u_sum.part_sum_q[30]``
   * - ``jetfind_core``
     - -146.1
     - -1,722.7
     - ``strip_half_i[1]``
     - ``g_strip_row[2].g_col[12].u_sum.part_sum_q[10]``
   * - ``jettime_strip``
     - -148.5
     - -30,614.3
     - ``term_en_i[4]``
     - ``block_q[215]``
   * - ``jettime_eta``
     - -165.5
     - -45,090.1
     - ``window_ctl_i[166]``
     - ``done_q[633]``
   * - ``jettime_seeds``
     - -150.6
     - -44,473.6
     - ``cand_group_i[1]``
     - ``u_seeds.map_q[6]``
   * - ``jettime_lane``
     - -140.7
     - -39,005.9
     - ``capture_row_i[13]``
     - ``g_bank[6].u_bank.g_flops.mem_q[2][1]``
   * - ``tcorr``
     - -70.9
     - -5,237.3
     - ``u_tcorr.upset_en_q``
     - ``u_tcorr.g_slice[6].u_slice.u_path_copy.held_code_q[13]``
   * - ``mon_spy``
     - -5.1
     - -326.2
     - ``u_spy.state_q[1]``
     - ``u_spy.word0_q[34]``
   * - ``mon_small``
     - -1,028.8
     - -114,652.7
     - ``u_monitor.u_spy.state_q[1]``
     - ``u_monitor.u_spy.word0_q[0]``

The paths of ``mon_spy`` and ``mon_small`` run from the spy's state to its word-0 mirror
(``word0_q``), and that of ``tcorr`` to a held code word of slice 6's path table copy. All
three cross nets of 41 to 63 loads, which synthesis does not buffer. The path of ``xchg`` runs
from port to port, from ``sync_launch_i`` through the next value of the strap, a net of 148
loads, to ``halo_src_o[0]``, with the 230 ps that the constraints leave such a path. The
layouts meet all of these paths. That of ``xchg`` buffers the strap's net, and its worst setup
path at WC (+72.8 ps) is the same path to ``halo_src_o[2]``.

The synthesis of ``ctrl`` alone now meets the clock, with +13.1 ps on a path from port to
port, from ``bc0_i`` to ``servo_stamp_sync_o``. The chain in its upset unit from
``u_upset.report_q`` to ``u_upset.pick_q``, which missed by 33.2 ps in release 1.6.1, meets
with +13.5 ps through 47 gates. The worst setup path of ``ctrl`` at WC (+45.9 ps) runs from
port to port, from ``bc0_i`` to ``ctx_o[59]``, with the 230 ps that the constraints leave
such a path. In the design ``bc0_i`` comes from the bc0 register of the top level.

The hold slack at BC of ``classify``, ``ctrl``, ``xchg``, ``out`` and ``servo`` lies between
+10.5 ps (``servo``, from
``early_p_q`` to ``down_q`` of pass engine 6) and +18.6 ps (``ctrl``). All five are under the
20 ps margin that hold repair works to, and none is negative. That of ``classify`` (+14.6 ps)
ends at a data pin of a threshold table macro, from the scrubber's write-back word
(``wb_code_q``). That of ``ctrl`` (+18.6 ps) runs through three gates from a copy of the
APB slave's held access to a copy of the LUT request (``u_apb.u_access.copy_q[2][29]`` to
``u_apb.u_lut_req.copy_q[1][19]``).

Layout of the monitor
---------------------

The monitor has 111,937 cells in the whole-design synthesis (``u_monitor`` in ``make
synth``), more than twice the limit of a layout top. It is laid out through four rows
of ``syn/layout_tops.txt``, which together hold every module of ``rtl/monitor/``.

.. list-table::
   :header-rows: 1

   * - top
     - module
     - parameters
     - contents
   * - ``mon_slice``
     - ``tsk_mon_hist_slice``
     -
     - one histogram slice with the servo's counts, with 16 register-file macros
   * - ``mon_hist``
     - ``tsk_mon_hist``
     - ``BuiltSlices=10``
     - the bank roles, the clear passes, the read-out and the upset report, with the ten
       slices of block rows 0 to 2 and the first slice of row 3, and their 160 register-file
       macros
   * - ``mon_spy``
     - ``tsk_mon_spy_layout``
     - ``BuiltLanes=2``
     - the spy at its full depth of 32 crossings, with the memories of every lane (78
       macros), and two lanes at the ports
   * - ``mon_small``
     - ``tsk_monitor_layout``
     - ``BuiltLanes=2 SpyDepth=16``
     - the monitor's flag and error counters, snapshots and LUT decode for two lanes, one
       histogram slice and the spy at half depth (55 macros)

``tsk_monitor`` takes a parameter ``BuiltLanes``, 36 by default. Below that, the error
counters of the lanes above it stay at zero and only the histogram slices of the built lanes
exist (``BuiltSlices`` of ``tsk_mon_hist``). Everything else is built at full size.

Until release 1.3 ``mon_hist`` was laid out whole. In release 1.4 every slice gained the
servo's count RAM, 256 words of 24 bits in four 64 x 64 register files. That took the
histogram unit from 216 to 288 macros, and its synthesis at full size from 33,930 to 42,680
cells, past the limit of 40,000. Its row therefore built the slices of the first five block
rows (``BuiltSlices=15``, 240 macros), 36,244 cells, and is placed at the density of 0.50
that it already had. It passed at its first attempt.

In release 1.6 the histogram and servo count words became code words, which took
``mon_slice`` from 2,540 to 3,530 cells and the histogram unit at 15 slices from 35,932 to
54,213. The row now builds the first ten slices (``BuiltSlices=10``, 160 macros), 37,048
cells, 2,952 under the limit, and it passed at its first attempt at the same density. Its
layout has 75,372 cells, 13,607 fewer than that of 15 slices in release 1.5. The eight slices
left out are copies of the module that ``mon_slice`` lays out alone, so what no layout holds
is the read-out of slices 10 to 17 (see Outside every layout).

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

``tcorr`` first missed setup at WC by 33.0 ps on a path from the t0 of ``cfg_i`` to a slice
register. The clock reaches the registers 480 ps (WC) after ``clk_i`` while an input may
change 100 ps after the edge, so hold repair delayed every short path from an input with
chains of hold buffers shared between slices. The unit then registered t0 once at its edge
and passed. With the vertex time that register gave way to the event-time register, which the
receiver's readout loads. With the second hold repair of ``syn/cts_hold.tcl`` the same effect
came back on the cell valid bits, which the LUT agent takes into its slice mask register. The
unit alone ended 22.0 ps short of setup at WC behind a chain of 17 hold buffers on
``cell_i``. In the top those inputs come from the receiver's registers, so ``tcorr`` is now
laid out through ``tsk_tcorr_layout``, which registers every input, and meets every check.

``jettime_edge`` failed in release 1.2 at clock tree synthesis, when the vertex time added
one bit to its crossing contexts. Its tree came out at 311 to 313 ps at WC, and hold repair
stopped at its cap of 60 % with 7,245 endpoints still short. The same had happened when its
term enables were split in release 1.1.1. Its hold repair may now add buffers up to 100 % of
the design, the most the repair takes, and the top passes. It has 65,976 cells after layout
from 19,274 after synthesis. Its 9,000 registered inputs each need a chain of
hold buffers, which the port clock 150 ps late does not cover at that tree depth.

``servo`` failed in release 1.6, laid out as ``tsk_servo`` alone, with -8.7 ps of setup slack
at WC on a path from port to port, from ``stamp_first_i`` to ``view_o[87]``. The software view
applies the stamp of its own cycle, so the constraints leave that path the 230 ps of a path
from port to port. In release 1.5 the same kind of path, from ``stamp_sync_i`` to ``view_o``,
met with +12.8 ps, and the three-copy registers took the servo from 14,836 to 20,626 cells. In
the top the stamps come from the timer of ``tsk_ctrl`` and the view goes back to its
registers, a path that the whole-design synthesis times in full. The row now builds
``tsk_servo_layout`` (``syn/servo_layout.f``), which registers every input of the servo as
``tsk_tcorr_layout`` does for time correction. It passed with 21,007 cells after synthesis.
The failed layout had 28,149 cells, +25.1 ps of hold slack at WC, +106.9 ps of setup and
+15.0 ps of hold slack at BC, and no router violation.

``jetfind_small`` failed in release 1.5 at synthesis, with 45,854 cells against the limit of
40,000 at eight live columns. The core plane and ``E_core`` in the candidates took it 6,030
cells past its count of release 1.4. None of the layout settings helps here, since the count
is that of synthesis, and a row with parameters may not carry a cell limit of its own, so
the row now keeps seven live columns. There the same RTL synthesizes to 35,855 cells and
passes every check, with 51,845 cells after layout, +695.2 ps of setup slack at WC and
+13.2 ps of hold slack at BC, and its routed netlist is proved. At
``LiveCols=6`` it synthesizes to 27,808 cells.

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
took ten macros instead of five (twelve since release 1.3 widened its rows to 352 bits), and
a histogram bank of 256 x 24 bits four instead of two. We first packed words of 32 bits or
less two or more to a row, each written under its own part of the write mask. Synthesis,
which does not buffer, then missed the clock by 3.45 ns at the mask pins of a histogram
slice, because a mask decoded from the address drives every mask pin of its word slot, so the
packing was taken out again. The RAM unit test covers the new tiling (four and sixteen macros
deep, words over two and three macros, and a single tile of fewer than 64 rows), and the unit
tests of ``ram``, ``out`` and ``monitor`` pass. So do the proofs of ``tsk_out.sby`` and
``tsk_rx.sby``, whose scripts read the model file.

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
state of the RTL. An x in the RTL must be matched whatever value it stands for. The RAM
macros are black boxes compared at their pins.

Only a proof passes. A difference, no answer within the budget of 1,200 s
(``EQUIV_WALL``), a time-out, a missing layout, netlist or source file, a failed synthesis
or reference, or a synthesis netlist that differs from the flow's all fail the target. The
tops run three at a time on one thread each (``SIGNOFF_JOBS``, ``SIGNOFF_THREADS``). Each
top works in ``build/signoff/equiv/<name>/``, and its result line gives the verdict, the
layout's verdict, the cells of synthesis and of the routed netlist, the physical-only cells
dropped and the times. The checker's own words are in Team tools, section Sign-off checks.

The table gives the proofs of the layouts of the Results section. ``make equiv`` checked all 33
tops on the RTL of release 1.6.3 (commit 53d182c), in one run over the build folder of that
layout run with four tops at a time (``SIGNOFF_JOBS=4``), and proved every one with no
physical-only cell dropped. The run took 183 s. The check's own synthesis took 1 to 14 s per
top, and the result gives the time of the proof. The longest check was that of ``out``, 5 s of
synthesis and 60 s of proof on 32,530 cells. A proof only runs
when the check's own synthesis equals the flow's netlist byte for byte, so the cells of
synthesis and after layout are those of the Results table.

.. list-table::
   :header-rows: 1

   * - top
     - module and parameters
     - cells, synthesis
     - cells, routed
     - result
   * - ``classify``
     - ``tsk_classify``
     - 13,128
     - 21,869
     - proved, 8 s
   * - ``ctrl``
     - ``tsk_ctrl``
     - 23,865
     - 28,805
     - proved, 20 s
   * - ``xchg``
     - ``tsk_xchg``
     - 14,044
     - 22,351
     - proved, 4 s
   * - ``out``
     - ``tsk_out``
     - 23,616
     - 32,530
     - proved, 60 s
   * - ``sort``
     - ``tsk_sort``
     - 45,809
     - 67,291
     - proved, 16 s
   * - ``tcorr``
     - ``tsk_tcorr_layout``
     - 34,511
     - 75,754
     - proved, 24 s
   * - ``rx_lane``
     - ``tsk_rx_lane``
     - 4,629
     - 6,610
     - proved, 4 s
   * - ``rx_vtx``
     - ``tsk_rx_vtx``
     - 542
     - 1,068
     - proved, 2 s
   * - ``acc_lane``
     - ``tsk_acc_lane``
     - 15,351
     - 25,167
     - proved, 14 s
   * - ``acc_small``
     - ``tsk_acc_layout``, ``BuiltLanes=1``
     - 21,803
     - 32,669
     - proved, 18 s
   * - ``rx_small``
     - ``tsk_rx_layout``, ``BuiltLanes=4``
     - 21,374
     - 33,682
     - proved, 17 s
   * - ``weight_slice``
     - ``tsk_weight_slice``
     - 3,328
     - 5,107
     - proved, 5 s
   * - ``weight_lut``
     - ``tsk_weight_lut``
     - 254
     - 469
     - proved, 1 s
   * - ``weight_small``
     - ``tsk_weight``, ``BuiltSlices=4``
     - 15,526
     - 25,734
     - proved, 13 s
   * - ``jetfind_strip``
     - ``tsk_jetfind_strip``
     - 26,790
     - 41,457
     - proved, 31 s
   * - ``jetfind_seed``
     - ``tsk_jetfind_seed``
     - 23,737
     - 35,050
     - proved, 13 s
   * - ``jetfind_pileup``
     - ``tsk_jetfind_pileup``
     - 17,316
     - 29,992
     - proved, 6 s
   * - ``jetfind_compact``
     - ``tsk_jetfind_compact``
     - 26,063
     - 50,583
     - proved, 13 s
   * - ``jetfind_store``
     - ``tsk_jetfind_store``
     - 22,028
     - 37,690
     - proved, 11 s
   * - ``jetfind_plane``
     - ``tsk_jetfind_plane``
     - 28,695
     - 38,214
     - proved, 10 s
   * - ``jetfind_core``
     - ``tsk_jetfind_plane``, ``MinHalf=0``, ``Half=2``, ``SumW=15``
     - 17,951
     - 28,059
     - proved, 5 s
   * - ``jetfind_small``
     - ``tsk_jetfind_layout``, ``LiveCols=7``
     - 35,855
     - 51,845
     - proved, 36 s
   * - ``jettime_strip``
     - ``tsk_jettime_strip``, ``Cols=1``
     - 30,082
     - 34,770
     - proved, 15 s
   * - ``jettime_eta``
     - ``tsk_jettime_eta``, ``Cols=2``
     - 35,319
     - 42,658
     - proved, 19 s
   * - ``jettime_seeds``
     - ``tsk_jettime_seeds_layout``
     - 5,680
     - 7,638
     - proved, 2 s
   * - ``jettime_calc``
     - ``tsk_jettime_calc``
     - 44,677
     - 71,608
     - proved, 23 s
   * - ``jettime_edge``
     - ``tsk_jettime_edge``
     - 19,274
     - 65,976
     - proved, 4 s
   * - ``jettime_lane``
     - ``tsk_jettime_lane``
     - 95,802
     - 183,410
     - proved, 47 s
   * - ``mon_slice``
     - ``tsk_mon_hist_slice``
     - 3,530
     - 7,370
     - proved, 2 s
   * - ``mon_hist``
     - ``tsk_mon_hist``, ``BuiltSlices=10``
     - 37,048
     - 75,372
     - proved, 21 s
   * - ``mon_spy``
     - ``tsk_mon_spy_layout``, ``BuiltLanes=2``
     - 6,411
     - 13,121
     - proved, 4 s
   * - ``mon_small``
     - ``tsk_monitor_layout``, ``BuiltLanes=2``, ``SpyDepth=16``
     - 11,894
     - 21,835
     - proved, 9 s
   * - ``servo``
     - ``tsk_servo_layout``
     - 21,007
     - 31,379
     - proved, 12 s

Every proof above holds on the routed netlist as a whole, macros at their pins. The
receiver's tops and the jet-timing lane first ended without an answer, each for an x that the
RTL gave where the netlist gives some value. The one-read-one-write RAM built of flops
(``rtl/common/tsk_ram_1r1w.sv``) read past the end of its array at the receiver's depths of
15 and 3 words. In ``tsk_rx_lane`` the read addresses are ports, so an address past the end
is a legal input. In the lane of jet timing, ``count_q`` rests past the last rank after the
reads, where ``active_q[count_q]`` was x, and the check gave no answer in 952 s and 1,297 s
although the layout routed clean. Both flop RAM wrappers and the lane now read zero there,
so the RTL gives a value at every address and each of these tops is proved in full. The
assertions of the RAM wrappers still report a read past the end in simulation.

``classify`` first gave no answer in the same way. On a trial layout the check
ended after 140 s, naming 25 points at the LUT response register (``lut_rsp_q``), and it ends
the same way on the synthesized netlist, with the three copies kept (143 s) or joined, so the
copies are not the cause. The response took the decoded word of a LUT read by its two-bit
table number (``field_q[0][lut_check_table_q]``) from three tables, so the fourth value read
past the array and gave an x on the read data, the error bit and the upset report. No reset
leads to that value, but only an upset of the register or a start without reset, and the
check lets the netlist start in any state, where the x had to be matched whatever it stood
for. The RTL now compares the table number with each table and reads a zero word with no
upset for the fourth value, and the routed netlist is proved in 9 s with no reset named.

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
whose row then gave 8) was refused for ports of another width, so the parameters reach the
reference.

Top netlist from unknown values
-------------------------------

``make gates`` runs the netlist of the whole-design synthesis in the simulator, in four
states, with the kit's cell models and their timing paths off. Every flop starts at x. The
testbench (``dv/gates/tb_gates.sv``) connects every port of ``tsk_top`` and holds every input
at a known idle value for the whole run. The lanes, the vertex port and APB are idle with
``bc0_i`` low, and the 28 in-streams have valid and start of frame low and a fixed word.
``halo_src_i`` is ``0x8A``, the strap of the instance at lower η and lower φ in a 2 × 2 chip,
so the block leaves reset with a real chip's strap at its pins. No ``bc0_i`` comes, so the
strap is never taken.

The clock runs 2 cycles with ``rst_ni`` high, 16 with it low and 200 after its release. Every
output is read at the falling edge, after it has settled from the rising one.

.. list-table::
   :header-rows: 1

   * - cycles
     - check
   * - 2 with ``rst_ni`` high
     - at least one bit of ``out_valid_o``, ``out_sof_o``, ``out_data_o``, ``prdata_o``,
       ``pready_o``, ``pslverr_o`` and ``irq_o`` is unknown, read once at the end
   * - 16 with ``rst_ni`` low
     - ``xchg_valid_o`` and ``xchg_sof_o`` are 0
   * - 200 after the release
     - those seven outputs, ``xchg_valid_o`` and ``xchg_sof_o`` are known, and
       ``xchg_valid_o`` and ``xchg_sof_o`` are 0

The first check shows that the run really starts from x. It leaves the out-streams out,
because their registers load the known link inputs at every edge, and in the netlist they are
already 0 before any reset. The interface specification (Halo exchange, section Forwarding)
makes the out-stream valid and start-of-frame bits low from the first rising edge in reset,
and afterwards they carry the link inputs of two cycles before, which are idle here. So they
must be 0 at every falling edge from the first one in reset to the end of the run.
``xchg_data_o`` means something only while its valid bit is high and is not checked.

Each check counts once, so a run makes 417 of them (1 + 16 + 2 × 200). The target passes
only when the simulator exits cleanly with ``gates: 417 passed, 0 failed``. A failed check,
any other error or a run longer than ``GATES_TIMEOUT`` (2,400 s) fails it.

On the netlist that ``make gates`` synthesized from commit 53d182c, the RTL of release 1.6.3
(1,995,802 cells, worst setup slack +143.6 ps, TNS 0, see Whole-design synthesis), all 417
checks passed in 8 s.
