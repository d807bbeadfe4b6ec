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

The credit scheduler for best-effort traffic is not built yet (see known
issues).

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
prerequisites. It runs the targets below and closes with `N passed, N failed`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the element at production and proof size |
| `make elab` | Yosys elaboration with latch, loop and driver checks |
| `make test` | Model self-tests, the schedule unit testbench and the top-level cases |
| `make mutants` | Every mutant of `dv/mutants/mutants.tsv` against its catching test |
| `make formal` | SymbiYosys proofs at proof size |
| `make spacing` | Target 3 on the reference model (outside `make ci`) |
| `make engine-spacing` | Target 3 on the RTL engine, 200 matrices (outside `make ci`) |
| `make synth` | Synthesis onto ASAP7 and worst paths at 400 MHz (`SYNTH_PORTS=8` for eight ports) |

## Measured results

The figures below were measured on this repository with the make target
named in each row. Targets are the element's requirements.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Reserved-cell departure | exactly T + 48 cycles, zero variation | min 48, max 48 cycles over 479,484 reserved cells in 16 cases at full size, including the skew limit, switchovers and engine calendars | `make test` (top-level cases) |
| Permutations, full 32 x 32 demand | at most 994 | at most 623 (seeds 1 to 10), 584 to 636 over 200 matrices | `make engine-test`, `make engine-spacing` |
| Engine cycles, full 32 x 32 demand | at most 4,000,000 | at most 15,306 | `make engine-test` |
| Connections with no gap above 2 x 1,008 / k | at least 95 % over 200 random full matrices | 92.348 % (missed, misses listed per row) | `make engine-spacing` (RTL), `make spacing` (model) |
| Best-effort fill at 50 % reserved load | at least 95 % of free pairs | 99.84 % (48,308 cells in 48,384 free pairs over three frames, every input backlogged) | `make build/results/full/be_half_calendar.log` |
| Eight-port element, cells after synthesis | under 40,000 for a whole-element layout | 122,799 cells, 8 calendar and 48 deskew macros | `make synth SYNTH_PORTS=8` |
| Eight-port element, worst setup slack at 400 MHz, slow corner, before placement | 0 or more | +138 ps (no wire load) | `make synth SYNTH_PORTS=8` |
| Full-size element after synthesis | reported | 877,943 cells (117,132 flops), 8 calendar, 199 deskew and counter, and 8 demand RAM macros | `make synth` |
| Full-size element, worst setup slack at 400 MHz, slow corner, before placement | 0 or more | -5,599 ps (missed, see known issues) | `make synth` |
| Mutants killed | every mutant killed or proved equivalent | 20 of 25 killed, 5 survive | `make mutants` |
| Proofs at proof size | every property proved | 4 of 4 pass (2 unbounded, 2 bounded at depth 76) | `make formal` |

## Known issues

Each entry below is a missing feature, a missed target or a test that fails.

- `be_port_reset` and `port_reset` stop on the receive-port assertion
  `a_no_event_inactive` after their PORT_RESET write unless the receive-port
  checker change "Allow receive events in the first cycle of a port reset" is
  merged. With it both pass.
- REQUEST_ERROR and UNUSED_GRANT counts are not compared in the best-effort
  cases, so the refusal of a request report past the limit is not observed.
- Target 3 is missed: 92.348 % of connections have no gap above
  2 x 1,008 / k, against 95 %. Two walk-back rules were measured (least D'
  at 89.991 % and the shorter-piece rule now specified at 92.348 %), and no
  rule within the specified algorithm reached 95 %.
- Counter values are not yet checked against the testbench's own event
  counts. The top-level cases check only that counter accesses complete.
- 400 MHz is not shown at full size. Before placement the worst path
  (-5,599 ps) is the deskew read address, decoded from the shared frame
  timer and merged across the 32 ports, which drives the address pins of 192
  register-file macros through one unbuffered gate. The eight-port element
  meets timing in the same analysis (+138 ps). Two synthesis runs were made,
  without and with buffering in technology mapping, and timing after
  placement has not been run.
- `make pnr` is not written. The eight-port element is over 40,000 cells after
  synthesis, so the layout will run unit by unit. The synthesis timing above
  has no wire load and no clock tree.
- Five mutants survive every test: M03, M04, M08, M11 and M17 of
  `dv/mutants/mutants.tsv`. Each changes the reset value of a register that
  is overwritten before it can reach a pin (deskew tag positions, the
  present flag, an arbitration flag, a multiplexer select and a counter read
  stage). None is yet proved equivalent with eqy, and none is waived.
  `make mutants` reports them without failing.
- The schedule engine is verified by simulation only. Its SymbiYosys
  properties (each matching a permutation within the support, the
  permutation bound) are written as assertions but not yet proved.
- The receive proofs are bounded at depth 76. The whole `eo_top` is not
  proved as one design, only its calendar, receive and switch parts.
- `make coverage` is not written, and `make formal` is not part of `make ci`.
- `make ci` took 23 minutes on 8 cores against an aim of 10. The
  top-level testbench build, the three cases that run the schedule engine
  (about 350,000 cycles each) and the mutant rebuilds take most of it.
