==================================
Euphonia-OTN Formal Verification
==================================

1 Design
========

The properties below are proved with SymbiYosys at the proof size of the
Euphonia-OTN Interface Specification, section 1.1:

* a reserved cell leaves exactly six slots after the start of its own slot on
  every output that the active calendar row reserves for its input, and on no
  other output and in no other slot,
* the calendar never changes inside a frame, and a switchover takes effect
  only at the frame boundary defined in section 6.3 of that specification,
* every permutation of the schedule engine is a permutation within the
  support of D', and a run ends within the permutation and cycle bounds of
  section 5,
* the credit scheduler grants only free pairs whose output holds credit, at
  most one grant per input and per output in a slot, and no pool exceeds its
  CREDIT_INIT,
* every grant is written to the grant ring for the slot it was made for and
  read back by the crossbar exactly once, in cycle T + 34 of that slot, and no
  ring entry ever holds two slots.

The same flow shows that seven mutants that no test kills cannot be seen at
the pins (section 8).

The whole element is too deep to prove at once, because a calendar must be
loaded, committed and swapped before the first reserved cell exists. The
proofs are therefore split at the unit interfaces, and every interface
contract that one proof assumes is asserted by the proof on the other side.
Each proof wraps the units in a formal-only module under ``FORMAL`` in
``dv/formal``. The assertions are immediate, because Yosys takes no sequence
operators. They sit in the wrapper for the calendar, switch, receive and
ring proofs, and under ``FORMAL`` in the bound checker for the engine and
credit proofs. The ring proof states the checks of
``rtl/eo_sched_ring_checker.sv`` for its watched entry. The same properties
are written as concurrent SVA in bound checkers that run in every Verilator
simulation that contains the unit, as listed in the following table.

=================================== ======================= ===========================
Checker                             Bound to                Simulations
=================================== ======================= ===========================
``rtl/eo_top_checker.sv``           ``eo_top``              Top-level cases
``rtl/eo_decomposition_checker.sv`` ``eo_schedule_unit``    Engine and top-level cases
``rtl/eo_schedule_unit_checker.sv`` ``eo_schedule_unit``    Engine and top-level cases
``rtl/eo_credit_grant_checker.sv``  ``eo_credit_scheduler`` Top-level cases
``rtl/eo_sched_ring_checker.sv``    ``eo_sched_ring``       Credit scheduler testbench
                                                            and top-level cases
``rtl/eo_ring_write_checker.sv``    ``eo_credit_scheduler`` Credit scheduler testbench
                                                            and top-level cases
=================================== ======================= ===========================

The schedule unit, credit scheduler and ring checkers observe only the
units' interfaces (``eo_engine_host_if``, ``eo_perm_if``,
``eo_cal_write_if``, ``eo_ring_if`` and the ports of the scheduler and the
ring), so they apply unchanged to a new implementation behind those
interfaces. The proofs read these checkers with the
``SYNTHESIS`` macro undefined, so that their ``bind`` statements take
effect.

2 Cuts
======

The proofs and the units they contain are listed in the following table.

============== =============================== ===============================
Proof          Units                           Free inputs
============== =============================== ===============================
calendar       eo_frame_timer,                 Register side of the store
               eo_calendar_store               (row access, switchover
                                               operations, GRANT_LEAD, engine
                                               busy, frame load), spreader
                                               writes
switch         eo_frame_timer, eo_crossbar,    Deskewed cells, calendar rows,
               eo_tx_bank                      grant ring entries, grant
                                               fields, transmit enables
receive        eo_frame_timer, eo_rx_port      Receive beats of one port
engine         eo_schedule_engine,             Demand (held), shadow write
               eo_perm_fifo,                   ready, ABORT
               eo_slot_spreader
credit         eo_credit_scheduler             Enables, BE_RESET, GRANT_LEAD
                                               (held), CREDIT_INIT writes,
                                               headers, calendar rows,
                                               refunds
ring           eo_sched_ring                   Ring writes (presence, grants,
                                               selects), GRANT_LEAD, watched
                                               entry
============== =============================== ===============================

The engine proof writes every DEMAND entry in index order through the demand
window and then pulses START, so one run follows reset. Tasks small_over and
over_after repeat that sequence with a second demand once BUSY has fallen.
Tasks small_second, small_over_second and over_second apply no reset. They
start the unit in a
free state of which only the idle state of section 4 is assumed, and then
write the demand and pulse START in the same way. The credit
proof drives the frame timer, the calendar row of slot t in cycle 6 of slot
t - G - 3 and the ring read of entry t in cycle 2 of slot t + 4 itself.

The grant ring sits between the credit and switch proofs, and its property
is proved in three parts that meet at the ring ports. The credit ring task
shows that every ring write comes seven cycles after a calendar row, in
cycle 5, at the ring index of that row, and carries the grants that the
strobe sends six cycles later. The row of slot t comes in cycle 6 of slot
t - G - 3, as the calendar proof asserts, so entry t mod 64 is written in
cycle 5 of slot t - G - 2. The switch proof shows that the crossbar reads
entry t mod 64 only in cycle T + 34 of slot t, and the calendar proof shows
that its row arrives then. The ring proof takes both as assumptions and
shows that every read returns exactly the grants written for its own slot.

The receive bank is one receive port per fabric port with nothing shared, so
one port stands for all of them. The receive and switch proofs meet at the
cell interface in cycle T + 41, and the switch and calendar proofs meet at the
calendar row in cycle T + 34.

The ring proof watches one entry, chosen by a free value held for the whole
run. The proof holds for every entry because the choice is free.

Wide data is abstracted by watching one cell. A free input, output, slot and
data bit, held constant for the whole run, pick the cell, and the proof
checks the type, the 24-bit tag and that one bit of the chosen beat. A free
tag value is carried by no other cell, so a wrong copy of the watched cell is
found by its tag.

3 Assumptions
=============

The environment of every proof follows the rules below. Reset is asserted in
the first cycle of every run and never again.

Calendar:

* row accesses are held with stable fields until their acknowledge,
* row accesses, switchover operations and frame loads never overlap and are
  never in adjacent cycles, as on APB,
* GRANT_LEAD stays in the legal range, does not change in the cycle before a
  switchover operation, and does not change while a switch is armed or
  draining,
* the engine does not become busy while a switch is armed or draining,
* a frame load happens only while no switch is armed or draining,
* rows are below SLOTS.

Switch:

* cells arrive on every port at once in cycle T + 41 with their beats in the
  following cycles,
* calendar rows arrive in cycle T + 34 for the slot four behind the timer,
* grant fields arrive in cycle T(d) - 5.

Receive:

* every cell is BEATS valid beats in consecutive cycles, with a good header,
* request, credit and flag fields are zero,
* the port is always enabled and the frame counter is never loaded.

Engine:

* the demand is one of three kinds, named by task: free with every row and
  column sum at most C (small), free with at least one line above C (over),
  or one of six fixed matrices (table),
* the shadow accepts a write in every cycle of a slot except cycles 0 and 4,
  where it may refuse one,
* ABORT is free after START,
* in tasks small_over and over_after, the second demand is written once
  BUSY has fallen after the first START and is followed by a second START.
  It is free with a line above C. The first demand is one of three fixed
  two-port matrices in small_over (every line at C, two pairs at C, a sparse
  one) and the first table matrix with input 0 raised to 15 in over_after,
  and the first run is not aborted,
* in tasks small_second, small_over_second and over_second, the first cycle
  finds the unit in the idle state of section 4, and every other register,
  every RAM word and the slot phase of the shadow are free. The host may
  leave that first cycle without access. The demand is free, within C in
  small_second and with a line above C in small_over_second and
  over_second.

Credit:

* GRANT_LEAD is constant in 2 to 57,
* CREDIT_INIT values are at most 32,767,
* a CREDIT_INIT write pulse comes only when BE_ENABLE has been clear in that
  cycle and the two before and RING_EMPTY was set in the cycle before, one
  port at a time and never with a BE_RESET,
* BE_ENABLE is never set in the cycle of a CREDIT_INIT write pulse or in the
  two cycles after it, because APB accesses complete at least two cycles
  apart (section 9.4 of the specification),
* a receive port presents at most one header every two cycles, and RV and CV
  come only with a header,
* control rows reserve nothing,
* in task counts only, request counts, credit counts and CREDIT_INIT values
  are below 8.

Ring:

* a write comes only in cycle 5 of a slot p and goes to entry
  (p + G + 2) mod 64, with G from 2 to 57,
* G changes only while the watched entry holds no grant (the register block
  refuses GRANT_LEAD while any entry holds one),
* the crossbar reads entry (p - 4) mod 64 in cycle 2 of every slot p.

The header CRC check of the receive port (``header_good``) is replaced by an
oracle that is true on exactly the header beats of the line card. SAT solvers
cannot show in useful time that a free header meets its CRC, so the CRC itself
is left to the simulation tests.

4 Properties
============

The properties are listed in the following table.

========= ===================================================================
Proof     Assertions
========= ===================================================================
calendar  The crossbar row is presented in cycle T + 34 for the slot four
          behind the timer, and the scheduler row in cycle 6 of its slot for
          the slot GRANT_LEAD + 3 ahead. Control slots and slots without an
          active calendar reserve nothing. A row read twice without a swap
          in between is the same, and it equals the row that was loaded into
          the shadow before the swap. The scheduler row comes from the bank
          that will be active in its slot. The commit happens in cycle 0 of
          the slot whose scheduler position is (F + 1, 0), and only then.
          The swap happens in cycle 0 of timer slot (F + 1, 4), and only
          then. Row accesses, arm, disarm, COMMIT_VALID and SWITCH_FRAME are
          accepted or refused as in sections 6.3 and 10.3 of the specification,
          and SWITCH_MISSED follows.
switch    Each output sends beats only in the first BEATS cycles of a slot,
          exactly when it was enabled in the last cycle of the slot before,
          and zero otherwise. Every header carries its departure frame and
          slot, FS and CV. The cell of slot t on output o is the present TDM
          cell of the reserved input, or the present best-effort cell of the
          granted input, with its type, tag and data, in cycles T + 48 to
          T + 48 + BEATS - 1. Otherwise the output sends an idle cell. The
          watched cell is sent on no other output and in no other slot. The
          crossbar reads the grant ring in cycle T + 34 only, at entry t mod
          64.
receive   Beat 0 of every cell reaches the crossbar in cycle T + 41. The
          watched slot's cell is present exactly when the first copy of it
          came in SYNC, of a stored type and inside the receive window, and
          then with its type, tag and data. Its tag is presented in no other
          slot.
engine    Every permutation offered on the permutation interface has
          selects below PORTS that are distinct, and every pair (P[j], j)
          has D' above zero when it is offered. The weight is above zero and
          at most D' of every pair, and every reserved count is at most the
          weight and at most R' of its pair. D' and R' are kept by the
          checker from the written demand, stuffed by the north-west corner
          rule, minus every permutation taken. Fewer permutations than the
          bound of section 5 precede each one taken. The run stays within
          the cycle bound of section 5, never reports an internal error, and
          raises DONE or DEMAND_ERROR when BUSY falls. Every shadow write
          goes to a data row not yet written in the run. At DONE the weights
          add up to C, D' and R' are zero and every data row was written. A
          demand with a line above C offers no permutation, stops within the
          two passes over the demand and reports the first offending line,
          rows before columns. In every cycle after the one in which BUSY
          falls, and until the next START, the unit is idle (tasks
          small_second, small_over_second and over_second).
credit    A grant sent to input i for output j in slot t needs i and j free
          in row t (not a control slot, not reserved by the row, RX and TX
          active and BE_ENABLE set in the cycle the row is taken), and is
          sent 13 cycles after that row. No two inputs are granted one
          output in a slot. After CREDIT_INIT or BE_RESET sets pool j, and
          while no credit count or refund for j arrives, the grants to
          output j never exceed the value it was set to. CREDIT_POOL never
          exceeds CREDIT_INIT except within 16 cycles of a CREDIT_INIT
          write. The ring entry the crossbar reads for slot t holds exactly
          the grants sent for slot t. Every ring write comes seven cycles
          after a row, in cycle 5, at the ring index of that row, and every
          strobe sends exactly the grants of the last ring write, each with
          the input that the write selects (task ring, with only these two
          assertions of ``rtl/eo_ring_write_checker.sv``).
ring      A write with any grant never lands on an entry that holds an unread
          grant. The read of an entry returns exactly the grants last written
          to it since its previous read, and nothing when there were none,
          with ``read_hit`` set exactly when it returns a grant. Those grants
          were written for the slot of the read.
========= ===================================================================

The calendar proof also carries helper invariants over the bank RAMs, the
register access state and the swap flag of ``eo_calendar_store``, which tie
the reference images to the RAM contents so that k-induction closes. The
ring proof carries three such invariants. The watched entry holds a grant
only for a slot between the oldest slot not yet read and the newest slot
written, its occupancy bit and RAM word agree with the model, and the entry
on its way back from a read agrees with the model of that read.

The idle state of the schedule unit is the condition of
``a_idle_registers`` in ``rtl/eo_schedule_unit_checker.sv`` with BUSY low.
The check and search sequences of the engine are in their first state, and
no demand read, read data, stuffed pair, pair load or level row is in
flight. The permutation FIFO holds no entry, and the spreader holds no row
and sees none at the FIFO head. The engine tasks that start idle add three conditions of
their own harness. No acknowledge of the demand window is pending, and the
decomposition checker checks no run and saw BUSY low in the cycle before.
Every other register of the unit is cleared by START, written before the
run reads it or never read by the run, and is left free at the start of
those tasks.

``a_idle_registers`` is an immediate assertion under ``FORMAL`` and a
concurrent assertion otherwise, in the same checker. The wrapper assertion
``a_idle_again`` adds only the three harness conditions, which concern the
harness's own host and the registers of the decomposition checker, so it has
no concurrent form, and neither has the assumption of the idle state in the
first cycle, which is a harness constraint.

5 Engines and Depth
===================

The engines and depths are listed in the following table.

============== ================ ======= ========================================
Proof          Engine           Depth   Reason
============== ================ ======= ========================================
calendar       smtbmc yices     12      k-induction, unbounded
switch         smtbmc yices     24      k-induction, unbounded. The pipeline
                                        from the row take to the last beat is
                                        15 cycles
receive cells  abc bmc3         164     Bounded, a whole frame of watched
                                        slots, see below
receive        abc bmc3         76      Bounded, watched slots up to (0, 4)
payload
receive        abc bmc3         164     Bounded, a whole frame of watched
payload_frame                           slots, see below
engine table   abc bmc3         290     Whole first run after reset, see
                                        below
engine small   abc bmc3         252     Whole first run after reset at two
                                        ports, see below
engine over    abc bmc3         80      Whole demand error run
engine small   abc bmc3         131     A whole run at two ports from the
second                                  idle state, then idle again, see below
engine small   abc bmc3         165     A whole demand error run after a
over                                    whole run from three fixed demands
engine over    abc bmc3         160     A whole demand error run after a
after                                   fixed demand error run
engine small   abc bmc3         27      A whole demand error run at two ports
over_second                             from the idle state, then idle again
engine over    abc bmc3         75      A whole demand error run from the
second                                  idle state, then idle again
credit grants  abc bmc3         29      Bounded, see below
credit counts  abc bmc3         40      Bounded, see below
credit ring    smtbmc yices     16      k-induction, unbounded. The slot
                                        pipeline from the row to the strobe
                                        is 13 cycles
ring           smtbmc yices     3       k-induction, unbounded
============== ================ ======= ========================================

The engine proofs are bounded, but each covers one whole run. The checker
takes its bounds from the Schedule Engine Algorithm, sections 4.6 and 4.7.
The levels run from b = 0 to T, 2^T being the largest power of two at most
C. A level b ends with at most L(b) = min(C, H (2^b - 1)) left in every line,
H being the largest k (N + 1 - k). Only the sum over the levels is bounded,
at C / 2^T plus the sum of L(b) / 2^b for b from 1 to T, rounded down, and
no property bounds a single level. A run makes at most N + N^2 (T + 1) + T
searches of at most 1 + N (L + 1) + L + N cycles each, L = ceil(log2(N) / 2)
being the latency of the compare tree. The cycle bound B adds 3 cycles for
every permutation, N + 1 for every level start, 2 N^2 + 8 for the check and
stuffing passes and 8 for every shadow row, which may wait up to seven cycles
for its bank. B counts every cycle from START while BUSY is high. B1, the
same bound with every row written in one cycle, is used for the depths below.
The bounds are given in the following table.

=========== ===== ====== ===== ===== ============= ========== ==========
Size        N     C      H     T     Permutations  B1         B
=========== ===== ====== ===== ===== ============= ========== ==========
Production  32    1,008  272   9     592           1,691,254  1,698,310
Proof       4     14     6     3     10            1,098      1,196
Two ports   2     14     2     3     6             228        326
=========== ===== ====== ===== ===== ============= ========== ==========

In the proofs the bank refuses a write only in cycles 0 and 4 of a slot, so
a row waits at most one cycle. The results of section 6 were first obtained
with the checker holding B1 over the cycles without a waiting write, so a
run ends at most B1 + C cycles after START. The demand takes 2 N^2 cycles
to write, so at two ports a depth of 2 N^2 + B1 + C + 2 = 252 holds the
whole run and the cycle in which its end is reported. At four ports that
depth would be 1,146, which bmc3 does not reach, so the table task asserts
that every table run ends within 250 cycles of START. This is inside B1, and
a depth of 290 then holds the whole run. The demand error task asserts that
the engine stops within the two passes over the demand (40 cycles).

The checker now holds B over every cycle of the run, which the B1 result
implies, and every engine task was run again with it at the same depths.

Tasks small_over and over_after start a second run as soon as BUSY has
fallen after the first, and write the second demand in the same 2 N^2
cycles. The first run takes a fixed demand without ABORT, so the second run
starts from the state that a completed run leaves, and the second demand,
the shadow timing and ABORT are free. The two-port task asserts that every
run ends within 120 cycles of START (``RUN_LIMIT``), as the table task does
with 250, and a demand error run stops within 2 N^2 + 8 cycles, so a depth of
165 holds a demand error run after a first run of up to 120 cycles. At four
ports each demand error run takes at most 2 N^2 + 1 + 40 = 73 cycles from
its first write, and a depth of 160 holds both runs with the cycles between
them. A copy of each task with an assertion that no second START happens
failed (section 6), so the second run is reached.

Two whole runs with both demands free were not decided. bmc3 slowed sharply
from step 50 at two ports and from step 90 at four ports, and with a fixed
first demand and a free second demand within C it stopped at step 168 of 266
after 44 minutes. Tasks small_second, small_over_second and over_second
therefore prove the later runs by induction over runs. Each starts without
reset from the idle state of section 4, with every other register, every RAM
word and the slot phase of the shadow free. It proves the properties of this
section over one whole run and asserts that the unit is idle in every cycle
after the one in which BUSY falls. It also asserts that the unit is still
idle after a first cycle without host access, so the idle state lasts
through any wait between runs. Reset leaves the unit idle, so the first run
starts idle, and the proof shows that each run ends idle, which is where the
next one starts. At two ports every demand is within C or has a line
above C, so small_second and small_over_second together prove every run
after reset, in any sequence of the two kinds. At four ports every run after
reset is proved for a sequence of free demand error runs. ABORT is free in
every run. small_second asserts that every run ends within 120 cycles of
START, and the other two that a run stops within the two passes over the
demand, so depths of 131 (2 N^2 + 120 + 3) and 27 (2 N^2 + 16 + 3) at two
ports and 75 (2 N^2 + 40 + 3) at four ports hold the writes, the run and the
first idle cycle after it. A copy of each task with an assertion that no run
ends with DONE or DEMAND_ERROR failed (section 6), so the end of a run is
reached. The earlier task small_after, a free second run within C after a
fixed first run, is covered by small_second and was removed.

The induction holds for a host that writes every DEMAND entry before each
START, in index order, as the harness does. A run that keeps entries of the
previous demand is not covered. The table demands are proved for the first
run after reset only, because two table runs need a depth of about 580,
which bmc3 does not reach at four ports, and a table run from the idle state
was not tried.

Free demand values at four ports were not decided with the earlier engine
design. With every line sum at most C, bmc3 and smtbmc (yices, bitwuzla, boolector) stopped between steps 58
and 89 for more than ten minutes, which is where the first permutation
meets the checker's D'. Even without the properties that compare values,
bmc3 stopped at step 107. The four-port task therefore takes the demand from
six fixed matrices (the four random proof-size matrices of the engine
testbench, the zero demand, and one input reserving a whole output beside a
sparse demand), with free shadow timing and ABORT, and the two-port task
keeps the demand free. The checker keeps only properties that hold for any
choice of weights (a weight at most D' of every pair, not equal to the least
D'), so a new decomposition changes B and the step costs, not the checker.

The credit grants and counts tasks take the first row in cycle 7 and see
its grants 13 cycles later, in cycle 20. The counts task, with request
counts, credit counts and CREDIT_INIT below 8, runs to a depth of 40, which
holds five rows and the grants of three slots (cycles 20, 28 and 36). With
full 16-bit counts bmc3 slows sharply from step 19, where the first grants
are decided, so the grants task stops at a depth of 29. That holds three rows and the grants of
two slots (cycles 20 and 28), and it reaches every assertion but the ring
entry. The full-count proof to depth 40 is undecided (section 6), so the
third grant slot is proved with narrow counts only. The crossbar reads a
ring entry G + 7 slots after its row, at least 72 cycles, so the ring-entry
assertion of the grant checker is reached by neither task. That property is
proved instead by the credit ring task, the switch proof and the ring proof
together (section 2).

The credit ring task keeps only the assertions of the ring write checker,
and removes the grant checker's assertions with ``chformal``. Every register
that they depend on is refilled by the slot pipeline within 13 cycles, so
k-induction closes without helper invariants. The ring proof needs the
invariants of section 4, because an entry waits up to 63 slots for its read.

The receive proofs are bounded, and their reference model follows the first
time the timer passes the watched slot. The watched slot starts in step
8 P + 1, reset being step 0 and P the position counted from (0, 0), and
beat b of its cell reaches the crossbar 41 + b cycles later. At depth 164
the last beat of slot (0, 15) is checked in step 163, so the watched slot is
any slot from (65535, 11) to (0, 15), a whole frame after reset. At depth 76
it ranges up to (0, 4).

Depth 164 covers every reachable case, for three reasons.

* Only the distance between the timer and the watched slot matters. The
  port and the reference compute every position modulo 2^20 over the frame
  and slot numbers, which form one binary counter at 16 slots a frame, and
  the watched position is free. The frame counter is never loaded, so no
  frame number is special.
* The state that reaches slot w is at most 24 cycles older than slot w. Its
  deskew entry (w mod 4) holds the tag of slot w - 4 until the tag check of
  that slot in cycle T + 8, T being the start of slot w, which is the first
  header check inside the window of w. A cell of slot w + 4 is stored no
  earlier than cycle T + 40. So every cell that can reach the entry, its
  tag or its RAM words while w is watched arrives from cycle T - 24 on,
  where the window of w - 4 opens, and the tags and RAM words of the other
  entries never reach the cell of w. The same holds for the cell of every
  other slot, which is what the assertion on the watched tag depends on.
* The only older state is delineation. With good headers in whole cells it
  is set by the number of cells received up to six and by the beat within
  the current cell, and any of these states is reached with at most six
  cells, 12 cycles after reset.

From slot (0, 5) on, the window of w - 4 opens at least 16 cycles after
reset, so a run from reset meets slot w with every delineation state and
every history of the 24 cycles before it. Slots (0, 5) to (0, 15) use each
deskew entry at least twice. The watched slot of a later frame, or of a
later pass of the frame counter, meets the same states, and the property of
such a slot is the property of a slot from (0, 5) to (0, 15) shifted in
position. That argument is not checked by a tool. Depth 76 reaches slots
(0, 0) to (0, 4) only, in which the window of w - 4 opens before six cells
can have arrived. The cells task therefore runs to depth 164 in ``make
formal``. The payload task runs to depth 76 there, because at depth 164 it
took about eight times as long as the cells task, and to depth 164 as
payload_frame in ``make formal-long``.

6 Results
=========

``make formal`` runs the proofs of ``FORMAL_PROOFS`` in ``dv/formal/formal.mk``
in ``build/formal``, at most ``FORMAL_JOBS`` (2) at once and the longest
first, and fails if any proof fails, errors or ends undecided. ``make
formal-long`` runs the proofs of ``FORMAL_LONG_PROOFS`` in the same way. It
is not part of ``make ci``, because its proofs take from several minutes to
over an hour each. Both must be run from the repository root, and both print
the run time of every proof.

The results below were measured on 8 cores shared with layouts, simulation
and other proof jobs, on the RTL with the engine's registered busy flag.
``make formal`` ran inside a ``make ci`` with three jobs. The proofs of
``make formal-long`` ran two at a time. The idle-start tasks ran after the
schedule unit checker's idle state took in the engine's sequencer state, and
the other long tasks ran on the same RTL before that change, which none of
them reads.

========================= ====== ========= ========= =====================================
Proof                     Target Result    Run time  Note
========================= ====== ========= ========= =====================================
calendar                  formal PASS      10 s      Unbounded, k-induction
switch                    formal PASS      78 s      Unbounded, k-induction at depth 24
ring                      formal PASS      4 s       Unbounded, k-induction at depth 3
credit ring               formal PASS      211 s     Unbounded, k-induction at depth 16
credit counts             formal PASS      1,087 s   Bounded at depth 40, counts below 8
receive cells             formal PASS      1,068 s   Bounded at depth 164
receive payload           formal PASS      639 s     Bounded at depth 76
receive                   long   PASS      1,351 s   Bounded at depth 164
payload_frame
engine over               formal PASS      94 s      Whole demand error run
engine table              long   PASS      938 s     Whole first run, six fixed demands
engine small              long   PASS      309 s     Whole first run, free demand, two
                                                     ports
engine small_over         formal PASS      343 s     Whole run from a fixed demand,
                                                     then a whole free demand error run
engine over_after         formal PASS      103 s     Fixed demand error run, then a
                                                     whole free demand error run
engine small_second       long   PASS      6,153 s   Whole run from the idle state,
                                                     free demand within C, two ports
engine small_over_second  formal PASS      13 s      Whole demand error run from the
                                                     idle state, two ports
engine over_second        long   PASS      1,712 s   Whole demand error run from the
                                                     idle state, four ports
credit grants             long   PASS      1,329 s   Bounded at depth 29, 16-bit counts,
                                                     timeout 3,600 s
========================= ====== ========= ========= =====================================

With busy a flop of its own, the three idle-start tasks first failed at
step 2 on ``a_idle_again``. Their free first state had busy low and the
sequencer in a running state, which no run after reset can reach. The idle
state of the schedule unit checker (``registers_idle``) now includes the
sequencer's idle state, so the tasks assume and assert it, and
``a_idle_registers`` checks in simulation that a low busy means an idle
sequencer.

A first version of the ring proof, which kept the checker's model of all 64
entries and tied every entry to the RAM, did not finish a single induction
step in five minutes, so the proof watches one entry. A variant of the
two-port second-run task with the first demand repeated reached step 54 of
266 in 12 minutes and was stopped.

Each proof was also run once against a copy of the RTL or of the checker
with a one-line fault, and none of them passed, as listed in the following
table. The engine fault in the RTL was run against the earlier engine
design. The calendar fault needs two switchovers before it shows,
so its counterexample was found by a separate bounded run.

================= ============================================ ====================
Proof             Fault                                        Result
================= ============================================ ====================
calendar          Crossbar bank taken from DRAINING instead    Undecided, fails at
                  of the swap flag                             step 180 in a
                                                               240-step BMC
switch            Crossbar forward decision reads the next     Fails at step 18
                  input
switch            Transmit port sends one beat too many        Fails at step 12
receive cells     Receive window one cycle short               Fails at step 27
receive payload   Beat 1 written over beat 0                   Fails at step 27
engine small      Support bit taken from R instead of D        Fails at step 27
                                                               (internal error,
                                                               run not reported)
engine small      Permutation bound of the checker lowered to  Fails at step 75
                  2                                            (``a_perm_bound``)
mutant M08        Condition of R relaxed to always             Fails in state 1
ring              RAM written one entry past the write index   Fails at step 7
                                                               (``i_ring_entry``),
                                                               without the
                                                               invariants at step
                                                               68 (``a_ring_read``)
ring              Occupancy bit not cleared by the read        Induction fails
                                                               (``i_ring_entry``)
ring              GRANT_LEAD allowed up to 60                  Induction fails
                                                               (``a_ring_slot``)
credit ring       Ring written one stage late                  Fails at step 15
                                                               (``a_write_timed``)
credit ring       Ring written with the per-input grants       Fails at step 20
                                                               (``a_write_sent``)
engine small      No second START allowed (reachability)       Fails at step 88
over
engine over       No second START allowed (reachability)       Fails at step 73
after
engine small      Permutation FIFO not emptied by a flush      Fails at step 55
second                                                         (``a_write_data_row``)
engine small      No run ends with DONE (reachability)         Fails at step 80
second
engine over       Demand read not stopped by ABORT             Fails at step 37
second                                                         (``a_idle_registers``,
                                                               ``a_idle_again``)
engine over       No run ends with DONE or DEMAND_ERROR        Fails at step 41
second            (reachability)
engine small      Demand read not stopped by ABORT             Fails at step 13
over_second                                                    (``a_idle_registers``,
                                                               ``a_idle_again``)
engine small      No run ends with DONE or DEMAND_ERROR        Fails at step 15
over_second       (reachability)
================= ============================================ ====================

With the looser register timing of section 7 the credit proof failed on its
pool assertion, which shows that the assertion can fire.

The concurrent assertions of ``rtl/eo_top_checker.sv`` held in every top-level
case, the 36 at full size and the six with a proof-size build. With the
transmit beat fault of the table above, the proof-size basic case stops on
the checker's beat-cycle assertion.

The concurrent assertions of ``rtl/eo_sched_ring_checker.sv`` and
``rtl/eo_ring_write_checker.sv`` are compiled into every build of the credit
scheduler testbench and, through ``rtl/eo_top.f``, into every top-level case.
They held in all 28 runs of ``make sched-test`` (Datapath Test Plan, section
11.6) and in every top-level case at both sizes, the best-effort cases of
section 10 of that plan included.

The concurrent assertion ``a_idle_registers`` of
``rtl/eo_schedule_unit_checker.sv`` held in all 26 runs of ``make
engine-test``, whose proof-size runs abort two runs each and then run again.
With the ABORT fault of the check read from the table above, built into the
proof-size engine testbench, it stopped the runs of proof_seed1 and
proof_seed3, whose first abort falls in the check passes, and the other two
runs passed. The top-level cases were not run again with it.

The concurrent assertions of ``rtl/eo_decomposition_checker.sv``, with the
bounds of section 5, held in all 28 runs of ``make engine-test`` (eight at
proof size, 20 at full size, all passed). The assertions of the schedule unit
checker held in the proof-size basic case of the top-level testbench and in
the full-size case engine_full_port, which ran with the decomposition
checker holding B1 over the cycles without a waiting write.

The assertions of ``rtl/eo_credit_grant_checker.sv`` are compiled into every
top-level case through ``rtl/eo_top.f``. They held in every top-level case at
both sizes, so the grants of every best-effort case were checked.

7 Faults Found and Limits
=========================

The calendar proof found that an arm whose boundary (F, SLOTS - 1) lay
exactly 2^15 x SLOTS - 1 positions ahead of the scheduler was refused,
although section 4.1 of the specification counts that difference as ahead.
The arm window is now a distance of 1 to half the position range to
(F + 1, 0).

Building the receive proof showed that a deskew tag was never invalidated by
age. A port that stored a cell and then nothing more in that entry presented
the same cell again 2^16 frames later, when the frame counter came back to
its stamp. The tag check in cycle T + 40 now consumes the tag, and the bound
checker of the receive port asserts it in every simulation. No bounded proof
reaches 2^16 frames, so the receive proofs remain bounded, and section 5
gives the argument that the depth of 164 covers the later frames.

The first credit proof let a CREDIT_INIT write come one or two cycles before
BE_ENABLE was set, or in the cycle after it was cleared. A grant decided on
the old pool was then subtracted from the new one, and the pool read 65,535
with CREDIT_INIT at 0. The register block cannot produce that spacing, since
APB accesses complete at least two cycles apart and a CREDIT_INIT write is
decided one cycle after the clear of BE_ENABLE takes effect. The spacing is
now written into section 9.4 of the specification, and the proof assumes it.

The proofs do not cover a reset during traffic, port reset and port disable,
CRC errors, gaps inside a cell, the grant fields in transmit headers, the
credit count, or the header CRC on transmit. These are covered by the
simulation tests only. The credit proof does not check the request and grant
counters, the grant-count refresh, RING_EMPTY, the grants in flight kept for
BE_RESET, or the alarms. Its grant and pool assertions reach three rows from
reset with 16-bit counts and five with narrow counts, and only the ring
write contract is unbounded. The bound on the grants in flight and the pool
bound after a BE_RESET are asserted in ``rtl/eo_credit_scheduler_checker.sv``
in simulation only. The ring proofs hold GRANT_LEAD constant in the credit
part. The engine proofs cover every run after reset at two ports, with free
demands of both kinds (small_second and small_over_second), and every run
of a sequence of free demand error runs at four ports (over_second), by the
induction over runs of section 5, for a host that writes the whole demand
before each START. A demand within C at four ports is proved only for the
six table matrices and only in the first run after reset. At four ports a
demand error run that follows a completed run is proved only after the
fixed first demand of over_after, and a run after a table run is not
proved.

8 Mutant Equivalence
====================

Seven mutants of ``dv/mutants/mutants.tsv`` change a value that is
overwritten before it reaches a pin, and no test kills them. Six change the
reset value of a register, and M33 the residual that a DEMAND write puts into
the pair RAM. eqy cannot prove such a mutant. It matches the registers of the
two designs by name and proves each partition from free register values, and
a reset-value change is a difference of the register's own next-state
function, which holds only in the cycle after reset. Whether it is seen then
depends on other registers, which eqy treats as free. A first eqy run on the
whole element at proof size also spent more than 15 minutes in partitioning
without a verdict.

``dv/formal/eo_mutant_equiv.py`` therefore builds a miter of two copies of
``eo_top`` at proof size, the original and a copy under ``build/equiv`` with
the mutant applied and every module renamed, with shared inputs. The state of
both copies is given to smtbmc as a constraint file over every register and
RAM word, with the RAMs mapped to registers. Both copies take the header CRC
verdict of each receive port from one shared free input instead of the CRC
tree, which covers every verdict sequence, the real one included.

Every proof is by induction over a relation R. R lets each listed register,
or a field of it, differ between the copies only while a stated condition
on the original copy holds, and requires every other register and RAM word
to be equal. The step run assumes R in state 0 with free inputs, reset
included, and checks equal pins in state 0 and R in state 1. Registers whose
next value does not depend on a listed register within one cycle have the
same logic and equal inputs in both copies, so only the others are checked
in state 1. This holds because each mutated line drives listed registers
only. Every pin is a register output. Copies that start from the same state
satisfy R, so for a relation without invariants the pins agree in every
cycle after power-up. Where a condition needs a fact that holds only in
states reached from reset, R also carries invariants of the original copy,
and a second run checks that R and the invariants hold one cycle after a
reset from any state the copies share. The pins then agree in every cycle
after the first reset. Each proof is unbounded.

A proof that passes only because its conditions are never needed would show
nothing, so each was also run with its conditions replaced by true
(``--loosen``), and every such run fails in the induction step.

The results are listed in the following table. ``make mutant-equiv`` reruns
every proof of ``EQUIV_MUTANTS`` in ``dv/formal/formal.mk`` and fails unless
all of them pass. The seven proofs took 6 min 14 s with two jobs. yices did
not decide M03 and M04 in ten minutes, so bitwuzla is used for those two and
boolector for the others.

===== ================================ ======================================= =========
ID    State allowed to differ          Condition                               Result
===== ================================ ======================================= =========
M03   rx port ``tag_position_q``       Entry whose ``tag_valid_q`` bit is      PASS
                                       clear
M04   rx port ``cell_present``         Port timer copy in cycle 0 and          PASS
                                       ``cell_first`` clear, so the tag check
                                       overwrites it unread
M08   calendar ``host_passed_q``       Register access state idle              PASS
M11   crossbar ``first_select_q``      No forward and no decide strobe, the    PASS
                                       crossbar's timer copy equal to the
                                       timer, and either timer cycle 0 with
                                       no arrive strobe or cycle 1 with one
M11   crossbar ``level1_q``            No forward strobe                       PASS
M17   counters ``sum_q``               Register block not waiting for a        PASS
                                       counter read
M30   credit ``field_port_q``          No grant strobe                         PASS
M33   engine pair RAM residual field   Engine idle or stopped, or checking     PASS
                                       before the stuffing pass rewrote that
                                       word (with invariants of the engine,
                                       so from the first reset)
M33   pair bank ``read_data``          No level loaded and no load of that     PASS
      residual field                   column
===== ================================ ======================================= =========

M11 was first checked only from one reset to a depth of 12 cycles, which did
not cover resets closer together. It is now proved by the relation above.
After a reset the timer restarts at cycle 0, so the arrive strobe, which
reloads ``first_select_q``, always comes before the first decide strobe,
which loads ``forward_q``. M30 and M33 were waived with these arguments and
are now proved.
