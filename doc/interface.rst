=====================================
Euphonia-OTN Interface Specification
=====================================

1 Design
========

Euphonia-OTN is a 32-port TDM cell-switch element for an OTN cross-connect
fabric. Every fabric port carries one 256-byte cell per slot in each direction.
A calendar names, for every slot of a 1,024-slot frame, the input that feeds
each output. A reserved cell leaves the element exactly six slots (48 cycles)
after the start of the slot it is stamped for, on every port and for every
calendar. Pairs that the calendar leaves free are offered to best-effort
traffic, which the line cards request and the element grants against egress
credit. An on-chip schedule engine turns a 32 x 32 demand matrix into a new
calendar, which takes effect at a frame boundary chosen by software.

The element runs on one clock (``clk``, 400 MHz) with one synchronous
active-low reset (``rst_n``). There is no clock-domain crossing, and after the
deskew buffers the datapath has no handshake and no backpressure.

1.1 Parameters
--------------

The top level ``eo_top`` takes the parameters in the following table. The
production values are the defaults. The proof build uses the reduced values in
the last column and keeps every field width of the production build.

============================ ============ ============ ==========
Parameter                    Name         Production   Proof
============================ ============ ============ ==========
Ports                        PORTS        32           4
Beats per cell               BEATS        8            2
Cycles per slot              (fixed)      8            8
Slots per frame              SLOTS        1,024        16
Control slot period          CONTROL      64           8
Deskew buffer                (fixed)      4 cells      4 cells
Crossbar delay D             (fixed)      6 slots      6 slots
============================ ============ ============ ==========

A slot lasts eight cycles in every build. With two-beat cells a cell occupies
the first two cycles of its eight, and the other cycles carry no beat. Slots
whose number is a multiple of CONTROL are control slots. They are never
reserved and never granted, so 1,008 data slots per frame remain.

2 Ports
=======

The top level has flat ports, listed in the following table. Port p of a
packed array occupies index p.

============== ====== ===================== =================================
Signal         Dir    Width                 Description
============== ====== ===================== =================================
clk            in     1                     Clock
rst_n          in     1                     Synchronous reset, active low
rx_valid       in     PORTS                 Receive beat valid, per port
rx_data        in     PORTS x 256           Receive beat, per port
tx_valid       out    PORTS                 Transmit beat valid, per port
tx_data        out    PORTS x 256           Transmit beat, per port
paddr          in     16                    APB address
psel           in     1                     APB select
penable        in     1                     APB enable
pwrite         in     1                     APB write
pwdata         in     32                    APB write data
pstrb          in     4                     APB write strobes
pprot          in     3                     APB protection (ignored)
prdata         out    32                    APB read data
pready         out    1                     APB ready
pslverr        out    1                     APB error
irq            out    1                     Interrupt, active high, level
============== ====== ===================== =================================

Every input is sampled on the rising edge of ``clk`` and every output is
driven from a register, with ``pready`` and ``pslverr`` also forced low in every
cycle in which ``rst_n`` is low. ``tx_data`` is zero in a cycle with
``tx_valid`` low. Every input and output, ``rst_n`` included, is given a
maximum of 750 ps and a minimum of 0 ps of external delay relative to the
rising edge of ``clk``.

3 Cell Format
=============

A cell is eight beats of 256 bits. Byte 0 of the cell occupies
``data[255:248]`` of beat 0, byte 1 ``data[247:240]``, and so on. Bytes 0 to 15
are the header and bytes 16 to 255 the payload. Multi-byte fields are big
endian. The header fields are listed in the following table.

======== ================ ==================================== ======================================
Bytes    Field            Toward the element (receive)         From the element (transmit)
======== ================ ==================================== ======================================
0 [7:4]  type             0 idle, 1 TDM, 2 best effort         Same, 0 for idle cells
0 [3:0]  flags            bit 2 RV, bit 1 CV                   bit 3 FS, bit 2 RV, bit 1 CV, bit 0 GR
1-3      tag              Connection tag                       Copied from the switched cell, 0 idle
4-5      frame            Frame of the stamped slot            Departure frame
6-7      slot             Stamped slot in bits 9:0             Departure slot in bits 9:0
8 [4:0]  port             Output the request is for            Output of the grant or refresh
9-10     count            Cumulative requests for that output  Cumulative grants for the pair
11-12    credit           Cumulative egress credits returned   Cumulative best-effort cells sent
13 [5:0] lead             0                                    Lead of the grant, 0 otherwise
14-15    crc              CRC-16 of bytes 0 to 13              Recomputed
======== ================ ==================================== ======================================

Unused header bits are sent as zero and ignored on receipt. Bits 15:10 of the
slot field are ignored on receipt (at the proof size, every bit above bit 3).
The CRC is CRC-16-CCITT with polynomial 0x1021, initial value 0xFFFF, no
reflection and no final XOR, computed over bytes 0 to 13 in order. Its high
byte is byte 14. A header is good when bytes 14 and 15 equal the CRC of bytes
0 to 13. An idle cell sent by the element has a zero payload.

Types other than 0, 1 and 2 are dropped on receipt and counted as drops. The
flag RV marks a valid request (port and count), and CV a valid credit count.
On transmit, FS marks departure slot 0, RV a new grant, GR a grant-count
refresh and CV the credit field, which the element sets in every header.

4 Timing
========

4.1 Frame timer
---------------

The frame timer counts the cycle within the slot (0 to 7), the slot (0 to
SLOTS - 1) and the frame (modulo 2^16). Cycle 0 of slot 0 of frame 0 is the
cycle that follows the last rising edge at which ``rst_n`` is sampled low.
T(f, t) denotes the cycle in which slot t of frame f starts, counted in that
numbering. A value is presented in cycle n when it is stable at the rising
edge that ends cycle n, and a register or RAM written in cycle n holds the new
value from cycle n + 1. Positions (f, t) are compared and offset as the single number
f x SLOTS + t modulo 2^16 x SLOTS. A position difference is taken in half
range, so a difference below 2^15 x SLOTS is ahead and any other is behind.

Software can load the frame counter through FRAME_LOAD while the element is
disabled and the grant ring is empty (section 10.3). The new frame number is
in effect from the cycle after the access, and the cycle and slot counters
are not disturbed.

4.2 Receive window
------------------

A cell stamped (f, t) must present its beat 0 at the receive pins in cycle
T(f, t) + 7 + o, with the skew offset o from 0 to 24 inclusive, and its
remaining beats in the cycles directly after. Offsets 0 and 24 are both
accepted, so three cell times of skew between links are absorbed. In terms of
the frame timer, a beat 0 presented in cycle n is accepted when n - T(f, t) - 7
lies in 0 to 24, early when it is negative and late when it is greater than
24. Cells on one link may come in any order of stamps, and consecutive cells
may be separated by any number of cycles with ``rx_valid`` low.

A cell outside the window is dropped whole. It is never written to the deskew
entry of another slot, and it raises the early or late skew alarm of its port.

4.3 Deskew buffer
-----------------

Each receive port keeps four entries of one cell, entry t mod 4 for slot t.
Every entry has a tag (valid, stamp and type) held in registers and a data
part of eight beats held in RAM. Every RAM pin is driven by a register of the
port, so a beat is written one cycle after it is checked, and the read
address is decoded one cycle ahead of the read from the port's own copy of
the frame timer. The cycles in the following table apply to a cell stamped
(f, t) and arriving with offset o. T stands for T(f, t).

================================ ======================================================
Cycle                            Step
================================ ======================================================
T + 8 + o                        Header checked, tag of entry t mod 4 written
T + 9 + o + j                    Beat j written to the entry
T + 38 + j                       Read address and enable of beat j registered
T + 39 + j                       Beat j read from the entry, on every port at once
T + 40                           Tag read: the cell is present if valid with stamp (f, t)
================================ ======================================================

A cell that arrives at offset 24 writes beat j in cycle T + 33 + j, six
cycles before it is read. The cell of slot t + 4 that arrives at offset 0
writes its tag in cycle T + 40 and its beat j in cycle T + 41 + j. Each beat
is therefore read two cycles before it can be overwritten, and the tag is
read in the last cycle in which it still belongs to slot t. A valid gap seen by cycle T + 39 clears the tag
and so removes the cell. The tag read in cycle T + 40 also clears the tag,
unless the cell of slot t + 4 writes it in the same cycle. A stamp therefore
never finds an old tag when its position comes round again after 2^16
frames.

4.4 Cycle budget
----------------

The cycles between the receive pins and the transmit pins are fixed for every
port, slot and calendar. The following table gives the budget for beat 0 of a
cell of slot t.

=========== =============================================================
Cycle       Step
=========== =============================================================
T + 7 + o   Beat 0 at the receive pins (o from 0 to 24)
T + 8 + o   Header checked in the receive port, tag written
T + 9 + o   Beat 0 written to the deskew RAM
T + 32      Calendar row t read for the crossbar
T + 34      Crossbar takes row t and grant-ring entry t, forms its modes
T + 38      Deskew read address registered, every port
T + 39      Deskew read of beat 0, every port
T + 40      Tag check, cell present or absent
T + 41      Cell at the crossbar input
T + 42      Fan-out register
T + 43      First multiplexer level (8:1)
T + 44      Second multiplexer level (4:1), cell at the transmit port
T + 45      Header fields rebuilt
T + 46      Header CRC computed
T + 47      Output stage
T + 48      Beat 0 at the transmit pins, departure slot t + 6
=========== =============================================================

Beat j follows beat 0 by j cycles at every step, so the whole cell departs in
cycles T + 48 to T + 55, which are the first eight cycles of slot t + 6. The
transmit header carries the departure frame and slot, which are (f, t) plus
six slots.

Every unit decodes its steps from its own copies of the frame timer, one per
group of four ports, which load the timer's next state and so equal the timer
in every cycle. A strobe that enables a wide register bank (the crossbar
take, arrive, decide and beat window, the transmit send decision and the
calendar port schedule) is decoded one cycle ahead into a register of its
group, so no timer-derived net spans more than four ports.

5 Receive Port
==============

5.1 Delineation
---------------

A receive port counts valid beats and finds cell boundaries from the header
CRC. It has three states, HUNT, PRESYNC and SYNC, and starts in HUNT.

* In HUNT every valid beat is tested as a header. A good header enters PRESYNC
  and the next header is expected eight valid beats later.
* In PRESYNC a good header at the expected beat counts one more, and the
  sixth good header in a row enters SYNC. A bad header returns to HUNT, which
  tests the beats after it.
* In SYNC a good header at the expected beat clears the bad-header count. A
  bad header drops its cell, is counted as a CRC error and adds one to the
  bad-header count. The seventh bad header in a row returns the port to HUNT,
  counts a delineation loss and raises the delineation-loss alarm.

The cell whose header completes the sixth good header is the first cell
accepted. Only cells received in SYNC are accepted and counted.

5.2 Cell checks
---------------

Each cell accepted in SYNC with a good header is counted as a good cell. Its
request and credit fields are taken whatever its type, its stamp or its
position in the window. It is then written to its deskew entry when all of
the following hold, and dropped and counted as a drop otherwise:

* its type is TDM or best effort (idle cells are counted as good and never
  stored, and neither idle cells nor cells of unknown type are window-checked
  or raise a skew alarm),
* its stamp lies in the receive window (otherwise the early or late alarm is
  raised as well),
* its entry does not already hold a valid tag with the same stamp.

A cell whose eight beats do not come in consecutive cycles is dropped when the
gap is seen and its tag is cleared. The beats after the gap continue to be
counted for delineation. A cell is counted as a drop at most once, and a gap
is counted only in a cell that had been written to its entry, at any beat from
beat 1 on.

6 Calendar and Switchover
=========================

6.1 Calendar rows
-----------------

The element holds two calendar banks of SLOTS rows. A row holds, per output,
a five-bit input select and a reserved bit. Software sees a row as one byte
per output (reserved in bit 7, select in bits 4:0, bits 6:5 read as zero).
One bank is active and the other is the shadow. After ``rst_n`` no calendar is
active and bank 0 is the shadow. A slot with no active calendar reserves no
output, so until the first switchover an output sends idle cells in every
slot except those in which it serves a best-effort grant (section 7.1). Best
effort can therefore run before a calendar has been loaded.

In slot t every output o whose entry in row t of the active bank is reserved
forwards the cell of slot t from the selected input. Control slots are never
reserved, whatever the row holds.

6.2 Bank access
---------------

Each bank is a single-port RAM with a fixed schedule inside every slot. Cycle
0 reads the row for the crossbar, cycle 4 reads the row for the credit
scheduler, and the other six cycles serve the schedule engine's writes and
register accesses. A register access therefore waits at most two cycles for
its bank.

The crossbar reads row t in cycle 0 of timer slot t + 4. The credit scheduler
reads row t in cycle 4 of timer slot t - G - 3, where G is GRANT_LEAD, and
takes it from the bank that will be active in slot t.

6.3 Switchover
--------------

Software loads the shadow, marks it valid, writes SWITCH_FRAME = F and arms.
The switch takes place only at the boundary from frame F to frame F + 1.

The scheduler position in a cycle is the timer position plus G + 3 slots,
which is the row that the credit scheduler reads in that slot. A write of
SWITCH_FRAME or SWITCH_CTRL is decided in the first cycle of its APB access
phase and takes effect in the next cycle, before the access completes, so an
accepted arm cannot miss a commit cycle inside its own access. An arm is
accepted when all of the following hold, and refused with PSLVERR otherwise:

* the shadow is marked valid,
* the schedule engine is idle,
* no switch is armed or draining,
* the scheduler position is still at or before (F, SLOTS - 1).

An arm refused for the last reason alone also sets SWITCH_MISSED. An arm in
the last slot of frame F is therefore refused, and an arm in the last slot of
frame F - 1 is accepted while G + 3 is at most SLOTS.

The switch is committed in cycle 0 of the timer slot whose scheduler position
is (F + 1, 0), if it is armed in that cycle. From then on the credit
scheduler reads rows of frame F + 1 and later from the new bank. The old
active bank drains read-only while the crossbar finishes frame F. In cycle 0
of timer slot (F + 1, 4) the crossbar reads row (F + 1, 0) from the new bank
and the roles swap: the new bank becomes active, the old one becomes the
shadow, marked not valid and open for writes, and SWITCH_DONE is set. A frame
is never switched inside.

ARMED reads 1 from an accepted arm to the commit, and DRAINING from the commit
to the swap. A disarm is accepted only while ARMED is 1. A disarm decided in
the commit cycle is refused, because the commit takes precedence.

6.4 Shadow valid
----------------

SHADOW_VALID is set by SWITCH_CTRL.COMMIT_VALID or when the schedule engine
completes. It is cleared by any accepted shadow row write, by an engine start,
by an abort that stops a run, and by the swap.

7 Crossbar and Transmit Ports
=============================

7.1 Output modes
----------------

For each output o and slot t the crossbar takes row t of the active calendar
and grant-ring entry t in cycle T(t) + 34, and sets the output's mode:

* reserved, when row t reserves output o,
* best effort, when entry t holds a grant for output o,
* idle otherwise.

A reserved output forwards the cell of its selected input when that cell is
present and of type TDM. A best-effort output forwards the cell of the
granted input when that cell is present and of type best effort. In every
other case the output sends an idle cell. A reserved output without a cell
counts a missing reserved cell. A best-effort output without a cell counts an
unused grant and returns the credit to the output's pool. A best-effort grant
to an output that is disabled or in port reset at cycle T(t) + 34 is treated
in the same way, so its credit is returned. A grant to an output that the row
also reserves is treated as unused, and the reserved mode wins. A
best-effort cell that is forwarded but not sent, because its output is
disabled or in port reset in cycle T(d) - 1 of departure slot d (section
7.3), also counts an unused grant and returns its credit, in cycle T(d). The
other unused grants of slot t return their credit in cycle T(t) + 43. At
reduced port counts a select of PORTS or above never forwards a cell.

7.2 Transmit header
-------------------

The transmit port rebuilds the header of every cell it sends:

* type and tag of the switched cell, or type 0 and tag 0 for an idle cell,
* the departure frame and slot, and FS when the departure slot is 0,
* RV with port, count and lead when the credit scheduler has a new grant for
  this port as an input, or otherwise GR with a refresh of the cumulative
  grant count for the output named by the port's refresh pointer (9.2),
* CV with the cumulative count of best-effort cells sent on this port,
  including this cell, modulo 2^16,
* the CRC.

Beats 1 to BEATS - 1 and the payload bytes of beat 0 are copied unchanged from
the switched cell. The header of an idle cell is built in the same way with a
zero payload.

7.3 Transmit valid
------------------

``tx_valid`` of a port is high in every cycle of departure slot d that carries
a beat (all eight cycles in the production build) when the port is enabled
and out of port reset in cycle T(d) - 1. Otherwise it is low for the whole of
slot d. A disabled port therefore finishes the cell in progress and restarts
at a slot boundary.

8 Schedule Engine
=================

Software writes the real demand R[i][j] (input i, output j, 10 bits) through
the DEMAND window and writes ENGINE_CTRL.START. The engine checks the demand,
stuffs it to exact line sums of 1,008, decomposes it into weighted
permutations and spreads them into the shadow calendar. The algorithm and the
order of every step are fixed in the Schedule Engine Algorithm document, so
the result matches the reference model bit for bit.

START clears DONE, DEMAND_ERROR, INTERNAL_ERROR and ERROR_INDEX, and each of
them is then set only by the outcome of that run. A run completes in the cycle
of its last shadow write. Then DONE is set, ENGINE_CYCLES (cycles from the
start to the last write) and PERM_COUNT are latched, ENGINE_DONE is raised,
and SHADOW_VALID is set in the first cycle that no software calendar operation
(section 6.3) holds. ENGINE_STATUS.BUSY covers the engine, its permutation
FIFO, the spreader and that commit: it reads 1 from the START until
SHADOW_VALID is set. A demand whose row or column sums over 1,008 stops the
engine with DEMAND_ERROR and the offending line in ERROR_INDEX, and leaves both
banks as they were. An abort stops the engine and the spreader, empties the
permutation FIFO, leaves the shadow not valid and those four fields clear, and
BUSY falls once the spreader has stopped. An abort in the cycle of the last
shadow write wins, so the run does not complete. An abort that takes effect
after that cycle finds the run complete and has no effect, although BUSY may
still read 1 until SHADOW_VALID is set, so software that aborts reads DONE to
learn whether the run completed. An internal error stops the engine and the
spreader in the same way, and the shadow is then partly written and not valid.
An abort that follows an internal error does not hide it.

DEMAND reads and writes are refused while the engine is busy. The demand
entries are not reset, so software writes every entry before a start. A
write of ENGINE_CTRL with START and ABORT both set follows the rules of START
and only starts.

A full 32 x 32 demand completes within 4,000,000 cycles in at most 994
permutations.

9 Credit Scheduler
==================

9.1 Requests and credits
------------------------

Line card i reports in every good header with RV set its cumulative request
count for output ``port``. The count is the number of cells it has queued for
that output plus the grants it has found to be lost, modulo 2^16. The element
keeps req[i][j] and grant[i][j] and treats (req - grant) mod 2^16 as the
outstanding count. An update that moves req backward (a difference of 2^15
or more) or that would lead grant[i][j] by 2^15 or more is ignored and
counted as a request error. A line card must therefore never report more
than 32,767 cells beyond the last grant count it knows, and reports further
queued cells as grants arrive.

Line card j reports in every good header with CV set its cumulative count of
egress credits returned. The element adds the increase to pool[j], which never
exceeds CREDIT_INIT[j]. An excess is clamped and raises the credit-error
alarm, and a backward step is ignored and counted as a request error. A line
card never returns more credit than CREDIT_INIT[j] less the pool, and
CREDIT_INIT is at most 32,767 (section 10.3), so every legal step is below
2^15 and is never taken for a backward step.

After ``rst_n`` and after a best-effort reset of port i, every request pair of
input i and the credit counter of port i wait for a baseline. The first
request count seen for a pair loads both req and grant with it, and the first
credit count loads the credit baseline without changing the pool. The grant
refresh then tells the line card how many grants it appears to have lost, and
it re-requests its queued cells.

9.2 Grants
----------

During timer slot t - G - 2 the credit scheduler processes slot t. After
``rst_n`` the first slot processed is G + 3, whose row is the first taken
(cycle 6 of timer slot 0), so the cells departing in slots 0 to 2 carry neither
RV nor GR. An input or output is free in slot t when row t of the bank active
in slot t does not reserve it, the slot is not a control slot, and the port is
schedulable. A slot with no active calendar, which is every slot before the
first switchover, reserves no port. A port is schedulable when CTRL.ENABLE,
RX_EN and TX_EN are set and PORT_RESET is clear, because a grant leaves on the
transmit side of its input and the credit returns on the receive side of its
output. A pair (i, j) is requested when i and j are free, best effort is
enabled, the pair has a baseline, the outstanding count of (i, j) is not zero
and pool[j] is not zero.

The scheduler computes a maximal matching of the requested pairs with a
wrapped wavefront arbiter. Diagonal k holds the pairs (i, (i + k) mod PORTS).
Slot t of frame f starts from diagonal s(f, t) = (f + t) mod PORTS and goes up
modulo PORTS, and every pair of the diagonal that is requested and whose input
and output are both still unmatched is granted. Each grant increments
grant[i][j], decrements pool[j], writes entry p mod 64 of the grant ring,
where p is the position of slot t (section 4.1), with input i for output j,
and is sent to input i in the header of the cell departing from port i in
slot t - G. The state used for slot t + 1 includes every grant of slot t.

A pair on the start diagonal of its slot is granted whenever it is requested,
because no port is matched before that diagonal. The frame term moves the
start diagonal of every slot by one in each frame, because a calendar repeats
every frame and SLOTS is a multiple of PORTS. A pair (i, j) that is requested
in slot t of PORTS consecutive frames is therefore granted in at least one of
them, and a pair requested in every data slot of 2 x PORTS consecutive slots
is granted in one of them.

Each input i keeps a refresh pointer r(i), which ``rst_n`` sets to 0 and
BE_RESET leaves alone. A cell departing from port i in slot d = t - G without
a new grant carries a refresh (GR) of the cumulative grant count of pair
(i, r(i)) after the grants of slot t, where r(i) is taken as it stands when
slot t is processed. r(i) then advances by one modulo PORTS, whether or not
GR is set, and a slot t that grants input i leaves it unchanged. Under full
load every input therefore refreshes every pair within PORTS x CONTROL
slots. GR is clear while that pair waits for a baseline. The count
sent with a grant of slot t, the refresh count and the baseline state that
clears GR are all taken from the state used for slot t + 1 (section 9.4),
which holds the grants of slot t and every update used for slot t + 1.

9.3 Grant lead
--------------

GRANT_LEAD (G) ranges from 2 to 57. A ring entry is written G + 2 slots before
its slot and read by the crossbar four slots after it, so a 64-entry ring never
holds two slots in one entry. A ring entry is cleared when the crossbar reads
it. Writes of GRANT_LEAD are refused when bits 5:0 lie outside that range,
while best effort is enabled, while RING_EMPTY is clear, and while a switch is
armed or draining. Clearing CTRL.BE_ENABLE stops new grants.

STATUS.RING_EMPTY is clear from cycle c(t) + 2 up to and including cycle
T(t) + 48 of every slot t with at least one requested pair, and set in every
other cycle. Such a slot always grants, because the matching is maximal, and
by cycle T(t) + 48 each of its grants has been refunded or its cell has been
sent (section 7.1). RING_EMPTY therefore holds back the writes it guards
until every grant already decided has returned its credit or left the
element. It is set at the latest 8 x G + 66 cycles after the cycle in which
the clear of BE_ENABLE takes effect, because the last slot granted can have
its row taken in the cycle before, and T(t) + 48 is 8 x G + 66 cycles after
c(t).

9.4 Update timing
-----------------

The scheduler takes row t in cycle c(t), which is cycle 6 of timer slot
t - G - 3. The state it uses for slot t is fixed by the cycles in the
following table, where n is the cycle of the event.

=============================== ==============================================
Event                           Used for slot t exactly when
=============================== ==============================================
Header update, beat 0 at the    n <= c(t) - 6
receive pins in cycle n
Refund of an unused grant,      n <= c(t) - 2
decided by the crossbar in n
CREDIT_INIT write or BE_RESET   n <= c(t) - 2, n the cycle the write takes
                                effect
CTRL, PORT_CTRL enables and     sampled in cycle c(t)
resets
Grants of slot t - 1            always
=============================== ==============================================

A header update is a request count (RV) or a credit count (CV) in a good
header received in SYNC, whatever the cell's type, stamp or window.

The grants of slot t are applied in cycle c(t + 1), after every other update
used for slot t + 1. A request count used for slot t + 1 but not for slot t is
therefore checked against the grant count before the grants of slot t, and a
pool takes the window's updates, each clamped to CREDIT_INIT, before the
grants of slot t are subtracted. A grant of slot t to input i leaves
grant[i][j] unchanged when a BE_RESET of input i is used for slot t + 1 but
not for slot t, so a baseline loaded in that window stands. Such a grant is
still sent and written to the ring. An update takes effect in cycle e, which is
n + 4 for a header update and n for the other events of the table, so it is
used for slot t exactly when e <= c(t) - 2. Updates of one port are applied
in the order of e, and within one cycle in the order CREDIT_INIT write or
BE_RESET, header update, refund. A refund that would raise a pool above
CREDIT_INIT is clamped and raises the credit-error alarm. A header with a
request error and a credit step error counts two request errors.

The headers of one receive port are at least two cycles apart, because a
cell has at least two beats. APB accesses complete at least two cycles apart,
so a CREDIT_INIT write takes effect at least two cycles before a BE_ENABLE
set that follows it, and every slot granted after the set uses the new pool.
The scheduler relies on both spacings.

10 Registers
============

10.1 Access rules
-----------------

The APB4 slave decodes a 16-bit byte address. Every register is 32 bits wide
and word aligned, and an address with bits 1:0 not zero is not mapped. A write
must have all four strobes set. An access is refused with PSLVERR when its
address is not mapped, when a write has partial strobes, or when a rule of
this section refuses it. A refused write changes nothing. A refused read
returns zero. Bits outside every field of a register are ignored on write and
read as zero. Reads of write-only fields return zero, and writes to read-only
registers are refused. An access completes within 16 cycles of its access
phase. A write takes effect in the cycle after it completes, except a write of
SWITCH_FRAME or SWITCH_CTRL, which takes effect before it completes (section
6.3). A refusal whose condition changes during the access phase may go either
way, except for these two registers. No access completes while ``rst_n`` is
low.

10.2 Register map
-----------------

The registers are listed in the following table. Addresses are in hex.

============= ================= ====== =============================================
Address       Name              Access Fields
============= ================= ====== =============================================
0000          ID                RO     0x454F0100
0004          CONFIG            RO     [6:0] PORTS, [11:8] BEATS, [27:16] SLOTS
0008          CTRL              RW     [0] ENABLE, [1] BE_ENABLE
000C          GRANT_LEAD        RW     [5:0] G, reset 16
0010          STATUS            RO     [0] RING_EMPTY, [1] ENGINE_BUSY
0014          TIMER             RO     [9:0] slot, [31:16] frame
0018          FRAME_LOAD        WO     [15:0] frame number
0020          SWITCH_FRAME      RW     [15:0] F
0024          SWITCH_CTRL       WO     [0] ARM, [1] DISARM, [2] COMMIT_VALID
0028          CAL_STATUS        RO     [0] ACTIVE_VALID, [1] ACTIVE_BANK,
                                       [2] SHADOW_VALID, [3] ARMED, [4] DRAINING
0030          CAL_ACCESS        WO     [9:0] ROW, [16] WRITE, [17] ACTIVE
0040-005C     CAL_DATA0-7       RW     Byte b of CAL_DATAk is output 4k + b
0060          ENGINE_CTRL       WO     [0] START, [1] ABORT
0064          ENGINE_STATUS     RO     [0] BUSY, [1] DONE, [2] DEMAND_ERROR,
                                       [3] INTERNAL_ERROR, [13:8] ERROR_INDEX
0068          ENGINE_CYCLES     RO     Cycles of the last completed run
006C          PERM_COUNT        RO     Permutations of the last completed run
0070          INT_STATUS        W1C    See section 11.2
0074          INT_ENABLE        RW     Same bits as INT_STATUS
0100 + 4p     PORT_CTRL[p]      RW     [0] RX_EN, [1] TX_EN, [2] PORT_RESET,
                                       [3] BE_RESET (write 1, reads 0)
0180 + 4p     PORT_STATUS[p]    W1C    [0] SYNC (RO), [1] DELINEATION_LOSS,
                                       [2] SKEW_EARLY, [3] SKEW_LATE,
                                       [4] CREDIT_ERROR
0200 + 4p     CREDIT_INIT[p]    RW     [15:0] pool size in cells, at most
                                       32,767, reset 0
0280 + 4p     CREDIT_POOL[p]    RO     [15:0] current pool
1000 + 4n     DEMAND[n]         RW     [9:0] R[i][j], n = 32 i + j
2000 + 64p    COUNTER[p][c]     RO     32-bit counter c of port p, at + 4c
============= ================= ====== =============================================

All RW fields reset to zero unless stated. ACTIVE_BANK names the bank that is
not the shadow, so it reads 1 after ``rst_n`` while ACTIVE_VALID is 0. Ports
above PORTS - 1 are not mapped, and neither are DEMAND entries with i or j
above PORTS - 1. At reduced sizes the CAL_DATA bytes of outputs above
PORTS - 1 ignore writes and read zero, ROW is taken modulo SLOTS, and a
request for an output above PORTS - 1 is ignored without a request error.

10.3 Register rules
-------------------

CTRL.ENABLE gates every port. A receive port is active when ENABLE and RX_EN
are set and PORT_RESET is clear, and a transmit port when ENABLE and TX_EN are
set and PORT_RESET is clear. A receive port that is not active is held as in
a port reset (section 12).

The calendar is reached through CAL_ACCESS and the eight CAL_DATA words. A
write to CAL_ACCESS with WRITE set copies CAL_DATA into row ROW of the shadow.
With WRITE clear it copies row ROW of the shadow (ACTIVE clear) or of the
active bank (ACTIVE set) into CAL_DATA. A read of a control row returns
undefined data, because control rows are never written and the RAM is not
reset. The access completes when the RAM access is done. The refusals and
their causes are listed in the following table.

===================== ==========================================================
Write                 Refused when
===================== ==========================================================
CAL_ACCESS, write     ACTIVE set, row is a control slot, a switch is armed or
                      draining, or the engine is busy
CAL_ACCESS, read      ACTIVE set while no calendar is active
SWITCH_FRAME          a switch is armed or draining
SWITCH_CTRL.ARM       see section 6.3
SWITCH_CTRL.DISARM    ARMED is clear, or in the commit cycle
SWITCH_CTRL.COMMIT    a switch is armed or draining, or the engine is busy
SWITCH_CTRL           more than one of bits 2:0 set, or none
GRANT_LEAD            see section 9.3
FRAME_LOAD            CTRL.ENABLE set, RING_EMPTY clear, or a switch is armed
                      or draining
ENGINE_CTRL.START     the engine is busy, or a switch is armed or draining
ENGINE_CTRL.ABORT     never (no effect while idle)
DEMAND (also reads)   the engine is busy
CREDIT_INIT           CTRL.BE_ENABLE set, RING_EMPTY clear, or bits 15:0 of the
                      value above 32,767
===================== ==========================================================

A write of CREDIT_INIT[p] also sets pool[p] to the new value. Software must
wait until CREDIT_POOL[p] equals CREDIT_INIT[p] before it writes, because the
credit of a cell already sent that comes back after the write is added to
the new pool, which is then clamped and raises CREDIT_ERROR.

10.4 Requests on one resource
-----------------------------

Where two requests meet on one resource, the outcome is fixed as follows.

* A register access to a calendar bank and a spreader write are served in
  either order. A read of a shadow row that the spreader writes in the same
  slot may return the old or the new row.
* An arm and the commit cycle: an arm decided in the commit cycle is refused,
  because its scheduler position has passed the boundary.
* A CAL_ACCESS read of either bank whose access meets the swap may return the
  row of either bank.
* A counter read and the flush of the same counter return the flushed value,
  so a counter never steps back or counts an event twice.
* GRANT_LEAD against best effort and the switch: refused, as in section 9.3.

11 Counters and Interrupts
==========================

11.1 Counters
-------------

Every port has nine 32-bit event counters, listed in the following table by
index c. They wrap modulo 2^32, read zero after ``rst_n``, and are cleared by
a write to their address (the written value is ignored). An event in the cycle
in which the clear takes effect is counted after the clear.

=== ================ =========================================================
c   Name             Event
=== ================ =========================================================
0   RX_GOOD          Cell with a good header accepted in SYNC
1   RX_CRC_ERROR     Bad header at an expected header beat in SYNC
2   RX_DROP          Good cell dropped for type, window, duplicate or gap
3   DELINEATION_LOSS Seventh bad header in a row in SYNC (section 5.1)
4   TX_DATA          Switched cell sent (TDM or best effort)
5   TX_IDLE          Idle cell sent
6   MISSING          Reserved output with no cell (this port as output)
7   UNUSED_GRANT     Best-effort grant with no cell (this port as output)
8   REQUEST_ERROR    Request or credit update ignored (this port as input)
=== ================ =========================================================

Every event is counted in a fixed cycle, given in the following table from
the cycle n of the event at the pins. A clear that takes effect in cycle w
leaves exactly the events counted in cycle w or later. A read that completes
in cycle c returns exactly the events counted in cycle c - 3 or earlier, also
when it meets the flush of the same counter.

================================= ========================================== ==========
Event                             Cycle n at the pins                        Counted in
================================= ========================================== ==========
RX_GOOD, RX_CRC_ERROR,            Beat 0 of the header at the receive pins   n + 2
DELINEATION_LOSS, and RX_DROP
for type, window or duplicate
RX_DROP for a gap                 The cycle in which the missing beat was    n + 2
                                  due, with ``rx_valid`` low
TX_DATA, TX_IDLE                  Beat 0 at the transmit pins, T(d)          n
MISSING                           T(d) of the departure slot d = t + 6       n - 5
================================= ========================================== ==========

A receive event is counted when its port is active in cycle n, even when a
port reset or a disable takes effect in cycle n + 1 or n + 2.

The count cycles of UNUSED_GRANT and REQUEST_ERROR are not fixed yet.

11.2 Interrupts
---------------

The bits of INT_STATUS are listed in the following table. Status bits are
set by their event, cleared by writing 1, and held while set. ``irq`` is high
while any set bit is also set in INT_ENABLE, and follows INT_STATUS by one
cycle.

=== ================ =========================================================
Bit Name             Set by
=== ================ =========================================================
0   PORT_ALARM       Any alarm bit of any PORT_STATUS (read only, cleared
                     through PORT_STATUS)
1   ENGINE_DONE      Engine completion
2   DEMAND_ERROR     Demand check failure
3   INTERNAL_ERROR   Engine internal error
4   SWITCH_DONE      Bank role swap
5   SWITCH_MISSED    Arm refused for a passed boundary
=== ================ =========================================================

12 Resets
=========

``rst_n`` resets every control register, the frame timer, the delineation
state, the deskew tags, the bank roles, the engine, the credit scheduler and
the counters. RAM contents are not reset and nothing depends on them. While
``rst_n`` is low no APB access completes, every receive beat is ignored and
``tx_valid`` is low.

A port reset (PORT_RESET set) holds the receive path of the port in HUNT with
its deskew tags cleared, and holds its ``tx_valid`` low from the next slot
boundary. The return to HUNT counts no delineation loss and raises no alarm.
Beats presented to it are ignored. A header whose beat 0 was at the pins in
the cycle before the reset took effect is still checked and counted (RX_GOOD,
RX_CRC_ERROR, DELINEATION_LOSS, and RX_DROP for type, window or duplicate),
but its cell is not stored. A tag read in the first cycle of the reset finds
no cell. A cell of the port whose tag was read before the reset is still
forwarded whole. Other ports see no change.
The port is excluded from best-effort scheduling while the reset is held.

A best-effort reset (BE_RESET written 1) of port p that takes effect in cycle
e sets pool[p] to CREDIT_INIT[p] less the grants to output p in flight in
cycle e, or to 0 when there are more of them than CREDIT_INIT[p]. It also
puts every request pair of input p and the credit counter of port p back to
waiting for a baseline, as in section 9.1. It has no other effect.

A grant of slot t to output p is in flight from the application of the
grants of slot t in cycle c(t + 1) (section 9.4) up to and including the
cycle in which its refund takes effect, or cycle T(t) + 48 when its cell is
sent. A reset used for slot t + 1 is applied before the grants of slot t, so
it does not count them and they are then taken from the loaded pool. A reset
used for slot t + 2 or later counts them. A refund that takes effect in
cycle e is counted as in flight and then added to the loaded pool, in the
order of section 9.4. At most G + 8 grants to one output are in flight. A
grant taken from an empty pool leaves it at 0. This happens only when a line
card has returned more credit than it received, so that a reset loads less
than the grants of slot t that follow it.

The credits of cells that left port p before cycle e are forgiven. The line
card must therefore have discarded those cells, as it does when it is itself
reset, or have returned their credits before the first credit count that the
element takes after the reset, which becomes the new baseline. Otherwise
their credits raise the pool above CREDIT_INIT[p] and CREDIT_ERROR follows.
In the same way, a credit already in that first count for a cell of a grant
counted in flight is part of the baseline and never reaches the pool, so
output p keeps one credit fewer for each such cell until its next BE_RESET.
This errs on the safe side and does not arise when the line card returns no
credit between the reset and the header that carries the new baseline.
