==========================================
Euphonia-OTN Fabric Adapter Review Record
==========================================

1 Findings
==========

The adapter plan was reviewed against the requirements and the element's
interface before design work (FA-1 to FA-5). Writing the specification and
the reference model from it found three more faults in the plan (FS). Every
finding below is a concrete case that broke the plan, and its fix is now part
of the adapter's interface specification or its clock recovery
specification. The last column names the case that covers it. The cases are
those of ``dv/adapter/tests/cases``, which ``make fa-model-test`` generates
and audits on the reference model and ``make fa-test`` runs on the RTL, and
the frequency figures come from ``make fa-rate-study``.

The findings are listed in the following table.

===== ==================================================== ======== ================================================== ================================
Id    Failing case                                         Severity Fix                                                Covered by
===== ==================================================== ======== ================================================== ================================
FA-1  Reference plane fixed at mid-window: a plane whose   High     RX_ALIGN is a register and each plane reports its  ``plane_skew`` (24 and 32 cycles
      downlink is 20 cycles longer arrives at offset 32,            arrival offset, so software places both planes in  apart)
      and every cell of it is dropped late                          the window. The planes may differ by the whole
                                                                    24-cycle window
FA-2  A phase sample of R taken at cell build is off by up High     TS is the arrival cycle of word R - 1, kept per    ``make fa-rate-study``,
      to one word, about 7 ppm rms at ODU0 against the 1            channel as each word is accepted, so a sample is   ``rate_odu0``, ``rate_odu1``
      ppm target                                                    exact to one cycle
FA-3  A fixed 32-word playout FIFO overflows at ODU3 with  Medium   One shared buffer per direction, and a region per  ``burst_due``, ``region_small``
      4-slot gaps beside ODU0 channels all due together             channel of 8 to 256 words set by base and size
                                                                    registers
FA-4  Word numbers wrap during an outage, so stale tags    Medium   A word is written only from the played count to    ``outage_odu3``,
      match and old words leave unflagged, or the first             the played count plus the depth. The first cell    ``outage_odu0``, ``holdover``
      cell after a long outage looks behind and is dropped          after holdover acquires, and tags carry a
      as a duplicate                                                generation
FA-5  A 24-bit timestamp compare across the 2^23-cycle     Low      The timestamp is kept modulo the timer's whole     ``proof_wrap``
      wrap of the proof-size timer makes every channel              range where that is smaller than 2^24
      reacquire at each wrap
FS-1  A one-bit generation that changes only at            Medium   Two-bit generation, which also steps when a        ``outage_odu3``, ``outage_odu0``
      acquisition comes back to its old value after a               channel loses acquisition. The false match after
      holdover that plays 2^16 fill words, so the entries           four steps without a write is stated as uncovered
      written before the outage match again                         in the specification
FS-2  A cell built before the channel's first word carries Medium   TS_VALID in the adaptation header. A cell without  ``ts_valid``
      R = 0 and TS = 0, and the far end acquires on it,             it delivers its count but gives no clock recovery
      then reacquires once real samples arrive                      sample and never acquires
FS-3  The playout buffer is never cleared, so an entry     High     Each entry has a written bit, and a sweep after    The egress unit testbench
      that was never written can match its tag by chance            ``rst_n`` clears every row. A pick whose read      (random RAM contents, reset in
      after power-up and leave as an unflagged word                 falls in the sweep leaves as fill                  mid-run). No top-level case
                                                                                                                       reaches the sweep
===== ==================================================== ======== ================================================== ================================
