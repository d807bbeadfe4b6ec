==================================
Euphonia-OTN Formal Verification
==================================

1 Design
========

Two properties of the element are proved with SymbiYosys at the proof size of
the Euphonia-OTN Interface Specification, section 1.1:

* a reserved cell leaves exactly six slots after the start of its own slot on
  every output that the active calendar row reserves for its input, and on no
  other output and in no other slot,
* the calendar never changes inside a frame, and a switchover takes effect
  only at the frame boundary defined in section 6.3 of that specification.

The whole element is too deep to prove at once, because a calendar must be
loaded, committed and swapped before the first reserved cell exists. The
proofs are therefore split at the unit interfaces, and every interface
contract that one proof assumes is asserted by the proof on the other side.
Each proof wraps the units in a formal-only module under ``FORMAL`` in
``dv/formal``, with immediate assertions, because Yosys takes no sequence
operators. The same properties are written as concurrent SVA in
``rtl/eo_top_checker.sv``, which is bound to ``eo_top`` and runs in every
Verilator simulation of the top level.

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
============== =============================== ===============================

The receive bank is one receive port per fabric port with nothing shared, so
one port stands for all of them. The receive and switch proofs meet at the
cell interface in cycle T + 41, and the switch and calendar proofs meet at the
calendar row in cycle T + 34.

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
          watched cell is sent on no other output and in no other slot.
receive   Beat 0 of every cell reaches the crossbar in cycle T + 41. The
          watched slot's cell is present exactly when the first copy of it
          came in SYNC, of a stored type and inside the receive window, and
          then with its type, tag and data. Its tag is presented in no other
          slot.
========= ===================================================================

The calendar proof also carries helper invariants over the bank RAMs, the
register access state and the swap flag of ``eo_calendar_store``, which tie
the reference images to the RAM contents so that k-induction closes.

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
receive cells  abc bmc3         76      Bounded, see below
receive        abc bmc3         76      Bounded, see below
payload
============== ================ ======= ========================================

The receive proof is bounded because the property is false without a bound
(section 7). In 76 steps from reset the watched slot ranges from (65535, 12)
to (0, 4). That covers every deskew entry, stamps in the frame before the
timer (so every position difference borrows across a frame), the whole
receive window from offset 0 to 24 for slots (0, 1) to (0, 4), duplicates,
early and late cells, and the cell of slot t + 4 that writes the entry of
slot t at offset 0. The port holds no other state that outlives a cell by
more than four slots, apart from delineation, which reaches SYNC after six
cells and stays there.

6 Results
=========

``make formal`` runs every proof in parallel in ``build/formal`` and fails if
any proof fails, errors or ends undecided. It must be run from the
repository root and takes about three and a half minutes on 8 cores. The
results at the time of writing are listed in the following table.

================ ======== ========= ================================================
Proof            Result   Run time  Note
================ ======== ========= ================================================
calendar         PASS     4 s       Unbounded, k-induction
switch           PASS     36 s      Unbounded, k-induction at depth 24
receive cells    PASS     73 s      Bounded at depth 76
receive payload  PASS     201 s     Bounded at depth 76
================ ======== ========= ================================================

Each proof was also run once against a copy of the
RTL with a one-line fault, and none of them passed, as listed in the
following table. The calendar fault needs two switchovers before it shows,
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
================= ============================================ ====================

The concurrent assertions of ``rtl/eo_top_checker.sv`` held in every top-level
case at full size and in the basic case at proof size. With the transmit beat
fault of the table above, the proof-size basic case stops on the checker's
beat-cycle assertion.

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
reaches 2^16 frames, so the receive proofs remain bounded.

The proofs do not cover a reset during traffic, port reset and port disable,
CRC errors, gaps inside a cell, the grant fields in transmit headers, the
credit count, or the header CRC on transmit. These are covered by the
simulation tests only.
