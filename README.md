# Euphonia-OTN

Euphonia-OTN is a 32-port TDM cell-switch element for OTN cross-connect
fabrics, written in SystemVerilog. Each fabric port carries a 256-bit,
valid-qualified cell stream in each direction (102.4 Gb/s at 400 MHz). A
calendar of 1,024 slots per frame names the input that feeds each output, and
every reserved cell leaves the element exactly six slots (48 cycles) after the
start of its slot, whatever the link skew, port or calendar. An on-chip
schedule engine turns a 32 x 32 demand matrix into a new calendar, which takes
effect at a frame boundary chosen by software.

```
              +----------------------------------------------------------------+
 rx_valid --->| eo_rx_bank ---cells---> eo_crossbar ---switched---> eo_tx_bank  |---> tx_valid
 rx_data  --->| delineation,            32 x 32 x 256,              header,     |---> tx_data
              | 4-cell deskew           3 register stages           CRC         |
              |                           ^          ^                 ^        |
              |                      rows |     ring | (empty)  grants | (none) |
              |                           |          |                 |        |
              |         eo_calendar_store (2 banks, switchover)  <---- eo_schedule_unit
              |                           ^                       (engine, FIFO, spreader)
              |                           |                                ^    |
 APB      <-->| eo_csr (registers, counters, interrupts) ------------------+    |
 irq      <---|                                                                 |
              +----------------------------------------------------------------+
```

## Features

- Receive ports with CRC-based cell delineation, header checks and a
  four-cell deskew buffer that absorbs link skew of 0 to 24 cycles inclusive.
  A cell outside the window is dropped with an early or late alarm.
- Two calendar banks with register access and switchover only at the
  boundary after a programmed frame, with the arm cut-off, SWITCH_MISSED and
  a read-only drain of the old bank.
- A pipelined 32 x 32 x 256-bit crossbar and transmit ports that rebuild
  every header (departure frame and slot, frame-start flag, CRC) and send idle
  cells in unreserved slots.
- A schedule engine that checks, stuffs and decomposes a demand matrix into
  weighted permutations, and a slot spreader that writes them into the shadow
  calendar.
- APB4 registers, per-port 32-bit event counters and interrupts. The C
  register header is `sw/eo_regs.h`.
- A credit scheduler that keeps the cumulative request, grant and credit
  counts, matches the free pairs of every slot with a wrapped wavefront
  arbiter and passes the grants to the crossbar through a 64-entry ring.

## Repository

| Path | Content |
|---|---|
| `rtl/` | RTL, bound checkers and `eo_top.f`, the file list of the element |
| `doc/` | Interface specification, engine algorithm, verification plan, review record |
| `dv/model/` | Python reference models and the case generator |
| `dv/tb/` | Top-level testbench and the schedule unit testbench |
| `dv/tests/cases/` | Test case definitions |
| `dv/mutants/` | Mutant table, drawing and running scripts |
| `syn/` | Elaboration, synthesis and timing scripts and the SDC |
| `sw/` | C register header |

## Running

The test command is `make ci`, which `.ci/run` calls after installing its
prerequisites (ccache with apt, numpy with pip). It runs the targets below
and closes with `N passed, N failed`. All steps run in one make with
`CI_JOBS` jobs (8 by default), so testbench builds, cases, unit testbench
runs and mutants share the cores, and the C++ compiles of every Verilator
build take their jobs from the same pool. `CI_COVERAGE=1` adds
`make coverage` and `CI_FORMAL=1` adds `make formal`. Both are off until
every unit runs at the top level.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the element at production and proof size |
| `make elab` | Yosys elaboration with latch, loop and driver checks |
| `make test` | Model self-tests, targets 2 and 3 on the reference model, the schedule unit testbench and the top-level cases |
| `make mutants` | Every mutant of `dv/mutants/mutants.tsv` against its catching test |
| `make coverage` | Line, branch and cover point coverage of the RTL over the top-level cases and unit testbenches |
| `make mutants-lines` | Finds the line of every mutant by its text, without building |
| `make mutants-draw-credit` | Draws the credit scheduler's four mutants and searches their catching tests (once) |
| `make formal` | SymbiYosys proofs at proof size |
| `make mutant-equiv` | Equivalence proofs of the mutants that no test kills |
| `make spacing` | Target 3 on the reference model with every miss listed (the summary also runs in `make test`) |
| `make engine-spacing` | Target 3 on the RTL engine, 200 matrices (outside `make ci`) |
| `make synth` | Synthesis onto ASAP7 and worst paths at 400 MHz (`SYNTH_PORTS=8` for eight ports) |

`make coverage` builds the testbenches with `COVERAGE=1`, runs the cases of
`dv/tests.mk` and the unit testbench runs, merges their data with
`verilator_coverage` and reports the lines and branches (if and else arms,
case items) of `rtl/` without the bound checkers. It fails below 90 % of
lines or of branches. Every exclusion is listed with its reason in
`dv/coverage/exclusions.tsv`. The per-file table, the missed lines and
branches, the cover points and annotated sources are written to
`build/coverage`.

The mutants of `dv/mutants/mutants.tsv` are deliberate test bugs. The
runner finds a mutant's line by its text, and the recorded line number only
picks the nearest of several matches, so edits above the line do not break
a row. A row whose text is no longer in its file fails with `line gone`. A
row leaves the table only when it does not build or its line is gone, and
later draws only add rows. A row's test may move to a faster test only when
that test kills it, and the table then names the new test.

## Measured results

The figures below were measured on this repository with the make target
named in each row. Targets are the element's requirements.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Reserved-cell departure | exactly T + 48 cycles, zero variation | min 48, max 48 cycles over 479,484 reserved cells in 16 cases at full size, including the skew limit, switchovers and engine calendars | `make test` (top-level cases) |
| Permutations, full 32 x 32 demand | at most 994 | at most 115 on the RTL engine (seeds 1 to 10), 109 to 118 over 200 matrices | `make engine-test`, `make engine-spacing` |
| Engine cycles, full 32 x 32 demand | at most 4,000,000 | at most 30,478 from start to the last shadow write on the RTL engine (seeds 1 to 10), 29,052 to 30,857 over 200 matrices | `make engine-test`, `make engine-spacing` |
| Connections with no gap above 2 x 1,008 / k | at least 95 % over 200 random full matrices | 98.692 % (202,121 of 204,800) on the RTL engine and on the reference model, seeds 1 to 200, misses listed per row | `make engine-spacing` (RTL), `make spacing` (model, summary also in `make model-test`) |
| Best-effort fill at 50 % reserved load | at least 95 % of free pairs | 99.84 % (48,308 cells in 48,384 free pairs over three frames, every input backlogged) | `make build/results/full/be_half_calendar.log` |
| Eight-port element, cells after synthesis | under 40,000 for a whole-element layout | 125,962 cells (29,879 flops), 8 calendar and 48 deskew macros (commit 59119d5) | `make synth SYNTH_PORTS=8` |
| Eight-port element, worst setup slack at 400 MHz, slow corner, before placement | 0 or more | +1,070.2 ps, APB address to read data (no wire load, commit 59119d5) | `make synth SYNTH_PORTS=8` |
| Full-size element after synthesis | reported | 888,333 cells (126,556 flops), 8 calendar (fakeram7_256x256), 199 deskew and counter (fakeregfile_32x46) and 8 demand (fakeregfile_128x64) RAM macros (commit 3d931f8) | `make synth` |
| Full-size element, worst setup slack at 400 MHz, slow corner, before placement | 0 or more | +868.9 ps, APB address to read data (no wire load, commit 3d931f8) | `make synth` |
| Mutants killed | every mutant killed or proved equivalent | 20 of 25 killed, the other 5 proved equivalent | `make mutants`, `make mutant-equiv` |
| RTL line coverage (`rtl/`, checkers excluded) | at least 90 % | 98.5 % (993 of 1,008 lines, 11 points excluded), over 16 full-size cases, proof basic and 26 schedule unit runs | `make coverage` |
| RTL branch coverage (if, else, case and conditional arms) | at least 90 % | 98.1 % (505 of 515 arms), cover points 9 of 9 | `make coverage` |
| `make ci` run time on 8 cores | at most 10 minutes, 30 minutes once coverage and proofs join | 23 minutes with the serial flow, the parallel flow not yet timed alone (see known issues) | `.ci/run` |
| Proofs at proof size | every property proved | 9 of 9 pass (2 unbounded, 7 bounded, the engine ones each over a whole first run), `credit:grants` with full counts bounded at depth 29 only (see known issues) | `make formal` |

## Worst paths after synthesis

The tables below list the ten worst setup paths of `make synth` at 400 MHz,
slow corner, before placement, with no wire load and an ideal clock. Inputs
carry 750 ps of external delay, and `rst_n` is not timed because it is
buffered only at placement. A flop is named by its register.

The ten worst paths of the eight-port element (`make synth SYNTH_PORTS=8`,
commit 59119d5) run from the APB address to the read data and to the
CREDIT_INIT registers.

| Slack (ps) | Start | End |
|---|---|---|
| +1,070.2 | `paddr[3]` | `prdata[1]` |
| +1,092.1 | `paddr[3]` | `prdata[5]` |
| +1,093.8 | `paddr[3]` | `prdata[3]` |
| +1,109.1 | `paddr[3]` | `prdata[2]` |
| +1,122.3 | `paddr[3]` | `credit_init[117]` |
| +1,122.3 | `paddr[3]` | `credit_init[118]` |
| +1,122.3 | `paddr[3]` | `credit_init[119]` |
| +1,122.3 | `paddr[3]` | `credit_init[120]` |
| +1,122.3 | `paddr[3]` | `credit_init[121]` |
| +1,122.3 | `paddr[3]` | `credit_init[122]` |

The ten worst paths of the full-size element (`make synth`, commit 3d931f8)
run from the APB address to the read data and to the CREDIT_INIT registers.
No datapath unit appears among them.

| Slack (ps) | Start | End |
|---|---|---|
| +868.9 | `paddr[3]` | `prdata[1]` |
| +870.5 | `paddr[3]` | `credit_init[421]` |
| +870.5 | `paddr[3]` | `credit_init[422]` |
| +870.5 | `paddr[3]` | `credit_init[423]` |
| +870.5 | `paddr[3]` | `credit_init[424]` |
| +870.5 | `paddr[3]` | `credit_init[425]` |
| +870.5 | `paddr[3]` | `credit_init[426]` |
| +870.5 | `paddr[3]` | `credit_init[427]` |
| +870.5 | `paddr[3]` | `credit_init[428]` |
| +870.5 | `paddr[3]` | `credit_init[429]` |

## Known issues

Each entry below is a missing feature, a missed target or a test that fails.

- The synthesis figures above predate the power-of-two level engine. Its
  pair RAM is now 32 column banks of 32 x 30 bits, which fall below the
  macro threshold of the RAM wrapper and map to flops, and `make synth` has
  not been rerun since.
- UNUSED_GRANT and REQUEST_ERROR are checked only to stay zero while best
  effort is off, and counter wrap is not reached in any case.
- 400 MHz is shown before placement only. The full-size figure is of
  commit 3d931f8; the later commits (receive valid taken with rx_active,
  interrupt event timing, refund of unsent best-effort cells) add a few
  gates per port and were synthesized at eight ports only. The figures have
  no wire load and no clock tree. Every
  group of four ports decodes its own copy of the frame timer, so the
  deskew RAM pins and the wide-bank strobes are driven by local registers,
  and the result depends on placement keeping each copy near its group.
- `make pnr` is not written. The eight-port element is over 40,000 cells after
  synthesis, so the layout will run unit by unit. The synthesis timing above
  has no wire load and no clock tree.
- Five mutants (M03, M04, M08, M11 and M17) are proved equivalent rather
  than killed, by a Yosys and SymbiYosys miter of two copies of the element
  (`make mutant-equiv`, doc/formal.rst section 8). eqy is not used for them,
  because it proves partitions from free register values and cannot assume
  the reset that makes a reset-value change invisible. M11 is proved with a
  bounded check from reset (depth 12) and does not cover resets closer than
  12 cycles apart.
- The schedule engine proofs are bounded to the first run after reset. At
  four ports the demand comes from six fixed matrices, and a free demand is
  proved at two ports only. No solver decided a free four-port demand beyond
  the first permutation of the earlier engine design, and this has not been
  tried again with the present engine. `engine:table` was last run with the
  checker's cycle bound counting only the cycles without a waiting shadow
  write (1,098), not with the 1,196 that includes the waits.
- The credit scheduler proof with full 16-bit counts (`credit:grants`) is
  bounded at depth 29, which holds three rows and the grants of two slots.
  To depth 40 it is undecided (bmc3 had reached step 32 after 35 minutes),
  so the grants of the third slot are proved only by `credit:counts`, with
  counts and CREDIT_INIT below 8, at depth 40. Neither task reaches the ring
  read, so the ring-entry property is checked in simulation only. The concurrent
  assertions of `rtl/eo_credit_grant_checker.sv` have run only in the
  proof-size basic case, which has no best-effort traffic.
- The receive proofs are bounded at depth 76. The whole `eo_top` is not
  proved as one design, only its calendar, receive, switch, schedule unit
  and credit scheduler parts.
- Coverage and the proofs are not yet part of `make ci`. They join when
  `CI_COVERAGE=1` and `CI_FORMAL=1` are set in the Makefile. The coverage
  misses that remain are the best-effort paths of the crossbar, the
  transmit ports and the registers, which wait for the credit scheduler,
  and three behaviours no case exercises (a bad header in PRESYNC, a slot
  without a valid calendar row, a calendar control access answered after
  more than one wait cycle).
- `make ci` took 23 minutes on 8 cores against an aim of 10 with the serial
  flow, in which the three cases that run the schedule engine (336,472 to
  442,968 cycles each) and the mutant rebuilds took most of the time. The
  flow now runs every step in one make on 8 jobs, writes each case's files
  on its own, and builds each mutant after the testbench of its test, so
  that only the mutated module is compiled again. It has not been timed
  alone on 8 cores, because the machine was shared during the change. On
  the shared machine (load average 25 to 50) with two jobs, `make -j 2
  coverage` and then `make ci CI_JOBS=2 CI_COVERAGE=1` took 53 and 34
  minutes and used 4,015 CPU seconds together, proofs not included. Each
  of the three engine cases still waits for the 300,000-cycle test limit
  of an engine run before it switches, so each is several minutes on its
  own.
