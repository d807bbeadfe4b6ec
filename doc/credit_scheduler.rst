======================================
Euphonia-OTN Credit Scheduler Design
======================================

1 Structure
===========

The credit scheduler turns the request and credit fields of received headers
into best-effort grants. Its behaviour at the pins is set by section 9 of the
Interface Specification. This document describes how the RTL meets it at
400 MHz. The unit is split into the modules in the following table.

========================= =====================================================
Module                    Contents
========================= =====================================================
eo_credit_scheduler       Slot pipeline, free ports, credit pools, grants in
                          flight, update delays, error events, transmit header
                          fields
eo_sched_input            Request and grant counters of one input (one
                          instance per input), pair flags, grant in flight
eo_sched_wavefront        Wrapped wavefront arbiter over four cycles
eo_sched_ring             64-entry grant ring with occupancy bits
========================= =====================================================

Every step of a slot is timed from c(t), the cycle in which the calendar
row arrives. A new row arrives every eight cycles, so up to two slots are in
the pipeline at once. The row carries the frame f and slot t of the processed
slot, which give both the ring index and the start diagonal.

2 Slot Pipeline
===============

The steps of slot t are listed in the following table. A step in cycle
c(t) + n registers its result at the end of that cycle.

======== ===========================================================================
Cycle    Step
======== ===========================================================================
c + 0    Row, enables, GRANT_LEAD and the start diagonal (f + t) mod PORTS
         registered. Reserved inputs decoded from the selects of reserved outputs
c + 1    Request matrix formed from the pair flags, free ports, pools and BE_ENABLE,
         rotated by the start diagonal and loaded into the arbiter
c + 2    Arbiter, diagonals 0 to PORTS/4 - 1
c + 5    Arbiter, last quarter of the diagonals
c + 6    Grants held for the rest of the slot, per-output grants decoded,
         refresh pointers captured and advanced for inputs without a grant
c + 7    Ring entry written. Refresh read, or c + 8 when a header holds c + 8
c + 8    Grants applied (c(t + 1)): pools decremented, grants in flight marked
c + 9    Grant counter update read, or c + 10 when a header holds c + 9
c + 12   Transmit header fields registered
c + 13   Grant strobe (cycle 3 of the timer slot, T(d) - 5)
======== ===========================================================================

The arbiter works in a frame rotated so that diagonal m of the walk holds the
pairs (i, i + m). Each step handles PORTS / 4 diagonals, and the output
state is rotated by that amount between steps, so the wiring does not depend
on the slot. The free inputs and outputs pass through eight AND stages per
cycle at the production size.

3 Pair State
============

Each input has a 32-entry RAM of {req, grant} and, per pair, a baseline-wait
flag and two flags for outstanding counts of at least one and at least two.
The request bit of a pair is taken from these flags alone, so the matching
never waits for the RAM.

The RAM has one read and one write port. Headers always take the read port,
three cycles after their valid pulse, and are decided in the fourth cycle,
which is their effect cycle. The refresh read and the grant counter update
each have two candidate cycles and take the one without a header. This works
because the headers of one port are at least two cycles apart. Every write
follows its read by one cycle, and the write in the cycle of a read is
forwarded to it.

A grant is marked in flight in cycle c(t + 1) and stays so until its counter
update is written. While it is in flight, the pair requests with its
at-least-two flag, and a header of a later window that meets the pair adds
the grant before its lead check. A BE_RESET of the input in the window of
slot t + 1 cancels the increment. A baseline load of the pair while the grant
is in flight does the same, and the count sent is then kept from before the
load.

4 Pools and Update Delays
=========================

Every update is delayed so that it takes effect at a fixed cycle of its slot
window. The delays are listed in the following table.

============================== ===========================================
Update                         Applied in cycle
============================== ===========================================
Header (credit and request)    header valid + 4
Refund                         refund pulse + 2
CREDIT_INIT write, BE_RESET    write pulse + 3
============================== ===========================================

CREDIT_POOL shows the value of a CREDIT_INIT write from the cycle after the
write, and after a BE_RESET the value the pool would load in that cycle,
while the pool itself is loaded three cycles later.

A pool takes, in one cycle, a CREDIT_INIT write or BE_RESET, then a credit
step, then a refund, each clamped to CREDIT_INIT, and last the grants of the
slot whose row came eight cycles before. A request error and a credit
overflow each queue in a two-bit counter per port, so two events in one
cycle give two pulses.

5 Grants in Flight
==================

Every output keeps a seven-bit count of its grants in flight, which never
exceeds G + 8. The count rises with each grant applied to the pool and falls
with each refund and each departure. The steps are listed in the following
table, where T stands for T(t) of the slot whose ring entry the crossbar
reads in T + 34.

================= ============================================================
Cycle             Step
================= ============================================================
T + 35            Ring entry returned, its grant vector held
T + 36 to T + 48  A refund clears its output in the older held vector, or in
                  the newer one when the older has no grant for that output
T + 48            Outputs still held and not refunded in this cycle depart,
                  and the vector is emptied
n + 2             Count lowered for a refund matched or a departure in n
================= ============================================================

Entries return every eight cycles and are held for 13, so two vectors are
enough. The crossbar refunds in T + 43 and the transmit ports in T + 48, and
both find their grant in the older vector. Matched refunds and departures
take the two-cycle delay of refunds, so the count and the pool move in the
same cycle. A BE_RESET loads the pool from a register that holds CREDIT_INIT
less the next count, saturated at zero. It is computed one cycle ahead, so
the subtraction stays off the pool path. The grants of a slot are taken with
a floor of zero, because a reset between the request and the grant can empty
a pool that an excess credit had raised.

RING_EMPTY is low from c + 2 of any slot with at least one requested pair
until its grants are applied, while an entry holds a grant, in T + 35 when
an entry with grants is returned, and for the 13 cycles after that, up to
T + 48. Such a slot always grants because the matching is maximal. This keeps
a CREDIT_INIT, GRANT_LEAD or FRAME_LOAD write from passing ahead of grants
that are not yet in the ring, and a CREDIT_INIT write from landing before
the last refund.

6 Checks
========

The bound checker eo_credit_scheduler_checker rebuilds the free ports from
the row and checks every matching against them, against the request matrix
and against the pools loaded with it. It also checks that the matching is
maximal and uses each output at most once, that pools stay within zero and
CREDIT_INIT, that no ring entry is written while it holds grants, and the
timing of the grant strobe. For the grants in flight it checks the bound of
G + 8, that a count never falls below zero, that every refund finds a grant
held for its output, that no CREDIT_INIT write meets a grant in flight, that
a BE_RESET leaves the pool and the count summing to CREDIT_INIT, and that
every count is zero two cycles after RING_EMPTY is set. The same properties are written as immediate assertions for the proof
build.
