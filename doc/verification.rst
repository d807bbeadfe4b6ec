==================================
Euphonia-OTN Datapath Test Plan
==================================

1 Design
========

The datapath is verified at the top level against a transaction-level
reference model written in Python with NumPy. The model and the cases are
written from the interface specification alone. For every case a generator
writes a stimulus file, which the SystemVerilog testbench plays into
``eo_top``, and an expectation file, which lists what every transmit port must
send in every checked slot. Expected values come only from the model. Where
the model and the RTL disagree, the specification decides which one is fixed.

The model works on cells and register accesses, not on signals. It computes
the frame timer, the receive side of every port, the deskew tag of every
slot, the calendar bank roles and the switchover, the crossbar modes and the
rebuilt transmit header. It also gives the response and read data of every
APB access in the stimulus.

2 Reference Model
=================

2.1 Scope
---------

The model (``dv/model/eo_ref_model.py``) covers the units listed in the
following table.

=================== ===========================================================
Unit                Behaviour modelled
=================== ===========================================================
Frame timer         T(f, t) per epoch, frame numbers with FRAME_LOAD, position
                    compare in half range
Receive port        Delineation over valid beats (HUNT, PRESYNC, SYNC),
                    header CRC, type, window, duplicate and gap drops, alarms,
                    port reset and enables
Deskew buffer       Tag of every entry, present or absent at T + 40
Calendar            Both banks, shadow writes and reads through CAL_DATA and
                    CAL_ACCESS, SHADOW_VALID, arm, commit, drain and swap
Crossbar            Reserved and idle modes, forwarding of present TDM cells
Transmit port       tx_valid per departure slot, rebuilt header fields
Registers           Every address of the register map, refusals, W1C status,
                    the irq level for ``irqwait``
=================== ===========================================================

Rows that were never written are unknown, because RAM contents are not reset.
A reserved entry that reads an unknown row is marked ``any``. Every case
therefore writes every data row before its first switch.

2.2 Build switches
------------------

Each unit that was added late is a switch at the top of the model, so the
expectations change in one place when the unit is added. The switches are
listed in the following table.

=================== ======= ===================================================
Switch              Value   Effect while clear
=================== ======= ===================================================
scheduler_built     True    No grant exists. Every free output sends idle, RV
                            and GR are clear, and port, count, credit and lead
                            of every transmit header are zero
engine_built        True    ENGINE_STATUS, ENGINE_CYCLES and PERM_COUNT read
                            zero, ENGINE_CTRL.START and every DEMAND access
                            are refused
counters_built      True    Every COUNTER access is refused. While set, a
                            counter access completes and its value is not
                            checked
=================== ======= ===================================================

With a switch set, the model refuses to write a case that needs the missing
behaviour (best effort, an engine run, a counter value) rather than guess it.

With the scheduler built, the model keeps the request baseline of every pair
from the receive headers with RV set, and applies the best-effort resets
from the register writes. A header update counts for departure slot d when
its beat 0 reaches the pins by cycle T(d - 2), and a best-effort reset when
it takes effect by cycle T(d - 2) + 4, which is the update timing of the
state used for slot d + G + 1. The refresh of input i names the pair of its
refresh pointer, which advances in every slot processed without a grant to
input i. Without grants it has advanced once in every timer slot since
``rst_n``, and the first slot processed (G + 3, whose row is taken in timer
slot 0) departs in slot 3, so departure slot d names output (d - 3) mod
PORTS, counted in slots of the epoch. A pair that has a baseline is
refreshed with GR and the count of that baseline, because no grant exists
outside a best-effort epoch, and a pair that waits sends neither GR nor a
port or count. A slot whose baseline depends on where a reset falls inside
its effect interval is marked ``any``. A header with a nonzero credit count
stops the generator outside a best-effort epoch, because every credit would
exceed the pool and raise the credit alarm. CTRL with ENABLE and BE_ENABLE
both set also stops it outside a best-effort epoch, and either bit alone
cannot lead to a grant.

2.3 Undecided cycles
--------------------

The specification bounds an APB access to 16 cycles of its access phase but
does not fix the cycle in which it completes. The model therefore carries an
interval for the start, decision, sample and effect cycle of every access.
Accesses follow one another in file order, so each one takes effect before
the next one is decided. An exact access starts in its own cycle, which also
bounds the accesses before it.

The intervals are used as follows:

* A transmit slot whose enable cycle T(d) - 1 falls inside the effect interval
  of a CTRL or PORT_CTRL write is marked ``any``.
* A receive port whose mode changes while beats arrive is run once for every
  cycle of the interval, and a slot whose presence differs between the runs
  makes every output that selects it ``any``. Port reset is always run this
  way because the tag read of every slot depends on it.
* An access whose response or masked read data could differ inside its
  interval is an error of the case, and the generator stops.

The arm is decided in the first cycle of its access phase, as the
specification states. Other accesses are taken as decided anywhere between
that cycle and their latest completion.

2.4 Access allowance
--------------------

A calendar load is about 1,008 CAL_ACCESS writes plus the CAL_DATA writes
that change. At the longest legal access the load alone would take 6 to 20
frames, so the arm that follows it is placed with the allowance in the
following table. A slower slave makes the exact arm fail to start in its cycle, and the
testbench reports that, not a wrong expectation.

=================== ========= =================================================
Access              Allowance Use
=================== ========= =================================================
Register access     4 cycles  Setup to completion, for placing exact accesses
CAL_ACCESS          6 cycles  Includes the wait for the bank
Arm margin          256 + 1/8 Cycles plus an eighth of the estimated load
=================== ========= =================================================

The stimulus marks every exact access that relies on the allowance with a
comment.

2.5 Engine runs
---------------

At an accepted START the model runs the schedule engine reference model
(``dv/model/eo_schedule_model.py``) on the demand entries written so far, and
every entry must have been written. The run then ends in a cycle that the
specification does not fix, so the model carries an interval for the end. An
access decided inside that interval must give the same response and leave the
same state whichever side of the end it falls on, and the generator stops
otherwise. An ``irqwait`` for ENGINE_DONE or DEMAND_ERROR applies the end at
once, because the driver continues only after the interrupt. The bounds of
the interval are given in the following table.

==================== ============== ==============================================
End                  Bound          Reason
==================== ============== ==============================================
Earliest completion  1,336 cycles   1,008 shadow writes at six per slot, less one
                                    slot for a start in mid-slot
Latest completion    300,000        Test limit, far below the 4,000,000 of the
                                    target, so the cases stay short. A longer
                                    run fails the case
Demand error         irqwait limit  Not specified, so the case sets it (8,192
                                    cycles in ``engine_demand_error``)
Abort                100,000        Settle limit of the engine testbench
==================== ============== ==============================================

While the engine is busy, ENGINE_STATUS reads BUSY and the bits of the last
run are known only where they were clear, because the specification does not
say whether START clears them. Every shadow row that the run changes is
unknown from START to completion, and it stays unknown after an abort.
ENGINE_CYCLES is checked only to lie below 2^19, which holds for any run
within the limit.

START is written in an exact cycle after the slowest legal completion of the
1,024 DEMAND writes before it, not with the allowance of section 2.4, because
the refusals and the abort of a case are placed from its cycle.

An arm after an engine run cannot be exact. SWITCH_FRAME is set to the frame
after the one that holds the scheduler position of the latest possible arm
decision, so the arm is accepted for any completion cycle and leaves at least
one frame before the cut-off. The stimulus gives the latest decision, the
cut-off and the margin in a comment. A case that switches to an engine
calendar therefore runs for more than 300,000 cycles.

The audit of section 6 rebuilds the calendar of an accepted START from the
accepted DEMAND writes with the schedule engine reference model, and an
accepted ABORT leaves that shadow unknown.

3 Test Files
============

3.1 Cycles and epochs
---------------------

Each case NAME is a pair of text files, NAME.stim and NAME.exp. A file holds
one record per line with tokens separated by single spaces. A ``#`` starts a
comment. Numbers are decimal unless written with a leading ``0x``.

A run consists of epochs. Cycle 0 of an epoch is the first cycle after the
last rising edge at which ``rst_n`` is sampled low, so a slot index n starts in
cycle 8n and T(f, t) = (f x SLOTS + t) x 8 with f counted from 0 in the epoch.
FRAME_LOAD changes only the frame number carried in headers, never the cycle
count.

3.2 Stimulus file
-----------------

The records of NAME.stim have the following fields.

.. code-block:: text

   config PORTS BEATS SLOTS CONTROL
   epoch RESET_CYCLES END_CYCLE
   link PORT DELAY
   cell PORT CYCLE TYPE FLAGS TAG FRAME SLOT RPORT COUNT CREDIT ERR
   junk PORT CYCLE COUNT SEED
   apb CYCLE W ADDR DATA MASK RESP [exact]
   apb CYCLE R ADDR DATA MASK RESP [exact]
   irqwait CYCLE_LIMIT

Their meaning is given in the following table.

=========== ===================================================================
Record      Meaning
=========== ===================================================================
config      First line. The testbench fails if its build differs
epoch       Holds ``rst_n`` low for RESET_CYCLES (at least 1) and releases it.
            The epoch runs to cycle END_CYCLE, and the next epoch asserts
            ``rst_n`` in the following cycle. Activity scheduled at or after
            END_CYCLE is dropped
link        The PCS model delays every beat of PORT by DELAY cycles (0 if
            absent)
cell        Line card PORT sends beat 0 in CYCLE and the other beats in the
            cycles after, each reaching the pins DELAY cycles later. The header
            carries the given fields, lead 0 and a correct CRC
junk        COUNT consecutive valid beats of random data from SEED, every one
            with a wrong CRC
apb         One access. The driver starts its setup phase in the first idle
            cycle at or after CYCLE, or exactly in CYCLE with ``exact``
irqwait     The driver waits for ``irq`` and starts the next access in the
            cycle after it rises, failing if ``irq`` stays low past
            CYCLE_LIMIT
=========== ===================================================================

The ERR field of a cell is ``none``, ``crc`` (both CRC bytes inverted) or
``gapK`` with K from 1 to BEATS - 1 (``rx_valid`` low for one cycle before beat
K). Payload bytes come from the payload function of (PORT, FRAME, SLOT, TAG).

An APB record is issued in file order by one driver with PSTRB 0xF and PPROT
0. RESP is ``ok`` or ``err``, the expected PSLVERR. A read passes when
(PRDATA & MASK) equals DATA, and a write ignores MASK. A refused read expects
zero.

3.3 Expectation file
--------------------

The records of NAME.exp have the following fields.

.. code-block:: text

   config PORTS BEATS SLOTS CONTROL
   epoch
   window FIRST LAST
   tx PORT CYCLE KIND TYPE FLAGS TAG FRAME SLOT RPORT COUNT CREDIT LEAD SRC_PORT SRC_FRAME SRC_SLOT SRC_TAG
   off PORT CYCLE
   any PORT CYCLE

Their meaning is given in the following table.

=========== ===================================================================
Record      Meaning
=========== ===================================================================
config      First line
epoch       Starts the records of the next epoch
window      Every departure slot of every port whose first cycle lies in FIRST
            to LAST has exactly one tx, off or any record. Any ``tx_valid``
            activity not explained by a record fails. Nothing outside a window
            is checked
tx          Beat 0 at the pins of PORT in CYCLE, the first cycle of a slot.
            ``tx_valid`` is high for BEATS cycles and low for the rest of the
            slot. The header fields match, FLAGS as a 4-bit value, and the
            header CRC is correct
off         ``tx_valid`` low and ``tx_data`` zero for the whole slot
any         The slot is not checked
=========== ===================================================================

KIND is ``data`` or ``idle``. For ``data`` the payload bytes of beat 0 and
every later beat equal the payload function of (SRC_PORT, SRC_FRAME,
SRC_SLOT, SRC_TAG). For ``idle`` the payload is zero and the four SRC fields
are ``-``.

3.4 Payload function
--------------------

Payload bytes 16 to 255 hold 60 big-endian 32-bit words w[0] to w[59], word k
in bytes 16 + 4k to 19 + 4k. With a seed s = (TAG x 2654435761 + PORT x 40503
+ FRAME x 65599 + SLOT x 131) mod 2^32, word k is mix((s + k) mod 2^32). The
function mix(x) applies, in order, x ^= x >> 16, x = x x 0x7feb352d mod 2^32,
x ^= x >> 15, x = x x 0x846ca68b mod 2^32 and x ^= x >> 16. At the proof size a
cell has two beats, so only words 0 to 11 are sent.

The model uses the same function to decide which payload beats pass as a
header when a port is in HUNT.

4 Test Cases
============

Every case enables the element and every port, starts line-card traffic
until every link is in SYNC, loads a shadow calendar through CAL_DATA and
CAL_ACCESS over every data row, marks it valid, writes SWITCH_FRAME and arms
in an exact cycle. TDM traffic then runs on every port in every data slot.
Line cards send nothing in control slots. The cases whose names start with
``engine_`` write all 1,024 DEMAND entries instead, start the engine and
switch to the calendar it writes, as described in section 2.5. The case
definitions are in ``dv/tests/cases`` and each carries its own fixed seed.

The cases are listed in the following table.

======================== ========== ==================================================== ==============
Case                     Sizes      Checks                                               Review item
======================== ========== ==================================================== ==============
``basic``                full,      Random calendar with about 60 % reserved, random     DR-8 (proof)
                         proof      link offsets 0 to 24, two frames after the switch,
                                    RV counts in every TDM cell after the switch and
                                    the GR refresh of every pair
``full_port``            full       Output 0 from one input in all 1,008 data slots
                                    beside sparse outputs
``skew_limit``           full       Links at offsets 0 and 24 in one run, a link at      DR-1
                                    offset 32 with every cell dropped and SKEW_LATE
                                    read, a link at -8 with SKEW_EARLY read, other
                                    ports unaffected
``switch_last_slot``     full       Arm in the last slot of frame F - 1 switches at the  DR-2
                                    end of F with every cell on both sides checked. Arm
                                    in the last slot of the next frame is refused,
                                    sets SWITCH_MISSED and no switch follows
``switch_wrap``          full       FRAME_LOAD below 2^16, arm in the last cycle before  DR-2
                                    the cut-off of frame 65535 (commit in the next
                                    cycle) and a switch across the wrap. Arm for the
                                    current frame plus 40,000 refused as passed
``drain``                full       Row write, second arm and SWITCH_FRAME refused       DR-3, SR-4,
                                    while draining, GRANT_LEAD refused while armed,      SR-6
                                    row write in the first cycle after SWITCH_DONE
                                    raises ``irq`` accepted and read back, every
                                    reserved cell of the last old frame checked
``crc_delineation``      full       Isolated CRC errors, six bad headers that keep
                                    SYNC, seven bad headers with a junk burst and
                                    recovery after six good ones, an idle cell with a
                                    bad CRC as the seventh bad header,
                                    DELINEATION_LOSS read and cleared
``gap``                  full       Gaps before beat 1 and beat 7 (at offset 24),
                                    duplicate stamps, a duplicate after a gap, best
                                    effort, idle and unknown types in data slots,
                                    ignored slot bits 15:10
``port_reset``           full       PORT_RESET of one port for six slots under
                                    traffic, access in the first cycle after the
                                    release, resynchronisation
``rst_n``                full       ``rst_n`` under traffic, access in cycle 0 of the
                                    new epoch, reset values, idle outputs with no
                                    calendar, new load and switch
``registers``            full       ID, CONFIG, reset values, unmapped and read-only     DR-6 (range)
                                    addresses, engine and counter refusals, the
                                    refusals of the register rules that apply without
                                    the engine and the credit scheduler
``credit_pool``          full       CREDIT_POOL follows a CREDIT_INIT write and a
                                    best-effort reset, with reserved traffic on a
                                    small calendar. TDM cells carry RV counts, and a
                                    best-effort reset of port 2 under them
                                    re-baselines the GR refresh of input 2
``engine_switch``        full       Random full demand (seed 7) written through DEMAND,
                                    START, ENGINE_DONE by ``irqwait``, ENGINE_STATUS,
                                    PERM_COUNT, ENGINE_CYCLES below 2^19 and
                                    SHADOW_VALID read, arm after the latest
                                    completion, two frames on the engine calendar
``engine_full_port``     full       Directed ``full_port`` demand (input 5 to output 9
                                    in all 1,008 data slots beside sparse demand)
                                    through the engine, switch, one frame checked
``engine_demand_error``  full       Row 17 and then column 22 summing to 1,009 while
                                    calendar A is active. DEMAND_ERROR with
                                    ERROR_INDEX 17 and 54, SHADOW_VALID clear, arm
                                    refused without SWITCH_MISSED, shadow and active
                                    rows read back, traffic on A checked throughout
``engine_busy_rules``    full       DEMAND write and read, shadow row write, second      DR-4
                                    START, ARM and COMMIT_VALID refused while BUSY,
                                    ABORT, then BUSY and SHADOW_VALID clear, restart
                                    and switch to the ``single_perm`` calendar
======================== ========== ==================================================== ==============

The generator gives the following figures for the seeds in the case files.
Records are counted over all checked windows.

======================== ========== ========= ======== ======== ======== ========
Case                     Cycles     Accesses  Refused  Data     Idle     Any
======================== ========== ========= ======== ======== ======== ========
``basic``                65,616     9,103     0        38,586   34,533   1,121
``basic`` (proof)        976        36        0        72       205      29
``full_port``            25,176     1,399     0        4,386    38,045   1,121
``skew_limit``           24,656     1,664     0        18,733   21,618   1,121
``switch_last_slot``     50,776     3,278     1        42,675   29,293   0
``switch_wrap``          32,848     1,667     1        39,006   34,114   1,248
``drain``                36,952     3,271     6        28,648   20,792   0
``crc_delineation``      24,656     1,644     0        22,185   18,166   1,121
``gap``                  24,656     1,682     0        22,179   18,172   1,121
``port_reset``           20,568     1,663     0        11,157   12,802   1,157
``rst_n``                39,515     3,337     1        14,942   25,218   1,632
``registers``            18,520     1,802     62       4,953    9,671    0
``engine_switch``        4,046,928  1,068     0        60,882   12,230   1,184
``engine_full_port``     4,039,256  1,066     0        1,665    35,231   0
``engine_demand_error``  72,528     3,870     2        134,481  91,823   0
``engine_busy_rules``    4,145,752  1,084     6        34,272   2,624    0
======================== ========== ========= ======== ======== ======== ========

Most ``any`` records lie in the first slots of an epoch, where the enables of
32 ports follow one another without exact cycles.

5 Target 1
==========

Target 1 asks that every reserved cell leaves at exactly T + 48 cycles, on
every port and calendar, across a switchover and at the skew limit. The
testbench measures it from every ``tx`` record of KIND ``data`` and TYPE 1.
The model places such a record at T + 48 of its source slot. The testbench
measures on its own the cycle in which the header of that cell appears at
the pins. It prints ``target1: N reserved cells, latency min A max B cycles``
and fails unless A and B are both 48. The cases ``skew_limit``,
``switch_last_slot`` and ``switch_wrap`` carry the limit cases.

6 Generator
===========

The generator writes every case at one size into a folder:

.. code-block:: sh

   python3 dv/model/eo_gen_cases.py --out build/cases
   python3 dv/model/eo_gen_cases.py --out build/cases_proof --size proof
   python3 dv/model/eo_gen_cases.py --out build/cases --case drain

Only ``basic`` has a proof-size build. The output depends only on the seeds.
``python3 dv/model/eo_ref_model.py --selftest`` checks the CRC against its
check value and the scalar and vector forms of the payload function.

After writing a case the generator reads both files back and checks them:

* Beats of one link never overlap at the pins.
* Every slot of every port in every window has exactly one record.
* Every data record has a cell of that stamp and tag on its source link, in
  the window of its source slot.
* The departure slot is six slots after the source slot and the flags are CV,
  with FS in departure slot 0.
* The calendar rebuilt from the accepted APB writes of the stimulus reserves
  the output of every data record from its source port. This check does not
  use the model.
* At least one reserved data cell is checked.

A case also states the response and read value it means to test. The
generator stops when the model disagrees, so a mistake in a case cannot turn
into a silently weaker check.

7 Limits
========

The following points are not covered by these cases:

* Partial write strobes cannot be expressed, because the stimulus always
  drives PSTRB 0xF.
* Grants and best-effort cells are checked by the best-effort scoreboard of
  section 9, not by the model.
* The refusals while busy and the abort fall within the first 1,336 cycles
  after START, the only span in which BUSY is certain. The abort may therefore
  come before the spreader has written a row, and the arm is not tried
  between the end of the decomposition and the last shadow write.
* A demand error that takes longer than the ``irqwait`` limit of its case
  fails the case, although the specification gives no limit.
* ACTIVE_BANK is masked while no calendar is active, because its value is not
  specified then.
* Reads of fields wider than their register (SWITCH_FRAME above bit 15,
  CAL_DATA bits 6:5) expect zero in the unused bits.

8 Schedule Engine Testbench
===========================

8.1 Harness
-----------

The schedule unit has a testbench of its own (``dv/tb/engine/eo_engine_tb.sv``).
It instantiates ``eo_schedule_unit``, ``eo_calendar_store`` and
``eo_frame_timer`` and plays the register block on the engine host and
calendar host interfaces. GRANT_LEAD is held at 16 and the engine busy input
of the calendar store follows the busy output of the unit. Expected values
come only from the vector files of the Schedule Engine Algorithm
specification, section 7.

The model writes production vectors only. At the proof size (4 ports, 16
slots, a control slot every 8) ``dv/tb/engine/eo_engine_proof_vectors.py``
calls the check, stuffing, decomposition and spreader functions of the model
at that size and writes the files in the production layout, with the unused
ports left zero.

8.2 Run Checks
--------------

A run writes every demand entry through the demand window, reads every entry
back, pulses start and waits for busy to fall. A run that stays busy for
8,000,000 cycles fails. Every write taken on the spreader interface is
recorded, and after the run every data row of the shadow is read back through
the row access of the calendar store. The checks of every run are listed in
the following table.

================= ==========================================================
Check             Rule
================= ==========================================================
Demand            Every entry reads back as written, before start and after
                  the run
Busy              High in the cycle after start, low from the cycle after
                  the last shadow write until the next start
Shadow writes     Every data row written exactly once with the row of the
                  calendar file, no control row and no write while idle
Shadow read-back  Every data row equal to the calendar file bit for bit
Status            DONE, DEMAND_ERROR, INTERNAL_ERROR and ERROR_INDEX as in
                  the summary file, with exactly one event of that kind
PERM_COUNT        Equal to the summary after a completed run, unchanged from
                  the last completed run after a demand error
ENGINE_CYCLES     Within 2 cycles of the count from the start to the last
                  write taken, which the testbench measures on its own
Target 2          At most 994 permutations and at most 4,000,000 cycles by
                  either count
Busy refusals     A demand write and a demand read 3 and 43 cycles after the
                  start are refused. The write carries a changed value, so
                  an accepted write would also show in the read-back
================= ==========================================================

Control rows are not compared, because nothing writes them and RAM contents
are not reset.

8.3 Special Cases
-----------------

A demand error run is preceded by a completed run of another case. It must
write nothing, and the shadow read back afterwards must equal the calendar of
the earlier run.

With the arm probe (DR-4), SWITCH_FRAME is first set 1,000 frames ahead and an
arm is issued every other cycle while the unit is busy. Every one must be
refused and SHADOW_VALID must stay low. After completion an arm must be
accepted. When SHADOW_VALID is still low four cycles after completion, the
testbench issues COMMIT_VALID first, as the register block would, and the log
records which of the two happened. The switch is then disarmed.

With aborts, a completed run gives the cycles of the first and the last
shadow write. Aborts then follow at seeded points, every second one before
the first write and the others between the first write and four cycles
before the last. After each abort busy must fall within 100,000 cycles, no
row may be written twice, no write may follow the fall of busy, and neither
a done event nor SHADOW_VALID may appear. A completed run then restarts from
the same demand and is checked in full.

8.4 Runs
--------

``make engine-test`` runs every case in the following table and prints the
largest permutation count and cycle count of the random seeds as a
``target2`` line. It then prints ``N passed, N failed`` and fails on any
failure.

====================== ======= =========================== =======================
Run                    Size    Vectors                     Options
====================== ======= =========================== =======================
``seed1`` to 10        full    Random full demand          Spacing measured
``zero``               full    Directed case
``single_perm``        full    Directed case               Arm probe, 6 aborts
``full_port``          full    Directed case               Spacing measured
``row_over``           full    Directed case               After ``full_port``
``column_over``        full    Directed case               After ``single_perm``
``seed3_abort``        full    Random full demand, seed 3  Arm probe, 4 aborts
``proof_seed1`` to 4   proof   Random full demand          Arm probe, 2 aborts
``proof_row_over``     proof   Row 2 sums to 15            After ``proof_seed1``
``proof_column_over``  proof   Column 3 sums to 15         After ``proof_seed2``
====================== ======= =========================== =======================

Four more runs plant one fault in a copy of good vectors
(``dv/tb/engine/eo_engine_corrupt.py``) and pass only when the testbench
fails with the matching error. They show that the comparisons can fail, and
are listed in the following table.

====================== ============================== ==========================
Run                    Fault                          Error expected
====================== ============================== ==========================
``fault_reserved_bit`` Reserved bit of output 0 in    Shadow row 633 differs
                       row 633 flipped (seed 1)
``fault_select_bit``   Select bit 0 of output 0 in    Write to row 633 differs
                       row 633 flipped (seed 2)
``fault_perm_count``   perm_count one higher, with a  perm_count differs
                       matching extra stream line
``fault_error_index``  error_index 18 for             error_index differs
                       ``row_over``
====================== ============================== ==========================

8.5 Slot Spacing
----------------

``make engine-spacing`` runs seeds 1 to 200 through the RTL with the calendar
compared bit for bit, so the spacing figure of the model applies to the RTL.
The testbench also measures every connection on the rows it read back, with
the gap rule of the Schedule Engine Algorithm specification, section 8.2. It
prints every miss, and the target prints the misses per input and the share
of connections without a miss. The target fails below 95 %. A seed takes
about 0.3 s of simulation and 0.5 s of model time, so the 200 seeds take
under three minutes on one core and under a minute with ``make -j8``.

8.6 Results
-----------

The results measured on the RTL are given in the following table.

========================= ==================================================
Measure                   Result
========================= ==================================================
``engine-test``           26 passed, 0 failed
Target 2 (seeds 1-10)     623 permutations and 15,304 cycles at most
``engine-spacing``        200 calendars equal to the model
Target 3 (seeds 1-200)    189,128 of 204,800 connections without a miss
                          (92.348 %), so target 3 is not met
========================= ==================================================

8.7 Limits
----------

The following points are not covered by this testbench:

* No demand leads to an internal error after a correct stuffing, so
  INTERNAL_ERROR is only checked to stay clear.
* The permutation stream inside the unit is not observed. A wrong stream
  shows only through the calendar rows it produces.
* ENGINE_CYCLES is compared within 2 cycles, because the specification does
  not fix whether the start cycle and the last write cycle are counted.
* A start while busy is not tested, because the registers refuse it.

9 Best-Effort Traffic
=====================

9.1 Closed loop
---------------

Best effort is verified in closed loop, because the line cards react to the
grants they receive. A case marks its epoch ``best_effort``, and the model
then predicts every reserved output exactly (type, FS, tag, frame, slot and
payload) but leaves the grant fields and every free output to the
best-effort scoreboard (``dv/tb/eo_be_scoreboard.sv``). The reserved cells
still count for target 1.

Each line card (``dv/tb/eo_be_line_card.sv``) keeps one queue per output.
Its link carries the TDM cells of the slots in which its input is reserved,
as in every other case, and a best-effort slot in every other data slot. A
best-effort slot leaves as a best-effort cell when the card holds a grant for
that slot and as an idle cell otherwise. Every header the card sends carries
RV with the request count of the next output in turn and CV with the credits
returned by its egress. The header fields are filled in as beat 0 leaves the
card, so TDM cells carry them too.

The line card follows the rules of the interface specification, section 9.1,
as listed in the following table.

==================== =========================================================
Event                Action of the line card
==================== =========================================================
Cells queued         Request count raised by the number of cells
Grant (RV)           Best-effort cell for the queue of that output, stamped
                     for the departure slot plus the lead of the grant
Grant count jump     A grant count more than one above the last one known,
                     or a refresh above it, adds the missing grants to the
                     request count, so the stranded cells are requested again
First count seen     Taken as the known grant count, and the jump from zero
                     is requested again, as after a baseline
Request report       At most 32,767 above the known grant count, except in
                     an ``overrun`` window
Best-effort cell     Taken by the egress of the output port, whose line card
received             returns one credit in its next header
==================== =========================================================

9.2 Scoreboard checks
---------------------

The scoreboard watches every transmit header and applies the checks in the
following table. A check that fails is an error of the case.

======================== =====================================================
Check                    Rule
======================== =====================================================
Grant                    RV and GR never together, port below PORTS, lead
                         from 2 to 57, output not reserved in the granted
                         slot, input free in that slot (it has a best-effort
                         slot there), one grant per input slot and output
                         departure
Grant count              Each grant count one above the last one of the pair,
                         unless grants were lost, never a step back
Refresh                  GR for the output of the refresh pointer with lead 0,
                         never a step back. The pointer advances in every
                         slot without RV and is taken again from a GR after a
                         header the scoreboard could not see (port off or bad
                         CRC)
No grant fields          Port, count and lead zero when neither RV nor GR is
                         set
Credit field             CV set in every header, with the cumulative count of
                         best-effort cells sent on the port
Best-effort cell         Only in a granted slot, exactly T + 48 cycles after
                         its stamped slot, with the tag, departure frame and
                         slot and every payload beat of the cell sent
No loss                  Every cell sent by a line card leaves, unless its
                         output is off in that slot or its input is in a
                         ``held`` port reset, which the specification makes a
                         refunded grant
Free output slot         Idle cell with a zero payload when no cell is due
Credits in flight        Grants to an output, less refunds and credits
                         returned, never above the pool of the output, except
                         after a best-effort reset of that port
Port reset               No grant to or from a ``held`` port decided while
                         the reset is held
Quiet point              No grant due, every queue empty and every credit
                         returned in a good header
======================== =====================================================

CREDIT_POOL reads after the quiet point expect CREDIT_INIT. The model gives
that value only after the quiet point and once the ring is empty, because
every credit has then come back, and leaves the pool unknown otherwise.

9.3 Target 4
------------

A pair (i, j) is free in slot t when input i and output j are both free in
the sense of the interface specification, section 9.2: row t of the active
calendar reserves neither, the slot is not a control slot, and both ports
are schedulable. Each input and each output carries at most one cell per
slot, so at most min(F_in, F_out) free pairs can carry a cell in a slot with
F_in free inputs and F_out free outputs. The fill fraction is the number of
best-effort cells that depart in the measured slots divided by the sum of
min(F_in, F_out) over those slots. The generator computes the sum from the
calendar alone, and the testbench counts the cells. It prints ``target4:``
with both numbers and the fraction and fails below 95 %.

9.4 Records
-----------

The stimulus of a best-effort epoch has the records in the following table
besides those of section 3.2.

================================ =============================================
Record                           Meaning
================================ =============================================
best_effort                      The epoch runs in closed loop
pool PORT SIZE                   CREDIT_INIT of the port during the traffic
voq PORT OUTPUT CYCLE COUNT      Line card PORT queues COUNT cells for OUTPUT
becell PORT CYCLE FRAME SLOT ERR Best-effort slot of the line card, ERR
                                 ``none`` or ``crc``
txerr PORT CYCLE                 The next grant-carrying cell from CYCLE on at
                                 transmit port PORT, other than a best-effort
                                 cell, is taken as corrupted by the line card
overrun PORT FIRST LAST          Request reports past the limit in that span
held PORT RESET RELEASE          Cycles of the PORT_RESET and release writes
bereset PORT CYCLE               Cycle of a BE_RESET write
quiet CYCLE                      Quiet point
measure LABEL FIRST LAST SUM     Fill of the departures in FIRST to LAST
================================ =============================================

In the expectation file a free output slot is a ``be PORT CYCLE`` record,
checked for ``tx_valid`` and the header CRC by the transmit checker and for
everything else by the scoreboard. A reserved slot is a ``tx`` record whose
FLAGS field is VALUE/MASK (only FS is compared) and whose RPORT, COUNT,
CREDIT and LEAD fields are ``-``.

9.5 Cases
---------

The best-effort cases are listed in the following table. Each runs at the
full size with a pool of 64 cells per output unless stated.

======================== ==================================================== =============
Case                     Checks                                               Review item
======================== ==================================================== =============
``be_half_calendar``     Calendar with 16 outputs reserved from one half of   SR-1
                         the inputs, the halves alternating by row, every
                         input backlogged to every output (400 cells a
                         queue, pool 96), fill over three frames (target 4)
``be_long_queue``        33,000 cells queued at input 3 for output 7, which   SR-2
                         are never reserved, reports past the limit until
                         100 slots after the switch, then every cell
                         delivered across the wrap of the 16-bit counts
                         (pool 96)
``be_rebaseline``        BE_RESET of port 0 under traffic while line card 0   SR-3
                         holds 100 cells for output 3 and 300 for output 5,
                         re-baseline from the next headers, every cell
                         delivered, pools back to CREDIT_INIT
``be_port_reset``        PORT_RESET of port 9 for 30 slots while every input  SR-5, DR-7
                         sends to output 9, other ports intact, no grant to
                         or from port 9 while held, pools back to CREDIT_INIT
``be_idle_crc``          Three free-slot cells of line card 6 with a bad CRC,
                         so credits go missing until the next good header,
                         pools back to CREDIT_INIT
``be_lead``              GRANT_LEAD 2 under traffic, writes of 20 and 58      DR-5, DR-6
                         refused under traffic, best effort off, ring
                         drained, 1 refused and 57 taken, best effort on
                         again under backlog, every cell delivered, pools
                         back to CREDIT_INIT
``be_lost_grant``        Three grant-carrying cells corrupted at the line     DR-7
                         cards of ports 4, 17 and 30, the stranded cells
                         requested again and delivered, pools back to
                         CREDIT_INIT
======================== ==================================================== =============

9.6 Results
-----------

The results in the following table were measured with the cases of this
section and the two cases of section 4 that send RV counts, at seed 1, on the
element with the credit scheduler, each run as
``make build/results/full/<case>.log``. The fill of ``be_half_calendar`` is
target 4.

======================== ======== ===========================================
Case                     Result   Figures
======================== ======== ===========================================
``be_half_calendar``     pass     48,308 best-effort cells in 48,384 free
                                  pairs over three frames, 99.84 %
``be_lost_grant``        pass     7,680 cells, 3 grants corrupted, found and
                                  requested again
``be_idle_crc``          pass     7,680 cells, 3 grants skipped on the
                                  corrupted slots and requested again
``be_rebaseline``        pass     2,260 cells
``be_lead``              pass     9,600 cells
``be_port_reset``        pass     2,909 cells, 9 dropped by the port reset,
                                  23 grants refunded, pool 9 back to 64. It
                                  needs the receive-port checker change
                                  "Allow receive events in the first cycle of
                                  a port reset", without which it stops on
                                  a_no_event_inactive, as ``port_reset`` does
``be_long_queue``        pass     33,400 cells, grant counts past 2^16
``basic`` (full, proof)  pass     GR refresh of every pair
``credit_pool``          pass
======================== ======== ===========================================

9.7 Limits
----------

The following points are not covered by the best-effort cases:

* REQUEST_ERROR and UNUSED_GRANT counts are not compared, because the model
  does not track grants. A report past the limit that the element took would
  give the same outstanding count modulo 2^16, so ``be_long_queue`` shows
  that such reports do no harm, not that they are refused and counted.
* The in-flight bound of an output is not checked after a best-effort reset
  of that port, because the reset gives the pool back whatever is in flight.
* CREDIT_ERROR and PORT_ALARM are masked in best-effort epochs, because a
  best-effort reset under traffic may or may not overflow a pool.
* FRAME_LOAD is not used in a best-effort epoch, because the scoreboard
  derives frame numbers from the cycle count.
