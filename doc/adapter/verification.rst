=================================================
Euphonia-OTN Fabric Adapter Verification Results
=================================================

1 Design
========

The adapter is verified at three levels. The reference model
(``dv/adapter/model``) turns the case definitions of
``dv/adapter/tests/cases`` into a stimulus file and an expectation file per
case and size, and the top-level testbench (``dv/adapter/tb``) plays every
case on ``eo_fa_top`` and checks every expectation in its cycle. The clock
recovery has a testbench of its own (``dv/adapter/tb/dpll``) driven by the
bit-exact clock recovery model, and the other units have unit testbenches
(``dv/adapter/unit``) that their designers wrote from the interface
specification, each with a cycle model of its own. The model, the top-level
testbench and the clock recovery testbench were written from the
specifications without reading the RTL. Every unit has a bound checker with
concurrent assertions, and every run has them on.

2 Top-level Testbench
=====================

The testbench reads one case's records and drives the adapter's pins from
them: client words, fabric cells and idle runs, best-effort answers, APB
accesses in their setup cycles and the resets of each epoch. Data inputs
carry noise in cycles whose valid is low. It checks in every cycle:

* every beat of ``fab_tx`` on both planes against the cells of the
  expectation file, and that valid is low and data zero where no cell is
  listed,
* every ``cl_tx`` word, its channel and its fill flag, with the fill data
  taken from the FILL register as written,
* every best-effort announce, ``be_rx`` header and beat, and that nothing
  else appears on those pins,
* every APB read value and response, and the level of ``irq``,
* the clock recovery records through reads of CH_FREQ placed between the
  case's accesses.

The two-adapter case joins two adapters through two element instances at
proof size, one per plane, and also checks that every beat the elements
deliver equals the receive records of the model. A run ends with one PASS or
FAIL line, and a cycle watchdog and a CPU-time limit fail a run that hangs.

3 Unit Testbenches
==================

The unit testbenches are listed in the following table. ``make
fa-unit-test`` runs them, and ``make fa-dpll-test`` runs the clock recovery
cases.

==================== ====================================================== ===========
Run                  Scope                                                  Sizes
==================== ====================================================== ===========
``receive``          Timer and both link receivers against a cycle model:   full, proof
                     loads, lock loss, window edges, early, late, gap,
                     duplicate, type and best-effort cells
``slot_maps``        Both maps against the armed boundaries, refusals,      full, proof
                     missed arm, disarm, load while armed and draining
``egress``           Reassembler and playout under random cells, ticks,     full, proof
                     loads, reacquire requests, timer loads, a reset and
                     random RAM contents, every event and word each cycle
``ingress``          Ingress buffer and segmenter against the reference     full, proof
                     model's transmit side, with a TX_OFFSET load case
``csr``              Register block: map, refusals, counters under up to    full, proof
                     seven events a cycle with clears, alarms
``fa-dpll-test``     Eleven clock recovery cases against the clock          full, proof
                     recovery model: every tick, load, reacquire, unlock,
                     lock, holdover and frequency of every channel
==================== ====================================================== ===========

``make fa-dpll-sensitivity`` changes one rule of the clock recovery model at
a time (rounding, shadow window, threshold sampling, last slot, holdover
request cycle, discard window and acquisition phase) and shows that each
change makes a case fail on the unchanged unit.

4 Mutants
=========

The adapter's mutant table, ``dv/adapter/mutants/mutants.tsv``, holds 30
deliberate test bugs, drawn once across the units in proportion to their
lines of logic, half in control lines. Each is applied to a copy of the
sources and run against the unit test that catches it. ``make fa-mutants``
runs every row.

5 Results
=========

The results are listed in the following table, each with the make target
that measured it.

======================== ============================================= =======================
Measure                  Result                                        Make target
======================== ============================================= =======================
Lint and elaboration     Verilator -Wall and slang at both sizes, and  ``make fa-lint``,
                         Yosys finds no latch, loop, undriven or       ``make fa-elab``
                         multiply driven net
Top-level cases          54 passed, 0 failed (34 full size, 20 proof   ``make fa-test``
                         size)
Unit testbenches         16 passed, 0 failed                           ``make fa-unit-test``
Clock recovery cases     22 passed, 0 failed (11 cases at two sizes)   ``make fa-dpll-test``
Mutants                  30 rows: 27 killed, 2 waived, 1 surviving     ``make fa-mutants``
                         (FA14)
Model cases              54 case files generated and audited, model    ``make fa-model-test``
                         self-tests and rate study pass
======================== ============================================= =======================

6 Limits
========

* The playout sweep after ``rst_n`` is reached by the egress unit
  testbench, which starts from random RAM contents and resets in mid-run,
  and by no top-level case.
* The clock recovery's phase P_c is checked at the top level only through
  the frequency word and the words played. The clock recovery testbench
  checks its integer part through every tick and load.
* Mutant FA14 survives, and FA06 and FA27 are waived with their reasons in
  the table.
* Coverage of the adapter RTL is not measured yet, and the adapter has no
  layout.
