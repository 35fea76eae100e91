Torsk-L1T interface specification
=================================

Torsk-L1T processes one bunch crossing every 11 cycles of its 440 MHz clock. Each crossing
arrives as one frame on each of 36 input lanes and leaves, a fixed number of cycles later,
as one frame on each of four output lanes. Software configures the block and reads its
monitors over an APB4 port on the same clock. This document gives everything that can be
seen at those ports, bit by bit, so that the block can be verified without its RTL.

The numbers below are the block's own. ``T_N`` is a cycle number at the ports, and "the
bank of crossing N" is the configuration bank that crossing N runs on.

Ports
-----

All inputs are sampled and all outputs change on the rising edge of ``clk_i``. Cycle k of a
signal is its value at rising edge k, so an input is in cycle k when it is set up before
edge k, and an output is in cycle k when it changed after edge k − 1. Every cycle number in
this document, including ``T_N`` and the latency, follows this rule.

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - port
     - width
     - dir
     - use
   * - ``clk_i``
     - 1
     - in
     - core and APB clock, 440 MHz
   * - ``rst_ni``
     - 1
     - in
     - asynchronous reset, active low, released synchronously inside the block
   * - ``bc0_i``
     - 1
     - in
     - orbit marker, high for one cycle at phase 0 of crossing 0
   * - ``lane_valid_i``
     - 36
     - in
     - word valid, one bit per lane
   * - ``lane_sof_i``
     - 36
     - in
     - start of frame, marks the header word
   * - ``lane_data_i``
     - 36 × 32
     - in
     - lane words, lane ``l`` in bits ``[32l+31:32l]``
   * - ``vtx_valid_i``
     - 1
     - in
     - vertex valid
   * - ``vtx_crossing_i``
     - 12
     - in
     - crossing number of the vertex
   * - ``vtx_z_i``
     - 12
     - in
     - vertex z, two's complement, 1 mm per LSB (−2,048 to +2,047 mm)
   * - ``vtx_t_valid_i``
     - 1
     - in
     - vertex time valid, the timing detector measured a time for this vertex
   * - ``vtx_t_i``
     - 12
     - in
     - vertex time, two's complement, 10 ps per LSB (the cell time's LSB)
   * - ``halo_src_i``
     - 8
     - in
     - source strap, one bit per exchange direction (see Halo exchange), tied at the chip top
   * - ``xchg_valid_o``, ``xchg_sof_o``
     - 28
     - out
     - out-stream word valid and start of frame, one bit per stream
   * - ``xchg_data_o``
     - 28 × 32
     - out
     - out-stream words, stream ``s`` in bits ``[32s+31:32s]``
   * - ``xchg_valid_i``, ``xchg_sof_i``
     - 28
     - in
     - in-stream word valid and start of frame, one bit per stream
   * - ``xchg_data_i``
     - 28 × 32
     - in
     - in-stream words, stream ``s`` in bits ``[32s+31:32s]``
   * - ``out_valid_o``
     - 4
     - out
     - output word valid per output lane
   * - ``out_sof_o``
     - 4
     - out
     - output start of frame
   * - ``out_data_o``
     - 4 × 32
     - out
     - output words, lane ``k`` in bits ``[32k+31:32k]``
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - 1
     - in
     - APB4
   * - ``paddr_i``
     - 20
     - in
     - APB4 byte address
   * - ``pwdata_i``
     - 32
     - in
     - APB4
   * - ``pstrb_i``
     - 4
     - in
     - APB4
   * - ``pprot_i``
     - 3
     - in
     - APB4, accepted and ignored
   * - ``prdata_o``
     - 32
     - out
     - APB4
   * - ``pready_o``, ``pslverr_o``
     - 1
     - out
     - APB4
   * - ``irq_o``
     - 1
     - out
     - level interrupt, ``|(ERR & IRQ_EN)``

The top-level parameters are ``OUT_LATENCY`` (the latency L, default 240) and
``SPY_DEPTH`` (crossings held by the input spy, default 32). Elaboration fails when
``OUT_LATENCY`` is above 264 or below the pipeline depth that the README reports.

Region and numbering
--------------------

The region is 24 × 24 towers, η rows 0 to 23 and φ columns 0 to 23. Rows and columns 4
to 19 are the core and the rest is halo. The η ring of a tower is its row.

Lane ``l`` (0 to 35) covers the 4 × 4 block of towers at block row ``l / 6`` and block
column ``l % 6``. Tower field ``t`` (0 to 15) of that lane is the tower at row
``4·(l / 6) + t / 4`` and column ``4·(l % 6) + t % 4``. For example, lane 7 tower 6 is
row 5, column 6.

A cell is a tower and a depth cell ``d`` (0 to 7). Its channel number is
``128·l + 8·t + d``, so there are 4,608 channels.

Crossing timing
---------------

Reset and synchronization
~~~~~~~~~~~~~~~~~~~~~~~~~

Reset is released inside the block two rising edges after ``rst_ni`` rises. Counting the
first rising edge after ``rst_ni`` rises as edge 1, ``bc0_i`` is first sampled at edge 3,
and an APB setup phase sampled at edge 3 is the first one served. A ``bc0_i`` pulse at
edges 1 or 2 is lost.

Until the block is synchronized no crossing exists. The first ``bc0_i`` taken makes its
cycle ``T_0``, the launch of crossing 0. Crossing ``N`` of that orbit is launched at
``T_N = T_0 + 11·N``. The crossing number runs from 0 to ``ORBIT_LEN − 1`` and then starts
again at 0, so the next orbit's crossing 0 is launched at ``T_0 + 11·ORBIT_LEN``. The orbit
number starts at 0 with the first orbit and counts up by one at every launch of crossing 0
(32 bits, wrapping).

Each launched crossing also gets a sequence number that counts launches since reset and
never wraps with the orbit. It is internal, but it is why ``ORBIT_LEN`` need not be a
multiple of anything.

While synchronized, a ``bc0_i`` pulse in any cycle other than the launch of a crossing 0
sets ``ERR.BC0`` and changes nothing else. A launch of crossing 0 without a pulse is not an
error.

Resync
~~~~~~

Writing 1 to ``CTRL.RESYNC`` stops launches at once. No crossing whose launch cycle comes
after the APB write completes is launched. The crossings already launched complete and
their frames are sent. ``STATUS.SYNC`` falls and ``STATUS.RESYNC`` is high until the block is
synchronized again.

The block then waits until both of these hold:

* the last launched crossing's frame has been sent (``OUT_LATENCY + 11`` cycles after its
  launch), and
* at least 352 cycles have passed since the last launch of a crossing 0, and
* no copy pass of the calibration servo is running (see Synchronization and reset under
  Calibration servo).

The first ``bc0_i`` after that becomes the new ``T_0``, with crossing number 0 and a new
orbit number (the count goes on). A ``bc0_i`` pulse while waiting is ignored and is not an
error. ``ORBIT_LEN`` takes effect only when the block synchronizes, after reset or after a
resync. The second condition lets every monitor bank finish clearing before it becomes
live again, and the first lets configuration writes wait for the pipeline to drain (see
Configuration banks).

Input frames
------------

Each lane sends one frame of 11 words per crossing. A frame is a word with
``lane_sof_i`` and ``lane_valid_i`` high (the header), followed by ten more valid words.
Words are normally sent on consecutive cycles, but a cycle with ``lane_valid_i`` low pauses
the frame. ``lane_sof_i`` is ignored when ``lane_valid_i`` is low.

.. list-table:: Header (word 0)
   :header-rows: 1

   * - bits
     - field
   * - 31:24
     - CRC-8 of the frame
   * - 23:15
     - reserved, covered by the CRC, otherwise ignored
   * - 14:12
     - count, the number of valid cell records (0 to 5)
   * - 11:0
     - crossing number

Words 1 to 5 hold the sixteen 10-bit tower energies (ET counts). With
``E = {word5, word4, word3, word2, word1}`` (160 bits), tower ``t`` is ``E[10t+9:10t]``.
So tower 0 is word 1 bits 9:0 and tower 3 is word 1 bits 31:30 with word 2 bits 7:0.

Words 6 to 10 are cell records 0 to 4. Records at and above the count are ignored, but
still covered by the CRC.

.. list-table:: Cell record (words 6 to 10)
   :header-rows: 1

   * - bits
     - field
   * - 31
     - saturation
   * - 30:19
     - time, unsigned, 10 ps per LSB (0 to 4,095)
   * - 18:7
     - energy, unsigned (0 to 4,095)
   * - 6:4
     - depth cell
   * - 3:0
     - tower

CRC-8
~~~~~

The CRC uses the polynomial x⁸ + x² + x + 1 (0x07), initial value 0xFF, no reflection and
no final XOR. It runs over 344 bits, most significant bit first: header bits 23:0, then
words 1 to 10, each from bit 31 down to bit 0. The output frames use the same CRC.

Arrival and checks
~~~~~~~~~~~~~~~~~~

The cycles in this section and in Lane health are those of a link lane. A lane fed from an
exchange in-stream sees its words two cycles later at the ports, so every one of its cycles
below is two later (see Halo exchange). A header that arrives in cycles ``T_N`` to
``T_N + 8`` belongs to crossing N. A header in
``T_N + 9`` or ``T_N + 10`` falls in no window, and its frame is charged to crossing N + 1
with a window error. Headers are ignored, with no error, while the block is not
synchronized. After a resync a header is still taken in the window of the last crossing
launched before it (up to ``T_N + 8``), because that crossing completes, and later headers
are ignored with no error until the next synchronization.

A frame charged to crossing N is bad when any of these holds. Each condition has an error
kind, numbered as in the error-kind field of the output frame.

.. list-table::
   :header-rows: 1

   * - kind
     - name
     - condition
   * - 0
     - CRC
     - the CRC in the header differs from the CRC of the frame
   * - 1
     - count
     - the count field is above 5
   * - 2
     - length
     - a new header arrives before the eleventh word (the frame is short), or a valid word
       without start of frame follows the eleventh word before the next header and before
       crossing N is read out (the frame is long)
   * - 3
     - crossing
     - the header's crossing number is not N
   * - 4
     - window
     - the header arrived in ``T_{N-1} + 9`` or ``T_{N-1} + 10``
   * - 5
     - missing
     - at readout, no complete frame is charged to crossing N

A valid word without start of frame when no frame is open, and not covered by the length
rule, is dropped with no error. Crossing N is read out at a fixed cycle after ``T_N``, after
the last word of a frame with skew 8 can have arrived on any lane (``T_N + 18`` on a link,
``T_N + 20`` on an in-stream). A frame still incomplete then is missing. Kinds 1, 3 and 4
come from the header and count whether or not the frame completes. Kind 0 is checked only on
a frame that reaches its eleventh word. The lane is good for crossing N when exactly one
complete frame is charged to N and no error of kinds 0 to 4 was seen on a frame charged to N.

Lane health
~~~~~~~~~~~

Each lane has a sticky bit and a recovery count. At the readout of crossing N:

* a bad lane is masked for N, its sticky bit is set and its recovery count is cleared;
* a good lane that is not sticky is used;
* a good lane that is sticky is masked for N and its count goes up by one. When the count
  reaches or passes ``RECOVER_COUNT`` the sticky bit clears, so the lane is used from the
  next crossing on.

With the default ``RECOVER_COUNT`` of 16, a lane that turns clean is masked for 16 more
crossings and used on the 17th. The update of crossing N uses the ``RECOVER_COUNT`` written by
cycle ``T_N + 21`` on every lane, an exchange lane included. A masked lane gives zero for its
16 tower energies, no cells, and its towers are left out of the pile-up mean. Reset clears
every sticky bit. ``LANE_STICKY0`` and ``LANE_STICKY1`` show the sticky bits.

Halo exchange
-------------

A chip carries four instances, and the halo of one region is core or halo of its
neighbours. Each instance forwards the raw link words of the blocks that its neighbours need
as halo on 28 out-streams, and can take each halo lane from a neighbour's stream instead of
from a link of its own. In a 2 × 2 chip every link then enters the chip once (25 links per
instance). A block used alone ties ``halo_src_i`` to 0, and then behaves exactly as one
without exchange.

Directions are named as seen from the instance. The φ− neighbour lies at lower φ, the η+
neighbour at higher η, and the η−φ+ neighbour on the diagonal at lower η and higher φ. A
stream is a valid bit, a start-of-frame bit and a 32-bit word, like a lane. The streams are
ordered by direction, and ``k`` counts the streams of one direction from 0.

.. list-table::
   :header-rows: 1
   :widths: 10 12 12 24 24

   * - strap bit
     - direction
     - streams
     - out-stream ``k`` carries lane
     - in-stream ``k`` feeds lane
   * - 0
     - φ−
     - 0 to 5
     - ``6k + 1`` (block column 1)
     - ``6k`` (block column 0)
   * - 1
     - φ+
     - 6 to 11
     - ``6k + 4`` (block column 4)
     - ``6k + 5`` (block column 5)
   * - 2
     - η−
     - 12 to 17
     - ``6 + k`` (block row 1)
     - ``k`` (block row 0)
   * - 3
     - η+
     - 18 to 23
     - ``24 + k`` (block row 4)
     - ``30 + k`` (block row 5)
   * - 4
     - η−φ−
     - 24
     - 7
     - 0
   * - 5
     - η−φ+
     - 25
     - 10
     - 5
   * - 6
     - η+φ−
     - 26
     - 25
     - 30
   * - 7
     - η+φ+
     - 27
     - 28
     - 35

The chip joins the out-streams of one direction to the in-streams of the opposite direction
of the neighbour that lies there, stream for stream and with no register between them. Our
φ+ out-streams go to the φ+ neighbour's φ− in-streams, and our η+φ− out-stream to the η+φ−
neighbour's η−φ+ in-stream. Out-stream 6 (φ+, ``k`` = 0) carries our lane 4, which is the
neighbour's lane 0.

Forwarding
~~~~~~~~~~

An out-stream carries, in cycle k, exactly the ``lane_valid_i``, ``lane_sof_i`` and
``lane_data_i`` of its lane in cycle k − 2. It always carries the link input, never a
stream that the instance itself takes from a neighbour, and it does not depend on
``halo_src_i``, on synchronization, a resync, the spy or playback. Playback replaces only
what this instance's receiver sees, so a neighbour never gets played-back words.

``xchg_valid_o`` and ``xchg_sof_o`` change only on a rising edge, also when ``rst_ni``
falls between edges. They are low from the first rising edge at which the block is in reset
(``rst_ni`` low, or its release not yet complete) and carry the link inputs again from the
block's first sampled input cycle on: with the edges counted as in Reset and
synchronization, the lane inputs of cycle 3 are on the out-streams in cycle 5, and valid
and start of frame are low in cycles 1 to 4. ``xchg_data_o`` is meaningful only while its
valid bit is high.

Source select
~~~~~~~~~~~~~

The strap in force is the value of ``halo_src_i`` in the cycle of the ``bc0_i`` that
synchronizes the block, after reset or after a resync. It is 0 from reset until the first
synchronization, and a change of ``halo_src_i`` at any other time has no effect until the
next one. ``STATUS.HALO_SRC`` shows the strap in force and changes in the same cycle as
``STATUS.SYNC`` rises. No crossing is in flight at a synchronization, so a change of source
never cuts a frame that a crossing uses.

Each halo lane takes its words from one source:

* A side lane (a halo lane that is not a corner) takes the in-stream of the table above
  when the strap bit of its direction is set, and its link otherwise. Lanes 6, 12, 18 and
  24 are φ− side lanes, lanes 11, 17, 23 and 29 φ+ side lanes, lanes 1 to 4 η− side lanes
  and lanes 31 to 34 η+ side lanes.
* A corner lane takes the first source whose strap bit is set, in the order diagonal, then
  φ side, then η side, and its link when none is set.

.. list-table:: Corner sources in order
   :header-rows: 1

   * - lane
     - diagonal
     - φ side
     - η side
   * - 0
     - η−φ− stream 24
     - φ− stream 0
     - η− stream 12
   * - 5
     - η−φ+ stream 25
     - φ+ stream 6
     - η− stream 17
   * - 30
     - η+φ− stream 26
     - φ− stream 5
     - η+ stream 18
   * - 35
     - η+φ+ stream 27
     - φ+ stream 11
     - η+ stream 23

The 16 core lanes always take their links. A lane that takes an in-stream ignores its link
input entirely: nothing on that link is checked, counted or recorded. In a 2 × 2 chip the
inner corner comes from the diagonal neighbour, and the two corners at the ends of an inner
side come from the side neighbour, which holds them on its own links.

Timing and errors
~~~~~~~~~~~~~~~~~

A word of an in-stream in port cycle c counts as a word of its lane in cycle c − 2. A
header of crossing N on an exchange lane must therefore arrive in cycles ``T_N + 2`` to
``T_N + 10``, and one in ``T_N + 11`` or ``T_N + 12`` is charged to crossing N + 1 with a
window error. Link lanes keep ``T_N`` to ``T_N + 8``, and the vertex port keeps ``T_N`` to
``T_N + 10``. The owner's link and the neighbour's in-stream thus see the same frame at the
same skew, and both give the same crossing and error kind.

The forwarded words keep their header, count and CRC, and an exchange lane is checked
exactly as a link, with its own error kinds, sticky bit, recovery count, error counters and
frame error flag in each instance. A neighbour in reset sends nothing, so the lanes taken
from it are missing and masked on every crossing until its frames resume, and they are used
again ``RECOVER_COUNT`` crossings later. A frame cut by the neighbour's reset is a length
or missing error on its own crossing only. While this instance is in reset its in-streams
are ignored like its lanes.

Vertex
------

A vertex is taken for crossing N when ``vtx_valid_i`` is high in one of cycles ``T_N`` to
``T_N + 10`` with ``vtx_crossing_i`` equal to N. The first such vertex is used and later ones
for the same crossing are ignored. A crossing with no vertex uses z = 0.

The vertex word also carries the collision time that a timing detector measured for the
crossing: ``vtx_t_valid_i`` and ``vtx_t_i`` are sampled in the same cycle as ``vtx_valid_i``
and belong to that word. The time of crossing N is always that of the vertex taken for N.
A later vertex for the same crossing, even one with a valid time when the taken one has
none, changes nothing, and the time inputs are ignored in every cycle in which
``vtx_valid_i`` is low.

Event time
~~~~~~~~~~

Time correction subtracts the event time ``E`` of the crossing. With ``t_v`` the vertex
time of the taken vertex (``vtx_t_i`` as a signed number)::

    E = VTX_T_OFFSET[bank] + t_v    if VTX_TIME_EN[bank] = 1, a vertex was taken and
                                    its vtx_t_valid_i was 1
    E = T0[bank]                    otherwise

``E`` is 17 bits signed and cannot overflow (−34,816 to 34,814). ``VTX_T_OFFSET`` places
the detector's time scale on the calorimeter's. A crossing whose ``E`` comes from the vertex
has the "event time from vertex" bit set in its output frame and is counted in
``SNAP_VTXTIME``. A crossing without a vertex uses z = 0 and T0, and a vertex without a valid
time uses its own z bin and T0. Both parameters reset to 0, so after reset every crossing
subtracts T0 as a block without vertex time does.

The z bin is the number of the 15 edges ``Z_EDGE0`` to ``Z_EDGE14`` of the crossing's bank
that are at or below z (signed compare), so it is 0 to 15 and the edges need not be sorted.

Cell processing
---------------

Every number in this section is exact integer arithmetic with no intermediate rounding or
wrap. ``bank`` is the crossing's bank.

Time correction
~~~~~~~~~~~~~~~

For a valid cell record of lane ``l`` with tower ``t``, depth ``d``, energy ``E`` and raw time
``traw``, with ring ``r = 4·(l / 6) + t / 4`` and the crossing's z bin ``zb``::

    offset = OFFSET[obank][128·l + 8·t + d]       signed 16 bits
    walk   = WALK[bank][E >> 2]                   signed 13 bits
    flight = PATH[bank][128·r + 16·d + zb]        unsigned 13 bits
    x      = traw − offset − walk − E − flight
    t      = min(max(x, −4096), 4095)             signed 13 bits

``E`` is the crossing's event time (see Event time under Vertex), which is ``T0[bank]`` when
the crossing does not take its time from the vertex. ``obank`` is the crossing's offset bank,
which equals ``bank`` unless the calibration servo owns the offset table (see Calibration
servo). ``x`` needs 18 bits and is saturated
once, so no term ever wraps. Two examples at the extremes, with offset, walk and flight 0:

* ``VTX_T_OFFSET`` = 32,767 and ``vtx_t_i`` = 2,047 give ``E`` = 34,814. A cell with
  ``traw`` = 4,095 gives x = −30,719 and t = −4,096. A 16-bit sum would have wrapped ``E``
  to −30,722 and given t = 4,095.
* ``VTX_T_OFFSET`` = −32,768 and ``vtx_t_i`` = −2,048 give ``E`` = −34,816. A cell with
  ``traw`` = 0 gives x = 34,816 and t = 4,095.

In the middle of the range, ``VTX_T_OFFSET`` = 100 and ``vtx_t_i`` = −25 give ``E`` = 75, and a
cell with ``traw`` = 1,000, offset 20, walk 5 and flight 300 gives t = 600.

Weighting and cuts
~~~~~~~~~~~~~~~~~~

A cell with ``E < E_MIN`` is dropped: it adds nothing to any tower. For a kept cell::

    w  = WEIGHT[bank][E]     if the cell is not saturated and |t| ≤ T_MAX
    w  = 0                   otherwise
    timed = (w > 0)

A saturated cell, or one outside the time cut, still adds its energy to ΣE. The weight
table is loaded with the curve software wants (E, E², an inverse variance or any other).

Tower moments
~~~~~~~~~~~~~

For every tower, over its kept cells::

    S0 = Σ w            19 bits
    S1 = Σ w·t          32 bits signed
    S2 = Σ w·t²         43 bits
    E  = Σ E            15 bits
    Et = Σ E over timed cells

A lane carries at most five cells, so these widths cannot overflow.

Time histograms
~~~~~~~~~~~~~~~

Every valid cell record of an unmasked lane whose saturation bit is clear adds one to the
histogram of its ring in bin ``min(max((t >>> HIST_SHIFT) + 32, 0), 63)``, with ``t`` the
corrected time and ``HIST_SHIFT`` from the crossing's bank. Cells that the energy or time cut
removes are still counted. ``>>>`` is an arithmetic shift (floor).

Jet finding
-----------

Pile-up
~~~~~~~

``ET(r, c)`` is the tower energy from the lanes, zero for a masked lane. For each ring
``r``, let B be the towers of row r (all 24 columns) whose lane is unmasked and whose
``ET < SEED_THR``. With ``n = |B|`` and ``s`` the sum of their ET::

    rho(r) = floor(s / n)   if PU_EN = 1 and n > 0
    rho(r) = 0              otherwise
    ET'(r, c) = ET(r, c)                       if ET(r, c) ≥ SEED_THR
    ET'(r, c) = max(ET(r, c) − rho(r), 0)      otherwise

Windows and seeds
~~~~~~~~~~~~~~~~~

The window size W is 3, 5, 7 or 9 (``WINDOW`` = 0 to 3) and ``h = (W − 1) / 2``. The window of
tower (r, c) is every tower (r', c') with ``|r' − r| ≤ h`` and ``|c' − c| ≤ h``. For a core
tower it lies inside the region. The jet ET is the window sum of ``ET'`` (17 bits).

A core tower (r, c) is a seed when ``ET'(r, c) ≥ SEED_THR`` and, for every other tower
(r', c') of its window:

* ``ET'(r, c) > ET'(r', c')`` if (r', c') comes earlier in raster order (``r' < r``, or
  ``r' = r`` and ``c' < c``), and
* ``ET'(r, c) ≥ ET'(r', c')`` otherwise.

A plateau of equal towers therefore gives exactly one seed, its first tower in raster
order, and no two seeds lie within one window of each other. Halo towers take part in
the comparisons but are never seeds. There are at most 64 seeds in a crossing.

A seed always has ``ET' ≥ 1``, even with ``SEED_THR`` at 0. The tower just before it in its
row, (r, c − 1), lies in its window and earlier in raster order, so the seed must exceed it
strictly, and no ``ET'`` is below 0. Every reported jet therefore has a jet ET of at least 1.

Previous-crossing energy
~~~~~~~~~~~~~~~~~~~~~~~~

Energy of the previous crossing that reaches the calorimeter late looks like a delayed jet
in the towers where that crossing had a jet. To let the classifier recognize it, every seed
also gets the energy that the crossing before held in the same window.

The block keeps the corrected map ``ET'`` of each crossing for one crossing. The previous
map counts for crossing N when both hold:

* crossing N is not crossing 0 of its orbit, and
* the crossing launched just before N, 11 cycles earlier, is the one whose map is kept.

Crossing 0 therefore never uses a previous map. This covers the first crossing after reset,
after synchronization and after a resync, which are all crossing 0, and the first crossing of
a new bank, because a swap always falls at crossing 0. The crossing before a crossing 0 lies
in the abort gap of the orbit, so no real leakage is lost. Whether the previous map counts
is reported as the "previous crossing used" bit of the output frame.

The previous-crossing map of crossing N is::

    P(r, c) = ET'_{N−1}(r, c)   if the previous map counts and the lane of (r, c) is
                                unmasked in crossing N
    P(r, c) = 0                 otherwise

``ET'_{N−1}`` is the map that crossing N−1 computed with its own bank, its own pile-up
densities and seed threshold, and it is already 0 for the lanes masked in crossing N−1. The
towers of lanes masked in crossing N are zeroed as well, so ``E_prev`` only counts towers
that crossing N also sees. For a seed (r, c) of crossing N, ``E_prev`` is the sum of P over
the seed's W × W window, with crossing N's window size W. It is 17 bits wide and reaches
81 · 1023 = 82,863 for a 9 × 9 window of full towers.

For example, let crossing N−1 leave ``ET'`` of 200 at tower (10, 11) (lane 14) and 100 at
(10, 12) (lane 15), and 0 everywhere else. A seed of crossing N at (11, 11) with W = 3 has
rows 10 to 12 and columns 10 to 12 in its window, so ``E_prev`` = 300. If lane 15 is masked
in crossing N, ``E_prev`` = 200. If crossing N is crossing 0, ``E_prev`` = 0. A seed at
(11, 9) with W = 3 reaches columns 8 to 10 and gets ``E_prev`` = 0, while with W = 5 it
reaches columns 7 to 11 and gets 200.

Core energy
~~~~~~~~~~~

A τ decay or a light long-lived particle leaves most of its energy in a few towers around
the seed, while a QCD jet spreads over the whole window. To measure this, every seed also
gets the energy of a small core of C × C towers centred on it. C is 1, 3 or 5 for
``TAU_CORE`` = 0, 1 or 2, and ``TAU_CORE`` = 3 acts as 2. The core is clipped to the window,
so its half width is::

    hc = min(TAU_CORE, 2, h)

and the core of seed (r, c) is every tower (r', c') with ``|r' − r| ≤ hc`` and
``|c' − c| ≤ hc``. ``E_core`` is the sum of the crossing's own ``ET'`` over the core, with the
``TAU_CORE`` and W of the crossing's bank. Towers of masked lanes are zero in ``ET'`` and add
nothing, as in the jet ET. Where C ≥ W the core is the whole window and ``E_core`` equals the
jet ET. ``E_core`` is 15 bits wide and reaches 25 · 1023 = 25,575 for a 5 × 5 core of full
towers.

For example, with ``PU_EN`` = 0 let a crossing hold 200 at (11, 11), 60 at (10, 11) and 50
at (9, 9) (all lane 14), 40 at (11, 12) (lane 15), 50 at (13, 11) (lane 20), and 0
elsewhere. The seed (11, 11) with W = 5 has a jet ET of 400. With ``TAU_CORE`` = 1 its core
is rows and columns 10 to 12, so ``E_core`` = 300. ``TAU_CORE`` = 0 gives 200, and
``TAU_CORE`` = 2 or 3 gives 400, the whole window. If lane 15 is masked, the tower at
(11, 12) counts as 0 in both sums, so ``E_core`` = 260 and the jet ET is 360. With W = 3 and
``TAU_CORE`` = 2 the core is clipped to 3 × 3 and ``E_core`` equals the jet ET of 300.

Selection
~~~~~~~~~

The block reports the 12 seeds with the highest jet ET as ranks 0 to 11. Of two seeds with
equal jet ET, the one with the lower raster index ``24·r + c`` ranks first. With fewer than
12 seeds the remaining ranks are empty. Flags, counts and HT cover the reported jets only,
so a delayed jet ranked 13th is not counted.

Jet timing
~~~~~~~~~~

For each reported jet the five tower moments are summed over its window (the same W),
giving ``S0`` (22 bits), ``S1`` (35 bits signed), ``S2`` (46 bits), ``E`` and ``Et`` (18 bits).
Then::

    time   = floor((32·S1 + S0) / (2·S0))     if S0 > 0, else 0
    V      = S0·S2 − S1²                      (never negative)
    spread = floor(sqrt(floor(256·V / S0²)))  if S0 > 0, else 0

``time`` is ``16·S1 / S0`` rounded to nearest with ties rounded up, for either sign of S1.
It is in 1/16 of the input time LSB (0.625 ps), as a signed 18-bit number. ``spread`` is the
energy-weighted RMS time in the same unit (16 bits). For example, three cells of equal
weight at 1,000, 1,000 and 1,001 LSB give a time of 16,005 and a spread of 7.

Classification
~~~~~~~~~~~~~~

The ET bin of a jet is the number of the 15 edges ``ET_EDGE0`` to ``ET_EDGE14`` at or below its
jet ET (0 to 15). The thresholds are ``THR_DELAYED[bank][16·r + bin]`` and
``THR_EARLY[bank][16·r + bin]`` with r the seed's row, both signed 18 bits in the unit of
``time``. Then::

    timed   = S0 > 0 and E > 0 and 256·Et ≥ FRAC_MIN·E
    late    = timed and time > THR_DELAYED
    vetoed  = late and OOT_EN and used and E_prev ≥ OOT_THR and 256·E_prev ≥ OOT_FRAC·ET
    delayed = late and not vetoed
    early   = timed and not late and time < THR_EARLY
    prompt  = timed and not late and not early

``OOT_EN``, ``OOT_THR`` and ``OOT_FRAC`` are those of the jet's bank, ET is the jet ET, and
``used`` is 1 when the previous map counts for the crossing (see Previous-crossing energy).
A timed jet is therefore exactly one of delayed, vetoed, early or prompt, and an untimed jet
is none of them. Early and prompt jets are never vetoed, because late energy from the
previous crossing cannot make a jet early. When the previous map does not count, no jet is
vetoed, whatever the thresholds, so ``OOT_THR`` and ``OOT_FRAC`` of 0 veto nothing on crossing
0. Both cuts use ≥. For example, a late jet of ET 300 with ``E_prev`` = 90 and ``OOT_THR`` =
50 is vetoed at ``OOT_FRAC`` = 76 (256 · 90 = 23,040 ≥ 76 · 300 = 22,800) and kept as delayed
at ``OOT_FRAC`` = 77 (23,040 < 23,100).

The crossing summary counts the delayed, vetoed, early and prompt reported jets and sums the
jet ET of the delayed ones (HT, 21 bits), so vetoed jets add neither to the delayed count
nor to HT. Every reported jet carries its ``E_prev`` in the output frame, whether or not the
veto is enabled, so the cut can be redone offline.

Two shape flags stand beside the timing classes and do not change them. With ``E_iso`` the
energy of the window outside the core::

    E_iso  = ET − E_core
    narrow = 256·E_core ≥ NARROW_FRAC·ET
    tau    = narrow and E_core ≥ TAU_ET_MIN and E_iso ≤ TAU_ISO[bank][16·r + bin]

``NARROW_FRAC``, ``TAU_ET_MIN`` and the table are those of the jet's bank, and r and the ET
bin are those of the threshold lookup. ``E_iso`` is never negative, because the core lies
inside the window and no ``ET'`` is below 0. It is 17 bits wide. Every reported jet gets both
flags, timed or not and whatever its timing class, and an empty rank has neither. The
narrow rule needs no test of ET > 0, because every reported jet has ET ≥ 1 (see Windows and
seeds), and ``NARROW_FRAC`` = 0 makes every reported jet narrow.

For example, the jet of ET 400 with ``E_core`` = 300 under Core energy is narrow at
``NARROW_FRAC`` = 192 (256 · 300 = 76,800 ≥ 192 · 400 = 76,800) and not at 193 (76,800 <
77,200). Its ``E_iso`` is 100. Let its ET fall in bin 5. With ``NARROW_FRAC`` = 192 and
``TAU_ET_MIN`` = 300 it is τ when ``TAU_ISO[16 · 11 + 5]``, entry 181, holds 100 or more, and
not when it holds 99. With ``TAU_ET_MIN`` = 301 it is not τ, whatever the table holds.

The crossing summary also counts the reported jets that are narrow, those that are τ, and
those that are both narrow and delayed. A vetoed jet is not delayed, so a narrow vetoed jet
is left out of the last count.

Output frames
-------------

Crossing N's frame starts on all four output lanes in cycle ``T_N + OUT_LATENCY`` and takes
11 consecutive cycles with ``out_valid_o`` high and ``out_sof_o`` high on word 0. Every
launched crossing gives exactly one frame, and no other frames exist. Between frames the
lanes are idle (valid, start of frame and data all zero).

Output lane k (0 to 3) carries jets of ranks ``3k``, ``3k + 1`` and ``3k + 2`` in words 1 to 3,
4 to 6 and 7 to 9.

.. list-table:: Header (word 0 of every output lane)
   :header-rows: 1

   * - bits
     - field
   * - 31:24
     - CRC-8 of this lane's frame, computed as for input frames
   * - 23
     - error flag, set when any input lane is masked for the crossing
   * - 22:21
     - output lane number k
   * - 20:17
     - number of reported jets (0 to 12)
   * - 16
     - the crossing's bank
   * - 15
     - first crossing of the orbit (crossing number 0)
   * - 14
     - upset, the crossing used an uncorrectable table word (see Upset protection)
   * - 13:12
     - reserved, 0
   * - 11:0
     - crossing number

.. list-table:: Jet words (all zero for an empty rank)
   :header-rows: 1

   * - word
     - bits
     - field
   * - J0
     - 31
     - valid
   * - J0
     - 30
     - timed
   * - J0
     - 29, 28, 27
     - prompt, delayed, early
   * - J0
     - 26:22
     - η (seed row)
   * - J0
     - 21:17
     - φ (seed column)
   * - J0
     - 16:0
     - jet ET
   * - J1
     - 31
     - vetoed
   * - J1
     - 30
     - ``E_prev`` bit 16
   * - J1
     - 29
     - narrow
   * - J1
     - 28
     - τ
   * - J1
     - 27:22
     - ``E_iso``, saturated to 63
   * - J1
     - 21:18
     - ET bin
   * - J1
     - 17:0
     - time, signed
   * - J2
     - 31:16
     - ``E_prev`` bits 15:0
   * - J2
     - 15:0
     - spread

.. list-table:: Word 10, per output lane
   :header-rows: 1

   * - lane
     - bits
     - field
   * - 0
     - 31:28, 27:24, 20:0
     - delayed count, early count, HT of delayed jets (bits 23:21 reserved)
   * - 1
     - 31:0
     - lane mask, input lanes 31 to 0 (1 is masked)
   * - 2
     - 3:0, 9:4, 10, 14:11, 15
     - lane mask for lanes 35 to 32, error kinds seen on any lane for this crossing (bit
       4 + kind), vertex taken, z bin, event time from vertex (bits 31:16 reserved)
   * - 3
     - 6:0, 10:7, 14:11, 15, 19:16, 23:20, 27:24
     - number of seeds found (0 to 64), prompt count, vetoed count, previous crossing used,
       narrow count, τ count, narrow and delayed count (bits 31:28 reserved)

Configuration banks
-------------------

Every physics parameter (the banked registers below) and every LUT exists twice. Each
crossing takes the active bank at its launch and uses it in every unit, so a swap never
splits a crossing. The other bank is the shadow bank. APB writes go to the shadow bank and
reads return it. Reset makes bank 0 active.

Writing 1 to ``CTRL.COMMIT`` arms a swap. At the next launch of a crossing 0 the active bank
flips, and that crossing 0 is the first on the new bank. ``STATUS.COMMIT`` is high from the
write until the flip. Because the banks alternate, after a swap the shadow bank holds the
previous configuration, not a copy of the active one.

The old bank is still read by crossings in flight. From the cycle after the launch of the
swap until the frame of the last crossing of the old bank has been sent (``OUT_LATENCY + 11``
cycles after that crossing's launch), ``STATUS.HOLD`` is high and writes to banked registers
and LUTs are held with ``pready_o`` low. Reads, and writes to other registers, are not held.

The bank a write goes to, and whether it is held, are fixed when the write is accepted,
which is the cycle of its setup phase. A banked write whose setup phase is the launch cycle
of the swap is accepted before the swap, so it goes to the bank that becomes active and is
not held. A LUT write accepted before a swap also lands in that bank, even if it completes
after the swap. Which crossings of the new orbit see such a write is not specified. Software
that needs every crossing of an orbit on one configuration writes banked registers and LUTs
only while ``STATUS.COMMIT`` is clear.

While the block is not synchronized, writes go to both banks, so the first crossing after
synchronization runs on what software loaded. After a resync request, writes to banked
registers and LUTs are held until the last launched crossing's frame has been sent, and go
to both banks from then until the block is synchronized again. An armed commit stays armed
across a resync and flips the bank at the first crossing 0 after it.

Calibration servo
-----------------

Channel offsets drift in operation, with temperature, clock phase and ageing. The calibration
servo measures, for every channel, whether its prompt cells arrive early or late after
correction, and moves that channel's offset by a fixed step at orbit boundaries, through the
two banks of the offset table, without software. Left to run, it keeps the median corrected
time of each channel's prompt cells at zero. The block calibrates its own 4,608 channels,
halo lanes included, and nothing crosses instances.

Offset bank
~~~~~~~~~~~

The offset table has a bank bit of its own, the offset bank. Every crossing takes an offset
bank at its launch, beside its configuration bank, and time correction reads
``OFFSET[obank]`` with the crossing's offset bank ``obank`` (see Time correction). Every other
table and parameter is read at the configuration bank as before.

While the servo does not own the table, the offset bank of every crossing equals its
configuration bank, and the table behaves exactly like the other tables. Once the servo owns
it, only the servo's own swaps flip the offset bank, and software commits still flip
everything else. ``SERVO_STATUS.OBANK`` shows the offset bank in force, which is that of the
last launched crossing or the one that a give-back has set since.

Measurement
~~~~~~~~~~~

The servo keeps two 12-bit counts per channel, an early count L and a late count H. A
crossing is either marked for the servo or not (see Step schedule). A cell record adds to the
counts of its channel when:

* its crossing is marked,
* its lane is used for the crossing (an unmasked lane),
* its saturation bit is clear,
* its energy ``E ≥ SERVO_EMIN``, and
* its corrected time t (as in Time correction, the value the histograms take) lies in the
  window: ``−SERVO_WIN ≤ t < 0`` adds one to L, ``0 ≤ t < SERVO_WIN`` adds one to H.

The energy and time cuts of weighting play no part. Once L or H has reached 4,095, the
channel's counts are frozen for the rest of the step and further cells change neither, so a
busy channel decides on its first cells and not on two saturated halves. ``SERVO_EMIN`` and
``SERVO_WIN`` are those that the step latched (see Step schedule).

Decision
~~~~~~~~

At the end of its accumulation each step decides every channel from its counts, with
``N = L + H`` and ``D = H − L``::

    move = +SERVO_STEP    if N ≥ SERVO_MIN and 256·D > SERVO_DEAD·N
    move = −SERVO_STEP    if N ≥ SERVO_MIN and 256·(−D) > SERVO_DEAD·N
    move = 0              otherwise
    new  = min(max(offset + move, −32768), 32767)

``offset`` is the channel's entry in the active offset bank and ``new`` is written into the
other bank. A late channel (more cells at or after 0) gets a larger offset, because the offset
is subtracted. Both compares are strict, so a channel with ``256·|D| = SERVO_DEAD·N`` does not
move, and ``SERVO_DEAD`` of 0 moves every channel with ``D ≠ 0`` and ``N ≥ SERVO_MIN``.

For example, with ``SERVO_STEP`` = 4, ``SERVO_DEAD`` = 32 and ``SERVO_MIN`` = 20, a channel with
L = 30 and H = 50 has N = 80 and D = 20. Since 256 · 20 = 5,120 > 32 · 80 = 2,560, it moves up,
and an offset of 100 becomes 104. With L = 37 and H = 43, 256 · 6 = 1,536 < 2,560 and it stays.
With L = 2 and H = 15 it has N = 17 < 20 and stays, and counts as below ``SERVO_MIN``. With
``SERVO_STEP`` = 255, an offset of 32,700 moving up becomes 32,767 and one of −32,600 moving
down becomes −32,768, both counted as clamped.

Each completed step publishes four counts over all channels: up moves, down moves, channels
below ``SERVO_MIN`` and clamped offsets (a clamped offset is also an up or a down move).

Parameters
~~~~~~~~~~

The servo takes six banked physics parameters (see Banked physics parameters). A step
latches all six from the configuration bank of the crossing 0 at which it starts, and uses
the latched values for its whole length, for the cell filter as well as for the decision, so
a commit during a step takes effect at the next step.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - parameter
     - range
     - use
   * - ``SERVO_ORBITS`` (K)
     - 1 to 16
     - orbits of accumulation per step
   * - ``SERVO_WIN``
     - 1 to 4,095
     - half width of the time window, in time LSB
   * - ``SERVO_EMIN``
     - 0 to 4,095
     - smallest cell energy counted
   * - ``SERVO_STEP``
     - 1 to 255
     - size of a move, in offset LSB
   * - ``SERVO_DEAD``
     - 0 to 255
     - dead band, in 1/256 of N
   * - ``SERVO_MIN``
     - 0 to 8,191
     - smallest N that moves a channel

The enable, ``SERVO_CTRL.EN``, is a control register with one copy and acts at once.

Step schedule
~~~~~~~~~~~~~

The schedule is counted in launches and orbit boundaries. A boundary is the launch of a
crossing 0, including the one that synchronizes the block. Within an orbit of length
``L_o`` (``ORBIT_LEN`` in use), let m count the launches from the orbit's crossing 0 on, through
later orbits if needed, so the crossing 0 of the next orbit has m = ``L_o``. With
``R = ⌈520 / L_o⌉``:

* A pass uses the crossings m = 5 to 516 of the orbit in which it starts, 512 crossings. It
  runs from the launch of m = 5 until the launch of m = 520, and is finished from then on.
* The boundary that follows a pass is the crossing 0 with m = ``R·L_o``, the first at or
  after the end of the pass.

A step then runs as follows, starting at boundary ``B`` of orbit o:

#. Orbits o to o + K − 1 are accumulation orbits, and every crossing launched in them is
   marked.
#. The pass runs in orbit o + K, from its crossing 5. For each channel it reads the active
   offset and the counts, clears the counts, decides, and writes ``new`` into the other bank.
#. At the boundary that follows the pass, the start of orbit o + K + R, the offset bank flips
   (a servo swap). The crossing 0 of that boundary is the first on the new offset bank, and
   the next step starts there with its first accumulation orbit.

A step therefore takes K + R orbits: K + 1 for ``ORBIT_LEN`` of 520 and more, K + 17 at 32, and
K + 16 at 33. Crossings that are not marked are not counted, so every step measures the
offsets that the step before it set. A pass writes only the bank that no crossing launched
since the last swap reads, and never before every crossing launched before that swap has read
its offsets. A crossing has read all its offsets 32 cycles after its launch, which for the
last crossing of an orbit is 21 cycles after the boundary, while the first write of a pass
comes 44 cycles after the launch of its m = 5, at least 99 cycles after the last swap.

Ownership
~~~~~~~~~

Writing ``SERVO_CTRL.EN`` = 1 asks for the table. At the next boundary after the write the
servo takes it (acquisition): the crossing 0 of that boundary still takes the configuration
bank as its offset bank, so a commit at the same boundary takes effect for the offsets as
well, and from then on only servo swaps flip the offset bank. The orbit that starts at the
acquisition is a clearing orbit: no crossing is marked and every count is cleared. The first
step starts at the next boundary. Uncommitted writes to the offset table's shadow bank are
lost, because the first pass rewrites that whole bank.

For the APB, the servo owns the table from the launch cycle of the acquisition through the
launch cycle of the give-back, both included, and every check below is made in the first
access cycle of the access. While the servo owns the table:

* offset writes end with PSLVERR and have no effect;
* offset reads return the entry of the active offset bank (``SERVO_STATUS.OBANK``), except
  while a pass runs (from the launch of its m = 5 to the launch of its m = 520, and for the
  whole of an unsynchronized copy pass), when they end with PSLVERR, so that a read never
  delays a pass;
* the other tables and every banked register behave as before.

Writing ``SERVO_CTRL.EN`` = 0 releases the table:

#. Marking stops at once. A crossing launched in the cycle in which the write completes is
   still marked, and no later one.
#. A pass that has started finishes, and its swap happens at the boundary that follows it.
#. A copy pass then runs: a pass with every move 0 that copies the active offset bank into
   the other, so that both hold the same values. It runs in the orbit that starts at the
   first boundary after the release, or, when a pass had started, in the orbit that starts
   at that pass's swap. Its counts are cleared as by any pass, but it decides nothing and
   publishes nothing.
#. At the boundary that follows the copy pass the servo gives the table back (give-back): the
   offset bank of that crossing 0 is its configuration bank, after any commit at that
   boundary, and the table behaves as while not owned from then on.

A give-back that changes the offset bank holds banked writes as a swap does (see
Configuration banks). Unlike a swap, it also holds those whose setup phase is its launch
cycle. An offset write whose first access cycle is the launch cycle of the give-back still ends
with PSLVERR, so no offset write lands in the old offset bank while a crossing still reads it. Since both banks
hold the same values, a ``COMMIT`` after the release leaves every offset unchanged. The
exception is a channel whose active offset was uncorrectable in the copy pass, whose word in
the other bank was left as it was (see Upset protection).

``SERVO_CTRL.EN`` written with 1 while a release is under way does not stop it. The table is
given back first and taken again at the boundary after the give-back. ``SERVO_CTRL.EN``
written with 0 before an acquisition cancels it.

Capture and freeze
~~~~~~~~~~~~~~~~~~

A spy capture that starts while the servo owns the table freezes the servo from the capture's
crossing 0 on. A servo swap at the boundary at which the capture starts still happens, so the
captured crossings run on one offset bank. While frozen, the schedule runs on, and a pass may
finish into the other bank, but no servo swap happens: the step waits at its boundary and
swaps at the first boundary at which the servo is no longer frozen, where the next step
starts. A playback therefore runs on exactly the offsets of its capture, and reproduces its
output.

``SERVO_STATUS.FROZEN`` rises in the cycle after ``STATUS.7`` rises. The freeze ends when a
playback ends (``STATUS.8`` falls), when ``SERVO_CTRL`` is written with EN
= 1, at a give-back and at reset. A release while frozen drops the waiting swap: the copy
pass runs in the orbit in which the swap would have happened and copies the frozen active
bank.

Synchronization and reset
~~~~~~~~~~~~~~~~~~~~~~~~~

A resync abandons the step at once. Marking stops with the launches, a pass stops, and a
waiting swap is dropped. The counts are cleared later and the next pass rewrites the other
bank, so nothing of the abandoned step remains in use. What happens next depends on EN:

* With EN = 1, the servo keeps the table and the offset bank. The synchronizing crossing 0
  starts a clearing orbit, as at an acquisition, and the first step starts at the next
  boundary.
* With EN = 0 (a release under way, or EN written with 0 while unsynchronized), no crossing
  slot is needed, because no crossing reads the table. The copy pass starts in the cycle in
  which the frame of the last launched crossing has been sent, or in the cycle after the
  release if that is later, and takes one channel access every 11 cycles, 5,632 cycles in
  all. The table is given back in its last cycle, with the offset bank set to the configuration
  bank, and software can then load offsets into both banks before the next ``bc0_i``. The block
  does not synchronize while this copy pass runs (see Resync).

Reset clears EN, the ownership, the freeze, the schedule, the counts of ``SERVO_STATUS``,
``SERVO_STEPS``, ``SERVO_MOVES`` and ``SERVO_SKIPS``, and sets the offset bank to 0. It keeps
the offset table and the per-channel counts. A reset that interrupts a pass leaves bank 0
active with part of it possibly rewritten, so software reloads the offset table after a reset
that hit an owned table. The counts of a reset are cleared by the clearing orbit of the next
acquisition.

Status and interrupt
~~~~~~~~~~~~~~~~~~~~

``SERVO_STATUS`` gives the owner, the offset bank, the freeze and the phase, with the
accumulation orbit of the step. Every servo swap completes a step: ``SERVO_STEPS`` counts it,
``SERVO_MOVES`` and ``SERVO_SKIPS`` take the four counts of the step's pass, and ``ERR.6`` is set,
which raises ``irq_o`` when ``IRQ_EN.6`` is set.

.. list-table:: Servo status (``SERVO_STATUS``)
   :header-rows: 1
   :widths: 10 22 68

   * - bits
     - field
     - meaning
   * - 0
     - OWNED
     - the servo owns the offset table
   * - 1
     - OBANK
     - offset bank in force (0 after reset, see Offset bank)
   * - 2
     - FROZEN
     - swaps are frozen by a capture
   * - 3
     - RELEASE
     - a release is under way, from EN = 0 while owned until the give-back, even if EN is
       written with 1 again
   * - 6:4
     - PHASE
     - 0 idle, 1 clearing, 2 accumulating, 3 pass (the copy pass included), 4 waiting, 5
       abandoned
   * - 11:8
     - ORBIT
     - while accumulating, the orbit of the step (0 for its first, K − 1 for its last), else 0

OWNED falls in the launch cycle of a give-back, which for offset accesses still counts as
owned (see Ownership). The phase is idle while the table is not owned. It becomes clearing at an acquisition and at
a synchronization while owned with EN = 1, accumulating at the start of a step (and it
stays accumulating, with ORBIT at K − 1, from the pass orbit's crossing 0 until m = 5), pass at
the launch of a pass's m = 5, and waiting at the launch of its m = 520, until the swap or the
copy pass that follows. A release in the clearing or accumulating phase makes it waiting in
the cycle after the write completes, until the copy pass starts, and the phase is waiting
again after the copy pass until the give-back. A resync while owned makes it abandoned in the
cycle after the write completes, until the synchronization or the copy pass.

Upset protection
----------------

A trigger ASIC at a collider sees single-event upsets in every fill, and this block keeps
nearly all of its physics in stored state. Every word of every table and count RAM is
therefore stored with a SECDED code, and every register whose value lives longer than one
crossing is held in three copies with a vote. A single upset never changes an output word.
A word with two bad bits gives the defined result below, which marks the frame of every
crossing that used it, and is counted and located for software.

Code
~~~~

A field ``d`` of ``K`` bits (``K`` at most 26) is stored as a code word of ``K + 6`` bits,
``{p, c[4:0], d[K−1:0]}`` from the top bit down. Data bit ``i`` has the column ``h(i)``, the
``i``-th integer from 3 upwards that is not a power of two (3, 5, 6, 7, 9, 10, 11, 12, 13, 14,
15, 17 and so on to 31). Check bit ``c[j]`` is the XOR of the data bits whose column has bit
``j`` set, and ``p`` is the XOR of all ``K + 5`` bits below it, so every code word has even
parity. A field of zeros gives the code word of zeros.

A read takes the syndrome ``s``, the stored ``c`` XOR the check bits formed from the stored
field, and the parity ``P`` of the whole stored word:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - syndrome and parity
     - result
   * - ``s`` = 0 and ``P`` = 0
     - clean, the field is used as stored
   * - ``P`` = 1 and ``s`` is 0 or a power of two
     - corrected, a check or parity bit was wrong and the field is used as stored
   * - ``P`` = 1 and ``s`` = ``h(i)`` with ``i`` < ``K``
     - corrected, the field is used with bit ``i`` inverted
   * - any other
     - uncorrectable

For example, the 16-bit offset 0x0001 has ``c`` = 0b00011 and ``p`` = 1, so it is stored as the
22-bit word 0x230001.

.. list-table:: Code words
   :header-rows: 1
   :widths: 40 14 14 32

   * - memory
     - field
     - code word
     - copies × words
   * - channel offset
     - 16
     - 22
     - 18 × 512
   * - time walk
     - 13
     - 19
     - 18 × 2,048
   * - path length
     - 13
     - 19
     - 18 × 1,024
   * - weight
     - 16
     - 22
     - 18 × 8,192
   * - delayed threshold, early threshold
     - 18
     - 24
     - 2 × 768 each
   * - τ isolation
     - 17
     - 23
     - 2 × 768
   * - time histogram word
     - 24
     - 30
     - 18 × 3 × 256
   * - servo count word (H in bits 23:12, L in 11:0)
     - 24
     - 30
     - 18 × 256

A LUT write stores the code word of the written field, and a read returns the corrected field
(the APB read of an uncorrectable word is below). The tables are not reset and need not hold
code words after power-up (see Memory initialization).

Words that a read uses
~~~~~~~~~~~~~~~~~~~~~~

A read uses its word when the word's value enters a result. Only a used word can change a
result, be counted or mark a frame.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - word
     - used by
   * - ``OFFSET`` (at the cell's offset bank), ``WALK``, ``PATH``
     - every valid cell record of an unmasked lane whose saturation bit is clear
   * - ``WEIGHT``
     - every such cell with ``E ≥ E_MIN`` that time correction did not treat as saturated and
       whose corrected time has ``|t| ≤ T_MAX``
   * - ``THR_DELAYED`` and ``THR_EARLY`` (both)
     - every reported jet that is timed (``S0 > 0``, ``E > 0`` and the timed-energy fraction)
   * - ``TAU_ISO``
     - every reported jet that is narrow and has ``E_core ≥ TAU_ET_MIN``
   * - histogram word
     - an increment whose read is not replaced by forwarding, and an APB read
   * - servo count word
     - an increment whose read is not replaced by forwarding, and the read of a pass or copy
       pass, but not the reads of a clearing orbit
   * - active ``OFFSET`` in a pass
     - the read of a pass or copy pass
   * - any word
     - an APB read

An increment's read is replaced by forwarding when one of the cells counted by the same
histogram slice in the three cycles before it incremented the same word. Cells of a slice come
one per cycle in slot order, so the cells of records ``k`` and ``k + 3`` of one lane are three
cycles apart. A read of a word that the slice still treats as zero (the first live bank after
reset, before its clear pass has reached the word) uses no RAM word either, and an APB read of
such a word reads 0.

Results of an uncorrectable word
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Correction and these results apply whatever ``UPSET_EN`` says.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - word and reader
     - result
   * - ``OFFSET``, ``WALK`` or ``PATH`` used by a cell
     - the cell is treated as saturated: its energy counts in ``E`` and its time does not
       (``w`` = 0), and it is not counted in the histograms or the servo counts
   * - ``WEIGHT`` used by a cell
     - ``w`` = 0, so the cell is not timed. Its corrected time is right, and the histograms
       and the servo counts take it as usual
   * - ``THR_DELAYED`` or ``THR_EARLY`` used by a jet
     - the jet is reported untimed (J0 bit 30 clear, no timing class), is left out of the
       delayed, early, prompt and vetoed counts, HT and the narrow-and-delayed count, and keeps
       its time, spread and shape flags
   * - ``TAU_ISO`` used by a jet
     - τ is 0
   * - histogram or servo count word in an increment
     - the word restarts from zero before the increment (a servo count word becomes 1 in the
       counted half and 0 in the other)
   * - servo count word in a pass or copy pass
     - the word is taken as zero (N = 0, so the move is 0 and the channel counts as below
       ``SERVO_MIN`` when ``SERVO_MIN`` is above 0), and the pass writes the decoded active
       offset into the other bank as usual
   * - active ``OFFSET`` in a pass or copy pass
     - the channel's word in the other bank is not written, and the channel counts in none of
       the up, down and clamped counts. Its count word is cleared as usual
   * - any word read over APB
     - the access ends with PSLVERR, read data 0, and sets ``ERR.4`` as any PSLVERR does

A crossing in which a cell used an uncorrectable ``OFFSET``, ``WALK``, ``PATH`` or ``WEIGHT``
word, or a reported jet an uncorrectable ``THR_DELAYED``, ``THR_EARLY`` or ``TAU_ISO`` word,
while ``UPSET_EN`` was set, has the upset bit (bit 14) set in the header of all four output
lanes, and the CRCs cover it. Count RAMs set no frame bit, since they affect only monitoring
and the servo. For example, with ``UPSET_EN`` set and ``TAU_ET_MIN`` at its reset value, an
uncorrectable ``TAU_ISO`` word is never used, so it marks no frame and changes no result.

An uncorrectable word stays until it is written again (see Repair).

Scrubbing
~~~~~~~~~

Correcting on read leaves the stored word wrong, and a second upset in it would make it
uncorrectable. While ``UPSET_EN`` is set, a scrubber therefore walks every table. There is one
scrub address for each of ``OFFSET``, ``WALK``, ``PATH`` and ``WEIGHT``, shared by the 18 copies
of that table, and one for the classifier's three tables and both their copies. The address
runs over every word of a copy, both banks, from 0 to the copy's last word (the addresses
are those of Location below) and then starts again at 0. It is 0 after reset, after
``MEM_INIT`` and whenever ``UPSET_EN`` is written from 0 to 1.

Each scrubber takes one step every 11 cycles, in a slot in which the datapath does not read
its table (slot 10 of the cell schedule in time correction and weighting, and a cycle with no
jet lookup in the classifier), also while the block is not synchronized. A step is lost when
the LUT bus or the servo uses the table in that slot, because both take precedence over the
scrubber. Otherwise a step does one of two things:

* When no copy holds a write-back, every copy reads the word at the scrub address. A copy that
  finds a corrected word keeps its corrected code word as a write-back. When no copy keeps
  one, the address moves on to the next word.
* Otherwise every copy that holds a write-back writes it, and the address moves on.

A LUT-bus, servo or ``MEM_INIT`` write to a word of a copy cancels that copy's write-back to
the same word, so the newer write stands. When every write-back of a step has been cancelled,
the next step reads the same address again. An uncorrectable word is reported (see Reports)
and is neither written nor held, and the address moves on. Clearing ``UPSET_EN`` drops every
write-back.

With the LUT bus idle and no servo pass, the scrubber reads word ``a`` of its walk in its step
``a + R + 1`` after the walk starts, where ``R`` is the number of write-back steps before it,
and a write-back is written in the next step. Steps are 11 cycles apart, and the first comes
within 11 cycles of the start, so word ``a`` is read within ``11·(a + R + 1) + 16`` cycles of
the ``UPSET_EN`` write and repaired at most 11 cycles later. At the default ``ORBIT_LEN`` the
largest table (8,192 weight words) is walked in 2.3 orbits. Count RAMs are not scrubbed: every
word is rewritten when its bank is cleared each orbit or at each servo step, and a held
snapshot is corrected when it is read.

Memory initialization
~~~~~~~~~~~~~~~~~~~~~

After power-up the tables and count RAMs hold random words, most of which are uncorrectable.
Writing 1 to ``CTRL.MEM_INIT`` writes the zero code word into every word of every table and
count RAM, both banks and every copy: in cycle ``k`` (0 to 8,191) after the write completes,
word ``k`` of every copy that has a word ``k``. ``CTRL.MEM_INIT`` and ``STATUS.INIT`` read 1 in
those 8,192 cycles. Every table then reads 0 in both banks, and every histogram and servo
count word is 0.

``MEM_INIT`` is accepted only while ``STATUS.SYNC``, ``STATUS.RESYNC`` and
``SERVO_STATUS.OWNED`` are all clear and no initialization is running. Otherwise the write
ends with PSLVERR and nothing in it acts. While it runs, every access that the LUT bus serves
(the LUT windows, ``HIST``, the spy memory and the registers that the monitor holds) ends with
PSLVERR, and ``bc0_i`` is ignored with no error from the cycle in which the write completes
to the last cycle of the run, so the block synchronizes at the first ``bc0_i`` after it. A write
of ``RESYNC`` with ``MEM_INIT`` acts as both, and the resync then waits for that ``bc0_i``. A reset stops it and leaves the tables partly written. Software
initializes once after power-up, loads its tables and then sets ``UPSET_EN``. A reset keeps the
tables, so after one software only sets ``UPSET_EN`` again.

Reports
~~~~~~~

``UPSET_CTRL.EN`` (reset 0) turns on the scrubbers and every report of a word: the upset bit
of the frame, the corrected and uncorrectable counts, the location, ``ERR.7`` and the
monitor's upset count. ``UPSET_VOTE`` counts whatever ``UPSET_EN`` says. A read is reported
when ``UPSET_EN`` is set in its cycle. A write of ``UPSET_EN`` therefore applies to reads from
the cycle after it completes, and a crossing launched within ``OUT_LATENCY`` cycles before the
write may have the upset bit either way.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - register
     - counts or holds
   * - ``UPSET_CORR``
     - corrected words: every scrubber write-back written, every increment read and every pass
       or copy pass read of a count word that uses a corrected word, and every APB read of a
       corrected word. Reads by the datapath and a pass's offset reads are not counted, because
       the stored word stays wrong until the scrubber writes it back and counts it then
   * - ``UPSET_UNCORR``
     - uncorrectable words: every datapath read that uses one (once per cell and table, once
       per jet and table), every increment read and every pass or copy pass read of a count
       word or an active offset that uses one, and every APB read of one. Scrubber reads are
       not counted, because the scrubber finds the same word again on every walk
   * - ``UPSET_LOC``
     - the first uncorrectable word found since the last clear, by a read that uses it or by
       the scrubber: VALID, its table, copy and address
   * - ``UPSET_VOTE``
     - the cycles in which the three copies of any three-copy register differed

The counts saturate at 2³²−1. A write of any value to one of these four registers clears it,
and a report in the cycle of the clearing write counts after the clear. An APB read of a
histogram word adds the three slices that hold the ring, so it counts each of their three
words. ``ERR.7`` is set whenever an uncorrectable word is found, and raises
``irq_o`` when ``IRQ_EN.7`` is set. A read that does not use its word (a cell's lookup of a
saturated cell, a jet's lookup for an empty rank or an untimed jet) finds nothing. When several are found in one cycle, ``UPSET_LOC`` takes the
lowest table number, then the lowest copy, then the lowest address. Reads of different units
less than 8 cycles apart may be located in either order.

.. list-table:: Location (``UPSET_LOC``)
   :header-rows: 1
   :widths: 24 12 20 44

   * - table
     - number
     - copy
     - address
   * - ``OFFSET``
     - 0
     - slice ``l / 2``
     - ``256·bank + 128·(l % 2) + 8·t + d``
   * - ``WALK``
     - 1
     - slice
     - ``1024·bank + (E >> 2)``
   * - ``PATH``
     - 2
     - slice
     - ``512·bank + 128·(r % 4) + 16·d + zbin``
   * - ``WEIGHT``
     - 3
     - slice
     - ``4096·bank + E``
   * - ``THR_DELAYED``
     - 4
     - jet lane (the jet's rank modulo 2)
     - ``384·bank + 16·r + bin``
   * - ``THR_EARLY``
     - 5
     - jet lane
     - ``384·bank + 16·r + bin``
   * - ``TAU_ISO``
     - 6
     - jet lane
     - ``384·bank + 16·r + bin``
   * - histogram word
     - 7
     - slice
     - ``256·m + 64·(r % 4) + bin``, with ``m`` (0 to 2) the slice's histogram RAM
   * - servo count word
     - 8
     - slice
     - ``128·(l % 2) + 8·t + d``

The slice of lane ``l`` is ``l / 2``, and ring ``r`` of a slice's histograms is held by the
three slices of its block row. An APB read of a table that has several copies holding the entry
reads the lowest of them: slice 0 for ``WALK`` and ``WEIGHT``, the first slice of the block row
for ``PATH``, and jet lane 0 for the classifier's tables. The bank of ``OFFSET`` is the offset bank. A slice's three
histogram RAMs take the roles live, snapshot and clearing in turn (see Monitor), and the
location names the RAM, not the role.

Repair
~~~~~~

An uncorrectable word stays until it is written. A word in the shadow bank is repaired by a
LUT write of its entry. A word in the active bank is repaired by writing the entry into the
shadow bank, setting ``COMMIT``, waiting for the swap and for ``STATUS.HOLD`` to fall, and
writing the entry again, which now goes to the bank that held the bad word. No crossing after
the swap reads that bank until the next swap. A bad word of the offset table while the servo
owns it sits either in the bank the next pass writes, which that pass repairs unless the
channel's active word is bad too, or in the active offset bank. For the latter, software
clears ``SERVO_CTRL.EN``, waits for ``SERVO_STATUS.OWNED`` to fall, repairs the word as for any
table and sets ``EN`` again. Histogram and servo count words are repaired when their bank is
next cleared or the word is next incremented.

Three-copy registers
~~~~~~~~~~~~~~~~~~~~

Each of these registers is held in three copies. Every user sees the bitwise majority, and
every cycle each copy reloads from the majority or from the new value, so an upset in one
copy lasts one cycle, changes nothing that can be seen, and adds one to ``UPSET_VOTE``:

* every register that software writes in Control and status (``CTRL``'s armed bits,
  ``ERR``, ``IRQ_EN``, ``ORBIT_LEN``, ``RECOVER_COUNT``, ``SERVO_CTRL``, ``UPSET_CTRL``, and the
  spy and monitor commands), and both banks of every banked parameter;
* the crossing timer: phase, crossing number, orbit number, sequence number, the
  synchronization and resync state, the end-of-orbit flag and the ``ORBIT_LEN`` in force;
* the configuration bank and the offset bank, the armed commit, the swap, the write hold
  and its count;
* the APB slave's held access (address, controls, write data, and the bank and hold taken
  at acceptance) and the LUT bus request, the ``MEM_INIT`` count and the scrub addresses;
* the exchange strap in force;
* the output unit's cycle counter and launch queue;
* the servo's ownership, phase, orbit count, release, freeze, the step latch of the six
  parameters and the pass counters.

A scrubber's write-back holds a code word, which protects itself. The rest stays single:

* lane health. An upset there masks a good lane for at most ``RECOVER_COUNT`` crossings or
  lets a recovering lane back early, and a frame that failed its checks is never used. It
  shows as a lane error;
* the monitor's counters, histogram bank roles and snapshot state, the spy and playback
  state, the upset reports and ``SERVO_STEPS``, ``SERVO_MOVES`` and ``SERVO_SKIPS``, which are
  reports and never reach an output frame;
* every datapath register, the deskew buffers, the moment and ET maps, the candidate buffers
  and the previous-crossing store, which are written again for every crossing, so an upset
  there affects at most one crossing;
* the frame store, whose words are covered by their lane CRCs, and the spy memory, whose lane
  words are checked by the receiver's CRC on playback.

Registers
---------

All registers are 32 bits wide and word aligned. Reserved bits read as 0 and are ignored on
write. "W1S" bits act when written with 1 and read back as stated. "W1C" bits clear when
written with 1.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x00000
     - ID
     - RO
     - 0x54534B31
     - block identifier
   * - 0x00004
     - VERSION
     - RO
     - 0x00010006
     - major 31:16, minor 15:0 of the release (see below)
   * - 0x00008
     - CTRL
     - W1S
     - 0
     - 0 COMMIT (reads 1 while armed), 1 RESYNC (reads 1 while waiting), 2 MEM_INIT (reads 1
       while running, see Memory initialization)
   * - 0x0000C
     - STATUS
     - RO
     - 0
     - 0 SYNC, 1 COMMIT armed, 2 active bank, 3 RESYNC waiting, 4 HOLD, 5 snapshot
       pending, 6 snapshot held, 7 spy capturing, 8 spy playing, 9 INIT (``MEM_INIT`` running),
       23:16 HALO_SRC (the strap in force)
   * - 0x00010
     - ERR
     - W1C
     - 0
     - 0 BC0 mismatch, 1 lane error (any bad frame), 2 snapshot ready, 3 synchronized, 4
       APB error (an access ended with PSLVERR), 5 spy done, 6 servo step done, 7 uncorrectable
       word found (see Reports)
   * - 0x00014
     - IRQ_EN
     - RW
     - 0
     - enable per ERR bit
   * - 0x00018
     - ORBIT_LEN
     - RW
     - 3564
     - 11:0, 32 to 4,095, takes effect at synchronization
   * - 0x0001C
     - RECOVER_COUNT
     - RW
     - 16
     - 11:0, 1 to 4,095
   * - 0x00020
     - CROSSING
     - RO
     - 0x000F0000
     - 11:0 crossing number of the last launch, 19:16 phase (0 to 10, 15 while not
       synchronized)
   * - 0x00024
     - ORBIT
     - RO
     - 0
     - orbit number of the last launch
   * - 0x00028
     - LANE_STICKY0
     - RO
     - 0
     - sticky bits of lanes 31 to 0
   * - 0x0002C
     - LANE_STICKY1
     - RO
     - 0
     - 3:0 sticky bits of lanes 35 to 32
   * - 0x00030
     - ORBIT_LEN_ACTIVE
     - RO
     - 3564
     - 11:0 the orbit length in use
   * - 0x00034
     - SERVO_CTRL
     - RW
     - 0
     - 0 EN, the calibration servo owns the offset table while set (see Ownership)
   * - 0x00038
     - SERVO_STATUS
     - RO
     - 0
     - 0 OWNED, 1 OBANK, 2 FROZEN, 3 RELEASE, 6:4 PHASE, 11:8 ORBIT (see Status and
       interrupt)
   * - 0x0003C
     - SERVO_STEPS
     - RO
     - 0
     - steps completed since reset (32 bits, wrapping)
   * - 0x00040
     - SERVO_MOVES
     - RO
     - 0
     - 12:0 up moves, 28:16 down moves of the last completed step
   * - 0x00044
     - SERVO_SKIPS
     - RO
     - 0
     - 12:0 channels below ``SERVO_MIN``, 28:16 clamped offsets of the last completed step
   * - 0x00048
     - UPSET_CTRL
     - RW
     - 0
     - 0 EN, scrubbing and upset reports (see Reports)
   * - 0x0004C
     - UPSET_CORR
     - RO, a write clears
     - 0
     - corrected words (32 bits, saturating)
   * - 0x00050
     - UPSET_UNCORR
     - RO, a write clears
     - 0
     - uncorrectable words (32 bits, saturating)
   * - 0x00054
     - UPSET_LOC
     - RO, a write clears
     - 0
     - 12:0 address, 18:13 copy, 22:19 table, 31 VALID, of the first uncorrectable word since
       the last clear
   * - 0x00058
     - UPSET_VOTE
     - RO, a write clears
     - 0
     - cycles in which the copies of a three-copy register differed (32 bits, saturating)

``VERSION`` gives the major and minor number of the release that the block implements. A
release that adds a register, a field or a behaviour that software can see raises the minor
number. A patch release (a third number, such as 1.2.1) changes only timing inside the block
or within the rules of its ports, such as the number of APB wait states, and keeps the
``VERSION`` of the release it patches.

Banked physics parameters
~~~~~~~~~~~~~~~~~~~~~~~~~

Both banks reset to the value shown.

.. list-table::
   :header-rows: 1
   :widths: 10 18 14 58

   * - address
     - name
     - reset
     - fields
   * - 0x00100
     - WINDOW
     - 0
     - 1:0, window size 3, 5, 7 or 9
   * - 0x00104
     - SEED_THR
     - 0
     - 9:0, seed threshold in ET counts
   * - 0x00108
     - PU_EN
     - 0
     - 0, pile-up subtraction enable
   * - 0x0010C
     - T0
     - 0
     - 15:0, signed, the crossing's t0 in time LSB
   * - 0x00110
     - E_MIN
     - 0
     - 11:0, energy cut
   * - 0x00114
     - T_MAX
     - 4096
     - 12:0, time cut on \|t\|
   * - 0x00118
     - FRAC_MIN
     - 0
     - 8:0, 0 to 256, minimum timed-energy fraction in 1/256
   * - 0x0011C
     - HIST_SHIFT
     - 0
     - 2:0, histogram bin width is 2^HIST_SHIFT time LSB
   * - 0x00120
     - VTX_TIME_EN
     - 0
     - 0, take the event time from the vertex time (see Event time)
   * - 0x00124
     - VTX_T_OFFSET
     - 0
     - 15:0, signed, added to the vertex time, in time LSB
   * - 0x00128
     - OOT_EN
     - 0
     - 0, out-of-time veto enable (see Classification)
   * - 0x0012C
     - OOT_THR
     - 0
     - 16:0, smallest ``E_prev`` that vetoes, in jet ET counts
   * - 0x00130
     - OOT_FRAC
     - 0
     - 9:0, smallest ``E_prev`` / ET that vetoes, in 1/256 (0 to 1,023)
   * - 0x00134
     - TAU_CORE
     - 1
     - 1:0, core size C = 1, 3 or 5 for 0, 1 or 2, and 3 acts as 2 (see Core energy)
   * - 0x00138
     - NARROW_FRAC
     - 0
     - 8:0, 0 to 256, smallest ``E_core`` / ET of a narrow jet in 1/256
   * - 0x0013C
     - TAU_ET_MIN
     - 32767
     - 14:0, smallest ``E_core`` of a τ jet, in jet ET counts
   * - 0x001C0
     - SERVO_ORBITS
     - 1
     - 4:0, K, orbits of accumulation per step, 1 to 16
   * - 0x001C4
     - SERVO_WIN
     - 64
     - 11:0, half width of the servo's time window, 1 to 4,095
   * - 0x001C8
     - SERVO_EMIN
     - 0
     - 11:0, smallest cell energy the servo counts
   * - 0x001CC
     - SERVO_STEP
     - 1
     - 7:0, size of a servo move in offset LSB, 1 to 255
   * - 0x001D0
     - SERVO_DEAD
     - 0
     - 7:0, dead band in 1/256 of N
   * - 0x001D4
     - SERVO_MIN
     - 1
     - 12:0, smallest N that moves a channel
   * - 0x00140 + 4i
     - Z_EDGE\ *i*, i = 0 to 14
     - 0
     - 11:0, signed, mm
   * - 0x00180 + 4i
     - ET_EDGE\ *i*, i = 0 to 14
     - 0
     - 16:0, jet ET counts

``TAU_ET_MIN`` resets to 32,767, above the largest ``E_core`` of 25,575, so no jet is τ until
software lowers it. Until then the τ isolation table, which is not reset, never reaches an
output word or a count, and a configuration that does not use τ need not load it.

LUT windows
~~~~~~~~~~~

Each LUT entry is one word, with the field in its low bits. A read returns the field with
the upper bits 0, so a signed field is not sign-extended. Writes go to the shadow bank, to
both banks while not synchronized. Reads return the shadow bank, the one not active, also
while not synchronized.

.. list-table::
   :header-rows: 1
   :widths: 12 16 12 14 46

   * - base
     - name
     - entries
     - field
     - entry index
   * - 0x10000
     - OFFSET
     - 4,608
     - 15:0 signed
     - channel ``128·l + 8·t + d``
   * - 0x18000
     - WALK
     - 1,024
     - 12:0 signed
     - energy bits 11:2
   * - 0x1C000
     - PATH
     - 3,072
     - 12:0
     - ``128·r + 16·d + zbin``
   * - 0x20000
     - WEIGHT
     - 4,096
     - 15:0
     - cell energy
   * - 0x24000
     - THR_DELAYED
     - 384
     - 17:0 signed
     - ``16·r + ET bin``
   * - 0x24800
     - THR_EARLY
     - 384
     - 17:0 signed
     - ``16·r + ET bin``
   * - 0x25000
     - TAU_ISO
     - 384
     - 16:0
     - ``16·r + ET bin``

While the calibration servo owns the offset table, offset accesses follow Ownership under
Calibration servo. LUT contents are not reset and must be loaded before use. A LUT access is served in a cycle
in which the datapath does not read that LUT, so it takes wait states. It completes within
32 cycles unless it is held as described under Configuration banks.

Monitor
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 60

   * - address
     - name
     - access
     - fields
   * - 0x30000
     - MON_CTRL
     - W1S
     - 0 SNAP_REQ (reads 1 while pending), 1 SNAP_REL
   * - 0x30004
     - SNAP_ORBIT
     - RO
     - orbit number of the held snapshot
   * - 0x30008
     - SNAP_SKIPPED
     - RO
     - orbit boundaries passed while the snapshot was held (saturates at 2³²−1)
   * - 0x3000C
     - SNAP_CROSSINGS
     - RO
     - crossings in the snapshot's orbit
   * - 0x30010
     - SNAP_PROMPT
     - RO
     - prompt jets reported in the orbit
   * - 0x30014
     - SNAP_DELAYED
     - RO
     - delayed jets reported in the orbit
   * - 0x30018
     - SNAP_EARLY
     - RO
     - early jets reported in the orbit
   * - 0x3001C
     - SNAP_ERRXING
     - RO
     - crossings with the error flag in the orbit
   * - 0x30020
     - SNAP_VTXTIME
     - RO
     - crossings whose event time came from the vertex in the orbit
   * - 0x30024
     - SNAP_VETOED
     - RO
     - vetoed jets reported in the orbit
   * - 0x30028
     - SNAP_NARROW
     - RO
     - narrow jets reported in the orbit
   * - 0x3002C
     - SNAP_TAU
     - RO
     - τ jets reported in the orbit
   * - 0x30030
     - SNAP_NARROWDLY
     - RO
     - jets reported in the orbit that were both narrow and delayed
   * - 0x30034
     - SNAP_UPSET
     - RO
     - crossings in the orbit whose frame has the upset bit
   * - 0x30100 + 4·(8·l + k)
     - SNAP_LANEERR
     - RO
     - crossings of the orbit for which lane l saw error kind k (k = 0 to 5), 16 bits,
       saturating
   * - 0x40000 + 4·(64·r + b)
     - HIST
     - RO
     - time histogram of ring r, bin b, 24 bits

Every count belongs to the orbit of the crossing it comes from, however late in the
pipeline it is counted. Writing ``SNAP_REQ`` arms a snapshot. At the next launch of a crossing
0 the request is taken, and the orbit that just ended is frozen into the snapshot. A request
before the first synchronization is taken at the synchronizing crossing 0, and its snapshot
holds zero counts with ``SNAP_ORBIT`` 0. When its
last count has arrived (at most ``OUT_LATENCY + 11`` cycles after that launch) the snapshot
is held, ``STATUS.6`` and ``ERR.2`` are set, and it stays unchanged until software writes
``SNAP_REL``. Orbits that end while it is held are counted in ``SNAP_SKIPPED`` and lost. A
request while a snapshot is pending or held is ignored. A release takes effect at once and
a request in the same write is taken at the next boundary after it. Snapshot registers and
the histograms read as 0 with PSLVERR while no snapshot is held.

Spy and playback
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - address
     - name
     - access
     - fields
   * - 0x50000
     - SPY_CTRL
     - RW
     - 0 ARM (capture from the next launch of crossing 0), 1 PLAY (replay from the next
       launch of crossing 0), each clears when done
   * - 0x50004
     - SPY_STICKY0
     - RO
     - saved sticky bits, lanes 31 to 0
   * - 0x50008
     - SPY_STICKY1
     - RO
     - saved sticky bits, lanes 35 to 32
   * - 0x80000 + 8·(512·l + i)
     - SPY_DATA
     - RW
     - word i (0 to ``11·SPY_DEPTH + 7``) of lane l
   * - 0x80004 + 8·(512·l + i)
     - SPY_FLAGS
     - RW
     - 0 valid, 1 start of frame
   * - 0xB0000 + 4·n
     - SPY_VTX
     - RW
     - 11:0 z, 12 taken, 24:13 vertex time, 25 time valid, for crossing n (0 to
       ``SPY_DEPTH − 1``)

A capture records every lane's valid, start of frame and data as the receiver sees them,
after the source select and in the lane's own cycles (an exchange lane's in-stream two
cycles later at the ports), cycle for cycle, for ``11·SPY_DEPTH + 8`` cycles from the
launch of crossing 0, and the vertex taken (or not) for
crossings 0 to ``SPY_DEPTH − 1``. The ``SPY_VTX`` entry of a crossing holds the taken
vertex's z, its time and its time-valid bit, with the taken bit set. Its time field is 0
when the time-valid bit is 0, whatever ``vtx_t_i`` held, and the whole entry is 0 when no
vertex was taken. It also saves every lane's sticky bit and recovery count
as they stand after the readout of the last crossing before that crossing 0 and before the
readout of crossing 0.

A playback replaces what the receiver sees on every lane, whichever its source, and the
vertex port with the recorded values, cycle for cycle, from the launch of crossing 0 for ``11·SPY_DEPTH + 8`` cycles, and loads the saved
health just before the readout of crossing 0, so that no earlier live frame can change it.
At the switch each lane starts with no frame open. Words of a frame cut by the switch are
dropped with no error, and the cut frame leaves nothing in the crossing it was charged to,
not even the window error of a header that arrived in ``T_{-1} + 9`` or ``T_{-1} + 10``. A
lane whose frame for the last live crossing is cut therefore has no complete frame for that
crossing, which is a missing frame (kind 5). The lane is masked for that crossing, and the
health loaded before crossing 0 then replaces the sticky bit it set. A played-back crossing n (below ``SPY_DEPTH``) sees the recorded entry as one vertex
word for crossing n at its launch, time and time-valid bit included, and no live vertex.
An entry that software wrote is played as written: with its taken bit 0 no vertex word is
sent, and a time whose valid bit is 0 is ignored, as at the port. Crossing ``SPY_DEPTH``
sees the live vertex port only from its ninth cycle on, when the playback span ends.
A playback starts at a crossing 0, for which the previous map never counts, so the
``E_prev`` and the veto of every played crossing come from played crossings alone and are
reproduced as well.
After the playback the lanes are idle in a hold, which ends with the first ``SPY_CTRL`` write
that completes after ``T_0 + 11·SPY_DEPTH + 7``, and then take live input from the next frame
boundary. Until its next header a lane is idle (valid, start of frame and data 0), and a capture
records it so. The hold follows only if ``PLAY`` is 1 after the writes that complete by
``T_0 + 11·SPY_DEPTH + 7``, so a write with ``PLAY`` 0 (``ARM``, for example) by then leaves
none. The vertex port stays live during that hold, so a crossing of the hold takes a live vertex and its time as usual,
while every lane is missing: its output frame carries the error flag and, when its event
time came from the vertex, the "event time from vertex" bit, and it is counted in
``SNAP_ERRXING`` and in ``SNAP_VTXTIME``. The spy works in the lanes' own
cycles, so at the ports a capture or playback runs from ``T_0 + 2`` to
``T_0 + 11·SPY_DEPTH + 9``. The registers show its start and end later, as the table below
gives by the first access cycle of a read (``T_0`` is the launch of the crossing 0 at which the
capture or playback starts).

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - change
     - first read that shows it, by first access cycle
   * - ``STATUS.7`` (capture) or ``STATUS.8`` (playback) rises
     - ``T_0 + 4``
   * - ``STATUS.7`` or ``STATUS.8`` falls
     - ``T_0 + 11·SPY_DEPTH + 11``
   * - ARM or PLAY clears, and ``ERR.5`` is set
     - ``T_0 + 11·SPY_DEPTH + 12``

For a ``SPY_CTRL`` write a capture or playback runs until its bit clears, in
``T_0 + 11·SPY_DEPTH + 11``, and a write that completes in that cycle comes after it.

An access to the spy memory whose first access cycle is one in which ``STATUS.7`` or
``STATUS.8`` reads 1 (``T_0 + 4`` to ``T_0 + 11·SPY_DEPTH + 10``) ends with PSLVERR. One that
reaches the spy after the run has started there ends with PSLVERR too, which the spy gives when
it serves it: every access in ``T_0 + 2`` or ``T_0 + 3``, and one in ``T_0`` or ``T_0 + 1`` whose
memory cycles meet the start, as a write in ``T_0 + 1`` does.

Wait states and errors
~~~~~~~~~~~~~~~~~~~~~~

The block registers ``paddr_i``, ``pwrite_i``, ``pwdata_i``, ``pstrb_i`` and ``pprot_i`` in the
setup phase and decodes the access only from those registers, in the first access cycle. A
register write can therefore complete in its first access cycle. A read needs one wait state,
because its data leaves from a register: the register is selected in the first access cycle
and its value is returned in the second. Every check below is made in the first access
cycle, with the state of the block in that cycle, except for an unlisted spy word, a spy
access that meets the start of a capture or playback, and an uncorrectable word, which the
owning unit finds when it serves the access. A read returns the value that the register holds
in its first access cycle. A launch, and a swap or any other change made at it, is seen by a
read whose first access cycle is that launch cycle or later. The synchronizing launch is the exception, because ``bc0_i`` is registered at the port.
It is seen from ``T_0 + 1``, where ``CROSSING`` reads crossing 0 with phase 1, and a read whose
first access cycle is ``T_0`` still finds the block not synchronized. ``pready_o`` is low while
the block is in reset.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - access
     - ``pready_o`` high in
   * - a write to a register, or a write refused in its first access cycle, for its address,
       strobes or value, or because the servo owns the offset table, the spy is running or an
       initialization runs
     - the first access cycle
   * - a read of a register, or a read refused in its first access cycle, for its address, or
       because no snapshot is held, the spy is running, an initialization runs, or the servo
       owns the offset table and a pass runs
     - the second access cycle (one wait state)
   * - any other LUT, histogram or spy access, or read of a register that the monitor holds
       (``SNAP_CROSSINGS`` to ``SNAP_UPSET``, ``SNAP_LANEERR``, ``SPY_STICKY0`` and
       ``SPY_STICKY1``). This includes a read of an uncorrectable word, an access to an
       unlisted spy word and a spy access that meets the start of a capture or playback, which
       the owning unit ends with PSLVERR
     - the cycle after the owning unit has served it. The request leaves at the end of the
       first access cycle, so such an access takes at least two wait states. A spy access that
       meets the start of a capture or playback takes three, or four for a write in ``T_0 + 1``
   * - a held write
     - a register write in the first cycle in which ``STATUS.HOLD`` is low. A held LUT write
       sends its request in that cycle and completes as any LUT access

A master may keep ``psel_i`` high between transfers, so that the setup phase of the next
access is the cycle after ``pready_o`` was high. An access whose setup phase is the first
cycle served after reset (edge 3, see Reset and synchronization) takes the same wait states
as any other.

An access ends with ``pslverr_o`` high, and has no effect, when:

* the address is not listed in this section, or ``paddr_i[1:0]`` is not 0. An unlisted
  word inside a spy window (lane word ``i`` from ``11·SPY_DEPTH + 8`` to 511, with its flags
  word, or a ``SPY_VTX`` entry from ``SPY_DEPTH`` to 511) is a spy access and ends with
  PSLVERR;
* it is a write with ``pstrb_i`` other than 0b1111;
* it is a write to a read-only register other than ``UPSET_CORR``, ``UPSET_UNCORR``,
  ``UPSET_LOC`` and ``UPSET_VOTE``, which a write clears;
* it writes ``ORBIT_LEN`` below 32, ``RECOVER_COUNT`` of 0, ``FRAC_MIN`` or ``NARROW_FRAC``
  above 256, ``SERVO_ORBITS`` of 0 or above 16, ``SERVO_WIN`` of 0 or ``SERVO_STEP`` of 0;
* it writes the offset table while the calibration servo owns it, or reads the offset table
  while the servo owns it and a pass runs;
* it reads a snapshot register or histogram while no snapshot is held;
* it accesses the spy memory during a capture or playback, as Spy and playback gives;
* it writes ``CTRL.MEM_INIT`` while the block is synchronized, a resync waits, the servo owns
  the offset table or an initialization runs, or it is served by the LUT bus while an
  initialization runs (see Memory initialization);
* it reads a table, histogram or servo-owned word that is uncorrectable (see Upset
  protection).

A read that ends with PSLVERR returns 0. Every access ending with PSLVERR sets ``ERR.4``.

Reset
-----

While ``rst_ni`` is low, all control state returns to its reset value: the block is not
synchronized, bank 0 is active, no commit, resync or snapshot is armed, every lane is
healthy, the monitor counts are cleared, the output lanes are idle, the lane, in-stream
and vertex inputs are ignored, the strap in force returns to 0, and APB accesses are not
answered. The out-streams follow Forwarding under Halo exchange. The calibration servo
returns to idle with EN clear and offset bank 0 (see Synchronization and reset under
Calibration servo). ``UPSET_EN`` clears, the upset counts, location and vote count clear,
a running ``MEM_INIT`` stops and every scrub address returns to 0. LUT, histogram, spy
memory and servo count contents are kept. A reset clears the health saved by a capture
(``SPY_STICKY0`` and ``SPY_STICKY1`` read 0), so a playback after it starts crossing 0 with
every lane healthy. Crossings launched before a reset give no frame after it, and their maps
are never used as a previous map.

Requests that meet
------------------

A register write acts in the cycle in which its access completes (``psel_i``, ``penable_i``
and ``pready_o`` high). Only the bank of a banked write is fixed earlier, when the write is
accepted, as stated above. "The same cycle" in the table below is the completing cycle,
except where a row names the first access cycle of a read.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - requests
     - outcome
   * - a banked write and a swap in the same cycle
     - the write was accepted before the swap, so it goes to the bank that was the shadow
       bank and is not held
   * - a write to a register and a read of it with ``psel_i`` held high between them
     - the read's first access cycle comes after the write has acted, so it returns the
       written value
   * - the first access cycle of a snapshot read and the cycle in which the snapshot
       becomes held
     - the read sees the snapshot held and returns its value
   * - a LUT write and a datapath read of the same LUT
     - the datapath read goes first and the write waits for a free cycle
   * - a ``TAU_ISO`` write under traffic, in the cycle of a classifier read
     - the classifier read goes first and the write waits for a free cycle, as for the
       threshold tables
   * - a new ``TAU_CORE`` or ``WINDOW`` that takes effect at the same crossing-0 launch as a
       lane error in that crossing
     - crossing 0, the first of the new bank, uses the new C and W, and the masked lane's
       towers are zero in both ``E_core`` and the jet ET. The last crossing of the old orbit
       uses the old C and W
   * - ``SNAP_REL`` and a crossing-0 launch in the same cycle
     - the release acts first and no snapshot is taken at that launch. A ``SNAP_REQ`` in the
       same write is taken at the next crossing-0 launch
   * - ``SNAP_REQ`` and a crossing-0 launch in the same cycle
     - the request is taken at the next crossing-0 launch
   * - ``SNAP_REL`` while a snapshot is pending (requested, or taken and not yet held)
     - ignored, and the snapshot is taken and held as usual
   * - ``ARM`` and ``PLAY`` in one write
     - PSLVERR, neither acts
   * - ``ARM`` or ``PLAY`` and a crossing-0 launch in the same cycle
     - the capture or playback starts at that launch
   * - ``ARM`` written while a playback runs, or ``PLAY`` while a capture runs
     - it starts at the first crossing-0 launch after the running one has ended, and its bit
       clears when its own capture or playback is done
   * - ``SPY_CTRL`` written with 0, or with the bit of the capture or playback that runs
     - the running one goes on to its end, where that bit clears, and no other starts after it
   * - ``SPY_CTRL`` written after a playback, and a header on a lane in the same cycle
     - the lane takes that frame live (on an exchange lane, a header two cycles later at the
       in-stream port)
   * - ``RESYNC`` and an armed ``COMMIT``
     - the commit stays armed and flips the bank at the first crossing 0 after the resync
   * - ``COMMIT`` and a crossing-0 launch in the same cycle
     - the commit is armed for the following crossing-0 launch
   * - ``RESYNC`` and a launch in the same cycle
     - that crossing is launched, and no later one
   * - a change of ``halo_src_i`` while synchronized
     - no effect until the next synchronization, which takes the value of its ``bc0_i``
       cycle
   * - ``COMMIT`` and a servo swap at the same crossing-0 launch
     - both act: the configuration bank and the offset bank flip, each on its own, and the
       step completes as usual
   * - ``COMMIT`` at the crossing-0 launch of an acquisition or a give-back
     - the crossing 0 takes the new configuration bank, and its offset bank equals it
   * - ``COMMIT`` and a give-back that changes the offset bank at one launch, and a banked
       write whose setup phase is that launch cycle
     - the write keeps the bank of its acceptance, the shadow bank before the commit, and is
       held until the frame of the last crossing launched before it has been sent
   * - ``SERVO_CTRL.EN`` = 1 and a crossing-0 launch in the same cycle
     - the acquisition happens at the following crossing-0 launch
   * - ``SERVO_CTRL.EN`` = 0 and a launch in the same cycle
     - that crossing is marked if its orbit accumulates, and no later one. At a step's first
       crossing 0 the step has started, and its copy pass runs in the next orbit
   * - ``SERVO_CTRL.EN`` = 1 while frozen
     - the freeze ends, and a waiting swap happens at the next crossing-0 launch
   * - a capture that starts at the crossing-0 launch of a servo swap
     - the swap happens, the captured orbit runs on the new offset bank, and the freeze
       holds every later swap
   * - an offset read whose first access cycle is the launch of a pass's m = 5
     - PSLVERR. A read whose first access cycle is the cycle before is served from the active
       offset bank before the pass first uses the table
   * - an offset write whose first access cycle is the launch of a give-back
     - PSLVERR, the table is still owned. A write whose setup phase is in that cycle is held
       if the give-back changed the offset bank
   * - ``RESYNC`` while a pass runs, or while a release is under way
     - the pass stops. With EN = 1 the servo keeps the table and clears the counts in the
       first orbit after the synchronization. With EN = 0 the copy pass runs in free cycles
       once the last frame has been sent, and the table is given back before the block can
       synchronize
   * - a scrubber write-back held for a word, and a LUT-bus or servo write to the same word of
       the same copy before it is written
     - the newer write stands and the write-back is dropped. A scrub read after that write
       reads the new word
   * - a LUT access and a scrub step on the same table in one slot
     - the LUT access goes first and the scrub step is lost
   * - a servo pass and a scrub step on the offset table in slot 10 of a marked crossing
     - the pass goes first and the offset scrub step is lost. The other tables scrub as usual
   * - ``MEM_INIT`` running, and a LUT, ``HIST``, spy memory or monitor register access
     - PSLVERR, with no effect
   * - ``MEM_INIT`` running, and ``bc0_i``
     - ``bc0_i`` is ignored with no error, and the first ``bc0_i`` after the 8,192 cycles
       synchronizes the block
   * - an uncorrectable word in the shadow bank, and the swap that makes that bank active
     - crossings run on their own bank, so the last crossing of the old orbit is not affected,
       and every crossing from crossing 0 on that uses the word has the upset bit
   * - a write of ``UPSET_EN`` and crossings in flight
     - reads from the cycle after the write completes are reported, and a crossing launched
       within ``OUT_LATENCY`` cycles before it may have the upset bit either way
   * - a write that clears an upset count or ``UPSET_LOC``, and a report in the same cycle
     - the clear acts first and the report is counted or located after it
   * - ``ERR`` written with 1 in a bit, and a new event of that bit in the same cycle
     - the bit stays set
