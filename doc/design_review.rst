==================================
Euphonia-OTN Design Review Record
==================================

1 Findings
==========

The architecture was reviewed against the requirements before design work,
and a second set of cases (SR) was worked through it later. The proofs at
proof size found two more faults in the design (FP). The design of the credit
scheduler and its unit testbench found four faults in its plan (CS), and
synthesis found one in the timer distribution (SY). A review of the
redesigned decomposition found five faults in its text (RE), and a review of
the credit scheduler's specification found five more (RC). A review before
release found one more in the credit scheduler's specification (RC-6), three
in the design and its checkers, one in the layout constraints, and, with the
layouts under those constraints, one in the engine's specification and two
in the design (RR). Every finding
below is a concrete case that broke the plan or the design. The fix is now
part of the specification, and the last column names the test or run that
covers it.
Test names are cases of ``make test`` unless stated otherwise.

The findings are listed in the following table.

===== ==================================================== ======== ============================================== ===============================
Id    Failing case                                         Severity Fix                                            Covered by
===== ==================================================== ======== ============================================== ===============================
DR-1  Link at 24 cycles of skew dropped by a 24-cycle      High     Window is offsets 0 to 24 inclusive. Tag       ``skew_limit``
      window, so target 1 fails at the skew limit                   written at the header, each beat read in the
                                                                    cycle before it can be overwritten
DR-2  Arm after the scheduler passed F/F+1 switches a      High     Commit only at the F/F+1 boundary. A late or   ``switch_last_slot``,
      frame late, and F far ahead switches early after              passed arm is refused with PSLVERR and sets    ``switch_wrap``
      a half-range wrap                                             SWITCH_MISSED
DR-3  Old bank opened for writes at commit while the       High     Old bank drains read-only until the crossbar   ``drain``
      crossbar still reads it                                       reads slot 0 of the new frame
DR-4  Shadow marked valid before the spreader finished,    High     One busy flag over engine, FIFO and spreader.  ``make engine-test``
      abort leaves the spreader index                               Abort flushes and clears the index             (``single_perm``,
                                                                                                                   ``seed3_abort``)
DR-5  Grants computed after their carrier cells left       High     Scheduler works G + 2 slots ahead of its slot  ``be_lead``
                                                                    and G + 3 ahead for its calendar read. Legal
                                                                    G is 2 to 57
DR-6  GRANT_LEAD changed under traffic schedules slots     Medium   GRANT_LEAD refused while best effort is        ``registers`` (range),
      twice or skips them                                           enabled or the ring holds a grant. Each grant  ``be_lead``
                                                                    carries its lead
DR-7  Lost grant strands a cell, grants to ports in reset  Medium   Grant-count refresh in headers without a       ``be_lost_grant``,
                                                                    grant. Ports in reset are not scheduled        ``be_port_reset``
DR-8  Two-cycle slots at proof size break every per-slot   High     Slot length fixed at eight cycles at both      ``make formal``, proof-size
      budget                                                        sizes                                          ``basic``
DR-9  Lowest-index walk-back scatters input 0's            Medium   Power-of-two levels, each weight placed at an  ``make engine-spacing``
      connections                                                   aligned block of reversed-bits spread indices. (RTL, 98.692 %),
                                                                    The search takes the path that gains most      ``make spacing``
                                                                    wanted pairs, then the lower row and column    (model, 98.692 %)
DR-10 Eight-port element over 40,000 cells                 Medium   Layout runs whole only under 40,000 cells,     ``make synth SYNTH_PORTS=8``
                                                                    otherwise unit by unit, each unit at eight     (197,454 cells), ``make pnr``
                                                                    ports or, past 40,000 cells, at four           (unit by unit)
DR-11 Counter read meets its flush and steps back or       Low      Read forwarded the flushed value               Counter checker assertions
      counts twice                                                                                                 in every case,
                                                                                                                   ``counters_rate`` (exact
                                                                                                                   reads at every flush phase)
SR-1  Three iSLIP iterations fill at most 69 % of free     High     Maximal matching per slot with a wrapped       ``be_half_calendar``
      pairs with a legal 50 % calendar                              wavefront arbiter
SR-2  A queue of 65,536 cells makes the outstanding        Medium   Requests may lead the known grant count by     ``be_long_queue``
      count wrap to zero                                            at most 32,767. A larger lead is refused and
                                                                    counted
SR-3  Best-effort reset re-baselines only the pair in      Medium   Baseline-pending flag per pair and per credit  ``be_rebaseline``
      the next header                                               counter
SR-4  GRANT_LEAD raised while armed skips the commit       High     GRANT_LEAD refused while a switch is armed or  ``drain``
                                                                    draining
SR-5  Port reset consumes credits of cells already         Medium   A granted cell to an output disabled or in     ``be_port_reset``
      granted to it                                                 reset is an unused grant and refunded
SR-6  Second arm during the drain switches back to the     High     Arm and SWITCH_FRAME refused while armed or    ``drain``
      old calendar                                                  draining
FP-1  Arm whose boundary lies exactly half the position    Low      Arm window taken as a distance of 1 to half    ``make formal``
      range ahead is refused as passed                              the range to (F + 1, 0)                        (``calendar``)
FP-2  A deskew tag left valid matches its stamp again      High     The tag check in cycle T + 40 consumes the     ``a_check_consumes_tag``
      after 2^16 frames and replays an old cell                     tag                                            in every case
CS-1  Scheduler row carries only the reserved outputs,     High     Row to the scheduler carries the selects, and  Checker ``a_grant_free`` in
      so an input reserved by the row can be granted                an input is reserved when a reserved output    every case, ``make sched-test``
                                                                    selects it
CS-2  Grant of slot t added after a best-effort reset      High     A BE_RESET used for slot t + 1 but not slot t  ``make sched-test`` (random
      and baseline in the next window leaves 65,535                 leaves the counts of the grants of slot t      runs)
      cells outstanding                                             unincremented
CS-3  Header lead check and pool clamp meet the grants     Medium   Grants of slot t applied in c(t + 1), after    ``make sched-test``
      of a slot in no fixed order                                   every other update of that window
CS-4  Refresh names output d mod PORTS, and under full     High     Each input keeps a refresh pointer that moves  ``make sched-test`` (pointer
      load only the departures of control slots carry no            on in every slot without a grant for it, so    checked against the model in
      grant, so d is fixed and a pair baselined while its           every pair is refreshed within PORTS x         every run), ``be_lead``
      input is busy never sees a refresh and strands its            CONTROL slots
      cells
RE-1  A column that takes back the row its register        High     The register is kept and the bank is neither   ``make engine-test``
      holds reloads the stale bank entry, so the weights            read nor written (specification text; the RTL  (``zero``, ``single_perm``,
      pass C and the spreader writes control slots                  already did so)                                ``full_port``)
RE-2  Column registers left by one run feed the level      Medium   START clears every register                    ``make engine-test``
      start of the next, and a legal demand ends in an                                                             (``seed3_abort``,
      internal error                                                                                               ``single_perm`` aborts)
RE-3  Per-level permutation count stated as                Low      Only the sum over the levels is bounded (592)  ``make formal`` (``engine``),
      (L(b + 1) - L(b)) / 2^b, which seed 7 exceeds                                                                checker bound
RE-4  Cycle bound charged one cycle per shadow row,        Low      Bound taken with every bank wait, 1,698,310    ``make engine-test``
      while a row can wait for its bank                             cycles (1,196 at proof size)                   (ENGINE_CYCLES)
RE-5  Abort did not say that the permutation FIFO is       Low      An abort empties the FIFO, and BUSY falls      ``make engine-test``
      emptied, so a stale permutation could be spread               once the spreader has stopped                  (``seed3_abort``)
SY-1  Deskew read address decoded once from the shared     High     Every group of four ports keeps its own timer  ``make synth`` (+621.9 ps at
      frame timer drives 192 macros, -5,599 ps at full              copy, and RAM pins and wide-bank strobes are   full size before placement)
      size before placement                                         registered one cycle ahead
RC-1  A BE_RESET of an output with grants in flight sets   Medium   BE_RESET loads CREDIT_INIT less the grants to  ``be_reset_in_flight``,
      its pool to CREDIT_INIT, so those cells and new               the output in flight (at most G + 8, from the  ``make sched-test``
      grants exceed the egress credit and CREDIT_ERROR              pool decrement to the refund or T(t) + 48).    (``flight_1``,
      follows                                                       The credits of cells already sent are forgiven ``proof_flight_1``)
RC-2  CREDIT_INIT above 32,767 lets a legal credit return  Medium   CREDIT_INIT writes above 32,767 are refused,   ``be_credit_outage``,
      after a receive outage look like a backward step,             so every legal credit step is below 2^15       ``make sched-test``
      and the output is never granted again                                                                        (``proof_outage_1``)
RC-3  RING_EMPTY rises 9 to 13 cycles before the refund of Low      RING_EMPTY stays clear up to T(t) + 48 of the  ``be_ring_empty``,
      the last grant, so a CREDIT_INIT write accepted in            last slot with a grant (bound 8 x G + 66), and ``make sched-test``
      between ends in a false CREDIT_ERROR                          software waits for CREDIT_POOL to equal        (``ring_edge_1``,
                                                                    CREDIT_INIT before it writes                   ``proof_ring_edge_1``)
RC-4  At the proof size a FRAME_LOAD moves the ring index  Low      FRAME_LOAD is refused while RING_EMPTY is      ``be_frame_load``,
      of grants already in the ring                                 clear                                          ``make sched-test``
                                                                                                                   (``proof_frame_load_1``)
RC-5  Best effort before the first switchover is not       Low      A slot with no active calendar reserves no     ``be_before_switch``,
      specified (no active bank names the free ports)               port, as on the crossbar side, so best effort  ``make sched-test``
                                                                    runs before a calendar is loaded, as a         (``no_calendar_1``,
                                                                    packet-only bring-up needs (the RTL already    ``proof_no_calendar_1``)
                                                                    did so)
RC-6  With the start diagonal t mod PORTS every slot       High     The walk of slot t in frame f starts at        ``be_starvation`` (both
      walks the diagonals in the same order in every                diagonal (f + t) mod PORTS, so a pair          sizes), ``make sched-test``
      frame, so a pair free only in a slot where a                  requested in slot t of PORTS frames in a row   (``blocked_pair_1``,
      competing pair of its input comes first is never              is granted in one of them                      ``proof_blocked_pair_1``),
      granted                                                                                                      bound checked in every
                                                                                                                   best-effort case
RR-1  A one-cycle rst_n makes the calendar store checker   Medium   Every checker property that looks back one     ``rst_n_short``, unit
      compare the first cycle out of reset with the last            cycle is held off in the first cycle after     testbench and case runs
      cycle before it and stop the simulation                       reset
RR-2  An abort while the spreader holds the run's last     Medium   A flush drops the last-row flag at once, and   ``make engine-test``
      row raises a completion pulse when the store takes            no completion is raised in a flush cycle       (``proof_late_abort``,
      that row                                                                                                     ``proof_late_abort_5``)
RR-3  A port reset or disable taking effect in the cycle   Medium   The gap is formed from the pin cycle's state   ``gap_race`` (both sizes)
      after a missing beat loses the gap's RX_DROP count            alone, as the other receive events are
RR-4  Unit layouts gave every port 750 ps outside, so a    High     Each unit-to-unit net is budgeted by its       ``make pnr``
      path crossing two units could take 3,500 ps, and              driver (300 ps after a flop, half the period
      the reset tree was timed by no run                            through logic, 100 ps for skew and wire), the
                                                                    reset carries 250 ps for its tree, and unit
                                                                    outputs hold 30 ps for 0 ps input minimums
RR-5  An ABORT after the last shadow write finds BUSY      Medium   A run completes in the cycle of its last       ``engine_abort_late`` (proof
      still 1 while the commit waits, but the run has               shadow write. An abort after that cycle has no size, 462 abort offsets)
      completed, and section 8 said an abort leaves the             effect, and software reads DONE to learn the
      shadow not valid                                              outcome
RR-6  The engine's busy, a compare of its state, reaches   High     Busy is a flop loaded from the sequencer's     ``make pnr UNIT=eo_csr``,
      the calendar store through the register unit's                next state, so it leaves the schedule unit     ``make formal`` (engine tasks)
      access decision, three units in one cycle, and the            straight from a register
      register unit's layout missed setup by 564 ps
RR-7  The bank macros' clock lags the calendar store's     Medium   The store registers its macro inputs on the    ``make pnr
      flops by about 130 ps at the fast corner, and hold            falling edge (FALLING_INPUT of eo_ram_sp), so  UNIT=eo_calendar_store``,
      at the macro pins missed by 16.9 ps after routing             hold there has half a period                   ``make ram-test``
===== ==================================================== ======== ============================================== ===============================
