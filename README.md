# Euphonia-OTN

Euphonia-OTN is a 32-port TDM cell-switch element for OTN cross-connect
fabrics, written in SystemVerilog. Each fabric port carries a 256-bit,
valid-qualified cell stream in each direction (102.4 Gb/s at 400 MHz). A
calendar of 1,024 slots per frame names the input that feeds each output, and
every reserved cell leaves the element exactly six slots (48 cycles) after the
start of its slot, whatever the link skew, port or calendar. An on-chip
schedule engine turns a 32 x 32 demand matrix into a new calendar, which takes
effect at a frame boundary chosen by software. Pairs that the calendar leaves
free are granted to best-effort traffic against egress credit.

This is release 1.0 of the element (tag `v1.0`). Every unit layout passes at
both corners, the full-size element is synthesized and timed, and the
proof-size netlist passes the top-level cases and leaves reset from X with
every control output known.

```
              +------------------------------------------------------------------------+
 rx_valid --->| eo_rx_bank -----cells-----> eo_crossbar -----switched-----> eo_tx_bank |---> tx_valid
 rx_data  --->| delineation,                32 x 32 x 256,                  header,    |---> tx_data
              | 4-cell deskew                 ^       ^  |                  CRC        |
              |    |                     rows |  ring |  | refunds            ^        |
              |    | requests, credits        |       |  v             grants |        |
              |    +----------------------------> eo_credit_scheduler --------+        |
              |                               |   (wavefront arbiter, pools)           |
              |                               |       ^ rows                           |
              |                         eo_calendar_store  <----- eo_schedule_unit     |
              |                         (2 banks, switchover)     (engine, spreader)   |
              |                               ^                          ^             |
 APB      <-->| eo_csr (registers, counters, interrupts) -----------------+            |
 irq      <---|                                                                        |
              +------------------------------------------------------------------------+
```

## Features

- Receive ports with CRC-based cell delineation, header checks and a
  four-cell deskew buffer that absorbs link skew of 0 to 24 cycles inclusive.
  A cell outside the window is dropped with an early or late alarm.
- Two calendar banks with register access and switchover only at the
  boundary after a programmed frame, with the arm cut-off, SWITCH_MISSED and
  a read-only drain of the old bank.
- A pipelined 32 x 32 x 256-bit crossbar and transmit ports that rebuild
  every header (departure frame and slot, frame-start flag, grant or
  grant-count refresh, credit count, CRC) and send idle cells in unused
  slots. Every group of four ports keeps its own copy of the frame timer.
- A schedule engine that checks and stuffs a demand matrix and decomposes it
  into permutations with falling power-of-two weights by repeated perfect
  matching, and a slot spreader that writes each one to an aligned block of
  bit-reversed slots in the shadow calendar.
- A credit scheduler that keeps cumulative request, grant and credit counts
  modulo 2^16, matches the free pairs of every slot with a wrapped wavefront
  arbiter, G slots ahead of departure, and passes the grants to the crossbar
  through a 64-entry ring.
- APB4 registers, per-port 32-bit event counters and interrupts. The C
  register header is `sw/eo_regs.h`, and the testbench takes every register
  address from it.

## Repository

| Path | Content |
|---|---|
| `rtl/` | RTL, bound checkers and `eo_top.f`, the file list of the element |
| `doc/` | Interface specification, engine algorithm, credit scheduler design, verification plan, proofs, review record |
| `dv/model/` | Python reference models and the case generator |
| `dv/tb/` | Top-level testbench, the schedule unit testbench (`engine/`), the credit scheduler testbench (`sched/`) and the macro RAM wrapper testbench (`ram/`) |
| `dv/tests/cases/` | Top-level case definitions |
| `dv/formal/` | SymbiYosys proofs and the mutant equivalence proofs |
| `dv/gls/` | Gate-level reset testbench, macro simulation models and the `make gls` rules |
| `dv/mutants/` | Mutant table, drawing and running scripts |
| `dv/coverage/` | Coverage report script and exclusions |
| `syn/` | Elaboration, synthesis and timing scripts and the SDC |
| `sw/` | C register headers of the element (`eo_regs.h`) and the fabric adapter (`eo_fa_regs.h`) |
| `doc/adapter/` | Fabric adapter interface and clock recovery specifications, review record, verification results |
| `rtl/adapter/` | Fabric adapter RTL, bound checkers and `eo_fa_top.f` |
| `dv/adapter/` | Fabric adapter reference model, clock recovery model, rate study, case definitions, top-level testbench (`tb/`), clock recovery testbench (`tb/dpll/`), unit testbenches (`unit/`) and mutant table (`mutants/`) |
| `syn/adapter/` | Fabric adapter synthesis and timing scripts |

## Running

The test command is `make ci`, which `.ci/run` calls after installing its
prerequisites (ccache with apt, numpy with pip). It prints its own run time
before the closing line. It runs the targets below
in one make with `CI_JOBS` jobs (8 by default), so testbench builds, cases,
unit testbench runs, mutants and proofs share the cores, and it closes with
`N passed, N failed`. Cases listed in `KNOWN_FAILURES` in the Makefile are
reported without failing the run, and each of them is a known issue below.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the element at production and proof size, and a check that every `.sv` file under `rtl/` and `rtl/adapter/` equals the `verible-verilog-format` output with `rtl/verible.flags` |
| `make elab` | Yosys elaboration with latch, loop and driver checks |
| `make test` | Model self-tests with targets 2 and 3 on the reference model, the schedule unit testbench, the credit scheduler testbench, the macro RAM wrapper testbench (`make ram-test`), the top-level cases and `make fa-model-test` |
| `make fa-model-test` | The fabric adapter's model self-tests, `make fa-rate-study`, and every adapter case generated and audited on the reference model |
| `make fa-rate-study` | The adapter's frequency target on the clock recovery model at every rate of the rate table |
| `make mutants` | Every mutant of `dv/mutants/mutants.tsv` against its catching test |
| `make mutant-equiv` | Equivalence proofs of the mutants that no test kills |
| `make coverage` | Line, branch and cover point coverage of `rtl/` over the top-level cases and the unit testbenches, at least 90 % |
| `make formal` | SymbiYosys proofs at proof size that run in `make ci` |
| `make formal-long` | The longer proofs: engine table, small and idle-start tasks, receive payload over a whole frame, and credit grants (outside `make ci`) |
| `make spacing` | Target 3 on the reference model with every miss listed (outside `make ci`) |
| `make engine-spacing` | Target 3 on the RTL engine over 200 matrices (outside `make ci`) |
| `make synth` | Synthesis onto ASAP7 with the hierarchy kept, and worst paths at 400 MHz (`SYNTH_PORTS=8` for eight ports, outside `make ci`) |
| `make gls` | Synthesis of the proof-size element, the proof-size cases on its netlist in Verilator and a reset from X in Icarus (outside `make ci`) |
| `make pnr` | OpenROAD layout of every unit on ASAP7, or of one with `UNIT=name` (outside `make ci`) |

The mutants of `dv/mutants/mutants.tsv` are deliberate test bugs, each
applied to a copy of the sources. The runner finds a mutant's line by its
text with whitespace normalized, so edits elsewhere in the file and
reformatting do not break a row, and a row whose text is gone fails with
`line gone`. Such a row then keeps its ID and fault and moves to the line that
now does the same job. A row leaves the table only when it does not build or
no line does its job any more, and later draws only add rows. The summary
lists every row and counts the killed, proved equivalent, surviving and
waived rows, and any other outcome, before the closing `N passed, N failed`.
Waived and surviving rows count as neither.

The table was drawn in two rounds. In an earlier revision, four rows whose
lines a rewrite removed left the table: M05 (the calendar's arm window test),
M13 (the transmit port's last-beat compare) and M19 and M20 (the wait of the
engine's search). One calendar row, M26, was drawn in place of M05. All four
are back with their original faults on the lines that now do the same job,
and the table's notes say how each was carried over. M05's faulty expression
is written on the new `boundary_before` signal, because the literal old text
leaves that signal unused and the copy would not build under `-Wall`. No
fault was rewritten otherwise. M30 and M33, once waived, and M11, once
checked only to a bounded depth from reset, are now proved equivalent by
unbounded proofs (`doc/formal.rst`, section 8). M20, which only adds a cycle
to every search layer, is caught by the step cycle check that the schedule
unit testbench gained (`doc/verification.rst`, section 9.2).

## Measured results

The figures below were measured on this repository with the make target
named in each row. Targets are the element's requirements.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Reserved-cell departure | exactly T + 48 cycles, zero variation | min 48, max 48 cycles over 1,322,549 reserved cells in 36 full-size cases, including the skew limit, switchovers, engine calendars and best-effort traffic | `make test` (top-level cases) |
| Permutations, full 32 x 32 demand | at most 994 | at most 115 (seeds 1 to 10), 109 to 118 over 200 matrices | `make engine-test`, `make engine-spacing` |
| Engine cycles, full 32 x 32 demand | at most 4,000,000 | at most 30,478 from start to the last shadow write (seeds 1 to 10), 29,052 to 30,857 over 200 matrices | `make engine-test`, `make engine-spacing` |
| Connections with no gap above 2 x 1,008 / k | at least 95 % over 200 random full matrices | 98.692 % (202,121 of 204,800) on the RTL engine and on the reference model, misses listed per row | `make engine-spacing` (RTL), `make spacing` (model) |
| Best-effort fill at 50 % reserved load | at least 95 % of free pairs | 99.70 % (48,240 cells in 48,384 free pairs over three frames, every input backlogged) | `make test` (case `be_half_calendar`) |
| Eight-port element, cells after synthesis | under 40,000 for a whole-element layout | 197,454 cells (41,572 flops), 8 calendar and 48 deskew macros | `make synth SYNTH_PORTS=8` |
| Eight-port element, worst setup slack at 400 MHz, slow corner, before placement | 0 or more | +630.2 ps, GRANT_LEAD to the calendar store's falling-edge macro address register (no wire load) | `make synth SYNTH_PORTS=8` |
| Full-size element after synthesis | reported | 1,517,781 cells (222,586 flops), 8 calendar, 199 deskew and counter, and 3 grant ring macros | `make synth` |
| Full-size element, worst setup slack at 400 MHz, slow corner, before placement | 0 or more | +621.9 ps, GRANT_LEAD to the calendar store's falling-edge macro address register (no wire load), `rst_n` +835.1 ps, hold +2.3 ps | `make synth` |
| Proof-size netlist, top-level cases | pass against the reference model's expectation files | the seven proof-size cases passed on the RTL with macro models and on the netlist from five random starting states each, every reserved cell at 48 cycles | `make gls` |
| Proof-size netlist, control outputs after `rst_n` from X | every control output 0 or 1 | `tx_valid`, `irq`, `pready` and `pslverr` known in all 1,012 cycles after a reset of 1 and of 8 cycles, idle `tx_data` zero | `make gls` |
| Mutants | every mutant killed or proved equivalent | 34 rows: 27 killed, 7 proved equivalent, none waived | `make mutants`, `make mutant-equiv` |
| RTL line coverage (`rtl/`, checkers excluded) | at least 90 % | 99.8 % (1,511 of 1,514 lines, 8 points excluded with reasons), over 36 full-size and 7 proof-size cases and 56 unit testbench runs | `make coverage` |
| RTL branch coverage (if, else, case and conditional arms) | at least 90 % | 99.4 % (716 of 720 arms), cover points 9 of 9 | `make coverage` |
| Proofs at proof size | every property proved | `make formal`: 11 of 11 pass (calendar, switch, ring and credit ring unbounded, 7 bounded, receive cells over a whole frame, two-port demand error runs from the idle state), `credit:counts` the longest at 1,087 s inside a `make ci` beside layouts. `make formal-long`: 6 of 6 pass (engine table and small over a whole first run, engine small_second and over_second over every run by induction from the idle state, receive payload over a whole frame in 1,351 s, credit grants to depth 29), engine small_second the longest at 6,153 s on a shared machine | `make formal`, `make formal-long` |
| `make ci` run time on 8 cores | at most 30 minutes with coverage, proofs and mutants, and never over 45 | 64 min 51 s for a `.ci/run` from a fresh checkout with the adapter's checks added, 473 passed, 9 failed (see the known issues), on a machine that also ran two adapter proofs. The element alone took 34 min 24 s on an idle machine | `.ci/run` |

## Worst paths after synthesis

Synthesis keeps the hierarchy, and every instance becomes a module of its
own. ABC maps each module without the arrival times at its inputs, so a path
that crosses units with logic on both sides can come out slower than in a
flat netlist. The full-size run of this release took 56 minutes on an
eight-core machine shared with the eight-port run, 47 of them in Yosys, and
the eight-port run 12 minutes.

The ten worst setup paths of the eight-port element (`make synth
SYNTH_PORTS=8`) are listed in the following table. They were taken at
400 MHz, slow corner, before placement, with no wire load and an ideal clock.
Every input and output of the element, `rst_n` included, carries a maximum
external delay of 750 ps (30 % of the period) and a minimum of 0 ps, with no
exception. The reset net is buffered only at placement, so it is ideal here.
Every one of the ten ends at the calendar store's falling-edge macro
address register, which leaves half a period for the scheduler read
address (timer position plus GRANT_LEAD). The worst path from `rst_n` has
+837.2 ps (to `pslverr`), and the worst hold path +2.3 ps.

| Slack (ps) | Start | End |
|---|---|---|
| +630.2 | `u_csr/calendar.grant_lead[2]` | `u_calendar/g_bank[0].u_ram/g_macro.macro_address[8]` |
| +631.5 | `u_csr/calendar.grant_lead[2]` | `u_calendar/g_bank[1].u_ram/g_macro.macro_address[8]` |
| +643.7 | `u_csr/calendar.grant_lead[2]` | `u_calendar/g_bank[1].u_ram/g_macro.macro_address[9]` |
| +644.5 | `u_csr/calendar.grant_lead[2]` | `u_calendar/g_bank[0].u_ram/g_macro.macro_address[9]` |
| +650.9 | `u_csr/calendar.grant_lead[2]` | `u_calendar/g_bank[0].u_ram/g_macro.macro_address[7]` |
| +652.1 | `u_csr/calendar.grant_lead[2]` | `u_calendar/g_bank[1].u_ram/g_macro.macro_address[7]` |
| +694.1 | `u_csr/calendar.grant_lead[0]` | `u_calendar/g_bank[0].u_ram/g_macro.macro_address[5]` |
| +695.4 | `u_csr/calendar.grant_lead[0]` | `u_calendar/g_bank[1].u_ram/g_macro.macro_address[5]` |
| +712.5 | `u_csr/calendar.grant_lead[0]` | `u_calendar/g_bank[0].u_ram/g_macro.macro_address[6]` |
| +713.7 | `u_csr/calendar.grant_lead[0]` | `u_calendar/g_bank[1].u_ram/g_macro.macro_address[6]` |

The ten worst setup paths of the full-size element (`make synth`) are
listed in the following table, taken with the same constraints. As at eight
ports, they end at the calendar store's falling-edge macro address register.
The worst path from `rst_n` has +835.1 ps (to `pslverr`), and the worst hold
path +2.3 ps.

| Slack (ps) | Start | End |
|---|---|---|
| +621.9 | `u_csr/calendar.grant_lead[0]` | `u_calendar/g_bank[0].u_ram/g_macro.macro_address[8]` |
| +623.2 | `u_csr/calendar.grant_lead[0]` | `u_calendar/g_bank[1].u_ram/g_macro.macro_address[8]` |
| +637.5 | `u_csr/calendar.grant_lead[0]` | `u_calendar/g_bank[0].u_ram/g_macro.macro_address[9]` |
| +637.5 | `u_csr/calendar.grant_lead[0]` | `u_calendar/g_bank[1].u_ram/g_macro.macro_address[9]` |
| +665.8 | `u_csr/calendar.grant_lead[0]` | `u_calendar/g_bank[0].u_ram/g_macro.macro_address[7]` |
| +667.0 | `u_csr/calendar.grant_lead[0]` | `u_calendar/g_bank[1].u_ram/g_macro.macro_address[7]` |
| +700.2 | `u_csr/calendar.grant_lead[0]` | `u_calendar/g_bank[0].u_ram/g_macro.macro_address[6]` |
| +700.2 | `u_csr/calendar.grant_lead[0]` | `u_calendar/g_bank[1].u_ram/g_macro.macro_address[6]` |
| +753.3 | `u_calendar/host.draining` | `u_calendar/g_bank[1].u_ram/g_macro.macro_address[5]` |
| +760.6 | `u_csr/calendar.grant_lead[0]` | `u_calendar/g_bank[0].u_ram/g_macro.macro_address[5]` |

The cells of each unit, summed over its own modules, are given in the
following table for both sizes (`make synth SYNTH_PORTS=8`, `make synth`).
Macros are counted with the cells.

| Unit | Cells, 8 ports | Flops, 8 ports | Cells, 32 ports | Flops, 32 ports | Macros, 32 ports |
|---|---|---|---|---|---|
| Crossbar (`u_crossbar`) | 40,329 | 6,326 | 634,000 | 49,944 | 0 |
| Credit scheduler (`u_scheduler`) | 54,534 | 8,876 | 317,879 | 50,680 | 3 |
| Schedule unit (`u_schedule`) | 26,894 | 4,057 | 317,668 | 44,051 | 0 |
| Receive ports (`u_rx`) | 28,083 | 7,842 | 114,532 | 31,368 | 192 |
| Transmit ports (`u_tx`) | 23,698 | 10,434 | 94,600 | 41,736 | 0 |
| Registers and counters (`u_csr`) | 20,730 | 3,541 | 30,449 | 3,591 | 7 |
| Calendar store (`u_calendar`) | 2,959 | 467 | 8,426 | 1,187 | 8 |
| Frame timer (`u_timer`) | 227 | 29 | 227 | 29 | 0 |
| Element | 197,454 | 41,572 | 1,517,781 | 222,586 | 210 |

## Layout

`make pnr` takes the element through the stock OpenROAD flow on ASAP7. The
eight-port element is several times 40,000 cells after synthesis, and a
layout runs whole only under 40,000 cells, so the element is laid out unit
by unit. Yosys
elaborates `eo_top` with its hierarchy kept and writes one unit instance as
a Verilog module with flat ports, because the flow cannot take
SystemVerilog interfaces as the ports of its top module. Every block is laid
out from the same configuration (`syn/pnr/config.mk`, selected by `UNIT`)
and the same constraints (`syn/pnr/pnr.sdc`). `make pnr` runs the blocks in
the order of the table below, and `make pnr UNIT=eo_crossbar` runs one.

The units and the size at which each is laid out are listed in the
following table. Cell counts are those of `make synth SYNTH_PORTS=8`, summed
over the modules of each unit.

| Unit | Instance | Cells at 8 ports | Laid out |
|---|---|---|---|
| `eo_frame_timer` | `u_timer` | 227 | whole, 8 ports |
| `eo_calendar_store` | `u_calendar` | 2,959 and 8 `fakeram7_256x256` | whole, 8 ports |
| `eo_tx_port` | `u_tx.g_port[0].u_port` | 2,955 (bank 23,698) | one port of 8 |
| `eo_rx_port` | `u_rx.g_port[0].u_port` | 3,533 and 6 `fakeregfile_32x46` (bank 28,083 and 48 macros) | one port of 8 |
| `eo_crossbar` | `u_crossbar` | 40,329 | whole, 4 ports |
| `eo_csr` | `u_csr` | 20,730 | whole, 8 ports |
| `eo_schedule_unit` | `u_schedule` | 26,894 | whole, 8 ports |
| `eo_credit_scheduler` | `u_scheduler` | 54,534 | whole, 4 ports |

The crossbar and the credit scheduler are over 40,000 cells at eight ports,
so they are laid out at four, the smallest size the crossbar's output tree
allows. The receive and transmit banks are under 40,000 cells, but each is
eight copies of one port with 58 cells of its own, so a single port is laid
out to keep the run time down on a shared machine.

The clock is 2,500 ps on `clk`, and every other port, `rst_n` included,
carries separate minimum and maximum delays with no exception. When a unit
is cut out, `syn/pnr/budgets.py` reads the whole element and puts each port
bit of the unit in one class, which `syn/pnr/pnr.sdc` turns into delays as
listed in the following table. A net is early when it is driven straight
from a flop or a RAM macro output and late when it passes through logic,
and both units on a net see the same driver, so their budgets add up to the
period less a 100 ps allowance for clock skew and the wire between units.

| Port class | Input maximum | Input minimum | Output maximum | Output minimum |
|---|---|---|---|---|
| Element pin | 750 ps | 0 ps | 750 ps | 0 ps |
| `rst_n` | 1,000 ps | 0 ps | | |
| Early net to or from another unit | 400 ps | 0 ps | 2,200 ps | -30 ps |
| Late net to or from another unit | 1,300 ps | 0 ps | 1,300 ps | -30 ps |

An early net therefore gives its driving unit 300 ps and its receiving unit
2,100 ps, and a late net 1,200 ps to each. `rst_n` carries 250 ps above the
element pin for the element's reset tree, which no unit layout holds, so
every use of the reset, the combinational ones in the frame timer and the
receive port included, is timed with that tree in front of it. A unit
output to another unit must hold for 30 ps after the edge, so every unit
input is closed against a 0 ps minimum, the same as the element's pins.
The delays are taken from the clock pin of one of the unit's own flops
(`-reference_pin`), so after clock tree synthesis they include the tree
latency at each corner, as the flops of a neighbouring unit would. Timing is
signed off with the parasitics of the routed layout at the slow corner (WC,
SS libraries) and the fast corner (BC, FF libraries). The RAM macros have a
single timing model, which is read at both corners. The flow repairs hold at
the slow corner alone, so its repair aims 40 ps above zero (60 ps in the
calendar store, 20 ps in the receive port, the transmit port and the
crossbar, whose hundreds of data inputs would otherwise use up the repair's
buffer allowance). The flow is
told not to map adders onto the half-adder cell, because its hold repair
stops with ODB-1200 on that cell's second output. Every macro keeps a 14 um
halo, so the rows beside it are wide enough for tap cells, and the receive
port and the calendar store are floorplanned at 10 % and 30 % core
utilization instead of 40 % to make room for the halos.

The result of a block is kept only when it is complete. The report step
writes its lines to a temporary file and renames it once the last one is
written, and `make pnr` adds the port count and the run time in a temporary
file of its own. `syn/pnr/table.awk` then requires every field (unit, cells, macros,
routing, DRC violations, setup and hold slack at both corners, ports and run
time) with a readable value, and a row with a field missing or unreadable
does not pass. A complete passing result becomes `result.txt` and a complete
failing one `failed.txt`, while an incomplete one becomes neither and its
block is listed as not finished. Every block without `result.txt` fails
`make pnr` and is taken up again by the next run.

The results of `make pnr` under these budgets are listed in the following
table. A block passes with every net routed, no violation left by the
detailed router and no negative setup or hold slack at either corner.
`make pnr` prints these rows with `syn/pnr/table.awk` from the result of
each block. Slack is in picoseconds, and cells exclude fillers and taps. The
run time is the flow's own, summed over its steps, on an 8-core machine
shared with other layouts, proofs and simulations. Every block passes. The
register unit, the calendar store and the schedule unit were laid out from
the RTL of this release. The other five were laid out from earlier RTL, and
the unit netlists and port budgets that the cut gives for them from this
release are the same file for file.

| Block | Ports | Cells | Macros | Every net routed | DRC violations | WC setup | WC hold | BC setup | BC hold | Run time (min) | Passes |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `eo_frame_timer` | 8 | 371 | 0 | yes | 0 | +16.8 | +76.1 | +115.3 | +30.9 | 11 | yes |
| `eo_calendar_store` | 8 | 6,526 | 8 | yes | 0 | +29.0 | +118.5 | +172.8 | +53.7 | 65 | yes |
| `eo_tx_port` | 8 | 4,227 | 0 | yes | 0 | +169.2 | +37.2 | +242.4 | +19.1 | 57 | yes |
| `eo_rx_port` | 8 | 5,340 | 6 | yes | 0 | +98.4 | +45.2 | +204.3 | +19.2 | 47 | yes |
| `eo_crossbar` | 4 | 16,341 | 0 | yes | 0 | +136.8 | +35.1 | +226.3 | +17.5 | 87 | yes |
| `eo_csr` | 8 | 20,394 | 0 | yes | 0 | +114.6 | +74.4 | +215.3 | +36.1 | 59 | yes |
| `eo_schedule_unit` | 8 | 23,881 | 0 | yes | 0 | +115.8 | +81.2 | +216.3 | +36.9 | 84 | yes |
| `eo_credit_scheduler` | 4 | 19,821 | 0 | yes | 0 | +106.9 | +69.8 | +211.3 | +35.4 | 99 | yes |

A unit that passes a late input through logic to a late output has -100 ps
for that path by these budgets, so every such path is a design fault that
the layout of the middle unit reports. The register unit had two, both into
the calendar store's control request (`calendar.ctrl_req`, `ctrl_op`),
which the store decodes in the same cycle. The schedule engine's busy flag
was a compare of its sequencer state and is now a flop loaded from the next
state. The switch request was taken from the general access decision, whose
rule multiplexer also carries `ring_empty` from the credit scheduler, and is
now formed from the switch rules alone, without `rst_n`, which the store
ignores while it is in reset anyway.

Clock tree synthesis leaves the clock of the calendar store's bank macros
about 130 ps behind the store's own flops at the fast corner. The hold
buffers that the repair places on the paths into the macro pins after global
routing fell 16.9 ps short once the nets were routed, so the store registers
its macro inputs on the falling edge (`FALLING_INPUT` of `eo_ram_sp`), which
gives hold at the macro pins half a period and leaves every access in the
same cycle. The calendar store's detailed routing peaks at about 19 GB, so it
was started only once no other layout was in its own detailed routing.

## Fabric adapter

The line-card fabric adapter (`eo_fa_top`, `rtl/adapter/`, file list
`rtl/adapter/eo_fa_top.f`) is the first companion block of the element. It
segments ODU client streams into the element's cells on two fabric planes,
rebuilds each stream at the far side in order, and recovers each client
clock from cell timestamps with a digital PLL per channel. It reuses the
element's package (cell format, CRC), RAM wrappers and counter block. Its
interface specification (`doc/adapter/interface.rst`), clock recovery
specification (`doc/adapter/clock_recovery.rst`), review record
(`doc/adapter/design_review.rst`), verification results
(`doc/adapter/verification.rst`) and register header (`sw/eo_fa_regs.h`)
are in this repository, with its reference model, cases, testbenches,
mutant table (`dv/adapter/mutants/mutants.tsv`) and synthesis scripts
(`syn/adapter/`).

```
 cl_rx --> eo_fa_ingress --takes--> eo_fa_segmenter --> fab_tx[0..1]
           (word buffer, R, TS)      (cells, W, best-effort announce)
                                        ^ ingress row
 APB <--> eo_fa_csr ---------------> eo_fa_slot_maps <-- eo_fa_timer (lock)
                                        v egress row          ^ headers
 fab_rx[0..1] --> eo_fa_link_rx --cells--> eo_fa_reassembler --samples--> eo_fa_dpll
                  (deskew)                 (E, acquisition)                 | NCO ticks
 cl_tx <---------------------------------- eo_fa_playout <------------------+
```

| Target | What it runs |
|---|---|
| `make fa-lint` | Verilator `-Wall` and slang on the adapter at production and proof size |
| `make fa-elab` | Yosys elaboration of the adapter with latch, loop and driver checks |
| `make fa-test` | Every adapter case on `eo_fa_top` at every size it lists, against the reference model's expectation files |
| `make fa-unit-test` | The unit testbenches of the timer and link receive, slot maps, reassembler and playout, ingress buffer and segmenter, and register block |
| `make fa-dpll-test` | The clock recovery testbench against the clock recovery model |
| `make fa-mutants` | Every mutant of `dv/adapter/mutants/mutants.tsv` against its catching test |
| `make fa-synth` | Synthesis of the adapter onto ASAP7 with the hierarchy kept, and worst paths at 400 MHz (`make fa-synth-unit UNIT=name` for one unit; outside `make ci`) |

The figures below were measured with the make target named in each row.
Targets are the adapter architecture's.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Transparency and fixed latency | every word bit-exact and in order, none lost or duplicated, over two planes, across a map switchover; every word within one word period plus 64 cycles of its arrival plus L_c after lock | every word of every case at the exact cycle, channel and data the reference model gives, 54 of 54 runs (34 full size, 20 proof size), including both planes (`both_planes`), a map switchover (`map_switch`) and two adapters joined through two proof-size elements (`two_adapters`). The model's own loopback meets the latency bound with a smallest margin of 67 cycles at full size | `make fa-test` |
| Frequency, model | f_c within +-1 ppm of the client rate averaged over one frame, within 50 frames of a 20 ppm step, at every rate | worst frame average 0.750 ppm (ODU0 at +20 ppm), 38 to 44 frames to settle after a step of 0 to +20 ppm, over ODU0, ODU1, ODU2, ODU2e, ODU3 and ODUflex with four ODU2.ts, one channel on one plane each | `make fa-rate-study` |
| Clock recovery RTL against the model | every tick, load, lock and frequency word bit-exact | 22 passed, 0 failed (11 cases at full and proof size) | `make fa-dpll-test` |
| Clock, slow corner, before placement | 400 MHz | every unit alone at production size: worst setup from +213 ps (timer, a pin-to-pin path) to +1,287 ps, the playout +821.8 ps after its lane read address was registered (it missed by -567.1 ps before). Hold fails only on pin paths, whose minimum budget is 0 ps before clock tree synthesis (-50 ps into a RAM data pin). The whole top (510,313 cells, 65,808 flops, 179 macros) was last synthesized before that change | `make fa-synth-unit` |
| Mutants | every mutant killed or proved equivalent, at most two waived | 30 rows: 27 killed, 2 waived with reasons, 1 surviving (FA14) | `make fa-mutants` |

## Known issues

Each entry below is a missing feature, a missed target, an open review
finding or a limit of the verification.

- A BE_RESET keeps the credit of grants in flight (RC-1 in
  `doc/design_review.rst`), but a credit that the line card returns for one
  of their cells before the header carrying its new baseline is absorbed by
  that baseline. The output then keeps one credit fewer for each such cell
  until its next BE_RESET, as section 12 of the interface specification
  states.
- The element is laid out only unit by unit. The port budgets of
  `syn/pnr/pnr.sdc` add up to the period on every unit-to-unit path, but
  they rest on two allowances that no layout measures: 100 ps for clock
  skew and the wire between two units, and 250 ps for the element's reset
  tree. The cells that the receive and transmit banks hold outside their
  ports (the timer copies and strobes of each group) are in no layout, and
  whether the placement of a whole element keeps each group's timer copy
  near its group is not checked.
- The per-input counter RAMs of the credit scheduler (1,024 bits each) and
  the 32 column banks of the engine's pair RAM (32 x 30 bits each) are below
  the RAM wrapper's macro threshold and map to flops.
- The specification does not give the cycle in which UNUSED_GRANT and
  REQUEST_ERROR count an event, so the testbench checks a read that falls
  near an event against a range rather than one value (18 of 64 reads in
  `be_port_reset`, where two grants cannot be seen at the pins). Counter
  wrap is not reached in any case.
- The calendar store's falling-edge macro input register is simulated only
  in the RAM wrapper testbench (`make ram-test`). No top-level case builds
  the calendar with macros, because the proof-size calendar is below the
  macro threshold and the full-size cases run on the behavioural banks, and
  the gate-level runs are at proof size.
- Gate-level simulation covers the proof-size netlist only. It is
  zero-delay, the bound checkers are not part of it, and the Verilator build
  simulates the flops with the models of `dv/gls/asap7_flops.v`, because
  Verilator gives the PDK's UDP flops no nonblocking update.
- The schedule engine proofs are bounded, and each covers whole runs. Every
  run after reset is proved by induction over runs from the idle state that
  each run ends in, at two ports for any sequence of free demands
  (`engine:small_second`, `engine:small_over_second`) and at four ports for
  a sequence of free demand error runs (`engine:over_second`), with ABORT
  free. This holds for a host that writes every DEMAND entry before each
  START. A demand within C at four ports is proved only for the six fixed
  matrices of `engine:table`, and only in the first run after reset. At
  four ports a demand error run after a completed run is proved only after
  the fixed first demand of `engine:over_after`.
- The credit scheduler grant and pool assertions with full 16-bit counts
  (`credit:grants`) are bounded at depth 29, which holds three rows and the
  grants of two slots, and are undecided to depth 40. `credit:counts` covers
  depth 40 with counts and CREDIT_INIT below 8. The ring entry property is
  proved unbounded by the ring write contract (`credit:ring`), the crossbar
  read timing (`switch`) and the ring itself (`ring`), with GRANT_LEAD held
  constant in the scheduler part. The grants in flight kept for BE_RESET and
  RING_EMPTY are checked in simulation only.
- The receive proofs are bounded. `receive:cells` and
  `receive:payload_frame` run to depth 164, where the watched slot can be
  any slot of the first frame, and `receive:payload` in `make formal` runs
  to depth 76, slots up to (0, 4). That depth 164 covers every later frame
  rests on the argument of section 5 of `doc/formal.rst`, which no tool
  checks. The whole `eo_top` is not proved as one design, only its calendar,
  receive, switch, schedule unit, credit scheduler and grant ring parts.
- Seven mutants (M03, M04, M08, M11, M17, M30 and M33) are proved
  equivalent rather than killed, by a miter of two proof-size copies of the
  element (`make mutant-equiv`), because eqy proves partitions from free
  register values and cannot assume the reset that hides a reset-value
  change. The proofs hold at proof size only, and M33's from the first reset
  on rather than from power-up.
- The last `.ci/run` from a fresh checkout took 64 min 51 s, over the
  45-minute limit, and ended 473 passed, 9 failed. Seven failures were the
  element's mutant equivalence proofs, which stopped before they ran when the
  mutant table reader gained a table argument, and two were the adapter's
  unit testbench and mutant steps, whose ingress testbench did not build
  with coverage instrumentation on a loop warning. Both are fixed, and
  `make mutant-equiv` (7 of 7), `make COVERAGE=1 fa-unit-test` (16 of 16)
  and `make COVERAGE=1 fa-mutants` were rerun on the fixed sources, but the
  whole `.ci/run` was not. The run time comes mostly from the adapter's
  full-size cases built with coverage instrumentation that no report reads,
  from some element case files that were generated again 47 minutes into the
  run, so that their cases ran a second time (the cause is not yet traced),
  and from two proof runs beside it.
- The abort sweep across an engine run's completion (`engine_abort_late`)
  runs at proof size only. At full size a run can end anywhere in more
  than 11,000 cycles, and a sweep with one run per abort cycle would take
  about 10^9 cycles.
- The top-level round-robin check counts a pair only inside the check
  windows of a case and only when the testbench can show it requested, and
  it checks the bound over frames alone. `be_starvation` and
  `be_credit_outage` are the full-size cases that reach the bound. The bound
  over 2 x PORTS consecutive slots is checked in the credit scheduler
  testbench only.
- `gap_race` places each race for a register write that completes two
  cycles after its setup cycle. Its expected counts follow the cycle in
  which the write takes effect, so a slave with another latency would pass
  without meeting the race.
- In the first cycle after a reset the checkers hold off every property
  that looks back one cycle, rather than checking it against reset values.
  The properties on a request held across a reset are not reached by any
  case, because the case builder ends an epoch only with no access in
  flight.
- Verible has no option that aligns `localparam` and `parameter`
  declarations in a module or package body, so `rtl/verible.flags` leaves
  those lines with single spaces instead of columns.
- Adapter mutant FA14 (a default expected tag in the reassembler's check)
  survives every test, and FA06 and FA27 are waived with their reasons in
  `dv/adapter/mutants/mutants.tsv`. An eqy proof of FA14 and FA27 did not
  finish: the partition through the header CRC was undecided after 27
  minutes.
- The adapter's link receiver repeats about 60 lines of the element's
  receive port delineation, and its register block about 40 lines of the
  element's APB sequence, rather than sharing a module with them. The
  adapter's unit testbench harnesses also repeat the top's unit
  instantiations. These are to be folded into shared pieces.
- The adapter has no layout yet (`make pnr` at a reduced size) and its RTL
  coverage is not measured. Its proofs (`make fa-formal`, 10 passed, 0
  failed after the arbiter fix below) run outside `make ci`: the map proof
  and the segmenter side are unbounded, the egress proof is bounded at depth
  29 and the ingress buffer side at depth 20.
- The egress proof found that the playout arbiter cleared a channel's due
  flag when a pick met a backlog of exactly 2^15, so the channel waited
  about 2^15 ticks. Fixed; `make fa-unit-test` and four adapter cases were
  rerun after the fix, the full `make fa-test` was not. Its synthesis was run unit by unit and once
  for the whole top, before the playout's read address was registered.
- The adapter's playout sweep after `rst_n` (FS-3 in
  `doc/adapter/design_review.rst`) is reached by the egress unit testbench
  only, and the two-bit generation of its playout tags can still match a
  stale entry after four generation steps without a write, as its
  specification states.
- The adapter's top-level testbench and two unit testbenches (egress and
  ingress) build with some Verilator warnings not fatal, where the element's
  testbenches build with every warning fatal. The adapter's RTL itself
  passes `make fa-lint` with every warning fatal.
