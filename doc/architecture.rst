Torsk-L1T microarchitecture
===========================

This note is for a designer joining the block. The ports, registers and every arithmetic
rule are in the interface specification (doc/interface.rst). Here we explain how the RTL
is put together and how a crossing moves through it.

Overview
--------

The block is a set of fixed-schedule pipelines. Nothing stalls and nothing backpressures.
The control unit launches a crossing every 11 cycles and stamps its context (crossing number,
sequence number, bank, first-of-orbit and snapshot marks). The calibration servo adds three
bits of its own to every crossing (offset bank, accumulation mark and pass slot), which ride
beside the context to the receiver and then with the cells through time correction. Every
stream between units carries that context with its data, so no unit keeps a timer of its own,
and each unit picks its slots and copies by the sequence number.

::

   in-streams  +------+ out-streams
   ----------->| xchg |------------>
   lanes ----->|      |-----+
               +------+     | source select, links and launch two cycles later
                            v
               +--------+   cells (18 slices x 11 slots)   +-------+   +--------+   +-----+
   (spy mux)-->|  rx    |--------------------------------->| tcorr |-->| weight |-->| acc |
               |        |                                   +-------+   +--------+   +-----+
               |        |   ET rows (8 beats)  +---------+   candidates   |  moment rows
               |        |--------------------->| jetfind |------+---------+--------+
               +--------+                      +---------+      |                  v
                   ^                                            v             +---------+
   bc0 -----> +--------+  launch, context, both banks      +------+  ranks   | jettime |
   APB <----> |  ctrl  |---------------------------------->| sort |--------->|         |
              +--------+                                   +------+          +---------+
                   ^  LUT bus                                                     |
                   |                      +---------+   flags   +-----+  jets     |
                   +----------------------| monitor |<----------| out |<---+------+
                                          +---------+           +-----+    | classify
                                                                   |
                                                              4 output lanes

The top registers every input once and every output once. The exchange unit then holds
every link two more cycles, the time a neighbour's forwarded word takes to reach us, and
hands the receiver and the spy a copy of the launch delayed by the same two cycles. A
header that a link sends at port cycle ``T_N + s`` therefore reaches the receiver ``s``
cycles after the receiver's own launch, whichever path it took, and the output unit starts
a frame ``OUT_LATENCY − 2`` cycles after the timer's launch.

Crossing schedule
-----------------

Cycle numbers below count from the timer's launch of crossing N inside the block.

.. list-table::
   :header-rows: 1

   * - cycle
     - event
   * - 2
     - the receiver and the spy see the launch
   * - 2 to 10
     - headers arrive (skew 0 to 8), last words by 20
   * - 21
     - readout of all 36 deskew slots, lane health update
   * - 22
     - cell slot 0, ET row group 0 and the error event leave the receiver
   * - 37
     - first candidate beat from the jet finder
   * - 45
     - first moment beat from the accumulator
   * - 49
     - rank beat from the sorter
   * - 125
     - first timed-jet pair from jet timing
   * - 130, 136
     - first flagged pair and the summary from the classifier
   * - ``OUT_LATENCY − 2``
     - first word of the frame leaves the output unit

The pipeline depth at the ports is therefore 140 cycles, and the output unit needs its data
two cycles before the frame starts. ``OUT_LATENCY`` is 240 by default, which leaves room for
more pipelining without a change in the frame timing.

Units
-----

Halo exchange (xchg)
~~~~~~~~~~~~~~~~~~~~

The exchange unit is the block's input stage. It registers the links, the vertex port, the
strap and the 28 in-streams, and forwards the 28 lanes that the neighbours need from the
link registers through one more register, so an out-stream carries the link word of two
cycles earlier. The out-stream valid and start bits clear on the synchronized reset at a
clock edge and have no asynchronous reset, because a neighbour samples them and must never
see them change between edges. The links then pass two delay registers, which line them up
with the in-stream registers, and each halo lane picks its source from the strap in force
(a side stream, or for a corner the diagonal, then the φ side, then the η side, then the
link). The strap is taken when the timer synchronizes, when no crossing is in flight. The
vertex and the launch with its context go through the same two delay registers, so the
receiver and the spy keep their old arrival windows for link lanes. There is no arithmetic
here, only about 2,000 flops of registers and 2,450 of link delay.

Lane receiver (rx)
~~~~~~~~~~~~~~~~~~

Each lane has a three-slot deskew buffer. A header is charged to the crossing whose arrival
window holds it, and the frame goes into the slot given by that crossing's sequence number
modulo 3. The CRC, count, length, crossing-number and window checks run while the words
are written. At cycle 21 every lane's slot for crossing N is read and cleared together, the
health state is updated, and the masked lanes are zeroed. Cells then leave as 18 slice
streams of 11 slots and the ET map as 8 beats of three rows. The vertex port is watched for
the crossing's own number in cycles 2 to 12, and its z bin is found from the 15 edges of
the crossing's bank.

The vertex time and its valid bit are taken with the vertex word that wins, never from
another word, and kept beside the z bin in the crossing's slot. At the readout the receiver
forms the event time ``E`` from the crossing's bank, ``VTX_T_OFFSET + t`` or T0, in one add
and two multiplexers into a register, and hands it to time correction with the first cell
slot. Only one bit, "event time from vertex", joins the crossing context, and it reaches
output word 10 and the monitor's counter from there.

Time correction, weighting and accumulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Slice ``s`` serves lanes ``2s`` and ``2s + 1``, one cell per cycle, and slot 10 is always free
for LUT accesses. Each slice holds its own copies of the channel offset, time walk and path
length tables (only the entries of its lanes and rings) and of the weight table. The time
correction is done in a width that cannot overflow and saturated once. It subtracts the
crossing's ``E`` from one register that is loaded at the crossing's first slot. A slice
reads it a cycle after its cell, so even a cell in slot 10 reads it before the next
crossing loads its own, and no slice needs a copy per crossing.

The offset is read at the cell's offset bank, which the receiver copies from the servo bits
of its crossing, and the walk and path lengths at the configuration bank. In slot 10 of a
crossing marked for a servo pass, the servo takes every slice's offset RAM for one read or
write, and the LUT bus waits for another free slot for its offset accesses (walk and path
accesses may still use slot 10). The mark of each cell leaves beside ``corr_o`` for the
monitor's early and late counts.

The weighting forms ``w·t`` and ``w·t²`` from their partial product rows, one row per bit of
``t`` or ``t²``. One stage reduces the rows to two carry-save rows and adds their low half,
and the next stage adds the high half with its carry, so neither stage holds a whole carry
chain.

The accumulator keeps the five moments of every tower in two copies chosen by sequence parity,
with a touched bit per tower so a crossing starts from zero without a clear pass. A cell reads
its tower in one cycle, adds in the next and writes the registered sum in the third. When a
cell hits the tower of the cell just before it, the add takes that cell's sum from the last-sum
register. When it hits the tower of the cell two before it, the read takes the sum being
written in place of the tower. The sum is registered twice, so the register that feeds it back
to the add does not also drive the 32 tower registers. The forward select is registered in
eight copies, one per 16-bit slice of the moment word. Each field adds in segments of 12 bits,
every upper segment formed for both carries in. The carry into a segment follows from the two
carries out of the segment below through one AND-OR, so no carry ripples across a whole field.
The last cell of a crossing is written in the first cycle of the read-out. The touched bits
that the read-out selects take in that cycle already count its tower, and its sum is in place
when the data stage reads it.

Jet finder and sorter
~~~~~~~~~~~~~~~~~~~~~

The jet finder works on the ET rows as they stream in. A ring's pile-up mean is its sum
times a reciprocal from a constant table, indexed by the count. Phi strip sums are followed
by eta sums for the crossing's window, and the seed test compares each core tower with its
window using ``>`` toward earlier raster positions and ``≥`` toward later ones. Seeds of each
three-row group are compacted into 16 slots in raster order. The sorter sorts each beat,
then merges beats pairwise to keep the 12 highest, with ties going to the lower raster
index. ``E_prev`` rides in every rank entry through the beat sort and both merges, but the
sort keys are still built from the jet ET and the tag alone, so it never changes the order.

The corrected rows of every crossing are also written into a store of eight row-group
entries (5,760 flops, not reset). Entry b is read a cycle before beat b of crossing N leaves
the pile-up stage and is overwritten by that beat a cycle later, so crossing N always reads
the beat of crossing N−1, and the registered read lines up with the current rows. The
store's tag, a valid bit and a sequence number under reset, is written with the last beat. A
cycle before its first read, a crossing compares the tag with its own sequence number and
first-of-orbit mark, at least two cycles after the crossing before it wrote the tag. When
the previous map does not count, the read register takes zeros, as it does for the towers of
lanes masked in the current crossing, so the unreset data never leaves the store. A second
plane, ``tsk_jetfind_plane``, has its own strip sums and eta sums without the maxima and the
seed test, and lines its strip sums up through the same group shift register module as the
current plane, ``tsk_jetfind_shift``. The strip sums, the eta sums and both stages of the
second plane are instances of one pair-sum module, ``tsk_jetfind_pair_sum``, which adds the
middle term and the pairs inside the window into three registered partial sums and adds those
into a registered sum in the next cycle. The second plane takes its half widths (1 to 4) from
the windows of the current plane's beats and hands ``E_prev`` to the compaction next to the
jet ET, so the candidates still leave 15 cycles after the first beat. The store, its read
register and the second plane add about 15,400 flops. The store is built from flops and not
from RAM macros, because it is read and written 720 bits wide at every beat.

A third plane, the core plane, gives every seed its ``E_core``. It takes the same corrected
rows as the current plane, with no store in front, and is a second instance of
``tsk_jetfind_plane``, so it too has the eta sums but not the maxima and the seed test. The
module's parameters are the smallest and largest half widths it is given (``MinHalf`` and
``Half``) and the width of the sums (``SumW``). The strip sum width and the rows of the shift
register follow from ``Half``, and the pairs up to ``MinHalf`` are summed without an enable.
The second plane keeps the defaults of 1, 4 and 17 bits, since a window is at least 3 × 3.
The core plane's half width is the crossing's ``TAU_CORE`` clipped to the window, so it is
built with half widths of 0 to 2 and 15-bit sums and is about half the size of the second
plane. With the shorter reach its eta sums could be ready a beat before the current plane's
seed test. Every plane takes its center group at the current plane's shift position instead,
so the core plane keeps its strip sums one group position longer in its shift register (624
flops of 13-bit sums), and the core sums come out in the same cycle as the jet ET and go to
the compaction with it and ``E_prev``. That costs 96 flops fewer than holding the 15-bit core
sums after the eta stage. From there ``E_core`` rides in the candidate, in every rank entry
through the sorter and in the record beside the jet-timing dividers, as ``E_prev`` does, and
it never enters a sort key.

The pile-up subtraction takes six stages for each row of a beat while the raw rows wait in
a delay line.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - towers of unmasked lanes below the seed threshold
   * - 2
     - sums of four such towers, and their count
   * - 3
     - ring sum, and the reciprocal for the count
   * - 4
     - the sum times each half of the reciprocal
   * - 5
     - the two products added and shifted into rho, and the towers at or above the threshold
   * - 6
     - ``ET − rho`` for the other towers, set to zero on a borrow

Rho is registered before the subtract, because each of its bits feeds all 24 columns of its
row. With the shift in the subtract stage, the buffer tree behind the shift and the compare
left that stage with little slack in whole-design synthesis.

Jet timing
~~~~~~~~~~

The moment rows pass through the same kind of strip and eta sums. The crossing's bank picks its
window as the moment beat enters the unit, and the window is decoded into registers there, a
cycle ahead of the strips, so no window sum waits for the bank select. The strip selects and
the eta window decode each gate a whole moment word, so they are kept in one register per slice
of the word (28 bits, or 14 for the selects of finished rows), which holds each copy to about
30 gate loads. The term enables of the unit edge keep one copy per block sum, because more
registers there deepened the clock tree of the edge's layout past what hold repair can buy at
its inputs. Because seeds are at least two towers apart, every 2 × 2 block of core towers holds
at most one seed, so the window sums are captured into 64 entries per crossing through a 4-to-1
pick. The three rows finished in a beat are registered with their seeds, and the pick into the
capture registers follows a cycle later, so no stage holds both an eta sum and the pick. The
seed select of the pick is registered per word slice like the window selects. Every four-term
add of the strips and eta sums takes its terms to two carry-save rows and adds them in segments
of 8 bits like the accumulator, so the carries into the segments of a field follow each other
one AND-OR apart. With 12-bit segments that were picked one after the other, every carry waited
for a whole segment of selects, and the eta sums ended in about 700 ps of them. Two lanes take
alternate crossings. Each lane has its capture buffers, a time divider (one quotient bit per
stage), the exact ``V = S0·S2 − S1²`` from 16 × 16 products that are formed in 8 × 8 pieces
from their own copies of the factors and joined a stage later, a spread divider of 33 stages
and a 16-stage integer square root. The results leave as six pairs. The rank's ``E_prev``
travels with the winner's ET and position in the record that rides beside the dividers, and
leaves in the timed jet on the same schedule.

A winner's sums come from one of the 16 capture banks through a one-hot pick, which gates a
whole moment word of 139 bits. Each bank's select is registered once per slice of the moment
word, like the window selects, so no copy drives more than 28 gates. The dividers' first stage
registers the picked sums as they are. The time dividend ``32·S1 + S0`` and ``|S1|`` are formed
in the next stage together with the factor copies, so neither carry chain follows the pick. The
dividend's sign then selects its magnitude in a stage of its own, because it drives every bit,
so the time divider starts three cycles after the read.

A moment beat reaches the capture banks five cycles after it enters the unit, so a
crossing's last capture is written 12 cycles after its first moment beat. The ranks come 4
cycles after that first beat, since the decode stage of time correction delays the moments
by one cycle and not the candidates, and wait for the last capture, the lane starts its winner reads
in the next cycle, and the first timed-jet pair leaves 80 cycles after the first moment
beat. A lane can take the ranks up to ``11·CaptureDepth − 7`` cycles after the first moment
beat (15 with two capture buffers), because later reads would overrun the next capture into
the same buffer.

Both dividers are non-restoring and find one quotient bit per stage. A stage adds or
subtracts the divisor in segments of 12 bits, each upper segment formed for both carries
in, and only the one-bit chain of segment carries runs on to the sign of the new remainder.
The stage registers the low segment, both sums of each upper segment and the carries into
them, and the next stage picks the segments as it reads the remainder. With the pick at the
end of its own stage, every carry drove a dozen selects and the chain took most of a cycle.

Classifier and output
~~~~~~~~~~~~~~~~~~~~~

Each jet lane has its own copy of the delayed and early threshold tables. The classifier
finds the ET bin, the timed-energy fraction and the flags, and sums the crossing's counts
and HT.

The timed fraction compares 256 · ``E_timed`` with the 9 × 18 product ``FRAC_MIN·E``. Each jet
takes its own copy of ``FRAC_MIN`` as the pair enters. In the second stage the nine partial
product rows, one per bit of ``FRAC_MIN``, are reduced by four levels of full adders to two
carry-save rows, which are registered. No carry runs along a row there. On the way into the
third stage the compare forms 256 · ``E_timed`` minus both rows with one more level of full
adders and a single 28-bit carry chain, and keeps only its sign. The whole product, with its
final add, missed the clock in one stage, and adding the two rows ahead of the compare would
put two carry chains into one cycle.

The out-of-time veto is built beside the timed fraction and adds no stage. As a pair enters,
``E_prev`` is compared with ``OOT_THR`` of the crossing's bank, and each jet takes its own copy
of ``OOT_FRAC``. The second stage reduces the ten rows of the 10 × 17 product ``OOT_FRAC·ET``
to two carry-save rows next to the ``FRAC_MIN`` rows, and their compare with 256 · ``E_prev``
goes into the third stage together with ``OOT_EN`` and the "previous crossing used" bit of the
context. When the thresholds arrive there, the late test against ``THR_DELAYED`` is split into
delayed and vetoed by one more gate, and early and prompt are taken from a jet that is not
late. Vetoed jets have their own count in the summary and are left out of the delayed count and
HT.

The shape flags follow the same pattern. As a pair enters, each jet takes its own copy of
``NARROW_FRAC``, ``E_core`` is compared with ``TAU_ET_MIN`` of the crossing's bank, and
``E_iso = ET − E_core`` is formed. The second stage reduces the nine rows of the 9 × 17
product ``NARROW_FRAC·ET`` to two carry-save rows beside the ``FRAC_MIN`` and ``OOT_FRAC``
rows, and their compare with 256 · ``E_core`` follows in the next stage, so no stage gains a
second multiply or carry chain. Each jet lane keeps its own copy of the τ isolation table
beside its threshold table and reads it at the same index in the same cycle. The isolation
compare is ANDed with the core compare before it meets the narrow bit, so a jet that fails
the core test never carries a bit read from the table, and with ``TAU_ET_MIN`` at its reset
value an unloaded table never reaches the frame. The narrow-and-delayed count takes the
delayed bit after the veto, and ``E_iso`` is saturated to 6 bits on its way to the output
unit. The classifier may need one more stage for this. ``OUT_LATENCY`` stays 240, which
leaves room for it.

The output unit builds the four lane frames with their CRCs as soon as the summary arrives
and holds them in a 32-slot buffer by sequence number until their start cycle.

The buffer stores each jet as the classifier hands it over, vetoed bit, ``E_prev``, the shape
flags and the saturated ``E_iso`` included, and the words are cut from it only as they are
sent. A jet takes 96 bits, so a row of four jets is 384 bits wide. That fills the six 64-bit
macros of a row exactly, and the 128 rows still take 2 × 6 register-file macros. The vetoed
count and the three shape counts of the summary and the "previous crossing used" bit of the
context go into word 10 of lane 3, and the counts also go to the monitor with the flag event.
The CRC trees cover these bits like any others.

Monitor
~~~~~~~

Every event stream (cells, lane errors, jet flags) rotates its counters on the
first-of-orbit mark of its own crossings and freezes on the snapshot mark, so a snapshot
always holds one whole orbit. The flag stream keeps eleven counters, from crossings to
frames with the upset bit, in the order of their snapshot registers, and every one of them is
read through the same select. Each slice has three histogram banks (live, snapshot,
clearing) with forwarding across every increment in flight. The input spy sits between the
source select and the receiver and records or replays the lane words the receiver sees, so
a playback needs no neighbour. Its vertex memory keeps the taken vertex of each crossing with
its time and time-valid bit, and a playback presents that entry as one vertex word at the
crossing's launch. During the hold after a playback the vertex port stays live. The out-streams keep forwarding the live links.

Control sends the spy ARM and PLAY as levels and every ``SPY_CTRL`` write as a pulse beside
them, and the exchange unit delays all three by its two cycles. The spy decides the hold
itself, from PLAY in the last cycle of the playback, and ends it at the next pulse, so a PLAY
written in the hold starts a new playback. Control keeps which run the spy reported last and
clears only that run's bit at the done pulse, so a command written during the other run
waits for it to end.
After a playback, with or without the hold, each lane stays idle until its next header. The
spy follows the headers during a capture too and records the lanes as it sends them to the
receiver, so a capture that starts before a lane's header records that lane idle.

The spy sees the launch that starts a playback only in its own cycle, too late to read word 0
from the memories, so it keeps word 0 of every lane and vertex entry 0 in flops. Every write
to those entries, by a capture or over the LUT bus, also writes the flops. After a reset the
spy reads the entries back once, because at power-up the flops and the memories hold
unrelated words. A playback can therefore start at any launch of crossing 0 while PLAY is
high, however soon after the PLAY write or after a write to word 0.

Each histogram slice also holds the calibration servo's counts, one 24-bit word per channel
of its two lanes (L in bits 11:0, H in bits 23:12), in a RAM of its own. A cell of a marked
crossing that passes the servo filter adds one to its half of the word through the same read,
registered word and write as the histograms, with the three increments ahead forwarded, and a
word with either half at 4,095 no longer changes. The servo reads a word and writes zero over
it in one cycle, and the word comes back decoded three cycles later from a register in the
slice, so the servo drives its request from flops. A counted cell that reaches the monitor in
cycle d reads its word in d + 1, decodes it in d + 2 and d + 3 and writes it in d + 4, and a
servo read must not fall in those four cycles. Every slice registers the filter, so a new window or energy cut applies to cells that
arrive from the cycle after the change on.

The write stage of both count pipelines holds no adder and no encoder on the path from the
forward select. The three words in flight are kept as code words, and the RAM word is encoded
again from its decode register, so the stage picks one of four code words and adds one to it
in place. The pick is registered one-hot in four copies, each steering at most eight bits of
the 30-bit code word. The code is linear, so adding one flips the code word by the code word
of the bits that the carry runs over, and that run ends at the lowest zero of the field. A
constant table indexed by that position gives the new count, check bits and parity together.
A count of 7, for example, becomes 8 by flipping bits 0 to 3 of its field, and its check
bits flip by the XOR of those four bits' columns. A histogram count has no freeze, so an
all-ones count wraps to zero.

Calibration servo (servo)
~~~~~~~~~~~~~~~~~~~~~~~~~

The servo unit holds the controller and one pass engine per slice. The controller moves only
at the timer's stamps, so it counts the launches of a pass orbit from its crossing 0 and
knows m without a timer of its own. At each stamp it decides the three servo bits of the
crossing (offset bank, accumulation mark and pass slot) and keeps them in a register that is
delayed by the same two cycles as the exchange unit's launch, so the receiver takes them
beside the context at its own launch. From there the bits travel with the cells, and no unit
after time correction sees them. The pass slot bit tells time correction to hand its offset
RAMs to the engines in slot 10 of that crossing.

A step's six parameters are latched at its first crossing 0, and the count filter goes to the
histogram slices from that latch. The engines work in lockstep on one strobe, the slot-10
signal of time correction or, for the copy pass without crossings, a strobe of the controller
every 11 cycles. An even strobe reads the channel's active offset and reads and clears its
count word, and the odd strobe 11 cycles later writes the new offset into the other bank. The
offset comes back decoded two cycles after its read and the count word three, so the decision
is ready nine cycles after the strobe. In between, it runs through registered stages: the word's halves into N and
``|D|``, the 8 × 13 product ``SERVO_DEAD·N`` with the ``SERVO_MIN`` compare, the dead-band
compare, the add of the step and the clamp. Each engine flags its channel's move, and the
unit sums the 18 flags of a strobe into the step counts, which the controller publishes at the
swap. In a clearing orbit the engines read and clear the 256 count words in consecutive cycles
instead, with no offset access.

The boundary actions that reach the timer (a swap and a give-back that changes the offset
bank) come from flags that the controller registers a cycle ahead, so the stamp path stays a
few gates deep. The view that software and the APB checks see is the state with the current
stamp applied. To keep that path short, the timer registers the end of the orbit a cycle
ahead, and the launch decision starts at a flop.

Control
~~~~~~~

The control unit holds the crossing timer, both configuration banks and the APB slave.
The slave registers the address, controls and write data in the setup phase with no logic in
front of those registers, because the APB inputs arrive late in the cycle. The bank and the
hold condition of a write are taken in the same cycle, since a write keeps both from its
acceptance.
The first access cycle decodes and checks the registered address. A register write completes
there, with ``pready_o`` and ``pslverr_o`` taken through the decode but not through the read
data mux. A read registers its data and its error in the first access cycle and answers from
those registers in the second, which costs it one wait state. Accesses to the LUT, histogram
and spy windows become requests on one LUT bus, issued at the end of the first access cycle,
which the owning unit serves in a cycle without a datapath read. The write hold after a swap
and the waits after a resync are counted from the launches, using ``OUT_LATENCY``.

Software sees the timer through its view, which is the timer state with the launch of the
current cycle already applied. A read whose first access cycle is the launch of crossing N
therefore returns N with phase 0 in ``CROSSING``, and at a crossing-0 launch it returns the new
orbit number and counts that boundary in ``SNAP_SKIPPED``. At a swap the same read sees the new
bank and ``COMMIT`` clear in ``STATUS`` and ``CTRL``, and banked registers and LUT entries come
from the new shadow bank. A write takes its bank from a second output of the timer, which
leaves out a swap of the current cycle. A banked write whose setup phase is the swap cycle was
accepted before the swap, so it goes to the bank that becomes active and is not held, and
``STATUS.HOLD`` rises in the next cycle. For example, with bank 0 active and a commit armed, a
``SEED_THR`` read whose first access cycle is the swap returns bank 0, the new shadow bank,
while a ``SEED_THR`` write set up in that cycle goes to bank 1. To keep the read data path
short, every term that folds a steady launch into the view is a few gates from the timer's
flops (the launch decision, the end-of-orbit compare, which is registered a cycle ahead, and
the armed commit). A synchronizing launch reaches the timer one cycle after its ``bc0_i``, so
reads see it from the cycle after ``T_0``.

Every local register is one row of the register table in the control package, with its
address, its number of words and whether it is read-only, banked or a snapshot register.
The decode and the read select are both built from that table, so a banked parameter such as
``OOT_EN``, ``OOT_THR`` or ``OOT_FRAC`` needs only its row, its field in the bank write and its
read line in the configuration module. The holds and the writes to both banks before
synchronization then apply to it with no further change. The six servo parameters are banked
the same way but leave the unit as ``servo_cfg_o``, so ``cfg_t`` and the units that take it are
unchanged. The three shape parameters leave in the same way, as a banked struct of their own
that only the jet finder and the classifier take.

The calibration servo is driven from the timer. In the cycle in which the timer forms a
context (the launch decision of a steady launch, or the synchronizing launch itself) it gives
the servo a stamp with the crossing-0 flag and the bank after any commit. The servo answers
with its view of the state, in which that stamp has already acted, so an access whose first
access cycle is the launch cycle sees the new owner and pass state. We check offset accesses
against the owner with a plain compare of the registered address on the offset window, and the
value checks select their register by the read select, to keep both off the decode on the
write response path. ``SERVO_CTRL.EN`` and its set pulse reach the servo together, one cycle
after the write, so a write that completes with a launch acts from the next launch on.

A give-back that changes the offset bank starts the same write hold as a commit swap. Unlike
a swap, it also holds a banked write set up in its own launch cycle, because that write would
go to the offset bank that crossings still in flight read. While the servo runs a copy pass
with no crossings, the timer takes no bc0, and the pass wins when both start in one cycle.

Upset protection
----------------

Every table and count word is stored as a SECDED code word and every long-lived register in
three copies. The interface specification (Upset protection) gives the code, the results of an
uncorrectable word and the reports. Here we describe where the pieces sit.

Code words and decoders
~~~~~~~~~~~~~~~~~~~~~~~

``tsk_secded_enc`` and ``tsk_secded_dec`` (rtl/common) are one parameterized pair for every
field width. Each RAM copy has one decoder at its read port, shared by the datapath, the LUT
bus, the servo and the scrubber, since a copy serves one read per cycle. The encoder sits at
each write port: in the LUT bus agents, at the servo's offset write, in the scrubber's
write-back register (which holds the code word itself) and at the count pipelines' write.
``MEM_INIT`` and the clear passes write the zero code word, which needs no encoder.

The decode takes a stage of its own where the read had no slack. In time correction the RAM
data is decoded into a register and the offset and walk sum moves to the next stage, so a cell
takes five cycles instead of four and the moments reach jet timing a cycle later. Weighting
decodes on the way into its weight register, whose stage held only a mux, so its latency is
unchanged. The classifier decodes its threshold and isolation words in a stage of its own.
Together these make the pipeline depth 140 cycles. In the monitor's count pipeline the
registered RAM word is decoded into a second register, the increment follows a cycle later,
and forwarding reaches over the three increments in flight.

A word that decodes as uncorrectable sets a flag beside the field, and each reader applies
its rule at the point where it used the field. Time correction ORs the flag of a used offset,
walk or path word into the cell's saturation bit and, with ``UPSET_EN``, sets the cell's upset
bit. Weighting forces ``w`` to 0 on an uncorrectable weight and ORs the cells' upset bits and
its own over each crossing's slots, then sends one bit per crossing with its sequence number
to the classifier. The classifier keeps these bits by sequence number until the crossing's
summary and ORs them with the bits of its own threshold and isolation reads. The output unit
writes the result into header bit 14 before the CRC trees, and into the flag event for the
monitor's eleventh counter.

Scrubbers
~~~~~~~~~

``tsk_scrub`` holds the scrub address of one table kind in a three-copy register and steps it,
and ``tsk_scrub_copy`` sits beside each RAM copy with its decode check, its write-back register
and the cancel compare. Time correction has three scrubbers (offset, walk and path) and
weighting one, each serving the 18 slices. Their step is the RAM cycle of slot 10, 11 cycles
after a crossing's first cell, and a three-copy counter keeps the same 11-cycle spacing while
no crossings come, reloading on every crossing start. A step is lost for every copy when the
servo, the LUT bus on any copy or ``MEM_INIT`` uses that table in the step's cycle. The copies
decide two cycles after a read, and the address moves on three cycles after a read that left
no write-back, or at the step that writes the write-backs. Any other write to a copy's held
address from the read on cancels that copy's write-back. The classifier's scrubber walks its
768 addresses in all six RAMs at once, in a cycle of each crossing with no jet lookup.

Reports
~~~~~~~

Each unit that owns words (time correction, weighting, the classifier and the monitor) sends
control one registered report per cycle: its counted corrected and uncorrectable reads and the
lowest (table, copy, address) of the uncorrectable words it found, all gated by ``UPSET_EN`` as
it stood at the read. ``tsk_ctrl_upset`` adds the four reports into the two counts in three
stages, takes the location and sets ``ERR.7``. A clearing write also empties the stages, so a
report from the clearing cycle counts after the clear. The monitor learns which servo count
reads belong to a clearing orbit from a bit of the servo's request, because those reads use no
word and are not counted.

Three copies
~~~~~~~~~~~~

``tsk_tmr_reg`` holds its copies in ``copy_q[3]``. Every cycle each copy loads the new value or
the vote, and ``err_o`` shows copies that differ. Every unit ORs the ``err_o`` of its wrappers
into one registered ``tmr_err_o``, and control counts the cycles in which any is high. Control
keeps its timer state, both configuration banks, the software registers, the APB slave's state
and held access, the LUT request, the ``MEM_INIT`` count and the snapshot request in nine
wrappers of 1,650 bits in all. The servo keeps its controller state, step latch and the
unpublished step counts in one wrapper and each pass engine's sequencer in another. The
exchange unit keeps the strap in force and the output unit its cycle counter and launch queue
in wrappers of their own. The synthesis script keeps the copies apart, and ``make synth``
counts three flops for every protected bit of the netlist.

Memories
--------

Every LUT holds both banks in one array. Arrays above 4,096 bits are built from the PDK's
macros by the RAM wrappers (rtl/common), smaller ones are flops. The widths below are those of
the code words, which fit the macros as they were tiled before the codes.

.. list-table::
   :header-rows: 1

   * - memory
     - copies × words × bits
   * - channel offset
     - 18 × 512 × 22
   * - time walk
     - 18 × 2,048 × 19
   * - path length
     - 18 × 1,024 × 19
   * - weight
     - 18 × 8,192 × 22
   * - delayed and early thresholds
     - 2 × 2 × 768 × 24
   * - τ isolation
     - 2 × 768 × 23
   * - time histograms
     - 18 × 3 × 256 × 30, one read and one write port
   * - servo counts
     - 18 × 256 × 30, one read and one write port
   * - spy data and flags
     - 36 × 360 × 32 data, 3 × 360 × 24 flags

Checks in the RTL
-----------------

The RTL writes its checks with the macros of ``tsk_assert.svh``, which a module includes after
its ports. The first argument is the check's label, and its message names it.

.. list-table::
   :header-rows: 1

   * - macro
     - what it checks
     - where it is evaluated
   * - ``TSK_ASSERT``, ``TSK_ASSERT_NEVER``
     - a property that must hold, or must never hold, at every clock edge outside reset
     - simulation
   * - ``TSK_ASSERT_KNOWN``
     - a signal that must not be unknown at a clock edge outside reset
     - simulation
   * - ``TSK_ASSERT_COMB``
     - a combinational condition, skipped while an input is unknown
     - simulation
   * - ``TSK_COVER``
     - a property to be reached
     - simulation
   * - ``TSK_ASSERT_ELAB``
     - a condition on parameters and constants
     - every tool that elaborates the design

All but ``TSK_ASSERT_ELAB`` are left out when ``SYNTHESIS`` is defined. ``TSK_ASSERT_ELAB``
is a generate ``if`` that calls ``$fatal`` when its condition is false, so lint, synthesis, the
formal front end and both simulators stop while they elaborate, with the message "elaboration
check <label> failed". For example, the top built with ``OUT_LATENCY`` at 100 stops with
``a_latency_min``, and at 265 with ``a_latency_max`` and the timer's and the monitor's own
latency checks.

Verilator reports an elaboration ``$fatal`` as the warning ``USERFATAL``, which ``-Wno-fatal``
lets through. Every Verilator command of the Makefile therefore adds ``-Werror-USERFATAL``,
and a new one must too. In lint it makes Verilator stop at once instead of after the whole
lint. ``make lint`` and ``make elab`` also elaborate the top and the output unit with
parameters out of range (``BOUND_CASES`` in the Makefile) and pass only if every tool stops
with the expected check.
