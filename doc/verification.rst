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

The specification does not give the state that a receive port keeps while it
is disabled. A port disabled under traffic ignores its beats, and every cell
it holds whose tag is read after the disable is unknown. A beat missing in a
cycle in which the port was still active is a gap, also when the port is
disabled or reset before the beat that follows. The model refuses a case that
enables such a port again without a port reset in between.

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
                            counter access completes, and its value is
                            checked by the counter monitor of section 6,
                            not by the model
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

In a best-effort epoch the model does not follow grants. It takes RING_EMPTY
as possibly clear from the CTRL write that enables best effort until
8 x G + 66 cycles after the latest effect cycle of the write that clears it,
and a GRANT_LEAD, CREDIT_INIT or FRAME_LOAD write decided in that span stops
the generator, unless the case marks it ``ringbusy`` (section 10.4). CREDIT_INIT
writes whose bits 15:0 exceed 32,767 are refused. After a BE_RESET in a
best-effort epoch the pool and CREDIT_ERROR of that port are left to the
scoreboard, because the pool is loaded less the grants in flight.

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
Latest completion    60,000         Test limit, about twice the longest run of
                                    ``make engine-spacing`` (30,857 cycles) and
                                    far below the 4,000,000 of the target, which
                                    the schedule unit testbench measures. A
                                    longer run fails the case
Demand error         irqwait limit  Not specified, so the case sets it (8,192
                                    cycles in ``engine_demand_error``)
Abort                100,000        Settle limit of the engine testbench
==================== ============== ==============================================

While the engine is busy, ENGINE_STATUS reads BUSY and the bits of the last
run are known only where they were clear, because the model does not apply the
clear of START. It keeps every bit that was set and marks it unknown from
START on, and at the end only the bits that the run sets become known again.
A bit left set by an earlier run (DEMAND_ERROR after a later completed run,
for example) is therefore not checked. Every shadow row that the run changes is
unknown from START to completion, and it stays unknown after an abort.
ENGINE_CYCLES is checked only to lie below 2^16, which holds for any run
within the limit.

At the proof size the engine model runs at 14 data slots a frame. The
earliest completion is then 16 cycles after START, and both the latest
completion and the end of an abort are placed 2,400 cycles after it, twice
the bound of 1,196 cycles that the Schedule Engine Algorithm specification
gives for a proof-size run with every bank wait taken.

START is written in an exact cycle after the slowest legal completion of the
1,024 DEMAND writes before it, not with the allowance of section 2.4, because
the refusals and the abort of a case are placed from its cycle.

An arm after an engine run cannot be exact. SWITCH_FRAME is set to the frame
after the one that holds the scheduler position of the latest possible arm
decision, so the arm is accepted for any completion cycle and leaves at least
one frame before the cut-off. The stimulus gives the latest decision, the
cut-off and the margin in a comment. A case that switches to an engine
calendar therefore runs for more than 60,000 cycles after START.

The audit of section 7 rebuilds the calendar of an accepted START from the
accepted DEMAND writes with the schedule engine reference model, and an
accepted ABORT leaves that shadow unknown.

2.6 Abort near the completion
-----------------------------

An abort decided where the run may already have completed races its last
shadow write, and the model cannot tell which side wins. It then carries the
run to its end both ways and keeps one register state for an aborted run and
one for a completed run. Every later access must give the same response and
read value in both states, and the generator stops otherwise. The exceptions
are the accesses that the case hands to the race monitor of the testbench
with a ``race`` record (section 3.2). For a read after the end, the record
gives the value of each outcome, and the ``apb`` record checks only the bits
on which both agree. The busy probes, reads of ENGINE_STATUS just before and
just after the abort, are left to the monitor entirely.

The monitor names each run by the offset of its ABORT from its START and
checks the sweep as a whole after the last epoch. The checks are listed in
the following table, where S is the cycle in which START takes effect and the
last shadow write falls in cycle S + ENGINE_CYCLES.

===================== =========================================================
Check                 Rule
===================== =========================================================
Outcome               The reads after the end match exactly one outcome in full
ENGINE_CYCLES         Equal in every completed run
Order                 Aborted runs only below the first completed offset
Cut-off               A run completes exactly when its ABORT takes effect after
                      the last write, and the first completed run takes it in
                      the cycle after
Busy probe            BUSY alone when the read completes by the last write,
                      DONE set when its setup cycle is two or more after it,
                      and DONE clear after an abort that won
Busy after the write  At least one completed run reads BUSY in the probe
                      before the abort with its setup cycle after the last
                      write, and one in the probe after the abort, which
                      starts no earlier than the cycle in which the abort
                      takes effect
===================== =========================================================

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
   apb CYCLE W ADDR DATA MASK RESP REG [exact]
   apb CYCLE R ADDR DATA MASK RESP REG [exact]
   irqwait CYCLE_LIMIT
   irq CYCLE LEVEL
   irqafter DELAY LEVEL
   race ROLE OFFSET ABORTED ABORTED_MASK COMPLETED COMPLETED_MASK

Their meaning is given in the following table.

=========== ===================================================================
Record      Meaning
=========== ===================================================================
config      First line. The testbench fails if its build differs
epoch       Holds ``rst_n`` low for exactly RESET_CYCLES rising edges (at least
            1) and releases it. The epoch runs to cycle END_CYCLE, and the next
            epoch asserts ``rst_n`` in the following cycle. Activity scheduled
            at or after END_CYCLE is dropped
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
irq         ``irq`` must be LEVEL in CYCLE
irqafter    ``irq`` must be LEVEL in the cycle DELAY cycles after the
            completion of the access on the line before
race        Hands the access on the line before to the race monitor as ROLE
            (``start``, ``probe``, ``abort``, ``echo``, or the read ``status``,
            ``shadow``, ``cycles``, ``perms`` or ``interrupts``) of the run
            named OFFSET. A read matches an outcome when (PRDATA & MASK)
            equals its value (section 2.6)
=========== ===================================================================

The ERR field of a cell is ``none``, ``crc`` (both CRC bytes inverted),
``gapK`` with K from 1 to BEATS - 1 (``rx_valid`` low for one cycle before beat
K) or ``gapKxL`` (low for L cycles before beat K). Payload bytes come from the
payload function of (PORT, FRAME, SLOT, TAG).

An APB record is issued in file order by one driver with PSTRB 0xF and PPROT
0. RESP is ``ok`` or ``err``, the expected PSLVERR. REG names the register
(section 6.1), and the driver places the address of that name in the C
register header on the bus. A read passes when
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
``engine_`` write every DEMAND entry instead (16 at the proof size), start the engine and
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
                                    re-baselines the GR refresh of input 2.
                                    REQUEST_ERROR and UNUSED_GRANT of every
                                    port read after the traffic
``engine_switch``        full       Random full demand (seed 7) written through DEMAND,
                                    START, ENGINE_DONE by ``irqwait``, ENGINE_STATUS,
                                    PERM_COUNT, ENGINE_CYCLES below 2^16 and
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
``engine_abort_late``    proof      The 4 x 4 demand of the abort sweep of section 9.3
                                    started in 462 epochs, with ABORT 8 to 469 cycles
                                    after START, a busy probe 4 cycles before it and
                                    one right after it.
                                    Outcome, ENGINE_CYCLES, PERM_COUNT, SHADOW_VALID
                                    and ENGINE_DONE of every run checked by the race
                                    monitor (section 2.6) and STATUS read, then a
                                    completed run switched in and one frame checked
======================== ========== ==================================================== ==============

The generator gives the following figures for the seeds in the case files.
Records are counted over all checked windows.

======================== ========== ========= ======== ======== ======== ========
Case                     Cycles     Accesses  Refused  Data     Idle     Any
======================== ========== ========= ======== ======== ======== ========
``basic``                65,616     9,103     0        38,586   34,533   1,121
``basic`` (proof)        976        36        0        72       205      29
``interrupts`` (proof)   2,056      52        2        473      227      0
``full_port``            25,176     1,399     0        4,386    38,045   1,121
``skew_limit``           29,800     1,952     0        18,733   21,618   1,121
``switch_last_slot``     50,776     3,278     1        42,675   29,293   0
``switch_wrap``          32,848     1,667     1        39,006   34,114   1,248
``drain``                36,952     3,271     6        28,648   20,792   0
``crc_delineation``      29,800     1,932     0        22,185   18,166   1,121
``gap``                  29,800     1,970     0        22,179   18,172   1,121
``port_reset``           25,712     1,951     0        11,157   12,802   1,157
``rst_n``                44,659     3,625     1        14,942   25,218   1,632
``registers``            18,520     1,802     62       4,953    9,671    0
``engine_switch``        106,576    1,068     0        60,882   12,230   1,184
``engine_full_port``     98,904     1,066     0        1,669    35,227   0
``engine_demand_error``  72,528     3,870     2        134,481  91,823   0
``engine_busy_rules``    205,400    1,084     6        34,272   2,624    0
``engine_abort_late``    1,451,976  12,041    0        63       69       0
(proof)
``counters_rate``        43,816     3,036     0        64,503   46,953   0
``counters_clear``       37,744     2,801     0        53,356   33,812   0
``interrupts``           20,568     1,671     2        9,804    8,660    0
``reset_first_access``   46,651     4,024     0        34,924   24,038   84
``rst_n_short``          44,661     3,630     2        15,726   135,362  5,952
``rst_n_short`` (proof)  2,813      158       2        150      410      442
``gap_race``             25,008     2,025     0        6,587    10,422   2,651
``gap_race`` (proof)     2,824      93        0        349      409      93
======================== ========== ========= ======== ======== ======== ========

Most ``any`` records lie in the first slots of an epoch, where the enables of
32 ports follow one another without exact cycles. The counter, interrupt and
reset cases are described in section 6.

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

6 Counter, Interrupt and Reset Checks
=====================================

6.1 Register header
-------------------

The testbench takes every register address from the C register header. The
generator writes the name of the register after each ``apb`` record (``CTRL``,
``PORT_CTRL.5``, ``COUNTER.3.TX_DATA``, or ``-`` for an address that is meant
to be unmapped). A DPI-C file compiled from the header
(``dv/tb/eo_regs_dpi.c``) returns the address of the name, with the counter
index taken from the header as well, and the driver places that address on
the bus. When it differs from the address that the model wrote, the run stops
at that stimulus line, so a wrong offset, stride or counter index in the
header fails every case that accesses the register. Every register of the
map and every counter name is accessed by at least one full-size case. A
proof-size run with PORT_STATUS moved by four bytes in a copy of the header
stopped at the first PORT_STATUS record. The counter monitor
decodes the bus with the same header addresses and fields. The fields and
counter indices of the header were also compared by reading with sections
10.2 and 11 of the Interface Specification, and they agree.

6.2 Counter monitor
-------------------

The counter monitor (``dv/tb/eo_counter_monitor.sv``) counts every event on
its own from the pins and from the accepted APB writes, and never from the
model or from signals inside the element. The sources are listed in the
following table.

======================== =====================================================
Counter                  Counted from
======================== =====================================================
RX_GOOD, RX_CRC_ERROR,   HUNT, PRESYNC and SYNC run over the valid beats at the
DELINEATION_LOSS         receive pins, with the CRC of every beat recomputed
RX_DROP                  Type, window and duplicate checks of every accepted
                         cell, from its header, the frame timer and four
                         deskew tags, and a missing beat of a stored cell
TX_DATA, TX_IDLE         Type field of beat 0 at the transmit pins
MISSING                  An idle cell, or no cell, at the transmit pins in a
                         slot whose source row reserves the output, from a
                         calendar mirror built from the accepted CAL_DATA,
                         CAL_ACCESS, SWITCH_FRAME and SWITCH_CTRL accesses
UNUSED_GRANT             Every grant seen in an RV header at the transmit pins
                         whose best-effort cell does not leave its output in
                         the departure slot of the grant. Zero in an epoch
                         without best effort
REQUEST_ERROR            Request and credit counts of every good header in
                         SYNC, applied to req, grant and the credit baseline of
                         every pair and port by the rules of section 9 of the
                         Interface Specification, with the grants seen at the
                         transmit pins and the BE_RESET writes on the bus
======================== =====================================================

The request and credit state is kept by ``dv/tb/eo_request_tracker.sv``. It
applies the updates of one port in the order of section 9.4 of the Interface
Specification: a BE_RESET in the cycle after its write completes, a header
four cycles after its beat 0 at the receive pins, and the grants of slot t
twelve cycles before the departure that carries them, which is cycle
c(t + 1) - 2. A grant leaves the grant count alone when a BE_RESET of its input
took effect in the eight cycles before. A request count that moves req back by
2^15 or more, or leads the grant count by 2^15 or more, is a request error and
is ignored, and so is a credit count that steps back. A request for an output
above PORTS - 1 is ignored without an error.

A grant is hidden when its input was schedulable in cycle c(t) but its
carrying cell did not leave because the port went off. The tracker then
allows one more grant on every pair of that input with a cell outstanding,
never more than the outstanding count, and a request error that depends on
it makes REQUEST_ERROR of that port unchecked for the epoch. The
hidden grant may name any free output without a visible grant in its slot, so
each of them may count one more unused grant.

The specification does not fix the count cycles of these two counters. The
monitor places an unused grant at the first cycle of its departure slot,
which lies between its refund cycles T(t) + 43 and T(d), and a request error
at beat 0 of its header at the receive pins. It allows the count from 8
cycles before to 40 cycles after that cycle for an unused grant, and up to
64 cycles after it for a request error. A read inside that span of an event
is checked against a range, and every other read is exact.

CTRL, PORT_CTRL and FRAME_LOAD writes change the monitor's state in the cycle
after they complete. Every counter read is compared at the end of its epoch
with the count rule of section 11.1 of the Interface Specification, so an
event counted before its cell reaches the pins is still placed correctly.
The value must be exact, except as described above for UNUSED_GRANT and
REQUEST_ERROR. An event whose existence the monitor cannot decide
widens the expected value to a range: a slot with ``tx_valid`` low at an
output that a calendar may reserve, or a row that the schedule engine wrote.
A port that is disabled after traffic counts nothing while it is disabled,
and the monitor drops its own state at the disable. The specification does
not give the state that the port keeps, so once the port is active again
without a port reset in between, a receive counter read that can hold an
event from its beats is not checked. Every
run prints ``counters: N reads checked, M not checked`` and the number of
header beats that met the first cycle after a port reset, and a second line
with the number of UNUSED_GRANT and REQUEST_ERROR reads, how many of them
were exact, and the number of event counts that the case states (``tally``
records, section 10.4). Each epoch also prints its request errors, the
largest credit step taken and the number of hidden grants. With
``+counter_diag`` it also prints, per group of counters, the range of pin to
read and pin to count delays that explains every read.

6.3 Interrupt checks
--------------------

``irq`` is checked in exact cycles by the ``irq`` and ``irqafter`` records of
section 3.2. The model checks the level of every ``irqafter`` record from
INT_STATUS and INT_ENABLE after the access before it, with PORT_ALARM decided
from the receive side. Absolute ``irq`` records are placed by the case from
its own plan of the swap cycle, of the cycle in which an exact arm is decided
or of the pin cycle of a late cell. ``+irq_trace`` prints every edge of
``irq``.

6.4 Cases
---------

The cases of this section are listed in the following table. Each is run
like every other case of section 4.

======================== ====================================================
Case                     Checks
======================== ====================================================
``counters_rate``        Full-rate traffic on every port with CRC errors, a
                         delineation loss and recovery, unknown types, a late
                         and an early link, gaps, duplicates, idle cells and
                         an input that leaves every third slot empty. 400
                         exact reads of one counter every 19 cycles and two
                         runs of 200 every 23 cycles, which meet every phase
                         of any flush period up to 400 cycles that 19 does
                         not divide (DR-11), then two reads of every counter
                         of every port
``counters_clear``       Every counter cleared under traffic with nonzero
                         written data and read back, 96 exact clears spread
                         over every phase of the slot, each followed by two
                         reads, and a last read of every counter
``interrupts``           Full and proof size. SWITCH_DONE, SWITCH_MISSED and
                         PORT_ALARM set by their event with ``irq`` one cycle
                         behind INT_STATUS, writing 0 keeps a bit, write 1 to
                         clear, a bit set while disabled raises ``irq`` when
                         enabled, PORT_ALARM not cleared through INT_STATUS
                         and cleared through PORT_STATUS
``reset_first_access``   Eight port resets under traffic whose releases fall
                         in the eight phases of the slot, each with an access
                         in the first cycle after it ends, a best-effort reset
                         with an access right after it, ``rst_n`` in
                         mid-traffic with a counter read in cycle 0 of the new
                         epoch, every counter zero after ``rst_n`` and counting
                         again
``rst_n_short``          Full and proof size. A power-up ``rst_n`` of one
                         cycle, and one of one cycle under traffic with a
                         calendar active after a switch. After each, an access
                         in cycle 0, reset values, counters zero, no calendar
                         active, idle outputs, a new load and switch with every
                         slot checked from cycle 0, and a read of every
                         counter
``gap_race``             Full and proof size. A TDM cell in SYNC whose beat 1
                         is missing for two cycles, with a port reset, a
                         clear of RX_EN and a clear of CTRL.ENABLE taking
                         effect in the cycle after the missing beat was due,
                         each on its own port. RX_DROP of that port reads 1
                         before and after the release (``tally`` of 1 each).
                         A header beat with a port reset from the next cycle,
                         after an exact clear of RX_GOOD, reads 1. A disabled
                         port and the whole element are released through a
                         port reset, resynchronise and end with a read of
                         every counter
======================== ====================================================

The cases ``skew_limit``, ``crc_delineation``, ``gap``, ``port_reset`` and
``rst_n`` end with a read of every counter of every port, so the drop, CRC
and delineation rules of their special cells are checked against the counts
as well.

The reset checks that apply in every epoch are made by the testbench itself:
no APB access completes while ``rst_n`` is low (a read is held on the bus
through the reset), ``tx_valid`` is low from the second reset cycle, and
``tx_data`` is zero with ``tx_valid`` low. ``tx_valid`` low in port reset from
the next slot boundary and the undisturbed traffic of every other port are
checked through the ``off`` and ``tx`` records of the model.

6.5 Results
-----------

The results of these cases in ``make ci`` on the integrated element are
given in the following table. Both ``interrupts`` and ``reset_first_access``
first failed on RTL faults (``irq`` one cycle late after SWITCH_DONE,
SWITCH_MISSED and PORT_ALARM, and a header beat in the cycle before
PORT_RESET takes effect not counted), and pass since the receive valid is
taken with the port state of its pin cycle and status bits are visible from
the cycle after their event. ``gap_race`` first failed with RX_DROP reading 0
after each race, and ``rst_n_short`` on a calendar store checker assertion in
the first cycle after the reset, and both pass since the gap is formed from
its pin cycle alone and the checkers hold their look-back properties off in
that cycle. The rows for ``counters_rate``,
``counters_clear`` and ``counters_best_effort`` were last measured with
``make build/results/full/<case>.log`` on the element with the credit
scheduler fixes.

======================== ======= ==============================================
Case                     Result  Figures
======================== ======= ==============================================
``counters_rate``        Pass    1,376 counter reads exact, 128 of them of
                                 UNUSED_GRANT and REQUEST_ERROR
``counters_clear``       Pass    768 counter reads exact, 128 of them of
                                 UNUSED_GRANT and REQUEST_ERROR
``counters_best_effort`` Pass    133 reads of UNUSED_GRANT and REQUEST_ERROR
                                 exact, 5 unused grants and 5 request errors
                                 as stated by the case
``interrupts``           Pass    Every ``irq`` check, at full and proof size
``reset_first_access``   Pass    Header beats in the cycle before a port reset
                                 and in the first cycle after its release
``skew_limit``,          Pass    288 counter reads exact in each
``crc_delineation``,
``gap``, ``port_reset``,
``rst_n``
``gap_race``             Pass    RX_DROP counts the gaps before a port reset,
                                 an RX_EN clear and a CTRL.ENABLE clear, and
                                 RX_GOOD the header before a port reset, at
                                 full and proof size
``rst_n_short``          Pass    One-cycle resets at power-up and after a
                                 switchover, at full and proof size
======================== ======= ==============================================

6.6 Limits
----------

The following points are not covered:

* Counter wrap is not reached. At one event per slot a counter needs 2^35
  cycles (86 s of element time) to wrap, against about 50,000 cycles per case.
* The count cycles of UNUSED_GRANT and REQUEST_ERROR are not specified, so a
  read near one of their events is checked against a range (section 6.2).
* INTERNAL_ERROR cannot be raised by any legal demand. ENGINE_DONE and
  DEMAND_ERROR are seen through ``irqwait`` in the engine cases, whose end
  cycle is not known to the testbench.
* Receive beats during ``rst_n`` come only from cells in flight when the
  epoch is cut (links with 24 cycles of delay), because the stimulus drops
  activity after the end of an epoch. After ``rst_n`` every port is disabled,
  so a beat in the first cycle after ``rst_n`` cannot be accepted.
* The races of ``gap_race`` are placed for a write that completes two cycles
  after its setup cycle, and take effect in the cycle after. The counts are
  checked from the real completion, so a slave with another latency moves a
  race off its cycle and the case then no longer tests it.

7 Generator
===========

The generator writes every case at one size into a folder:

.. code-block:: sh

   python3 dv/model/eo_gen_cases.py --out build/cases
   python3 dv/model/eo_gen_cases.py --out build/cases_proof --size proof
   python3 dv/model/eo_gen_cases.py --out build/cases --case drain

Only ``basic``, ``interrupts``, ``be_frame_load``, ``be_starvation``,
``gap_race`` and ``rst_n_short`` have a proof-size build, and
``engine_abort_late`` has only that build. The output depends
only on the seeds.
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

8 Limits
========

The following points are not covered by these cases:

* Partial write strobes cannot be expressed, because the stimulus always
  drives PSTRB 0xF.
* Grants and best-effort cells are checked by the best-effort scoreboard of
  section 10, not by the model.
* The refusals while busy and the abort fall within the first 1,336 cycles
  after START, the only span in which BUSY is certain. The abort may therefore
  come before the spreader has written a row, and the arm is not tried
  between the end of the decomposition and the last shadow write.
* An abort around the completion is swept at the proof size only. The sweep
  needs one epoch for every cycle in which the run may end, which at the
  production size spans more than 11,000 cycles for the ``single_perm``
  demand, each epoch with 1,024 DEMAND writes and a settle of 100,000 cycles.
* A demand error that takes longer than the ``irqwait`` limit of its case
  fails the case, although the specification gives no limit.
* ACTIVE_BANK is masked while no calendar is active, because its value is not
  specified then.
* Reads of fields wider than their register (SWITCH_FRAME above bit 15,
  CAL_DATA bits 6:5) expect zero in the unused bits.

9 Schedule Engine Testbench
===========================

9.1 Harness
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

9.2 Run Checks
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
Finish pulse      Exactly one from the spreader at the permutation port of
                  the engine in a completed run, none in a failed run
PERM_COUNT        Equal to the summary after a completed run, unchanged from
                  the last completed run after a demand error
ENGINE_CYCLES     Within 2 cycles of the count from the start to the last
                  write taken, which the testbench measures on its own
Target 2          At most 994 permutations and at most 4,000,000 cycles by
                  either count
Busy refusals     A demand write and a demand read 3 and 43 cycles after the
                  start are refused. The write carries a changed value, so
                  an accepted write would also show in the read-back
Step cycles       The first shadow row presented in exactly the cycle that
                  the model's step counts give at the costs of the Schedule
                  Engine Algorithm specification, section 4.7, after a bank
                  wait of 1 cycle in slot cycles 0 and 4 and none otherwise.
                  Every later row in its cycle of the same schedule up to the
                  first permutation that the permutation FIFO can hold back,
                  and no row earlier than the schedule after it
================= ==========================================================

Control rows are not compared, because nothing writes them and RAM contents
are not reset.

9.3 Special Cases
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
before the last. After each abort busy must fall within 100,000 cycles. No
row may be written twice, no write may follow the fall of busy, neither a done
event nor SHADOW_VALID may appear, and the spreader must not raise its finish
pulse after the abort. A completed run then restarts from the same demand and
is checked in full.

The abort sweep runs on the 4 x 4 demand with rows 1 2 7 1, 2 3 3 3, 3 3 1 3
and 2 5 1 4. In one run every START falls in cycle 3 of a slot and in the
other in cycle 5, so every run meets the same bank schedule and a completed
run always ends its last shadow write in the same cycle. With cycle 3 the
last row is taken as soon as it is presented, and with cycle 5 it is still
waiting for its bank when the flush clears the index. A completed run gives that cycle, and the run is then
repeated with an abort in every cycle from 10 before to 1 after it. Each of
these runs is followed by a completed run that is checked in full and must end
in the same cycle. An abort up to and including the cycle of the last write
must win. DONE, DEMAND_ERROR and INTERNAL_ERROR must then be clear,
SHADOW_VALID low, ENGINE_CYCLES and PERM_COUNT unchanged and no row written
twice, and neither a status event nor a finish pulse may follow the abort. An
abort one cycle after the last write finds the unit idle, so that run must be
complete.

9.4 Runs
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
``proof_late_abort``   proof   Directed 4 x 4 demand       Abort sweep, START in cycle 3
``proof_late_abort_5`` proof   Directed 4 x 4 demand       Abort sweep, START in cycle 5
====================== ======= =========================== =======================

Five more runs plant one fault in a copy of good vectors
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
``fault_step_cycles``  Step figures one cycle lower   First row cycle differs
====================== ============================== ==========================

9.5 Slot Spacing
----------------

``make engine-spacing`` runs seeds 1 to 200 through the RTL with the calendar
compared bit for bit, so the spacing figure of the model applies to the RTL.
The testbench also measures every connection on the rows it read back, with
the gap rule of the Schedule Engine Algorithm specification, section 8.2. It
prints every miss, and the target prints the misses per input and the share
of connections without a miss. The target fails below 95 %. A seed takes
about 0.3 s of simulation and 0.5 s of model time, so the 200 seeds take
under three minutes on one core and under a minute with ``make -j8``.

9.6 Results
-----------

The results of ``make engine-test`` and ``make engine-spacing`` on the RTL are
given in the following table. The range over 200 matrices is taken from the
``target2`` line of each seed's log.

=========================== ================================================
Measure                     Result
=========================== ================================================
``make engine-test``        29 passed, 0 failed
Target 2 (seeds 1-10)       115 permutations and 30,478 cycles at most
``make engine-spacing``     200 passed, 0 failed, every calendar equal to
                            the model
Target 2 (seeds 1-200)      109 to 118 permutations and 29,052 to 30,857
                            cycles
Target 3 (seeds 1-200)      202,121 of 204,800 connections without a miss
                            (98.692 %), so target 3 is met
=========================== ================================================

9.7 Limits
----------

The following points are not covered by this testbench:

* No demand leads to an internal error after a correct stuffing, so
  INTERNAL_ERROR is only checked to stay clear.
* The permutation stream inside the unit is not observed. A wrong stream
  shows only through the calendar rows it produces.
* ENGINE_CYCLES is compared within 2 cycles, because the specification does
  not fix whether the start cycle and the last write cycle are counted.
* A start while busy is not tested, because the registers refuse it.

10 Best-Effort Traffic
======================

10.1 Closed loop
----------------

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
Best-effort reset    CV held clear from one slot before the write until the
                     reset takes effect, so the first credit count after it
                     covers every cell that left before it
``skip``             Granted slot sent as an idle cell, and the cell
                     requested again
``fault``            One header with a request count 1,000 behind, a request
                     count 40,000 ahead of the known grant count, a credit
                     count 1,000 behind, or both of the first and third
==================== =========================================================

10.2 Scoreboard checks
----------------------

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
                         returned, never above the pool of the output, also
                         across a best-effort reset of that port
Pool after a reset       CREDIT_POOL after the quiet point equals CREDIT_INIT
                         less the cells that left the port between the reset
                         and the credit count the element takes as its new
                         baseline. CREDIT_ERROR is set only when that count
                         misses a cell that left before the reset
RING_EMPTY               Bit 0 of every STATUS read in a best-effort epoch is
                         clear when the span from the setup to the completion
                         of the read lies inside c(t) + 2 to T(t) + 48 of the
                         slots granted, set when it meets none of them, and
                         not checked across an edge
Busy ring                An access marked ``ringbusy`` lies wholly inside
                         those spans
Port reset               No grant to or from a ``held`` port decided while
                         the reset is held
Round robin              No pair requested in slot t of PORTS consecutive
                         frames without a grant in one of them
Quiet point              No grant due, every queue empty and every credit
                         returned in a good header
======================== =====================================================

CREDIT_POOL reads after the quiet point expect CREDIT_INIT. The model gives
that value only after the quiet point and once the ring is empty, because
every credit has then come back, and leaves the pool unknown otherwise. After
a best-effort reset under traffic the model leaves the pool and CREDIT_ERROR
of that port to the scoreboard, which finds the cells counted in the new
credit baseline from the headers its line card sent. Every slot t with a
requested pair grants, because the matching is maximal, so the spans of
RING_EMPTY follow from the grants at the pins. A grant hidden by its input
going off is placed with the lead in force.

The round-robin check applies the bound of the interface specification,
section 9.2, to every pair and every slot of the frame. It counts a pair as
requested in slot t only where the pins and the bus show it, as listed in the
following table, and otherwise it starts the series of that slot again. A
starved pair can therefore be missed, but a pair that the element may not see
as requested is never reported.

======================== =====================================================
Condition                Taken from
======================== =====================================================
Input free               Line card i has a best-effort slot in slot t
Output free              A ``be`` record at output j in departure slot t + 6
Schedulable              Both ports schedulable by the CTRL and PORT_CTRL
                         writes on the bus for 16 slots before cycle c(t), so
                         a port that leaves reset has regained SYNC, and best
                         effort on for two cycles before it
Outstanding count        Request tracker of section 6.2 after every update
                         used for slot t, with a baseline and an outstanding
                         count above the hidden grants the pair may hold
Credit                   CREDIT_INIT less every grant to output j seen at the
                         pins and every hidden grant, plus the refunds seen
                         less two, plus the credit count of the last good
                         header of line card j that the element has taken,
                         above zero
Excluded ports           No best-effort reset of either port and no credit
                         excess at the output in the epoch
======================== =====================================================

A grant of slot t is read from the RV header that carries it. When the
carrying cell of input i does not reach the pins, the series of every pair of
input i in that slot starts again. Every run prints the pair slots counted,
the number of series that reached PORTS frames, the longest wait in frames
and the range of grants per requested pair.

10.3 Target 4
-------------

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

10.4 Records
------------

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
skip PORT CYCLE COUNT            Line card PORT leaves its next COUNT grants
                                 from CYCLE on unused
fault PORT CYCLE KIND            The next good header of line card PORT from
                                 CYCLE on carries a faulty count, KIND
                                 ``back``, ``lead``, ``credit`` or ``both``
tally PORT COUNTER COUNT         The case makes COUNT events of COUNTER at PORT
                                 (``all`` for the sum over the ports), and the
                                 counter monitor must count exactly that many
ringbusy                         The access on the line before needs a grant in
                                 the ring, which the model takes as given
================================ =============================================

In the expectation file a free output slot is a ``be PORT CYCLE`` record,
checked for ``tx_valid`` and the header CRC by the transmit checker and for
everything else by the scoreboard. A reserved slot is a ``tx`` record whose
FLAGS field is VALUE/MASK (only FS is compared) and whose RPORT, COUNT,
CREDIT and LEAD fields are ``-``.

10.5 Cases
----------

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
``be_reset_in_flight``   Every input backlogged to output 9 (pool 32), which  RC-1
                         is never reserved, three BE_RESETs of port 9 at
                         different slot phases with grants in flight, the
                         credits in flight never above the pool, pool and
                         CREDIT_ERROR after the quiet point from the
                         scoreboard
``be_credit_outage``     CREDIT_INIT of 0x8000, 40,000 and 0xFFFF refused     RC-2
                         and 32,767 taken for port 5, line card 5 silent
                         while the element spends that whole pool, then a
                         credit return of 32,767 in one header, taken without
                         a request error, and the rest of the queues to
                         output 5 delivered
``be_ring_empty``        Best effort stopped twice under backlog with STATUS  RC-3
                         read every 5 cycles up to 8 x G + 130 cycles later,
                         RING_EMPTY from the scoreboard and set by the bound
``be_frame_load``        Full and proof size. Best effort stopped before the  RC-4
                         last line-card slot, the element disabled after the
                         last receive beat, FRAME_LOAD refused while the last
                         grants are in flight (``ringbusy``), then taken
                         after the bound and read back through TIMER
``be_before_switch``     Best effort on with no calendar loaded, every input  RC-5
                         backlogged to every output, fill of the free pairs
                         over 200 slots before the first switchover, then a
                         switch to a 50 % calendar
``be_starvation``        Full and proof size. Calendar in which every data
                         row except row 1 reserves outputs 1, 2 and 3 from
                         inputs 1, 2 and 0, so input 0 and outputs 1 and 2
                         are free together only in slot 1. Line card 0 keeps
                         at least 8 cells queued for outputs 1 and 2 over 34
                         frames (40 at proof size), pool 100, and both pairs
                         must be granted within the round-robin bound
``counters_best_effort`` Five grants left unused at line cards 11 and 20,
                         four faulty headers of line card 6 making five
                         request errors, REQUEST_ERROR read after each and
                         cleared under traffic, every UNUSED_GRANT and
                         REQUEST_ERROR read under traffic and after the
                         quiet point, event counts stated with ``tally``
======================== ==================================================== =============

Every case that stops best effort with a quiet point also reads UNUSED_GRANT,
REQUEST_ERROR and CREDIT_ERROR of every port after it, and
``be_half_calendar`` reads UNUSED_GRANT and REQUEST_ERROR of every port under
full load. The case ``credit_pool`` reads them after its RV traffic, whose
counts step back when they wrap at 2^15.

10.6 Results
------------

The results in the following table were measured with the cases of this
section and the two cases of section 4 that send RV counts, at seed 1, on the
element with the credit scheduler fixes of the review (RC-1 to RC-5), each
run as ``make build/results/full/<case>.log``. The fill of
``be_half_calendar`` is target 4. Reads are those of UNUSED_GRANT and
REQUEST_ERROR.

======================== ======== ===========================================
Case                     Result   Figures
======================== ======== ===========================================
``be_half_calendar``     pass     48,240 best-effort cells in 48,384 free
                                  pairs over three frames, 99.70 %. 64 reads
                                  exact
``be_lost_grant``        pass     7,680 cells, 3 grants corrupted, found and
                                  requested again. 64 reads exact
``be_idle_crc``          pass     7,680 cells, 3 grants skipped on the
                                  corrupted slots and requested again. 64
                                  reads exact
``be_rebaseline``        pass     2,260 cells. 64 reads exact
``be_lead``              pass     9,600 cells. 64 reads exact
``be_port_reset``        pass     2,909 cells, 9 dropped by the port reset,
                                  23 grants refunded, 2 hidden. 64 reads
                                  checked, 46 of them exact and 18 within the
                                  range that the hidden grants allow
``be_long_queue``        pass     33,400 cells, grant counts past 2^16, 187
                                  request errors from the reports past the
                                  limit. 64 reads exact
``be_reset_in_flight``   pass     1,735 cells, no credit-in-flight excess
                                  across three resets. 64 reads exact
``be_credit_outage``     pass     34,100 cells to output 5 with CREDIT_INIT
                                  32,767, one credit step of 32,767 after the
                                  outage and no request error. 64 reads exact
``be_ring_empty``        pass     74 STATUS reads with the ring busy, 6 of
                                  them after the crossbar read of the last
                                  slot granted, 30 with it empty, none across
                                  an edge
``be_frame_load``        pass     Full and proof size. The refused
                                  FRAME_LOAD lay inside the ring spans
``be_before_switch``     pass     6,304 best-effort cells in 6,304 free pairs
                                  before the first switchover, 100 %. 64
                                  reads exact
``be_starvation``        pass     Full and proof size. Pair (0,2) granted
                                  once and pair (0,1) 34 times over 34
                                  frames, longest wait 30 frames. At the
                                  proof size 10 and 31 grants over 40
                                  frames, longest wait 3 frames
``counters_best_effort`` pass     5 unused grants and 5 request errors, as
                                  the case states. 133 reads exact
``basic`` (full, proof)  pass     GR refresh of every pair
``credit_pool``          pass     436 request errors where the RV counts
                                  wrap at 2^15. 63 reads exact, REQUEST_ERROR
                                  of port 1 not checked (receive disabled
                                  after traffic)
======================== ======== ===========================================

The proof-size ``be_frame_load`` was also run with this testbench on the RTL
before the fixes, where it fails because the FRAME_LOAD is accepted. The rows
of ``be_half_calendar`` and ``be_starvation`` were measured on the element
with the start diagonal of the interface specification, section 9.2. With a
start diagonal taken from the slot alone, pair (0,2) of ``be_starvation`` is
never granted, and the round-robin check fails that case at both sizes. On the
same element the check counts 17,030 series of 32 frames in
``be_credit_outage``, with a longest wait of 31 frames. The event counts of
``counters_best_effort`` were shown to fail the case when one of them is
changed by one in a copy of its stimulus.

10.7 Limits
-----------

The following points are not covered by the best-effort cases:

* A read of UNUSED_GRANT or REQUEST_ERROR near one of its events is checked
  against a range, because the count cycles are not specified.
* A request error that depends on a hidden grant leaves REQUEST_ERROR of its
  port unchecked for the epoch.
* FRAME_LOAD is not used in a best-effort epoch, because the scoreboard
  derives frame numbers from the cycle count.
* The round-robin check skips every slot in which it cannot show that a pair
  is requested (section 10.2), which includes every slot outside a check
  window. At the full size only ``be_starvation`` and ``be_credit_outage``
  keep pairs requested for more than PORTS frames inside a window.

11 Credit Scheduler Testbench
=============================

11.1 Harness
------------

The credit scheduler has a testbench of its own (``dv/tb/sched/eo_sched_tb.sv``).
It instantiates ``eo_credit_scheduler`` and ``eo_frame_timer`` and plays every
other neighbour of the unit cycle by cycle. The bound checkers of the unit
(``rtl/eo_credit_scheduler_checker.sv``, ``rtl/eo_ring_write_checker.sv`` and
``rtl/eo_sched_ring_checker.sv``) are compiled into every build, and the build
uses ``--assert``, ``--x-initial unique`` and ``+verilator+rand+reset+2``.
The testbench reads the outputs of a cycle and drives the inputs of the same
cycle at the falling edge. The neighbours are listed in the following table.

================= ==============================================================
Neighbour         Behaviour in the testbench
================= ==============================================================
Calendar store    ``row_valid`` in cycle 6 of timer slot t - G - 3 with frame,
                  slot, control, reserved and select of row t. The rows come
                  from a calendar chosen by the run (none, half of the ports
                  at random, alternating halves, one quarter, or outputs
                  reserved from any input). Without a calendar nothing is
                  reserved and the selects are random, as a bank that was
                  never written holds. Control rows reserve nothing
Receive ports     One header per slot at a fixed link offset of 0 to 24, or
                  headers at random cycles at least BEATS cycles apart. A
                  header presented in cycle v stands for beat 0 at the pins in
                  cycle v - 2
Line cards        Cumulative request counts per pair within 32,767 of the known
                  grant count, reported in turn for every output with a new
                  count or queued cells, a backlog beyond that, re-requests of
                  grants found lost through the RV count or the GR refresh, and
                  egress credits returned 1 to 201 cycles (at most 41 in the
                  contention, ring edge and outage runs) after a cell departs
                  in T(t) + 48. At a
                  BE_RESET of port p its line card drops the cells that left
                  port p before the reset takes effect, or returns their
                  credits at once, each with probability one half. Faults are
                  added on purpose (section 11.4)
Crossbar          ``ring.read`` in cycle T(t) + 34 with the position of t
                  modulo 64. A grant whose cell the line card did not send, a
                  random absent cell, or an output or input that is not
                  active in T(t) + 34 gives a refund in T(t) + 43. A cell
                  forwarded to an output that is not active in T(t) + 47 gives
                  a refund in T(t) + 48. Every other cell departs in
                  T(t) + 48
Registers         ``rx_active``, ``tx_active`` and ``be_enable`` levels,
                  ``grant_lead``, ``be_reset`` pulses, CREDIT_INIT writes and
                  FRAME_LOAD. The CREDIT_INIT level follows a write one cycle
                  after its pulse. CREDIT_INIT and GRANT_LEAD are written only
                  in a cycle with ``ring_empty`` set, and FRAME_LOAD only in
                  such a cycle with every port disabled, as the register
                  block refuses them otherwise
Transmit ports    ``grants`` sampled in cycle T(d) - 5 for departure slot d
================= ==============================================================

The frame counter is loaded with one of the last three frame numbers after
the first ``rst_n``, so positions wrap at 2^16 frames early in every run. Port
enables change only in cycle 0 of a slot.

11.2 Model
----------

The model (``dv/tb/sched/eo_sched_tb_pkg.sv``) is a SystemVerilog class written
from the interface specification. It keeps req, grant and the baseline flag of
every pair, the credit baseline and pool of every port, the grants in flight
and the updates that wait for their slot. Each update carries its effect
cycle e, which is v + 2 for a header valid in cycle v, the pulse cycle for a
refund, and the pulse cycle plus one for a CREDIT_INIT write or BE_RESET. In cycle c(t) the model applies,
in this order:

* every waiting update with e <= c(t) - 2, in order of e and, within one cycle,
  register writes, then header updates, then refunds,
* the grants of the slot before, where a grant to an input reset in this window
  takes its credit and leaves the grant count alone, and a grant to an output
  whose pool a reset in this window emptied leaves the pool at zero,
* the wrapped wavefront matching of slot t of frame f from diagonal
  (f + t) mod PORTS.

A grant is in flight from its application up to T(t) + 43 when it is
refunded there, and up to T(t) + 48 otherwise. Its end is recorded when the
crossbar reads its ring entry, and a grant whose entry is not read yet is in
flight. A BE_RESET that takes effect in cycle e loads the pool with
CREDIT_INIT less the grants to the port in flight in cycle e, or zero when
there are more of them. Applied in the order above, a reset used for slot
t + 1 does not count the grants of slot t, and a refund of cycle e is
counted and then added.

The header fields of slot t are taken from the state after the grants of slot
t are applied, which is the state used for slot t + 1. A departure without a
new grant refreshes the pair named by the refresh pointer of its input, which
starts at 0 after ``rst_n`` and moves on by one after every slot that does not
grant the input.

The testbench runs two copies of the model. The reference copy makes its own
grants and gives every expected value. The shadow copy takes the unit's grants
from the strobe and is used for the direct checks of section 11.3, so those
checks hold for any legal matching.

11.3 Checks
-----------

The checks are listed in the following table.

======================== ===================================================
Check                    Rule
======================== ===================================================
Header fields            RV, GR, port, count and lead of every port in every
                         departure slot equal the model. Port and count are
                         compared where RV or GR is set, lead where RV is set
Strobe                   Exactly in cycle 3 of every timer slot from the first
                         departure with a processed slot. A strobe for an
                         earlier departure carries neither RV nor GR
Ring entries             Valid and select of every output equal the model in
                         cycle T(t) + 35
Legal grants             Every grant of the unit is a requested pair of the
                         shadow, so it is free, not in a control slot, on
                         schedulable ports, with best effort enabled, a
                         baseline, an outstanding count and credit. A pair
                         with one outstanding cell is never granted again
                         before its request count moves
Matching                 At most one grant per input and per output. Maximal,
                         so no requested pair has both ports unmatched
Round robin              Every requested pair on the start diagonal
                         (f + t) mod PORTS is granted
Fairness bound           A pair requested in every data slot of 2 x PORTS
                         consecutive slots, or in slot t of PORTS consecutive
                         frames, is granted in one of them
Pools                    ``credit_pool`` never exceeds CREDIT_INIT, and equals
                         the model whenever the port has been quiet for 24
                         cycles
Egress credit            The cells granted to an output and not yet refunded,
                         dropped or credited by its line card never exceed
                         CREDIT_INIT. This count does not use the model
Error pulses             One ``request_error`` or ``credit_error`` pulse per
                         ignored update or clamp, 1 to 24 cycles after the
                         update's interface cycle, and no other pulse
RING_EMPTY               Clear exactly from c(t) + 2 to T(t) + 48 of every slot
                         with a requested pair and set in every other cycle,
                         and set at the latest 8 x G + 66 cycles after best
                         effort is disabled
Timer                    The timer cycle equals the testbench count
======================== ===================================================

A run fails when any check fails, when the strobe, ring or pool check never
ran, or when no grant was made. The egress credit check is suspended for an
output after a credit excess, a forced credit count, ``rst_n`` or a
CREDIT_INIT write with cells still owed, until no cell is owed and every
returned credit has reached the pool, because these leave the count
unrelated to the pool.

The fairness bound follows from the arbiter. Pair (i, j) lies on diagonal
(j - i) mod PORTS. The start diagonal goes up by one from slot to slot within
a frame and by two into slot 0, which is a control slot. CONTROL is a
multiple of 2 x PORTS in both builds, so 2 x PORTS consecutive slots hold at
most one control slot, and their data slots start from every diagonal. The
start diagonal of slot t goes up by one from frame to frame, and 2^16 is a
multiple of PORTS, so it equals (j - i) mod PORTS in one of any PORTS
consecutive frames. Every run reports the longest wait in slots, the longest
run of frames in which a pair was requested in one slot without a grant, and
the spread of grants per pair.

11.4 Tolerances and stimulus rules
----------------------------------

The specification does not fix the cycles in the following table, so the
checks allow the window given.

=========================== ====================================================
Item                        Window
=========================== ====================================================
Error pulses                1 to 24 cycles after the header valid cycle or
                            the refund cycle
Pool after CREDIT_INIT      16 cycles in which the pool may still exceed a
                            lowered CREDIT_INIT
Pool comparison             Only after 24 cycles without an update, refund or
                            grant of the port
=========================== ====================================================

The stimulus keeps the following rules, each because the result would depend
on an order the testbench does not aim at:

* A CREDIT_INIT write or BE_RESET never shares its effect cycle with a header
  update of the same port. A BE_RESET can share it with a refund, whose
  cycle is fixed.
* Headers of one port are at least BEATS cycles apart (8 in the production
  build, 2 in the proof build).
* Changes of BE_ENABLE and GRANT_LEAD, CREDIT_INIT writes, BE_RESET pulses
  and FRAME_LOAD are at least two cycles apart, whatever the port, as APB
  accesses are.
* Faulty headers are sent on purpose: a request count moved backward, a
  request count that leads the grant count by 2^15 or more, a credit count
  moved backward, a credit excess, both a request and a credit fault in one
  header, and at the proof size a request for an output above PORTS - 1.

11.5 Runs
---------

``make sched-test`` builds the testbench at both sizes and runs the cases in
the following table, each with its own seed. It prints the number of runs
passed and failed and fails if any run fails.

====================== ====== ====== =================================================
Run                    Size   Slots  Stimulus
====================== ====== ====== =================================================
``random_1`` to ``_3`` full   8,000  Random header cycles, bursts, lost grants, absent
                                     cells, faults and excess credits, port toggles,
                                     random BE_RESET, random G, a mid-run drain with
                                     new pools and a new G, four calendars
``line_card_1``        full   8,000  Consistent line cards at G = 16
``lead_min_1``         full   8,000  G = 2, then a drain and G = 57
``lead_max_1``         full   8,000  G = 57, then a drain and G = 2
``contention_1``       full   4,000  Every pair backlogged with large pools, free and
                                     alternating-half calendars, shares reported
``best_effort_1``      full   8,000  Best effort disabled in mid-run with the ring
                                     draining, a credit clamp followed within a few
                                     cycles by a lower CREDIT_INIT, every CREDIT_INIT
                                     rewritten. Then a free calendar, 100 cells for
                                     output 3 and 40,000 for output 5 queued on line
                                     card 0, a BE_RESET of port 0 after which both
                                     queues must receive grants, and a BE_RESET of
                                     every third port
``ports_1``            full   8,000  Ports disabled or in port reset at random, then
                                     the last port held in port reset with grants in
                                     the ring
``reset_1``            full   8,000  Three ``rst_n`` pulses in mid-traffic, each
                                     followed in its first cycle by a CREDIT_INIT
                                     write and two header updates, and two cycles
                                     later by a BE_RESET
``errors_1``           full   6,000  A queue of 40,000 cells, request counts 2^15
                                     ahead of the grant count (refused) and 2^15 - 1
                                     (taken), a request count 2^15 behind, credit
                                     steps of 2^15 (refused) and 2^15 - 1 (clamped),
                                     the long queue then receiving grants, then
                                     random faults
``flight_1``           full   4,000  Random BE_RESETs, half of them in the cycle
                                     before the refunds of T(t) + 43, with grants in
                                     flight, half of the cells absent and no credit
                                     fault. Some must take effect with
                                     a refund of their port, and no ``credit_error``
                                     may occur. Then a BE_RESET of output 2 with its
                                     egress credits held, after which the pool and
                                     the cells owed must add up to CREDIT_INIT and
                                     the returning credits raise no ``credit_error``.
                                     Last, a forced credit excess on output 2 with
                                     CREDIT_INIT 3 and a BE_RESET with more grants in
                                     flight than that, which must load zero
``ring_edge_1``        full   2,400  Eight rounds with every pair backlogged. Each
                                     writes CREDIT_INIT of every port, two cycles
                                     apart, from the first cycle of ``ring_empty``
                                     after the last grant, outputs of that grant
                                     first. The last grant is
                                     refunded in T(t) + 43, or in odd rounds
                                     forwarded to an output disabled in T(t) + 40 and
                                     refunded in T(t) + 48. No ``credit_error`` may
                                     follow and every pool must equal its new
                                     CREDIT_INIT
``no_calendar_1``      full   2,000  Every pair backlogged with no calendar for half
                                     the run, in which every pair must be granted,
                                     then a calendar
``blocked_pair_1``     full   36,864 CREDIT_INIT 100, G = 16 and a calendar whose
                                     data rows other than row 1 reserve output 1
                                     from input 1, output 2 from input 2 and output
                                     3 from input 0, so input 0 and outputs 1 and 2
                                     are free together only in slot 1. Line card 0
                                     keeps at least 8 cells for outputs 1 and 2 and
                                     every other queue is empty. Pairs (0, 1) and
                                     (0, 2) must each be granted at least once per
                                     PORTS frames over 36 frames
``proof_outage_1``     proof  45,000 CREDIT_INIT 32,767 on output 1, whose link
                                     carries no header while its pool is granted
                                     down to zero. The line card then returns a
                                     credit step of exactly 32,767, which must be
                                     taken without a request or credit error, leave
                                     the pool at 32,767 and let the output be granted
                                     again
``proof_frame_load_1`` proof  8,000  Six FRAME_LOADs of random frame numbers with
                                     every port disabled, each once ``ring_empty`` is
                                     set, so the ring index of every later slot moves
``proof_*``            proof  640    The random (seeds 1 and 2), line card,
                       to            contention, best effort, reset, errors, flight,
                       20,000        ring edge, no calendar and blocked pair (40
                                     frames) stimulus at the proof size
====================== ====== ====== =================================================

The runs that cover the findings RC-1 to RC-6 of the Design Review are listed
in the following table.

======= ==================================================================
Finding Runs
======= ==================================================================
RC-1    ``flight_1``, ``proof_flight_1``, and the random BE_RESETs of the
        ``random`` and ``flight`` runs
RC-2    ``proof_outage_1``
RC-3    Every run through the RING_EMPTY check, and ``ring_edge_1``,
        ``proof_ring_edge_1``
RC-4    ``proof_frame_load_1``
RC-5    ``no_calendar_1``, ``proof_no_calendar_1``
RC-6    ``blocked_pair_1``, ``proof_blocked_pair_1``, and the fairness bound
        over PORTS frames in every run
======= ==================================================================

The refusals of CREDIT_INIT above 32,767 and of FRAME_LOAD while
``ring_empty`` is clear are made by the register block, which this testbench
does not contain.

11.6 Results
------------

The results of ``make sched-test`` on the current credit scheduler, with the
start diagonal (f + t) mod PORTS, are given in the following table. The share
is the range of grants per pair over the run. The wait is the longest run of
requested slots without a grant, against the bound of 2 x PORTS slots, and
the frames are the longest run of frames in which a pair was requested in one
slot without a grant, against the bound of PORTS frames.

======================== ======= ======== ================ ==== ===== ====== =====
Run                      Verdict Grants   Share            Wait Bound Frames Bound
======================== ======= ======== ================ ==== ===== ====== =====
``random_1``             PASS    103,313  10 to 265        25   64    8      32
``random_2``             PASS    104,806  35 to 254        28   64    8      32
``random_3``             PASS    87,224   4 to 239         24   64    8      32
``line_card_1``          PASS    100,792  4 to 242         9    64    8      32
``lead_min_1``           PASS    95,085   6 to 229         9    64    8      32
``lead_max_1``           PASS    98,602   11 to 259        10   64    8      32
``contention_1``         PASS    94,918   45 to 578        63   64    4      32
``best_effort_1``        PASS    73,399   18 to 147        21   64    8      32
``ports_1``              PASS    99,569   45 to 253        13   64    8      32
``reset_1``              PASS    31,605   7 to 66          12   64    2      32
``errors_1``             PASS    63,100   19 to 164        14   64    7      32
``flight_1``             PASS    27,735   1 to 104         12   64    4      32
``ring_edge_1``          PASS    16,011   1 to 40          12   64    2      32
``no_calendar_1``        PASS    29,760   6 to 61          41   64    3      32
``blocked_pair_1``       PASS    37       0 to 35          1    64    31     32
``proof_random_1``       PASS    25,974   622 to 2,754     7    8     3      4
``proof_random_2``       PASS    20,640   191 to 2,368     7    8     3      4
``proof_line_card_1``    PASS    3,818    129 to 296       4    8     3      4
``proof_contention_1``   PASS    21,066   874 to 2,384     7    8     3      4
``proof_best_effort_1``  PASS    4,804    63 to 940        7    8     3      4
``proof_reset_1``        PASS    2,220    0 to 208         3    8     3      4
``proof_errors_1``       PASS    3,612    0 to 1,123       3    8     2      4
``proof_flight_1``       PASS    4,376    0 to 413         3    8     3      4
``proof_outage_1``       PASS    65,220   21 to 13,185     7    8     3      4
``proof_ring_edge_1``    PASS    2,771    0 to 285         3    8     3      4
``proof_frame_load_1``   PASS    8,201    0 to 700         3    8     3      4
``proof_no_calendar_1``  PASS    5,830    181 to 479       7    8     3      4
``proof_blocked_pair_1`` PASS    44       0 to 33          1    8     3      4
======================== ======= ======== ================ ==== ===== ====== =====

All 28 runs passed. The contention runs reach a wait of 2 x PORTS - 1 slots,
the longest the arbiter allows. Every pair without a grant in the proof-size
runs with a share from 0 was never requested, as the request count that
``+pairs`` prints shows, and ``blocked_pair_1`` leaves every queue but two
empty.

In ``blocked_pair_1`` pairs (0, 1) and (0, 2) received 34 and 2 grants over
36 frames, where at least one each is required, and the longest frame wait
of 31 lies one below the bound. In ``proof_blocked_pair_1`` they received 30
and 10 grants over 40 frames, where at least 10 each are required.

The random phase of ``flight_1`` made 168 BE_RESETs, 160 of them with grants
in flight and 14 in the cycle of a refund of their port. ``proof_flight_1``
made 311, with 255 and 9. The held reset found 5 grants in flight at the
full size and 4 at the proof size, and the saturated reset found 6 against a
CREDIT_INIT of 3 in both. The outage in ``proof_outage_1`` ended with a
credit step of exactly 32,767.

An earlier version of the new runs was also made on the design before the
grants in flight were added, and the seven runs tried all failed.
``flight_1``, ``proof_flight_1`` and ``proof_random_1`` found the pool loaded
with CREDIT_INIT at a BE_RESET with grants in flight. ``proof_ring_edge_1``,
``proof_frame_load_1``, ``proof_no_calendar_1`` and ``proof_outage_1`` found
``ring_empty`` set inside the window up to T(t) + 48. The other runs were not
made on that design.

Two earlier failures on the design with the grants in flight were resolved as
follows. The ``random`` runs stopped on the checker's assertion that a pool
never falls below zero, after a BE_RESET with more grants in flight than
CREDIT_INIT, which only follows a credit excess. The specification now takes
such a grant with a floor of zero, and the model does the same. The
``ring_edge`` runs wrote CREDIT_INIT of one port per cycle and then saw a
``credit_error`` after writes that lowered CREDIT_INIT. APB accesses complete
at least two cycles apart and the design relies on that spacing, so the
testbench was at fault, and every register access is now spaced by at least
two cycles.

Before the refresh pointer, ``proof_best_effort_1`` failed because pair
(0, 3) received no grant after the best-effort reset of port 0. Input 0 was
granted for its long queue in every departure that could refresh pair (0, 3),
so its line card never learned the baseline. Two faults of the testbench hid
behind the same symptom and were corrected: line cards reported only changed
counts, and the random proof-size calendar left pair (0, 3) free only in
slots whose diagonal order blocked it.

11.7 Limits
-----------

The following points are not covered by this testbench:

* The calendar store, receive ports, crossbar and registers are played by the
  testbench from their interface descriptions. Their own timing is checked by
  the top-level cases, not here.
* A CREDIT_INIT write or BE_RESET never shares its effect cycle with a header
  update of the same port, so that order within one cycle is specified but
  not exercised. A BE_RESET does meet refunds.
* ``proof_outage_1`` checks the largest credit step that a legal CREDIT_INIT
  allows, and ``proof_frame_load_1`` checks legal loads only. The refusals
  that keep the stimulus legal are checked by the top-level cases.
* The outage needs 32,767 grants to one output, so it runs at the proof size
  only.
* Pools are compared with the model only after 24 quiet cycles. In between,
  only the CREDIT_INIT bound is checked.
* Error pulses of updates still in flight when ``rst_n`` is asserted are not
  checked, because the reset discards them.
* A request for an output above PORTS - 1 can only be sent at the proof size,
  because the port field has five bits.
* Best effort is enabled 2 x PORTS slots after the links come up, so every
  pair has seen a GR refresh before its input is busy. Recovery of a pair
  baselined under full load, which waits for the refresh pointer, is not
  measured.
* The fill of free pairs (target 4) is measured at the top level, not here.

12 Gate-Level Simulation
========================

The synthesized netlist of the proof-size element (PORTS 4, BEATS 2, SLOTS 16,
CONTROL 8) is simulated with the ASAP7 cell models in the runs started
by ``make gls``. The synthesis script builds it with the proof parameters into
``build/synth_proof``, with the hierarchy kept. The proof size is used because
it holds every unit of the element and has top-level cases of its own, and
because it synthesizes in minutes where the full-size element takes hours.

12.1 Models
-----------

The cells are simulated with the RVT model files and ``empty.v`` of the PDK.
Their flops are UDP tables, so every flop starts at X in Icarus. Verilator
5.052 gives these UDP flops no nonblocking update, and in a chain of three of
them one clock edge moved a bit through two flops. The Verilator build
therefore replaces the PDK's sequential model file with ``dv/gls/asap7_flops.v``,
which models the same flop cells from their Liberty functions. Icarus runs
the PDK models unchanged. Both simulators ignore the specify blocks, so the
runs are zero-delay and contain no timing check.

The register-file and RAM macros are simulated with models of their own in
``dv/gls``, written from the pin lists of their Liberty files. Their behaviour
is given in the following table.

====================== =========================================================
Macro                  Behaviour of the model
====================== =========================================================
``fakeregfile_32x46``  Write under the bit mask. Read data registered when
                       ``ren_in`` is high and held otherwise. A read of the
                       address written in the same cycle returns X.
``fakeregfile_128x64`` As ``fakeregfile_32x46``
``fakeram7_256x256``   One access per cycle. Read data registered on a read
                       and X after a write.
====================== =========================================================

An enable or write enable at X makes the read data X and the written word X,
so an unknown control is not masked by the model. The proof-size netlist
contains 24 ``fakeregfile_32x46`` macros (the deskew buffers) and neither of
the other two.

12.2 Top-level cases
--------------------

The RTL runs of section 4 never take the macro branch of the RAM wrappers.
The seven top-level cases with a proof-size build (``basic``,
``interrupts``, ``be_frame_load``, ``be_starvation``, ``gap_race``,
``rst_n_short`` and ``engine_abort_late``) therefore first run on the RTL built with ``EO_ASAP7_MACROS`` and the macro
models of section 12.1, with every bound checker in place. A fault of a
wrapper or a model shows up there and is not mistaken for a netlist fault.

The same cases run on the netlist in
Verilator, with the stimulus and expectation files of the RTL runs. The
testbench is built with the define ``EO_GATE_LEVEL``, which instantiates
``eo_top`` without parameters. Every check of the testbench works on the pins
and stays in force: the transmit records of the expectation file, the target 1
latency, APB responses and read data, the counter monitor and the ``irq``
checks. The bound checkers of ``rtl/*_checker.sv`` are not compiled, so their
assertions are not evaluated on the netlist. Verilator is two-state, and every
flop and macro word starts from a random value. Each case runs five times on
the netlist, with seeds 1 to 5, to expose a dependence on initial values.

12.3 Reset from unknown state
-----------------------------

The testbench ``dv/gls/eo_gls_reset_tb.sv`` runs the netlist in Icarus, where
every flop and RAM word starts at X. The receive inputs and the APB bus are
held idle at zero, and ``rst_n`` is low from time zero for a given number of
rising edges. For 1,000 cycles after the release the outputs are sampled at
every falling edge. Each of ``tx_valid`` (every port), ``irq``, ``pready`` and
``pslverr`` must be 0 or 1, and ``tx_data`` of a port with ``tx_valid`` low
must be zero. In the middle of this span ID, INT_STATUS and COUNTER[0][0] are
read and compared with their reset values from the Interface Specification.

The Interface Specification gives no minimum length of ``rst_n``, and its frame
timer starts after the last rising edge at which ``rst_n`` is sampled low, so
a reset of one cycle must be enough. The run is made with one cycle and with
the eight cycles of the top-level cases. A third run never asserts ``rst_n``
and must report unknown control outputs, which shows that the check can fail.

12.4 Results
------------

The results of ``make gls`` are given in the following table. Every case ran
on the RTL with macros and on the netlist with seeds 1 to 5, and every run
gave the same reserved cell count.

================================== ========= ====== ========================================
Run                                Tool      Result Figures
================================== ========= ====== ========================================
Proof-size netlist                 Yosys     Built  86,840 cells, 20,736 flops, 24 macros
``basic``                          Verilator Pass   72 reserved cells, latency 48 cycles
``interrupts``                     Verilator Pass   473 reserved cells, latency 48 cycles,
                                                    20 ``irq`` checks
``be_frame_load``                  Verilator Pass   44 reserved cells, latency 48 cycles
``be_starvation``                  Verilator Pass   1,599 reserved cells, latency 48 cycles
``gap_race``                       Verilator Pass   349 reserved cells, latency 48 cycles
``rst_n_short``                    Verilator Pass   150 reserved cells, latency 48 cycles
``engine_abort_late``              Verilator Pass   63 reserved cells, latency 48 cycles,
                                                    1,451,976 cycles
Reset of 1 cycle from X            Icarus    Pass   Control outputs known and idle
                                                    ``tx_data`` zero in all 1,012 cycles,
                                                    three reads exact
Reset of 8 cycles from X           Icarus    Pass   As for 1 cycle
No reset                           Icarus    Pass   Control outputs X in all 1,102 cycles,
                                                    as required of this run
================================== ========= ====== ========================================

``make -k -j3 gls`` closed with 45 passed, 0 failed on the RTL of the engine's
registered busy flag. It shared the machine with layouts and proofs and took
about an hour, most of it the five netlist runs of ``engine_abort_late``, so
it is not part of ``make ci``.

No RTL fault was found. The first netlist build in Verilator used the PDK's
UDP flops and failed both cases, with the second beat of every switched cell
zero, until the flop models of section 12.1 replaced them. The same cases
pass on the RTL with the macro models, so the failure lay in the simulation
of the flops and not in the netlist.

12.5 Limits
-----------

The following points are not covered:

* The assertions of the bound checkers, which are not part of the netlist.
* Timing. The runs are zero-delay without SDF, so setup and hold rest on the
  static timing of ``make synth``.
* The eight-port and full-size netlists, which are not simulated.
* X propagation in traffic. The cases run in the two-state Verilator, and the
  Icarus run keeps every input idle, so a reset under traffic, a port reset
  and the engine are not run from X.

13 RAM Wrapper Testbench
========================

The calendar store is the only unit that registers its macro inputs on the
falling edge (``FALLING_INPUT`` of ``eo_ram_sp``), and at every size that the
top-level cases run its banks are either flops or not simulated with macros.
The wrapper testbench ``dv/tb/ram/eo_ram_tb.sv`` therefore builds the macro
branch of ``eo_ram_sp`` twice with ``EO_ASAP7_MACROS`` and the macro model of
``dv/gls``, once with each setting of the option, at 1,024 rows of 300 bits
(four row tiles and two column tiles).

Both copies take the same random accesses, driven with nonblocking
assignments after the rising edge as a unit's flops drive them: 70 % of cycles
access, a row is written before it is first read, and the rows fall in a
window of 64 that moves across every tile. A reference array gives the data of
every read, and both copies must return it in the cycle after the read. The
run fails if a read differs or if no read was checked.

``make ram-test`` runs it in ``make test`` and ``make ci``. One run of 40,000
cycles checks 13,519 reads after 14,457 writes and passes. With the falling
edge register changed to the rising edge as a trial, 13,412 of the reads fail,
so the check sees a register that moves the macro access by one cycle.
