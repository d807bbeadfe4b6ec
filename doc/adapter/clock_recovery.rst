========================================================
Euphonia-OTN Fabric Adapter Clock Recovery Specification
========================================================

1 Design
========

The clock recovery unit (``eo_fa_dpll``) gives every egress channel a
numerically controlled oscillator whose phase P_c counts words and advances by
the frequency word f_c in every cycle. The playout plays a word when the
integer part of P_c passes it. Each accepted TDM cell carries the received
count R and the timestamp TS of the ingress side, which say that word R - 1
reached the far adapter at its local time TS. That word should play at
TS + L_c, so the unit predicts the phase the channel will have at that time
and feeds the difference from R to a proportional-integral loop that corrects
both P_c and f_c. One pipeline, shared by all channels, takes every accepted
cell, and every step is integer arithmetic, so the reference model
(``dv/adapter/model/eo_fa_dpll_model.py``) reproduces P_c and f_c bit for
bit.

The reassembler owns the channel's acquisition state and the restart of its
counts (the Fabric Adapter Interface Specification, section 8.2). It flags the
sample of the cell that acquires, and the clock recovery then sets P_c and
f_c afresh. The clock recovery in turn asks the reassembler to reacquire when
the channel enters holdover or shows an error above the reacquire threshold.
The reassembler presents a sample for every accepted cell with TS_VALID set.
The clock recovery reads the channel, ``acquire``, R and TS of a sample. Its
word count, sent count and arrival time are not used, so the sample of a
cell with no words (n = 0) updates the loop like any other.

1.1 Number formats
------------------

The quantities of the unit are listed in the following table. Word numbers
are the 16-bit counts of the adaptation header, so P_c and every phase
quantity are taken modulo 2^16 words.

=================== ========== ============================= ===========================
Quantity            Bits       Format                        Unit
=================== ========== ============================= ===========================
P_c                 48         16 integer, 32 fraction       words, modulo 2^16
f_c                 32         32 fraction, unsigned         words per cycle
Integral I_c        48         f_c and 16 bits below it      words per cycle x 2^48
Span d              24 (23)    two's complement              cycles
Product             48         16 integer, 32 fraction       words, modulo 2^16
Error e             48         two's complement, 16.32       words, half range
Thresholds          16         8 integer, 8 fraction         words
=================== ========== ============================= ===========================

The span has 23 bits at the proof size, where the timestamp range is 2^23.
A value v rounded by a shift of k bits is written round(v, k). It is v for
k = 0 and floor((v + 2^(k - 1)) / 2^k) otherwise, an arithmetic shift that
rounds halves up.

2 NCO Bank
==========

Every channel steps its phase in every cycle y:

   P_c(y + 1) = P_c(y) + f_c(y) modulo 2^48

except in the cycle of a loop write of that channel (section 4). Since f_c is
below one word per cycle, the integer part rises by at most one per step. The
NCO interface carries that rise as ``tick[c]`` in cycle y, and a loop write
as ``load`` with the new integer part, with no tick of that channel in the
same cycle.

A loop correction and an NCO step that meet on P_c in one cycle both apply.
The value written is the phase the NCO would have reached plus the
correction, so no step is lost or counted twice.

The bank is built from flip-flops, one 48-bit accumulator and one 32-bit
frequency register per channel, 64 of each at the production size. Each
accumulator is a 32-bit fraction adder whose carry increments a 16-bit
integer counter, so one cycle holds a 32-bit add (about 1.1 ns at the slow
corner), an increment and the write multiplexer. The registers
hold the values of the next cycle, P_c(y + 1) and f_c(y + 1), so that the
carry of the step is itself registered and ``tick`` leaves from a flip-flop.
The pipeline therefore reads and writes the bank one cycle ahead of the
architectural cycles given in section 5. The integral extensions and lock
runs sit in a RAM of one word per channel, and so do the last slots of
section 4.5.

3 Phase Predictor
=================

A sample presented in cycle x reads f_c as it stands in x + 2 and P_c as it
stands in x + 5, which is the cycle ``now`` of the prediction. t(now) is the
local time of cycle x + 5, formed in cycle x as the timer's next value plus 4.
It is exact, because a timer load in any of the cycles x + 1 to x + 5
discards the sample (section 5.3). With the timestamp range 2^TW:

   d = (TS + L_c - t(now)) modulo 2^TW, taken as a signed TW-bit value

   P' = P_c(now) + g x d modulo 2^48

   e = R x 2^32 - P' modulo 2^48, taken as a signed 48-bit value

where g is NOMINAL_RATE_c for an acquiring sample and f_c otherwise. L_c
enters modulo 2^TW, so it must be below 2^(TW - 1) cycles less the
transit. The multiplication g x d is a 32 x 24 product taken over two
pipeline stages as two 32 x 12 partial products, which are summed with
R x 2^32 in the next stage. No division is used anywhere.

The error is exact to within one cycle of the timestamp, because TS is the
cycle in which word R - 1 was accepted. The whole error of a sample lies in
the sampling of that cycle, which is up to one cycle late and is seen in P_c
as up to f_c words.

4 Loop
======

4.1 Acquisition
---------------

A sample flagged ``acquire`` sets the channel's state so that the prediction
of the same sample would be exact with f_c at its nominal value:

   P_c(x + 9) = R x 2^32 - NOMINAL_RATE_c x d + 4 x NOMINAL_RATE_c

   f_c(x + 9) = NOMINAL_RATE_c, with the integral extension 0

The term 4 x NOMINAL_RATE_c covers the four steps between ``now`` and the
write. The lock state and the lock run are cleared. An acquiring sample is
never shadowed (section 5.2).

4.2 Tracking
------------

A sample of a tracking channel without ``acquire`` and with \|e\| at most the
reacquire threshold updates the loop:

   p = round(e, KP_c)

   i = round(e x 2^16, KI_c), limited to the range -2^48 to 2^48

   I_c(x + 9) = min(max(I_c + i, LOW x 2^16), HIGH x 2^16)

   P_c(x + 9) = P_c(now) + 4 x f_c + p

with LOW = max(0, NOMINAL_RATE_c - RANGE_c) and HIGH = min(2^32 - 1,
NOMINAL_RATE_c + RANGE_c). The frequency word f_c is the upper 32 bits of
I_c. The limit on i never changes the result, because a step that large is
clamped in any case, and it keeps the adder at 50 bits.

The integral carries 16 bits below f_c. With KI_c near 24, a rounded step
applied to f_c alone stays zero for any \|e\| below 2^(KI_c - 33) words, and
the proportional path then holds such an error for good. At ODU1 (KP_c 7,
KI_c 24) that allows a standing frequency error of up to about 2 ppm, and the
rate study showed 0.6 ppm at +20 ppm before the extension was added. The
extension moves the dead band 16 bits down, where it no longer matters.

4.3 Reacquire request
---------------------

A tracking sample with \|e\| above DPLL_REACQUIRE_THRESHOLD does not update the
loop. The channel stops tracking, its lock is cleared, and the unit raises
``reacquire`` for the channel in x + 8. The reassembler then acquires the
channel with the cell of its next sample. P_c and f_c run on unchanged until
then.

4.4 Lock
--------

Each tracking sample updates the lock run, the number of tracking samples in
a row with \|e\| below DPLL_LOCK_THRESHOLD, which saturates at 255 and is
cleared by any other tracking sample. An unlocked channel becomes locked by
a sample with \|e\| below DPLL_LOCK_THRESHOLD that brings the run to at least
DPLL_LOCK_CELLS. A locked channel loses lock by a sample with \|e\| above
DPLL_UNLOCK_THRESHOLD, by a reacquire request, by an acquisition, by
holdover and by a timer load. Each of these losses pulses ``unlock`` for the
channel in the cycle its status changes. A cleared OUT_EN clears the lock
without the pulse.

Lock says that the phase error is small, and the thresholds are counted in
words for every rate. With the reset values, lock is declared long before
f_c settles (by frame 4 at ODU0 and in the first frame at ODU3 in the rate
study of section 7, against about 44 frames to ±1 ppm), so LOCKED must not be
read as frequency lock.

4.5 Holdover
------------

The unit keeps for every channel the slot count (frame x SLOTS + slot, modulo
2^16) of its last sample, taken in cycle x + 1 of that sample. Channel c is
checked in every cycle y whose local time modulo CHANNELS is c, which is once
every eight slots at the production size and twice in every slot at the proof
size. The check enters holdover in cycle y + 1 when all of the following hold:

* the channel is tracking in y + 1,
* the slot count of y less that of the last sample, modulo 2^16, is at least
  DPLL_HOLDOVER_SLOTS,
* no sample of the channel was presented from y - 6 to y + 1,
* no timer load occurs in y + 1, and OUT_EN of the channel is set in y + 1,
  and
* no sample of any channel raises a reacquire request in y + 2.

In holdover f_c is held and P_c runs on, the HOLDOVER status is set from
y + 2, and ``reacquire`` is raised for the channel in y + 2, so the cell of
the next sample acquires. HOLDOVER stays set until that acquisition, or until
a timer load or a cleared OUT_EN stops the channel (section 5.3). The
interface carries one reacquire request per cycle, so a sample's request goes
first. A check that a sample or a request holds off is not kept, and the
channel enters holdover at its next check, CHANNELS cycles later, if the
conditions then hold. DPLL_HOLDOVER_SLOTS is sampled in y + 1, the cycle in
which the entry is decided.

5 Pipeline
==========

5.1 Cycles
----------

The steps of a sample presented in cycle x are listed in the following table.
A step registers its result at the end of its cycle.

======= ======================================================================
Cycle   Step
======= ======================================================================
x       Sample at the interface. CH_DELAY, CH_NOMINAL, CH_RANGE and CH_LOOP of
        the channel selected, TS + L_c and t(now) formed (section 3)
x + 1   Mode and f_c read, shadow and discard decided, d formed, last slot
        written, lock run and integral extension read
x + 2   Partial products of g x d, clamp limits formed
x + 3   R x 2^32 less the product, clamp margins formed
x + 4   P_c(now) read, e, the acquisition phase and P_c(now) + 4 x f_c formed
x + 5   Threshold compares, rounding constants added (``now``)
x + 6   Shifts, step limit, lock decisions
x + 7   Phase and integral sums, clamp, bank and state written
x + 8   ``load``, ``unlock`` and ``reacquire`` at the outputs, mode and lock
        status changed
x + 9   New P_c and f_c in effect
======= ======================================================================

Thresholds are sampled in x + 5 and DPLL_LOCK_CELLS in x + 6.

5.2 Two samples per slot
------------------------

The reassembler presents the plane 0 sample of a slot in T + 49 and the plane
1 sample in T + 50, so two samples of one channel can be one cycle apart, and
the plane 1 sample of a slot and the plane 0 sample of the next slot seven
cycles apart. A sample reads the state in x + 1 and writes it in x + 7. A
later sample of the same channel that arrives within six cycles would read
the state before that write, so it is shadowed: it changes neither P_c, f_c
nor the lock state. It still refreshes the channel's last slot. Its loop
information is nearly the same as that of the sample ahead of it, which was
taken within a few cycles at the ingress. A sample seven or more cycles
behind sees the write.

Only a sample that will write shadows later samples. That is an acquiring
sample or one of a tracking channel, taken whether or not it then updates
the loop, requests reacquisition or leaves the state as it was. An acquiring
sample is never shadowed, because its result does not depend on the state
it reads, and it overrides the write ahead of it.

A sample of a channel that is not tracking and does not acquire is ignored,
apart from its last slot. It can occur between a reacquire request and the
reassembler's next acquisition.

5.3 Forced waits
----------------

A timer load in cycle z (the cycle of the load pulse, n + 2 of the Fabric
Adapter Interface Specification, section 4.2) stops every channel, and OUT_EN
clear in cycle z stops its channel. The channel is not tracking from z + 1,
its lock and HOLDOVER are cleared, and every sample of it presented from z - 7
to z - 1 is discarded without a write. A timer load pulses ``unlock`` in z + 1
for every channel that was locked. P_c and f_c run on unchanged, and the NCO
keeps ticking. The reassembler flags the next sample of the channel, whose
cell acquires.

5.4 Order of events
-------------------

A sample presented in cycle x takes effect with its write in x + 7, so a model
holds it until the timer loads and OUT_EN values of cycles x + 1 to x + 7 are
known. Within one cycle z the unit takes its events in the following order:

1. a timer load in z and OUT_EN clear in z, which discard the samples of
   section 5.3 and stop the channels,
2. the write of the sample presented in z - 7, when it was not discarded,
3. the holdover entry of the check of cycle z - 1 (section 4.5),
4. the NCO step of z, which the write of step 2 includes (section 2),
5. the sample presented in z, which reads the state that steps 1 to 3 leave.

The outputs of steps 1 to 3 (``load``, ``unlock``, ``reacquire``) appear in
z + 1.

5.5 Reset
---------

``rst_n`` clears P_c, f_c, the integral, the lock state and every sample in
flight, and leaves every channel waiting for acquisition. The RAM of the last
slots and the RAM of the lock runs and integral extensions are not cleared,
because they are read only for tracking channels, whose acquisition wrote
them. A sample presented in the first cycle after reset is processed.

6 Registers
===========

The clock recovery registers are listed in the following table. Their
addresses are given in the Fabric Adapter Interface Specification, section
12, and the control and status unit holds them with the reset values given
here. Bits outside the fields are ignored, and no write is refused.

========================= ======= ========= ============================================ =========
Register                  Field   Access    Content                                      Reset
========================= ======= ========= ============================================ =========
CH_DELAY                  [23:0]  RW        Playout delay L_c, cycles                    0
CH_NOMINAL                [31:0]  RW        NOMINAL_RATE_c, words per cycle x 2^32       0
CH_RANGE                  [31:0]  RW        Clamp half-width, words per cycle x 2^32     0
CH_LOOP                   [4:0]   RW        KP_c, proportional shift                     0
CH_LOOP                   [12:8]  RW        KI_c, integral shift                         0
CH_FREQ                   [31:0]  RO        f_c, words per cycle x 2^32                  0
DPLL_LOCK_THRESHOLD       [15:0]  RW        Lock threshold, words x 2^8                  0x0080
DPLL_UNLOCK_THRESHOLD     [15:0]  RW        Unlock threshold, words x 2^8                0x0200
DPLL_REACQUIRE_THRESHOLD  [15:0]  RW        Reacquire threshold, words x 2^8             0x0800
DPLL_LOCK_CELLS           [7:0]   RW        Tracking samples in a row for lock           64
DPLL_HOLDOVER_SLOTS       [15:0]  RW        Slots without a sample before holdover       1,024
========================= ======= ========= ============================================ =========

The per-channel registers take effect for samples presented after the write
completes. A new CH_NOMINAL or CH_RANGE applies from the channel's next
sample, and the clamp of f_c from its next tracking update. DPLL_HOLDOVER_SLOTS
should stay below 65,536 less CHANNELS / 8, so that the slot difference does
not wrap between two checks.

CH_FREQ reads the frequency register of the bank, which holds f_c of the
following cycle, as it stands in the setup cycle of the read.

7 Loop Settings for the Rate Table
==================================

7.1 Design rule
---------------

In the continuous limit the loop is of second order with natural frequency
wn = sqrt(2^-KI / T) and damping zeta = 2^-KP / (2 wn T), T being the mean
spacing of the channel's cells in cycles. The shifts are chosen per rate for
wn = 1.3 x 10^-5 rad per cycle and zeta = 1, rounded to the nearest integer:

   KI = round(log2(1 / (wn^2 x T))),   KP = round(log2(1 / (2 x zeta x wn x T)))

Other shifts at ODU0 miss the target, as the study shows with ``--rates ODU0
--shifts KP KI``. A loop twice as fast (KP 5, KI 21) follows the one-cycle
sampling of TS more closely, and its frame averages reach 2.3 ppm at
+20 ppm. An underdamped loop (KP 6, KI 22) reaches 1.3 ppm. An overdamped
loop (KP 5, KI 23) has a slow pole and is still 4.5 ppm off 50 frames after
acquisition at +20 ppm. None of the three stays within ±1 ppm within 95
frames of the step.

7.2 Results
-----------

The rate study (``dv/adapter/model/eo_fa_rate_study.py``) runs the bit-exact
model for one channel per rate on one plane. The client source accepts word
k in the first cycle at or after the ideal time of word k. Cells are built 24
cycles before their slot from an evenly spread calendar of the slots the
rate needs at +20 ppm (1,008 data slots, every 64th slot a control slot), and
their samples reach the clock recovery 136 cycles later, with L_c = 2,048
cycles and CH_RANGE = 100 ppm of the nominal rate. Steady runs last 150
frames and are measured over the last 100. Step runs last 160 frames with a
step from 0 to +20 ppm at the start of frame 60. The nominal rates are those
of ITU-T G.709 (Interfaces for the optical transport network), Table 7-2 for
the ODUk and Table 7-8 for ODUflex(GFP), here with n = 4 tributary slots of
ODU2.ts.

The results of the run with seed 1 are listed in the following table. The
error columns give the largest frame average of \|f_c error\| over the measured
frames, the lock column the frame in which lock was declared at the latest,
and the step column the number of frames after the step until every later
frame average stays within ±1 ppm.

========= ============== ===== ==== ==== ======== ======== ======== ===== =====
Rate      Rate (kbit/s)  Slots KP   KI   -20 ppm  0 ppm    +20 ppm  Lock  Step
========= ============== ===== ==== ==== ======== ======== ======== ===== =====
ODU0      1,244,160.000  15    6    23   0.280    0.331    0.750    4     44
ODU1      2,498,775.126  29    7    24   0.144    0.057    0.380    2     38
ODUflex   4,996,708.920  58    8    25   0.418    0.093    0.250    1     38
ODU2      10,037,273.924 115   9    26   0.170    0.078    0.236    0     38
ODU2e     10,399,525.316 119   9    26   0.325    0.031    0.252    0     38
ODU3      40,319,218.983 461   11   28   0.157    0.062    0.374    0     39
========= ============== ===== ==== ==== ======== ======== ======== ===== =====

Every rate meets the target of ±1 ppm averaged over one frame within 50
frames of a 20 ppm step. The margin is smallest at ODU0, whose frame averages
follow the slow beat between the word period and the one-cycle timestamp
grid. The offsets of the table are not special in this respect: the study
run with ``--sweep`` over steady offsets from -20 to +20 ppm in 1 ppm steps
gives the worst frame averages in the following table.

========= ============== ==============
Rate      Worst (ppm)    At offset
========= ============== ==============
ODU0      0.734          +20 ppm
ODU1      0.597          +20 ppm
ODUflex   0.418          -20 ppm
ODU2      0.271          -19 ppm
ODU2e     0.325          -20 ppm
ODU3      0.408          +18 ppm
========= ============== ==============

The worst cases lie at the ends of the offset range, where the tail of the
acquisition from the nominal rate still counts in frame 50.

7.3 Limits of the study
-----------------------

The study covers one channel on one plane with a fixed transit. It does not
model the ingress FIFO, so R and TS come straight from the source, and it
does not model link delay variation, map switchovers or a plane carrying a
channel's cells on both planes in one slot.
