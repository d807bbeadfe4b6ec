====================================================
Euphonia-OTN Fabric Adapter Interface Specification
====================================================

1 Design
========

The fabric adapter (``eo_fa_top``) sits on a line card between the OTN mapper
and two fabric links. In the ingress direction it takes the words of up to 64
ODU channels from a client word bus, holds each channel in a FIFO region of a
shared buffer, and sends the words in TDM cells in the slots that the ingress
slot map reserves for the channel. In the egress direction it takes the cells
that the switch elements deliver on both planes, puts each channel's words
back in order in a playout buffer, and plays them out on the client egress bus
at the rate that a per-channel digital PLL recovers from the counts and
timestamps carried in the cells.

The adapter uses the element's cell format, CRC, slot and frame timing (the
Euphonia-OTN Interface Specification, sections 3 and 4). It runs on one clock
(``clk``, 400 MHz) with one synchronous active-low reset (``rst_n``). The client
buses, both fabric links, the best-effort port and APB all run on ``clk``, so
client rates exist only as the valid patterns of the client buses and as the
frequency words of the PLLs.

1.1 Parameters
--------------

The top level takes the parameters in the following table. The production
values are the defaults. The proof build uses the values in the last column
and keeps every field width of the production build.

========================== ============== ============ ==========
Parameter                  Name           Production   Proof
========================== ============== ============ ==========
Fabric planes              (fixed)        2            2
Channels                   CHANNELS       64           4
Beats per cell             BEATS          8            2
Slots per frame            SLOTS          1,024        16
Control slot period        CONTROL        64           8
Buffer words per direction BUFFER_WORDS   2,048        32
Cycles per slot            (fixed)        8            8
Words per cell             (derived)      0 to 7       0 or 1
FIFO region                (derived)      8 to 256     8
Timestamp range            (derived)      2^24         2^23
========================== ============== ============ ==========

A cell carries at most BEATS - 1 client words, one in each beat after the
first. A FIFO region holds a power of two of words, from 8 up to 256 or
BUFFER_WORDS / 4, whichever is smaller. The timestamp range is 2^24 or
2^(19 + log2 SLOTS), whichever is smaller, which is the whole range of the
local timer at the proof size.

1.2 Units
---------

The adapter has nine units, listed in the following table with the state each
one owns.

=================== ====================== ====================================================
Unit                Module                 State
=================== ====================== ====================================================
Timer and lock      ``eo_fa_timer``        Local timer, lock state, transmit timer
Link receive        ``eo_fa_link_rx``      Delineation, header checks, deskew (one per plane)
Slot maps           ``eo_fa_slot_maps``    Ingress and egress maps, two banks each, switchover
Ingress buffer      ``eo_fa_ingress``      Word buffer, received counts R, arrival times,
                                           FIFO levels
Segmenter           ``eo_fa_segmenter``    Sent counts W, cell build, best-effort announce,
                                           fabric transmit
Reassembler         ``eo_fa_reassembler``  Expected counts E, acquisition state, generations
Clock recovery      ``eo_fa_dpll``         Phase predictor, PI loops, NCO bank, lock, holdover
Playout             ``eo_fa_playout``      Playout buffer, played counts, due backlogs, arbiter
Control and status  ``eo_fa_csr``          Registers, counters, alarms, interrupts
=================== ====================== ====================================================

Section 16 gives the interfaces between the units.

2 Ports
=======

The top level has flat ports, listed in the following table. Index p of a
port array is plane p.

====================== ====== ============= =========================================
Signal                 Dir    Width         Description
====================== ====== ============= =========================================
clk                    in     1             Clock
rst_n                  in     1             Synchronous reset, active low
cl_rx_valid            in     1             Client ingress word valid
cl_rx_channel          in     6             Client ingress channel
cl_rx_data             in     256           Client ingress word
cl_tx_valid            out    1             Client egress word valid
cl_tx_channel          out    6             Client egress channel
cl_tx_data             out    256           Client egress word
cl_tx_fill             out    1             Client egress word is a fill word
fab_tx_valid           out    2             Fabric transmit beat valid
fab_tx_data            out    2 x 256       Fabric transmit beat
fab_rx_valid           in     2             Fabric receive beat valid
fab_rx_data            in     2 x 256       Fabric receive beat
be_announce_valid      out    1             Slot announce (section 10.1)
be_announce_frame      out    16            Announced frame
be_announce_slot       out    10            Announced slot
be_announce_reserved   out    2             Slot reserved in the ingress map
be_announce_active     out    2             Plane sends the answer's fields
be_request_valid       in     2             Answer: request field valid (RV)
be_request_port        in     2 x 5         Answer: output of the request
be_request_count       in     2 x 16        Answer: cumulative request count
be_credit_valid        in     2             Answer: credit field valid (CV)
be_credit_count        in     2 x 16        Answer: cumulative credit count
be_cell_valid          in     2             Answer: best-effort cell offered
be_cell_tag            in     2 x 24        Answer: tag of the best-effort cell
be_cell_data           in     2 x 256       Best-effort cell beat
be_rx_header_valid     out    2             Egress good header valid (section 10.2)
be_rx_header           out    2 x 128       Egress header, cell bytes 0 to 15
be_rx_beat_valid       out    2             Egress best-effort beat valid
be_rx_beat             out    2 x 3         Egress best-effort beat number
be_rx_data             out    2 x 256       Egress best-effort beat
paddr                  in     16            APB address
psel                   in     1             APB select
penable                in     1             APB enable
pwrite                 in     1             APB write
pwdata                 in     32            APB write data
pstrb                  in     4             APB write strobes
pprot                  in     3             APB protection (ignored)
prdata                 out    32            APB read data
pready                 out    1             APB ready
pslverr                out    1             APB error
irq                    out    1             Interrupt, active high, level
====================== ====== ============= =========================================

Every input is sampled on the rising edge of ``clk`` and every output is
driven from a register. A data output is zero in a cycle in which its valid is
low. A client word of a channel at or above CHANNELS is dropped and counted
nowhere.

3 Cell Format
=============

3.1 Cell header
---------------

Cells, beats, byte order and the 16-byte header are the element's, with the
same CRC-16-CCITT (polynomial 0x1021, initial value 0xFFFF, no reflection, no
final XOR) over header bytes 0 to 13. Toward the element the adapter fills the
header as in the following table.

======== ========= ===========================================================
Bytes    Field     Value sent
======== ========= ===========================================================
0 [7:4]  type      1 TDM, 2 best effort, 0 idle
0 [3:0]  flags     bit 2 RV and bit 1 CV from the best-effort answer, else 0
1-3      tag       CONN_TAG of the channel (TDM), the answer's tag (best
                   effort), 0 (idle)
4-5      frame     Frame f of the transmit slot
6-7      slot      Slot t of the transmit slot in bits 9:0, bits 15:10 zero
8 [4:0]  port      The answer's request port when RV is set, else 0
9-10     count     The answer's request count when RV is set, else 0
11-12    credit    The answer's credit count when CV is set, else 0
13       lead      0
14-15    crc       CRC-16 of bytes 0 to 13
======== ========= ===========================================================

On receipt the adapter checks the header CRC and reads type, tag, frame and
slot. A cell from the element carries its departure stamp (f, s). Its slot in
the element's calendar is the position (f, s) less six slots (the crossbar
delay D), taken as f x SLOTS + s - 6 modulo 2^16 x SLOTS.

3.2 Adaptation header
---------------------

A TDM cell carries an adaptation header in cell bytes 16 to 31, which are bits
127:0 of beat 0. Its fields are listed in the following table.

======== =========== ========== ===============================================
Bytes    Beat 0 bits Field      Value
======== =========== ========== ===============================================
16 [7:5] 127:125     (zero)     0, ignored on receipt
16 [4]   124         TS_VALID   R and TS describe an accepted word
16 [3:0] 123:120     n          Words in the cell, 0 to BEATS - 1
17-18    119:104     W          Sent count of the channel, this cell included
19-20    103:88      R          Received count of the channel
21-23    87:64       TS         Local time at which word R - 1 was accepted
24-29    63:16       (zero)     0, ignored on receipt
30-31    15:0        crc        CRC-16 of bytes 16 to 29
======== =========== ========== ===============================================

The adaptation CRC is the header's CRC-16-CCITT computed over bytes 16 to 29
in order, with its high byte in byte 30. Word numbers are 16 bits and wrap
modulo 2^16. At the proof size bit 23 of TS is zero.

Beats 1 to n carry words W - n to W - 1 in order, and beats n + 1 to BEATS - 1
are zero. An adaptation header is good when its CRC matches and n is at most
BEATS - 1.

TS_VALID is set when the channel has accepted a word since IN_EN was last set,
so R and TS describe a word of the current enable. A cell with TS_VALID clear
has n = 0 when it leaves an adapter. Its receiver still handles its W, but the
cell is no clock recovery sample and never acquires (section 8.2).

3.3 Cells sent
--------------

Each plane sends one cell in every slot of the transmit timer, with beat j in
cycle j of the slot. ``fab_tx_valid`` is high in cycles 0 to BEATS - 1 of
every slot whose cell is sent and low in the other cycles. The kind of cell is
chosen as follows:

* an idle cell with zero flags while the timer is not locked or the plane's
  TX_EN is clear,
* otherwise a TDM cell when the ingress map reserves the slot on the plane for
  a channel whose IN_EN is set in T - 9 (section 4.5), also when n is 0,
* otherwise an idle cell when the slot is reserved,
* otherwise the best-effort cell of the answer when it offers one, and an idle
  cell when it does not.

The payload of an idle cell is zero. A best-effort cell carries bits 127:0 of
its first answer beat in cell bytes 16 to 31 and its later answer beats as
beats 1 to BEATS - 1. Control slots are never reserved, so they carry
best-effort or idle cells.

4 Timing
========

4.1 Timers and local time
-------------------------

The local timer counts the cycle within the slot (0 to 7), the slot (0 to
SLOTS - 1) and the frame (modulo 2^16). Cycle 0 of slot 0 of frame 0 is the
cycle after the last rising edge at which ``rst_n`` is sampled low, until the
timer is first loaded (section 4.2). T(f, s) is the cycle in which slot s of
frame f starts by the local timer. A value is presented in cycle n when it is
stable at the rising edge that ends cycle n, and a register or RAM written in
cycle n holds the new value from cycle n + 1.

The local time of a cycle is f x 8 x SLOTS + s x 8 + c for frame f, slot s and
cycle c, modulo the timestamp range. A difference of local times, or of
positions f x SLOTS + s, is taken in half range: it is ahead when it is below
half the range and behind otherwise. Word numbers are compared in the same way
modulo 2^16, so word a is behind word b when (b - a) mod 2^16 lies from 1 to
2^15.

4.2 Timer lock
--------------

The lock has two states, HUNT and LOCK, and is in HUNT after ``rst_n``. The
reference plane is REF_PLANE. A good header of plane p received in SYNC with
beat 0 at the pins in cycle n reports the arrival offset a = n - T(f, s) for
its stamp (f, s), measured on the local timer in half range and saturated to
-32,768 to 32,767. Every plane shows the offset of its last such header in
PLANE_OFFSET, whatever the lock state, so software can read the difference of
the planes before the timer is locked.

* In HUNT with CTRL.LOCK_ENABLE set, the first good header of the reference
  plane loads the timer in cycle n + 2 so that it reads T(f, s) + RX_ALIGN + 3
  in cycle n + 3. Cycle n is then T(f, s) + RX_ALIGN, and the lock enters LOCK.
  The transmit timer is loaded in the same cycle (section 4.3).
* In LOCK every good header of the reference plane is compared in cycle n + 2.
  An offset equal to RX_ALIGN clears the mismatch count, and any other offset
  adds one. The seventh mismatch in a row returns the lock to HUNT and sets
  INT_STATUS.LOCK_LOSS. The next good header of the reference plane loads the
  timer again.
* Clearing CTRL.LOCK_ENABLE returns the lock to HUNT without an alarm, and no
  header loads the timer while it is clear.

Headers of the other plane and headers of the reference plane while it is out
of SYNC leave the lock alone. A reference plane that loses delineation
therefore keeps the lock, and the timer runs on.

Every load moves the timer, so it restarts the clock recovery of every
channel: each channel's next accepted cell with TS_VALID set acquires (section
8.2). Cells already in the deskew buffers are checked against the moved timer,
so some of them are dropped as early or late. A load never occurs in LOCK.

RX_ALIGN ranges from 7 to 31, the element's receive window. Software first
reads both planes' offsets, then chooses RX_ALIGN so that the reference plane
is at RX_ALIGN and the other plane falls from 7 to 31 as well. The planes can
thus differ by up to 24 cycles of link delay.

4.3 Transmit timer
------------------

The transmit timer is a second copy of the frame, slot and cycle counters,
which equals the local timer less TX_OFFSET cycles. TX_OFFSET is signed and
ranges from -256 to 256. Slot t of frame f of the transmit timer therefore
starts in local cycle T(f, t) + TX_OFFSET, and the cell of that slot leaves
with beat 0 in that cycle. Every transmit step of section 4.5 is timed by the
transmit timer. Software sets TX_OFFSET so that each cell reaches the element
in its receive window (element cycle T + 7 to T + 31). When the reference
plane's link from the element takes d cycles and plane p's link to the
element takes u_p cycles, the element sees the cells of plane p at offset
o_p = TX_OFFSET + d + u_p - RX_ALIGN - 7, which must lie from 0 to 24 on both
planes.

The transmit timer is loaded with the local timer's next value less
TX_OFFSET in every cycle in which the local timer is loaded, and in the cycle
after a write of TX_OFFSET completes (section 12.1). It holds the loaded value
from the next cycle. TX_OFFSET can be written only while TX_EN of both planes
is clear, when both planes send idle cells.

A load of the transmit timer abandons the cells in progress. Each plane sends
the cell of a transmit slot only when the slot's map read (cycle T - 40 of
section 4.5) falls after the cycle of the last transmit timer load and after
the last cycle with ``rst_n`` low. In every cycle of a slot whose cell is not
sent, ``fab_tx_valid`` is low, so a load in cycle z ends the beats on the pins
from cycle z + 1. After ``rst_n`` the first cell sent is that of transmit slot
5 of frame 0. A load therefore breaks the beat stream once, and the element's
receive port delineates again. A slot abandoned by a load after its announce
(T - 32) keeps the announce, and its answer is ignored. A slot abandoned after
its take (T - 9) keeps the take: its words leave the buffer and W advances
over them, so the far adapter counts them as lost when they are due.

4.4 Receive window and deskew
-----------------------------

A cell of plane p stamped (f, s) is accepted into the deskew buffer when its
arrival offset a lies from 7 to 31, the offsets of the element's receive
window. With o = a - 7, the cell is early when o is negative and late when o is
above 24. An early or late cell is dropped whole and raises the plane's
SKEW_EARLY or SKEW_LATE alarm. Only TDM and best-effort cells are
window-checked.

Each plane keeps four entries of one cell, entry s mod 4 for slot s, with the
element's structure: a tag (valid, stamp and type) in registers and the beats
in RAM. The cycles in the following table apply to a cell stamped (f, s) and
arriving with offset o. T stands for T(f, s).

=================== ==========================================================
Cycle               Step
=================== ==========================================================
T + 7 + o           Beat 0 at ``fab_rx_data``
T + 8 + o           Header checked, tag of entry s mod 4 written
T + 9 + o           Header reported to the timer and the best-effort port
T + 9 + o + j       Beat j written to the entry
T + 38 + j          Read address and enable of beat j registered
T + 39 + j          Beat j read from the entry, on both planes at once
T + 40              Tag read: the cell is present if valid with stamp (f, s)
T + 41 + j          Beat j at the reassembler, on both planes at once
=================== ==========================================================

The margins are the element's. A cell at offset 24 writes beat j in cycle
T + 33 + j, and the cell of slot s + 4 at offset 0 writes its tag in T + 40
and its beat j in T + 41 + j, so each beat is read before it can be
overwritten. The tag read in T + 40 clears the tag unless slot s + 4 writes it
in the same cycle.

4.5 Transmit cycle budget
-------------------------

The following table gives the steps of the cells of transmit slot (f, t) on
both planes. T stands for T(f, t) of the transmit timer.

=========== ==================================================================
Cycle       Step
=========== ==================================================================
T - 40      Ingress map row t read from the bank in force for stamp (f, t)
T - 38      Row at the segmenter: reserved bit and channel of each plane
T - 33      Lock state and TX_EN of each plane sampled (active)
T - 32      Announce at the best-effort port
T - 16      Answer sampled at the best-effort port
T - 10      CONN_TAG sampled
T - 9       Takes formed in the segmenter from the level, R, TS and TS_VALID
            of cycle T - 9, plane 0 before plane 1, IN_EN sampled
T - 8       Takes at the ingress buffer
T - 8 + j   Best-effort beat j sampled at ``be_cell_data``
T - 7       Levels lowered by the takes, plane 0 words read from the lanes
T - 6       Plane 1 words read from the lanes
T - 2       Plane 0 words at the segmenter
T - 1       Plane 1 words at the segmenter
T + j       Beat j at ``fab_tx_data`` on both planes
=========== ==================================================================

The segmenter reads the row only in T - 38, and a slot whose row does not
arrive in that cycle is unreserved on both planes. A plane takes words when it
is active and its slot is reserved for a channel whose IN_EN is set in T - 9.
The take of slot t counts every word at the client pins in cycle T - 11 or
earlier and no later word. R, TS and TS_VALID belong to the same set of
words. A channel reserved on both planes in one slot has
its plane 0 words taken first, and plane 1 takes from what remains. Its plane
1 cell carries the higher W.

4.6 Egress cycle budget
-----------------------

The following table gives the steps of the cells stamped (f, s) on both planes.
T stands for T(f, s) of the local timer, and the calendar slot is (f, s) less
six slots.

=========== ==================================================================
Cycle       Step
=========== ==================================================================
T + 32      Egress map row of the calendar slot read from the bank in force
            for that calendar slot
T + 34      Row at the reassembler
T + 41 + j  Beat j of both planes at the reassembler
T + 48      Plane 0 cell checked: map, OUT_EN, EXPECT_TAG, adaptation
            header, acquisition, duplicate, window and late checks
T + 49      Plane 0 words written to the playout buffer, plane 0 sample to
            the clock recovery, plane 1 cell checked
T + 50      Plane 1 words written, plane 1 sample to the clock recovery
=========== ==================================================================

Beat 0 of both planes reaches the reassembler in T + 41 of every local slot,
also when the slot brought no cell, and is then marked not present. The
plane 1 check sees every change made by the plane 0 check of the same slot.
OUT_EN and EXPECT_TAG are sampled in each plane's check cycle.

4.7 Ingress and playout cycles
------------------------------

A client word at the pins in cycle n is accepted or dropped in cycle n + 1.
The received count, the FIFO level and the arrival time TS of the channel hold
the word from cycle n + 2, and the word is written to its lane in cycle n + 3.
TS of the word is the local time of cycle n. The write waits the extra cycle
because a word decided from T - 7 is compared with the lowered level and can
take the lane entry of a word that is being taken. Its write then falls in
T - 5 or later, after both planes have read their words.

The playout picks at most one due word in each cycle y. The channel's played
count and due backlog hold the pick from cycle y + 1, the buffer lane is read
in cycle y + 2, and the word or fill word is at ``cl_tx_data`` in cycle y + 4.
A word whose check passes in cycle x is written in cycle x + 1 and can be read
from cycle x + 2. A word that passes the window check is therefore never read
before it is written, because the check compares it with the played count of
cycle x and any pick of it comes in cycle x or later.

5 Link Receive
==============

5.1 Delineation
---------------

Each plane delineates cells as the element's receive port does (the element's
interface specification, section 5.1). It has the states HUNT, PRESYNC and
SYNC and starts in HUNT. The sixth good header in a row at the expected beat
enters SYNC, and the seventh bad header in a row in SYNC returns the plane to
HUNT, counts a delineation loss and raises DELINEATION_LOSS. PLANE_STATUS.SYNC
shows the state.

5.2 Cell checks
---------------

Every cell with a good header received in SYNC is counted as RX_GOOD. Its
header is reported to the timer (section 4.2) and presented at the best-effort
port (section 10.2), whatever its type, stamp or window. It is then handled by
type:

* an idle cell is not stored and not window-checked,
* a TDM or best-effort cell is window-checked (section 4.4) and written to
  its deskew entry unless the entry already holds a valid tag with the same
  stamp,
* a cell of another type is dropped.

A cell dropped for its type or a duplicate stamp is counted as RX_DROP, and
an early or late cell as SKEW_EARLY or SKEW_LATE. A cell whose beats do not
come in consecutive cycles is dropped when the gap is seen, its tag is
cleared, and it is counted as RX_DROP once, and only when it had been written
to its entry. A bad
header at an expected header beat in SYNC is counted as RX_CRC_ERROR.

Best-effort cells leave the deskew buffer but are not used by the
reassembler. They reach the best-effort port directly from the link (section
10.2).

6 Ingress Buffer
================

6.1 Regions
-----------

The ingress buffer holds BUFFER_WORDS words in eight lanes of BUFFER_WORDS / 8
rows, each lane a 1R1W RAM behind the element's wrapper. Channel c owns a
region of 2^(3 + IN_SIZE) words, which is 2^IN_SIZE rows in every lane from row
IN_BASE. IN_BASE is a multiple of 2^IN_SIZE. Word w of the channel is held in
lane w mod 8, row IN_BASE + ((w div 8) mod 2^IN_SIZE). Any seven consecutive
words of a channel are thus in seven different lanes, and a cell's words are
read in one cycle.

6.2 Accepting words
-------------------

The buffer keeps for every channel the received count R (words accepted,
modulo 2^16), the FIFO level (0 to the region size), TS, the local time at
which word R - 1 was accepted, and TS_VALID. TS_VALID is cleared with the
flush (section 6.4) and set by every accepted word. The segmenter keeps the sent count W (words
taken, modulo 2^16), and the level equals R - W except in the cycles between
a take and the fall of the level. A word of channel c at the pins in cycle n
is accepted in cycle n + 1 when IN_EN of the channel is set and the level of
cycle n + 1 is below the region size. An accepted word becomes word R of the
channel, R and the level rise by one, and TS takes the local time of cycle
n. A word that is not accepted is dropped and
counted as IN_DROP. A drop for a full region also raises IN_OVERFLOW.

6.3 Takes
---------

A take of plane p for channel c removes n = min(BEATS - 1, level) words from
the region, the oldest first, and W rises by n. When both planes take from one
channel in one slot, plane 1 takes from the level that plane 0 leaves. The
cell carries n, the new W, and R and TS of the cycle in which the take is
formed (section 4.5). A take of a channel whose region holds no word has
n = 0. The segmenter presents a take for every TDM cell it sends, n = 0
included, and the ingress buffer returns words for exactly those takes, with
zero beyond the count.

6.4 Flush
---------

At the end of every cycle in which IN_EN of a channel is clear, the level
becomes 0, W becomes R and TS_VALID is cleared. The words in the region are discarded and their
numbers are never sent. The far adapter therefore sees W advance over them and
counts them as lost when they are due. R and W are never reset except by
``rst_n``, so a channel that is enabled again continues its word numbers.

7 Segmenter
===========

The segmenter builds each plane's cell of each transmit slot in the steps of
section 4.5 and chooses its kind as in section 3.3. A TDM cell carries the
header of section 3.1 and an adaptation header with n, W, R, TS and TS_VALID
of its take and the adaptation CRC. Beat 1 + i carries word i of the take.

A plane is active for a slot when, in cycle T - 33, the lock is in LOCK and
the plane's TX_EN is set. The announce, the take and the choice of cell use
that decision, so a change of either in a later cycle affects the next slot.
The segmenter counts each cell in cycle T, as TX_TDM, TX_BE or TX_IDLE of its
plane, and a TDM cell also as CELLS_SENT of its channel.

8 Reassembler
=============

8.1 Cell checks
---------------

The reassembler takes each present TDM cell from the deskew buffers, plane 0
before plane 1, and looks up the entry of its calendar slot and plane in the
egress map. In its check cycle (section 4.6) the cell is dropped for the
first of the following causes that applies:

* the entry is not reserved: counted as UNRESERVED of the plane, which raises
  the plane's UNRESERVED alarm,
* OUT_EN of channel c, named by the entry, is clear: counted as
  DROP_DISABLED of the channel,
* the tag differs from EXPECT_TAG of the channel: counted as DROP_TAG, and
  the TAG alarm is raised,
* the adaptation header is not good: counted as DROP_ADAPT, and the ADAPT
  alarm is raised.

A cell that passes is accepted and counted as CELLS_RECEIVED, also when n is 0.
When its TS_VALID is set, its sample goes to the clock recovery in the next
cycle. A drop for a disabled channel raises no alarm, because software
disabled the channel itself.

8.2 Acquisition
---------------

A channel is either acquired or not. It is not acquired after ``rst_n``.
It loses acquisition at the end of every cycle in which its OUT_EN is clear,
of the cycle of a timer load (the load cycle n + 2 of section 4.2), and of the
cycle q in which the clock recovery presents a reacquire request for it
(holdover entry, or an error above the reacquire threshold, as given in the
Clock Recovery Specification). A check in cycle q therefore still sees the
channel acquired, and the checks from q + 1 on acquire. A request in the
cycle of an acquisition of the same channel is ignored, because it concerns
the counts that the acquisition replaces. A cell that acquires in the cycle
of a timer load leaves the channel not acquired, and the generation then
rises by two. Each channel has a two-bit
generation, which is 0 after ``rst_n`` and rises by one modulo 4 when the
channel loses acquisition and when it acquires.

An accepted cell with TS_VALID set acquires a channel that is not acquired,
in its check cycle:

* the expected count E and the played count become W - n, and the due
  backlog 0,
* the generation rises by one,
* the acquisition is counted as ACQUISITIONS and flagged in the sample.

The cell's words are then checked as below against the new counts, so every
one of them is written, and E then becomes W. A cell with TS_VALID clear never
acquires. Its words and W are handled with the counts as they stand, whether
or not the channel is acquired.

Every change that a check makes to the acquisition state, E, the generation
and the played count is seen from the next cycle, by the plane 1 check of the
same slot, by the playout's reads and by CH_LEVEL.

8.3 Words
---------

The words of an accepted cell are numbered k = W - n to W - 1. Each word is
checked against the expected count E, the played count P of the check cycle
and the region size of the egress buffer, and has exactly one of the following
outcomes:

* k behind E: a duplicate, dropped and counted as DUPLICATE,
* otherwise k behind P: late, dropped, counted as LATE, and the LATE alarm is
  raised,
* otherwise k - P of at least the region size: dropped, counted as
  OUT_OVERFLOW, and the OUT_OVERFLOW alarm is raised,
* otherwise written to lane k mod 8, row OUT_BASE + ((k div 8) mod
  2^OUT_SIZE) of the playout buffer, with the tag {generation, k[15:3]}.

E becomes W when W is ahead of E. Words between the old E and W - n were
skipped and are counted as lost when they are due (section 9.3).

A cell ahead of E by 2^15 words or more would be seen as behind, and its words
as duplicates. Software therefore sets DPLL_HOLDOVER_SLOTS below the number of
slots in which its fastest channel sends 2^15 words, so that every outage that
long enters holdover first and the cell after it acquires.

9 Playout
=========

9.1 Due words
-------------

The clock recovery's NCO advances each channel's phase P_c by its frequency
word f_c in every cycle (the Clock Recovery Specification). The playout keeps
for every channel the played count (the number of the next word to play) and
the due backlog D_c, the integer part of P_c less the played count, signed in
half range. D_c rises by one in a cycle with a tick of the channel, falls by
one in a cycle that picks the channel, and takes the integer phase of a load
less the new played count in a cycle with a load of the channel. An
acquisition sets it to 0.

While OUT_EN is clear, the channel's NCO runs on and ticks as before, but the
playout ignores its ticks and loads and holds D_c at 0. From the first cycle
in which OUT_EN is set again, D_c counts from 0 with the played count as it
stood. The channel then plays fill at its last frequency until it acquires
again, and plays nothing when f_c is 0, as after ``rst_n``.

9.2 Arbiter
-----------

In each cycle y the arbiter picks one channel among those whose D_c is above 0
in cycle y and whose OUT_EN is set. It takes the first such channel at or
after the pointer q in increasing channel order modulo CHANNELS and sets q to
the channel after it. The pointer is 0 after ``rst_n``. The pick plays word
k, the channel's played count in cycle y, and the played count rises by one.
At most one word leaves per cycle.

9.3 Words and fill
------------------

The lane k mod 8 of the channel's region is read in cycle y + 2. When the tag
read equals {generation, k[15:3]} of cycle y + 2, the word leaves on
``cl_tx_data`` with ``cl_tx_fill`` low in cycle y + 4 and is counted as PLAYED.
Otherwise the 256-bit FILL word, as it stands in cycle y + 3, leaves with
``cl_tx_fill`` high, and it is counted as FILL_LOST when k is behind E of
cycle y + 2 (a later word arrived and word k never did) and as FILL_UNDERRUN
otherwise. A lost word raises the
LOST alarm and an underrun the UNDERRUN alarm. A word that arrives after it
was played as fill is counted as LATE by the reassembler (section 8.3), so
every played number is counted once as PLAYED, FILL_LOST or FILL_UNDERRUN.

An entry written in an earlier generation fails the tag compare, and so does
an entry written for any number other than k modulo 2^16. The generation
changes when a channel loses acquisition, so the entries written before an
outage never match while the channel plays fill through holdover, however far
the played count runs.

Each entry also holds a written bit, and an entry read with the bit clear
fails the compare. After ``rst_n`` the playout sweeps the buffer: in cycle r,
for r from 0 to BUFFER_WORDS / 8 - 1, it writes row r of every lane with the
bit clear, so the sweep takes 256 cycles at the production size and 4 at the
proof size. A reassembler write in a sweep cycle takes its lanes, and the
sweep skips them. A word written during the sweep to a row that the sweep has
not yet reached is cleared when it gets there and later plays as fill. A pick
whose lane read (cycle y + 2) falls in the sweep always leaves as fill and is
counted like any other fill word.

An entry can still match falsely after it survives four generation steps of
its channel unwritten, when a word number then agrees with its own modulo
2^16. This needs two losses of acquisition, each followed by an acquisition,
in which the channel receives fewer words than its region holds, and a played
count that afterwards comes to the entry's word number. The generation is
kept at two bits, and this case is left uncovered.

9.4 Due backlog bound
---------------------

Let F be the sum of f_c over the channels with OUT_EN set, in words per cycle.
Software keeps F below 1, because the client egress bus carries one word per
cycle. The NCO of channel c ticks at most m x f_c + 1 times in any m
consecutive cycles, because it carries from a fraction accumulator.

Consider a run of m cycles in which the arbiter picks in every cycle, starting
from a cycle in which no channel has a due word. The run picks m words, and at
most m x F + CHANNELS words become due in it. A run ends when no word is due,
so m is at most m x F + CHANNELS, that is, m <= CHANNELS / (1 - F). Every word
that becomes due in a run is picked before the run ends, so:

* the total due backlog never exceeds CHANNELS words, and
* every word is picked within CHANNELS / (1 - F) cycles of becoming due.

With 64 channels and F = 0.5 a word waits at most 128 cycles. A loop update or
acquisition that raises the integer phase by more than one in a cycle adds its
step to the backlog and to the wait of the run it falls in.

9.5 Region sizing
-----------------

A word k is due about L_c cycles after the far adapter accepted it, because
the clock recovery plays word R - 1 at TS + L_c. Let the transit A of a word be
the time from its acceptance at the far client pins to the check of its cell
here, counted on the timestamp scale, and let A_min and A_max be its least and
greatest values for the channel. A_max includes the longest wait in the far
FIFO, which is the longest gap between the channel's reserved slots. Software
sets L_c and the egress region of each channel so that both of the following
hold:

* L_c is above A_max, so every word is written before it is due, and
* 2^(3 + OUT_SIZE) >= f_c x (L_c - A_min + CHANNELS / (1 - F)) + BEATS.

The first term of the region is the words that arrive ahead of their play
time together with the arbiter wait of section 9.4, and BEATS is a margin of
one cell for the rounding of the phase and the one-cycle grain of TS. A
region that is too small drops words as OUT_OVERFLOW (section 8.3), and an
L_c that is too small plays them as FILL_UNDERRUN and drops them as LATE.

10 Best-Effort Port
===================

10.1 Transmit side
------------------

For every transmit slot whose map read falls after the last transmit timer
load and the last cycle with ``rst_n`` low, as they stand in T - 32 (section
4.3), the adapter announces the slot in cycle T - 32 of the transmit timer.
``be_announce_valid`` is high for that cycle, which is cycle 0 of transmit
slot t - 4, with the frame and slot of the cell, ``be_announce_reserved[p]``
set when the ingress map reserves the slot on plane p, and
``be_announce_active[p]`` set when plane p is active (section 7).

The best-effort port answers in cycle T - 16, 16 cycles after the announce,
with the fields in the following table for each plane.

=================== ===========================================================
Signal              Use
=================== ===========================================================
be_request_valid    Sets RV, with port and count from the two signals below
be_request_port     Header byte 8 [4:0] when RV is set
be_request_count    Header bytes 9-10 when RV is set
be_credit_valid     Sets CV, with the credit count below
be_credit_count     Header bytes 11-12 when CV is set
be_cell_valid       A best-effort cell is offered
be_cell_tag         Header bytes 1-3 of the offered cell
=================== ===========================================================

The request and credit fields are sent in the header of the plane's cell of
any kind when the plane is active, and ignored otherwise. The offered cell is
sent when the plane is active and the slot is not reserved on it, and
ignored otherwise. Its beat j is sampled on ``be_cell_data[p]`` in cycle
T - 8 + j for j from 0 to BEATS - 1. Bits 255:128 of beat 0 are ignored,
because the adapter builds the header.

With every input of the port tied to zero, the headers carry no request or
credit and unreserved slots carry idle cells.

10.2 Receive side
-----------------

Every good header received in SYNC on plane p (section 5.2) is presented with
``be_rx_header_valid[p]`` and ``be_rx_header[p]`` (cell bytes 0 to 15) in
cycle n + 2, where n is the cycle of its beat 0 at the pins. When the cell is
of type best effort, its beat j (beat 0 included) follows on
``be_rx_data[p]`` with ``be_rx_beat_valid[p]`` high and ``be_rx_beat[p]`` = j
in cycle n + 2 + j, for j from 0 to BEATS - 1. A gap in the beats ends the
cell: no later beat of it is presented, and the port drops a cell of fewer
than BEATS beats. These cells are not window-checked or deskewed.

11 Slot Maps and Switchover
===========================

11.1 Rows
---------

The ingress map and the egress map each have two banks of SLOTS rows. A row
holds, for each plane, a reserved bit and a six-bit channel. One bank of each
map is active and the other is the shadow. After ``rst_n`` no map is active and
bank 0 of each is the shadow. A slot with no active map is not reserved, so
the adapter then sends only best-effort and idle cells and drops every TDM
cell as UNRESERVED.

The ingress map gives the channel of each plane's cell in transmit slot t.
The egress map gives the channel of each plane's cells whose calendar slot is
t, which is the slot of the element's calendar. Software loads both to match
the element's calendar. Rows of control slots are never reserved. A
reserved entry with a channel at or above CHANNELS, which no accepted write
leaves but an unwritten row can hold, is read as unreserved.

11.2 Bank access
----------------

Each bank is a single-port RAM. The ingress map is read for the segmenter in
cycle 0 of every transmit slot, the egress map for the reassembler in cycle 0
of every local slot, and register accesses use the other cycles, so a
register access waits at most one cycle for its bank.

11.3 Switchover
---------------

Software loads both shadows, marks them valid, writes SWITCH_FRAME = F and
arms. The ingress map then switches for the cells stamped (F + 1, 0) and
later, and the egress map for the cells whose calendar slot is (F + 1, 0) or
later. Cells in flight across the boundary find the bank that was active when
their calendar slot was sent, so the old egress bank stays in use, read-only,
until its last calendar slot has passed. A channel's counts W, R and E
continue across the switch, so a change of its slots loses no word.

The ingress read position in a cycle is the transmit timer's position plus 5
slots, which is the row that the ingress map reads in that slot. The egress
read position is the local position less 10 slots, which is the calendar slot
that the egress map reads in that slot. An arm is decided in the first cycle
of its APB access phase. It is accepted when all of the following hold, and
refused with PSLVERR otherwise:

* the shadows are marked valid,
* no switch is armed or draining,
* the ingress and the egress read positions are both at or before
  (F, SLOTS - 1).

An arm refused for the last reason alone also sets SWITCH_MISSED.

The ingress map swaps in cycle 0 of the transmit slot whose ingress read
position is (F + 1, 0), which is cycle T(F + 1, 0) - 40 of the transmit
timer. The egress map swaps in cycle 0 of the local slot whose egress read
position is (F + 1, 0), which is cycle T(F + 1, 6) + 32. In its swap cycle a
map reads the new bank, the new bank becomes active and the old one becomes
its shadow. Which map swaps first depends on TX_OFFSET. ARMED reads 1 from an
accepted arm to the first swap, and DRAINING from the first swap to the
second. At the second swap both old banks become writable shadows, marked not
valid, and SWITCH_DONE is set. A disarm is accepted only while ARMED is 1, and
in a swap cycle the swap takes precedence.

A timer load moves both read positions, and a load of the transmit timer alone
(section 4.3) moves the ingress read position. Either is a load here. A load
while a switch is armed disarms it and sets SWITCH_MISSED. A load while it
drains swaps the remaining map in the load cycle and sets SWITCH_DONE. An arm
decided in the cycle of a load is accepted, and the load then disarms it and
sets SWITCH_MISSED. A load in the cycle of the first swap swaps the other map
in the same cycle and sets SWITCH_DONE.

11.4 Shadow valid
-----------------

SHADOW_VALID is set by SWITCH_CTRL.COMMIT_VALID and cleared by any accepted
shadow row write of either map and by the second swap.

12 Registers
============

12.1 Access rules
-----------------

The APB4 slave follows the element's access rules (the element's interface
specification, section 10.1). It decodes a 16-bit byte address, every register
is 32 bits wide and word aligned, and a write must have all four strobes set.
An access is refused with PSLVERR when its address is not mapped, when a write
has partial strobes, or when a rule of section 12.4 refuses it. A refused
write changes nothing, and a refused read returns zero. Reads of write-only
fields and of unused bits return zero, and writes to read-only registers are
refused, except that a write to a counter's address clears the counter
(section 13.1). No access completes while ``rst_n`` is low.

An access completes in the cycle in which ``pready`` is high. Let a be the
first cycle of its access phase and c the cycle in which it completes. The
accesses complete and take effect in the cycles of the following table, and
no access takes more than 16 cycles.

============================= ========== =====================================
Access                        Completes  Takes effect
============================= ========== =====================================
Refused by the register block a + 1      never
Other register read or write  a + 1      from a + 2
TX_OFFSET write               a + 1      from a + 2, with the transmit timer
                                         loaded in a + 2 (section 4.3)
SWITCH_FRAME or SWITCH_CTRL   a + 2      decided in a, from a + 1
MAP_ACCESS                    varies     from c + 1
Counter read                  varies     returns the events of cycle c - 3 or
                                         earlier (section 13.1)
Counter write                 a + 1      cleared from a + 2
============================= ========== =====================================

The register block refuses an access for its address, its strobes or a rule
of section 12.4, except an arm refused for the boundary and a disarm in a swap
cycle, which the slot maps refuse with a completion in a + 2. MAP_ACCESS
completes when its RAM access is done, after a wait of at most one cycle for
each bank access (section 11.2), and a counter read when its RAM read is
done.

12.2 Register map
-----------------

The registers are listed in the following table. Addresses are in hex, and all
RW fields reset to zero unless stated.

============= ========================= ====== ========================================
Address       Name                      Access Fields
============= ========================= ====== ========================================
0000          ID                        RO     0x454F4101
0004          CONFIG                    RO     [6:0] CHANNELS, [11:8] BEATS,
                                               [27:16] SLOTS
0008          CTRL                      RW     [0] LOCK_ENABLE
000C          ALIGN                     RW     [0] REF_PLANE, [12:8] RX_ALIGN,
                                               reset 19
0010          TX_OFFSET                 RW     [9:0] offset, two's complement
0014          LOCK_STATUS               RO     [0] LOCKED, [10:8] MISMATCHES
0018          TIMER                     RO     [9:0] slot, [31:16] frame
001C          TX_TIMER                  RO     [9:0] slot, [31:16] frame
0020          SWITCH_FRAME              RW     [15:0] F
0024          SWITCH_CTRL               WO     [0] ARM, [1] DISARM, [2] COMMIT_VALID
0028          MAP_STATUS                RO     [0] ACTIVE_VALID, [1] ACTIVE_BANK,
                                               [2] SHADOW_VALID, [3] ARMED,
                                               [4] DRAINING, [5] EGRESS_ACTIVE_BANK
0030          MAP_ACCESS                WO     [9:0] ROW, [16] WRITE, [17] ACTIVE,
                                               [18] EGRESS
0034          MAP_DATA                  RW     [5:0] CHANNEL0, [7] RESERVED0,
                                               [13:8] CHANNEL1, [15] RESERVED1
0040-005C     FILL0-7                   RW     FILLk holds bits 255 - 32k to
                                               224 - 32k of the fill word
0060          DPLL_LOCK_THRESHOLD       RW     Clock recovery
0064          DPLL_UNLOCK_THRESHOLD     RW     Clock recovery
0068          DPLL_REACQUIRE_THRESHOLD  RW     Clock recovery
006C          DPLL_LOCK_CELLS           RW     Clock recovery
0070          DPLL_HOLDOVER_SLOTS       RW     Clock recovery
0078          INT_STATUS                W1C    See section 13.3
007C          INT_ENABLE                RW     Same bits as INT_STATUS
0100 + 4p     PLANE_CTRL[p]             RW     [0] RX_EN, [1] TX_EN
0120 + 4p     PLANE_STATUS[p]           W1C    [0] SYNC (RO), [1] DELINEATION_LOSS,
                                               [2] SKEW_EARLY, [3] SKEW_LATE,
                                               [4] UNRESERVED
0140 + 4p     PLANE_OFFSET[p]           RO     [15:0] offset a, two's complement,
                                               [31] SEEN
0400 + 64p    PLANE_COUNTER[p][i]       RO     32-bit counter i of plane p, at + 4i
1000 + 64c    Channel block c           \-     Section 12.3
4000 + 64c    CHANNEL_COUNTER[c][i]     RO     32-bit counter i of channel c, at + 4i
============= ========================= ====== ========================================

Channels at or above CHANNELS and counter indices without a counter are not
mapped. MAP_STATUS.ACTIVE_BANK is the ingress map's active bank and
EGRESS_ACTIVE_BANK the egress map's, which differ only while DRAINING is set.
LOCK_STATUS.MISMATCHES is the count of mismatches in a row (section 4.2),
which is 0 while the lock is in HUNT. ACTIVE_VALID is set once either map has
become active. Until a map's first swap its bank field
(ACTIVE_BANK or EGRESS_ACTIVE_BANK) reads 1, the bank that is not the shadow.
PLANE_OFFSET.SEEN is set by the first good header in SYNC after ``rst_n`` and
cleared while RX_EN is clear.

The fields, units, reset values and arithmetic of the clock recovery
registers are given in the Clock Recovery Specification. Their addresses and
access are fixed here.

12.3 Channel registers
----------------------

Each channel has a block of sixteen words at 1000 + 64c, listed in the
following table by offset.

====== ================= ====== ===============================================
Offset Name              Access Fields
====== ================= ====== ===============================================
00     CH_CTRL           RW     [0] IN_EN, [1] OUT_EN
04     CH_STATUS         W1C    [0] ACQUIRED (RO), [1] LOCKED (RO),
                                [2] HOLDOVER (RO), [8] IN_OVERFLOW, [9] TAG,
                                [10] ADAPT, [11] OUT_OVERFLOW, [12] LATE,
                                [13] LOST, [14] UNDERRUN, [15] UNLOCK
08     CH_IN_BUFFER      RW     [7:0] IN_BASE (rows), [18:16] IN_SIZE
0C     CH_OUT_BUFFER     RW     [7:0] OUT_BASE (rows), [18:16] OUT_SIZE
10     CH_CONN_TAG       RW     [23:0] tag sent in TDM cells
14     CH_EXPECT_TAG     RW     [23:0] tag expected in received TDM cells
18     CH_DELAY          RW     Playout delay L_c, clock recovery
1C     CH_NOMINAL        RW     NOMINAL_RATE_c, clock recovery
20     CH_RANGE          RW     Clamp half-width, clock recovery
24     CH_LOOP           RW     [4:0] KP_c, [12:8] KI_c, clock recovery
28     CH_FREQ           RO     f_c, clock recovery
2C     CH_LEVEL          RO     [8:0] ingress FIFO level, [31:16] E less the
                                played count, modulo 2^16
====== ================= ====== ===============================================

A region of size code s holds 2^(3 + s) words in 2^s rows of every lane.
The largest legal code is 5 at the production size and 0 at the proof size.
A write with a larger code is refused (section 12.4), so no unit ever sees
one.

ACQUIRED is the reassembler's acquisition state, and LOCKED and HOLDOVER are
the clock recovery's. The alarm bits follow section 13.3. CH_LEVEL and CH_FREQ
return their values as they stand in the setup cycle of the read (a - 1).

12.4 Register rules
-------------------

The refusals and their causes are listed in the following table. A write that
is not refused takes effect as described in the section named.

========================== =====================================================
Write                      Refused when
========================== =====================================================
ALIGN                      CTRL.LOCK_ENABLE set, or RX_ALIGN outside 7 to 31
TX_OFFSET                  TX_EN of either plane set, or bits 9:0 outside
                           -256 to 256
SWITCH_FRAME               a switch is armed or draining
SWITCH_CTRL                more than one bit set, or none
SWITCH_CTRL.ARM            see section 11.3
SWITCH_CTRL.DISARM         ARMED is clear, or in a swap cycle
SWITCH_CTRL.COMMIT_VALID   a switch is armed or draining
MAP_ACCESS, write          ACTIVE set, ROW a control slot or at or above SLOTS,
                           a reserved entry with a channel at or above
                           CHANNELS, or a switch armed or draining
MAP_ACCESS, read           ACTIVE set while no map is active, or ROW at or
                           above SLOTS
CH_IN_BUFFER               IN_EN set, IN_BASE not a multiple of 2^IN_SIZE, or
                           the region larger than the FIFO maximum or past
                           the end of the buffer
CH_OUT_BUFFER              the same, with OUT_EN, OUT_BASE and OUT_SIZE
Clock recovery registers   as given in the Clock Recovery Specification
========================== =====================================================

A write of MAP_ACCESS with WRITE set copies MAP_DATA into row ROW of the
shadow of the map that EGRESS names. With WRITE clear it copies row ROW of the
shadow (ACTIVE clear) or of the active bank (ACTIVE set) into MAP_DATA. The
access completes when the RAM access is done.

13 Counters and Interrupts
==========================

13.1 Plane counters
-------------------

Each plane has ten 32-bit event counters, listed in the following table by
index i with the cycle in which each event is counted. The counters use the
element's pre-counter and RAM scheme and follow its rules (the element's
interface specification, section 11.1): they wrap modulo 2^32, read zero after
``rst_n``, and are cleared by a write to their address, and a read that
completes in cycle c returns exactly the events counted in cycle c - 3 or
earlier. Here n is the cycle of beat 0 at the pins and T the start of the
slot.

=== ================= ============================================ ===========
i   Name              Event                                        Counted in
=== ================= ============================================ ===========
0   RX_GOOD           Cell with a good header received in SYNC     n + 2
1   RX_CRC_ERROR      Bad header at an expected beat in SYNC       n + 2
2   RX_DROP           Good cell dropped for type, duplicate stamp  n + 2, or
                      or gap                                       gap + 2
3   DELINEATION_LOSS  Return from SYNC to HUNT                     n + 2
4   SKEW_EARLY        TDM or best-effort cell early                n + 2
5   SKEW_LATE         TDM or best-effort cell late                 n + 2
6   UNRESERVED        TDM cell of an unreserved egress map entry   check cycle
7   TX_TDM            TDM cell sent                                T (transmit)
8   TX_BE             Best-effort cell sent                        T (transmit)
9   TX_IDLE           Idle cell sent                               T (transmit)
=== ================= ============================================ ===========

For a gap, "gap" is the cycle in which the missing beat was due. The check
cycle is T + 48 for plane 0 and T + 49 for plane 1 (section 4.6).

13.2 Channel counters
---------------------

Each channel has fourteen 32-bit event counters under the same rules, listed
in the following table. Here n is the cycle of a client word at the pins, T
the start of a slot and y the cycle of a pick.

=== ================= ============================================ ===========
i   Name              Event                                        Counted in
=== ================= ============================================ ===========
0   IN_WORDS          Client word accepted                         n + 1
1   IN_DROP           Client word dropped (disabled or full)       n + 1
2   CELLS_SENT        TDM cell sent                                T (transmit)
3   CELLS_RECEIVED    TDM cell accepted                            check cycle
4   DROP_DISABLED     TDM cell dropped, OUT_EN clear               check cycle
5   DROP_TAG          TDM cell dropped, tag mismatch               check cycle
6   DROP_ADAPT        TDM cell dropped, adaptation header bad      check cycle
7   DUPLICATE         Words dropped as duplicates                  check cycle
8   OUT_OVERFLOW      Words dropped beyond the region              check cycle
9   LATE              Words dropped as late                        check cycle
10  PLAYED            Word played from the buffer                  y + 4
11  FILL_LOST         Fill word for a lost word                    y + 4
12  FILL_UNDERRUN     Fill word for a word not yet arrived         y + 4
13  ACQUISITIONS      Acquisition                                  check cycle
=== ================= ============================================ ===========

Counters 7, 8 and 9 rise by the number of words of the cell, up to
BEATS - 1 in one cycle. Their pre-counters therefore take a three-bit
increment, where the element's counter block takes one event per counter per
cycle.

13.3 Alarms and interrupts
--------------------------

Each alarm bit of PLANE_STATUS and CH_STATUS is set in the cycle its event is
counted and reads 1 from the next cycle. It is held while set and cleared by
writing 1, which takes effect from a + 2 and also clears an event counted in
a + 1, the completion cycle, as for a counter. INT_STATUS bits follow the same
rule. UNLOCK is set in the cycle of the clock recovery's ``unlock`` pulse for
the channel, which is the first cycle in which its LOCKED reads clear. The
bits of INT_STATUS are listed in the following table. ``irq`` is high while
any set bit is also set in INT_ENABLE, and follows INT_STATUS by one cycle, so
it rises two cycles after the event.

=== ================ ==========================================================
Bit Name             Set by
=== ================ ==========================================================
0   PLANE_ALARM      Any alarm bit of any PLANE_STATUS (read only, cleared
                     through PLANE_STATUS)
1   CHANNEL_ALARM    Any alarm bit of any CH_STATUS (read only, cleared
                     through CH_STATUS)
2   LOCK_LOSS        Return of the timer lock from LOCK to HUNT on mismatches
3   SWITCH_DONE      Second map swap of a switchover
4   SWITCH_MISSED    Arm refused for a passed boundary, or a switch disarmed
                     by a timer load
=== ================ ==========================================================

14 Resets
=========

``rst_n`` resets every control register, both timers, the lock, the
delineation state and deskew tags, the map roles, every channel's counts R,
W, E and played count, TS_VALID, levels, due backlogs, acquisition state and
generation, the arbiter pointer, the clock recovery state given in the Clock
Recovery Specification, the counters and the alarms. RAM contents are not
reset and nothing depends on them, because every RAM word is qualified by a
count, a level or a tag. The playout buffer's tags are qualified by a written
bit, which the sweep of section 9.3 clears. While ``rst_n`` is low no APB
access completes, client words and fabric beats are ignored, every best-effort
input is ignored, and every valid output is low.

The enables are the local resets. No port accepts a transfer while the logic
behind it is held, as the following table shows for a change in mid-traffic.

================ ==============================================================
Enable cleared   Effect from the cycle in which the change takes effect
================ ==============================================================
PLANE RX_EN      The plane is held in HUNT with its deskew tags cleared and
                 ignores its beats. No header reaches the timer or the
                 best-effort port. A cell whose tag was read before is still
                 delivered. The lock stays as it is.
PLANE TX_EN      From the next slot sampled in T - 33, the plane sends idle
                 cells with zero flags and takes no words. Cells already
                 sampled leave unchanged.
CH IN_EN         Client words of the channel are dropped and counted, and the
                 FIFO is flushed (section 6.4). Its reserved slots whose
                 takes would be formed from then on carry idle cells.
CH OUT_EN        The due backlog is 0 and nothing of the channel is picked
                 (section 9.1). Its cells are dropped as DROP_DISABLED. A picked word still
                 leaves. The channel is no longer acquired, and its clock
                 recovery stops as given in the Clock Recovery Specification.
CTRL LOCK_ENABLE The lock returns to HUNT without an alarm (section 4.2).
================ ==============================================================

Setting IN_EN starts accepting words with the counts as they stand, and
TS_VALID is set by the first of them. Setting OUT_EN lets the channel's next
accepted cell with TS_VALID set acquire. Setting RX_EN starts delineation in
HUNT, and setting TX_EN lets the next slot sampled in T - 33 carry TDM and
best-effort cells.

15 Requests on One Resource
===========================

Where two requests meet on one resource, the outcome is fixed as follows.

* A client word and a flush of its channel: the word is accepted only when
  IN_EN is still set in cycle n + 1, so the flush never meets an accepted
  word in the same cycle.
* A take and a flush: no take is formed while IN_EN is clear, and the slot
  carries an idle cell. A take formed before the flush keeps its words, which
  are still read and sent, and the flush then empties the level.
* A client word and a take of the same channel: the word is compared with
  the level of its decision cycle, which a take lowers only from T - 7, and
  a take formed in T - 9 does not count a word decided in T - 9 or later.
  A word that lands on the lane entry of a taken word is written after the
  read (section 4.7).
* Two planes taking from one channel in one slot: plane 0 takes first.
* Two planes' cells of one channel in one slot: plane 0 is checked first, and
  plane 1 sees its changes to E, the played count and the acquisition state.
* A reassembler check and a pick of the same channel: the check compares with
  the played count of its cycle, which holds the picks of the cycles before.
  A word picked in the check cycle is written in the next cycle and read in
  the one after, so it plays from the buffer.
* An acquisition and a pick of the same channel in the same cycle: the
  acquisition sets the played count and the due backlog, and the picked word
  still leaves, always as a fill word counted as FILL_UNDERRUN.
* An acquisition and a tick or load of the same channel in the same cycle:
  the acquisition wins and the backlog is 0.
* A reacquire request and a check of the same channel in the same cycle: the
  check sees the channel acquired, and a request that meets an acquisition
  is ignored (section 8.2).
* A holdover entry and a sample's reacquire request in the same cycle: the
  sample's request goes first, and the holdover waits for the channel's next
  check (Clock Recovery Specification, section 4.5).
* A reassembler write and the tag sweep after ``rst_n``: the write takes its
  lanes (section 9.3).
* A loop update and the NCO step of one channel in the same cycle: both apply
  as given in the Clock Recovery Specification, and the NCO interface then
  carries a load and no tick.
* A playout buffer write and a read of the same entry in the same cycle: the
  read returns the old entry.
* A register access and a map read by the segmenter or reassembler: the unit
  has the bank in its cycle, and the access waits.
* An APB map write and a switchover: shadow writes are refused while a switch
  is armed or draining, so they never meet a swap. A read of the active bank
  in a swap cycle may return either bank.
* A disarm and a swap in the same cycle: the swap wins and the disarm is
  refused.
* A timer load and an armed or draining switch: section 11.3.
* A cell and a disable: the enable is sampled in the cycles of sections 4.5
  and 4.6, so each cell sees it either set or clear.
* A counter read and the flush of the same counter: the read returns the
  flushed value, as in the element.
* A CH_IN_BUFFER or CH_OUT_BUFFER write and traffic: refused while the
  channel's side is enabled, so a region never moves under its words.
* Writes of CONN_TAG, EXPECT_TAG and FILL take effect from the cycle after
  the write completes for every cell or word that samples them then or
  later. The order is free.

16 Internal Structure
=====================

The units talk through the interfaces listed in the following table. The
interface files in ``rtl/adapter`` give each signal's width and the cycle in
which it is valid. Every array indexed by plane or channel has index p or c.

===================== ======================= ===================================================
Interface             From, to                Content and cycle
===================== ======================= ===================================================
eo_fa_timer_if        timer, every unit       Both timers and their next values, lock, load pulses
eo_fa_rx_header_if    link_rx, timer, csr     Good header stamp and offset in n + 2, SYNC level
eo_fa_cell_if         link_rx, reassembler    Deskewed cell beat j in T + 41 + j
eo_fa_map_row_if      slot_maps, segmenter    Ingress row in T - 38 (transmit)
eo_fa_map_row_if      slot_maps, reassembler  Egress row in T + 34 (local)
eo_fa_map_host_if     csr, slot_maps          Row access, switch control and status
eo_fa_take_if         ingress, segmenter      Levels, R, TS, TS_VALID, takes in T - 8, words in T - 2, T - 1
eo_fa_play_write_if   reassembler, playout    Lane writes, acquisition, E, generation, played count
eo_fa_sample_if       reassembler, dpll       Accepted cell in T + 49 or + 50, reacquire requests
eo_fa_nco_if          dpll, playout           Integer phase ticks and loads
eo_fa_config_if       csr, every unit         Register settings
eo_fa_dpll_host_if    csr, dpll               Clock recovery settings and status
eo_fa_event_if        every unit, csr         Counted events, levels
===================== ======================= ===================================================

Link receiver p drives index p of the arrays of its interfaces. The
segmenter drives the best-effort announce and transmit pins and samples the
answer, and the link receivers drive the best-effort receive pins. The ingress
buffer takes the client ingress pins and the playout drives the client egress
pins.

17 Departures from the Architecture
===================================

The Line-card fabric adapter architecture is followed with the changes below.

* The reassembler, not the clock recovery, restarts the counts. An error
  above the reacquire threshold makes the clock recovery request
  reacquisition, and the channel's next accepted cell with TS_VALID set
  acquires. The
  architecture restarts the counts from the cell with the error, but its
  result comes out of a shared multiplier pipeline after that cell's words
  were already handled.
* The playout picks from a due backlog per channel, kept from NCO ticks and
  loads, rather than from a comparison of the phase with the played count in
  every cycle. The round-robin then works on registered flags, which meets
  400 MHz for 64 channels.
* A drop for a disabled channel is counted without an alarm.
* The best-effort port announces both planes of a slot in one cycle and takes
  per-plane answers and beats in parallel, because both planes' cells leave
  in the same cycles.
* Best-effort cells reach the best-effort port straight from the link, without
  the deskew buffer, because the adapter neither orders nor times them.
* The generation has two bits and also steps when a channel loses
  acquisition. With one bit that changes only at acquisition, a holdover that
  plays 2^16 fill words brings the played count round to the numbers of the
  entries written before the outage, whose tags then match, which is the
  case that the generation was meant to close.
* BUFFER_WORDS is a top parameter, because the proof-size buffer of 32 words
  is not a fixed fraction of the production buffer.
