#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_mutant_equiv.py : sequential equivalence of a reset-value mutant
# ----------------------------------------------------------------------------
"""Prove that a mutant of dv/mutants/mutants.tsv cannot be seen at the pins.

The mutant is applied to a copy of rtl/ under the output folder, every module
of the copy gets the suffix _gate, and both element copies (proof size) are
placed side by side in a miter. The proof is unbounded and by induction over
a relation R between the two copies. R leaves every register and RAM word of
the copies equal except the listed ones, each of which (or a field of it) may
differ only while its condition on the gold copy holds.

The step run assumes R in state 0 with free inputs, reset included, and
checks equal outputs in state 0 and R in state 1. Registers outside the
one-cycle fanout of the listed ones are not checked in state 1, because their
next-state logic is the same in both copies. This holds only when the
mutated line drives listed registers alone, which each entry must respect.

Copies that start from the same state satisfy R, so without invariants the
outputs agree in every cycle after power-up. Where a condition needs a fact
that holds only in states reached from reset (the engine's busy flag against
its state, for example), R also carries invariants of the gold copy. A second
run then checks that R and the invariants hold one cycle after a reset from
any state the copies share, and the outputs agree in every cycle after the
first reset.

Both copies take the header CRC verdict of each receive port from one shared
free input instead of the CRC tree. This covers every verdict sequence, the
real one included, and keeps the solver off two copies of the CRC.

With --loosen every listed condition (or those of the named registers) is
replaced by true. The proof must then fail, which shows that the conditions
carry it. The verdict is written to OUT/status as PASS or FAIL with a reason.
"""

import argparse
import json
import re
import shutil
import subprocess
import sys
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from eo_run_mutants import locate, mutate, read_table  # noqa: E402

PORTS = 4

# Per mutant: the registers R lets differ with their condition, and the
# invariants of the gold copy that R also holds
@dataclass
class Proof:
    differ: dict
    invariants: list = field(default_factory=list)


RX = "u_rx.g_port[{port}].u_port."

# Crossbar between a reset and the first arrive strobe
XBAR = "u_gold.u_crossbar."
XBAR_BEFORE_ARRIVE = (
    f"(and (= [{XBAR}forward_q] #b0000) (not [{XBAR}decide_q]) "
    f"(= [{XBAR}group_cycle_q] [u_gold.u_timer.cycle_q]) "
    f"(or (and (= [u_gold.u_timer.cycle_q] #b000) (not [{XBAR}arrive_q])) "
    f"(and (= [u_gold.u_timer.cycle_q] #b001) [{XBAR}arrive_q])))")

# Schedule engine states
ENGINE = "u_gold.u_schedule.u_engine."
CHECK = ENGINE + "u_check."
PAIRS = "u_schedule.u_engine.u_pairs."
ENGINE_IDLE = f"(= [{ENGINE}state_q] #x0)"
ENGINE_CHECK = f"(= [{ENGINE}state_q] #x1)"
ENGINE_SEARCH = f"(= [{ENGINE}state_q] #x5)"
ENGINE_STOP = f"(= [{ENGINE}state_q] #x9)"
CHECK_IDLE = f"(= [{CHECK}state_q] #b00)"
CHECK_SUM = f"(= [{CHECK}state_q] #b01)"
CHECK_COLUMNS = f"(= [{CHECK}state_q] #b10)"
CHECK_STUFF = f"(= [{CHECK}state_q] #b11)"

# Read and stuffing pipeline of the check unit, addresses in row-major order
STUFF_PIPELINE = (
    f"(or (and (not [{CHECK}stuff_valid]) (not [{CHECK}data_valid_q]) [{CHECK}reading_q] "
    f"(= [{CHECK}read_address_q] #x0)) "
    f"(and (not [{CHECK}stuff_valid]) [{CHECK}data_valid_q] (= [{CHECK}data_address_q] #x0) "
    f"[{CHECK}reading_q] (= [{CHECK}read_address_q] #x1)) "
    f"(and [{CHECK}stuff_valid] [{CHECK}data_valid_q] "
    f"(= [{CHECK}data_address_q] (bvadd [{CHECK}stuff_address] #x1)) "
    f"(ite (= [{CHECK}data_address_q] #xf) "
    f"(and (not [{CHECK}reading_q]) (= [{CHECK}read_address_q] #x0)) "
    f"(and [{CHECK}reading_q] (= [{CHECK}read_address_q] (bvadd [{CHECK}data_address_q] #x1))))))")

ENGINE_INVARIANTS = [
    f"(= [{ENGINE}busy_q] (not {ENGINE_IDLE}))",
    f"(=> (not {ENGINE_CHECK}) (and {CHECK_IDLE} (not [{CHECK}stuffed])))",
    f"(=> (not {ENGINE_SEARCH}) (= [{ENGINE}u_search.state_q] #b000))",
    f"(=> {CHECK_IDLE} (not [{CHECK}reading_q]))",
    f"(=> [{CHECK}stuffed] (and {CHECK_IDLE} [{CHECK}stuff_valid] "
    f"(= [{CHECK}stuff_address] #xf)))",
    f"(=> (and {ENGINE_CHECK} {CHECK_IDLE}) [{CHECK}stuffed])",
    f"(=> {CHECK_SUM} (and (=> [{CHECK}last_q] (not [{CHECK}reading_q])) "
    f"(=> (and [{CHECK}data_valid_q] (= [{CHECK}data_address_q] #xf)) "
    f"(not [{CHECK}reading_q]))))",
    f"(=> {CHECK_COLUMNS} (not [{CHECK}reading_q]))",
    f"(=> {CHECK_STUFF} {STUFF_PIPELINE})",
]


def pair_unstuffed(row, column):
    """Engine states in which the pass has not yet rewritten a pair."""
    address = f"#x{row * PORTS + column:x}"
    return (f"(or {ENGINE_IDLE} {ENGINE_STOP} (and {ENGINE_CHECK} "
            f"(or {CHECK_SUM} {CHECK_COLUMNS} "
            f"(=> [{CHECK}stuff_valid] (bvule [{CHECK}stuff_address] {address})))))")


# Residual field of a pair word, the demand and unreserved fields stay equal
RESIDUAL = "((_ extract 19 10) @)"
PAIR_REST = [("((_ extract 29 20) @)", "false"), ("((_ extract 9 0) @)", "false")]

EQUIVALENCE = {
    "M03": Proof({
        f"{RX.format(port=port)}tag_position_q": [
            (f"((_ extract {entry * 20 + 19} {entry * 20}) @)",
             f"(= ((_ extract {entry} {entry}) [u_gold.{RX.format(port=port)}tag_valid_q]) #b0)")
            for entry in range(4)]
        for port in range(PORTS)}),
    "M04": Proof({
        f"{RX.format(port=port)}cell_present": [
            ("@", f"(and (= [u_gold.{RX.format(port=port)}timer_cycle] #b000) "
                  f"(not [u_gold.{RX.format(port=port)}cell_first]))")]
        for port in range(PORTS)}),
    "M08": Proof({
        "u_calendar.host_passed_q": [("@", "(= [u_gold.u_calendar.host_state_q] #b00)")]}),
    "M11": Proof({
        "u_crossbar.first_select_q": [("@", XBAR_BEFORE_ARRIVE)],
        "u_crossbar.level1_q": [("@", f"(= [{XBAR}forward_q] #b0000)")]}),
    "M17": Proof({
        "u_csr.u_counters.sum_q": [("@", "(not (= [u_gold.u_csr.state_q] #b100))")]}),
    "M30": Proof({
        "u_scheduler.field_port_q": [("@", "(not [u_gold.u_scheduler.strobe_q])")]}),
    "M33": Proof({
        **{f"{PAIRS}g_bank[{column}].u_ram.memory[{row}]":
           [(RESIDUAL, pair_unstuffed(row, column))] + PAIR_REST
           for row in range(PORTS) for column in range(PORTS)},
        **{f"{PAIRS}g_bank[{column}].u_ram.read_data":
           [(RESIDUAL, f"(and (not [u_gold.{PAIRS}level_valid_q]) "
                       f"(= ((_ extract {column} {column}) [u_gold.{PAIRS}load_q]) #b0))")]
           + PAIR_REST
           for column in range(PORTS)}}, ENGINE_INVARIANTS),
}

OUTPUTS = ["tx_valid", "tx_data", "prdata", "pready", "pslverr", "irq"]

# boolector decides most of them in about a minute, bitwuzla the receive port ones
SOLVER = {"M03": "bitwuzla", "M04": "bitwuzla"}

MITER = """\
module eo_equiv_top #(
    parameter int PORTS = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [PORTS-1:0]                     rx_valid,
    input logic [PORTS-1:0][eo_pkg::DATA_W-1:0] rx_data,
    input logic [15:0]                          paddr,
    input logic                                 psel,
    input logic                                 penable,
    input logic                                 pwrite,
    input logic [31:0]                          pwdata,
    input logic [ 3:0]                          pstrb,
    input logic [ 2:0]                          pprot,
    input logic [PORTS-1:0]                     header_oracle,

    // Both copies' pins, compared by the constraint file
    output logic [PORTS-1:0]                     gold_tx_valid,
    output logic [PORTS-1:0][eo_pkg::DATA_W-1:0] gold_tx_data,
    output logic [31:0]                          gold_prdata,
    output logic                                 gold_pready,
    output logic                                 gold_pslverr,
    output logic                                 gold_irq,
    output logic [PORTS-1:0]                     gate_tx_valid,
    output logic [PORTS-1:0][eo_pkg::DATA_W-1:0] gate_tx_data,
    output logic [31:0]                          gate_prdata,
    output logic                                 gate_pready,
    output logic                                 gate_pslverr,
    output logic                                 gate_irq
);

  eo_top #(.PORTS(4), .BEATS(2), .SLOTS(16), .CONTROL(8)) u_gold (
      .clk(clk), .rst_n(rst_n), .rx_valid(rx_valid), .rx_data(rx_data),
      .tx_valid(gold_tx_valid), .tx_data(gold_tx_data), .paddr(paddr), .psel(psel),
      .penable(penable), .pwrite(pwrite), .pwdata(pwdata), .pstrb(pstrb), .pprot(pprot),
      .prdata(gold_prdata), .pready(gold_pready), .pslverr(gold_pslverr), .irq(gold_irq));

  eo_top_gate #(.PORTS(4), .BEATS(2), .SLOTS(16), .CONTROL(8)) u_gate (
      .clk(clk), .rst_n(rst_n), .rx_valid(rx_valid), .rx_data(rx_data),
      .tx_valid(gate_tx_valid), .tx_data(gate_tx_data), .paddr(paddr), .psel(psel),
      .penable(penable), .pwrite(pwrite), .pwdata(pwdata), .pstrb(pstrb), .pprot(pprot),
      .prdata(gate_prdata), .pready(gate_pready), .pslverr(gate_pslverr), .irq(gate_irq));
endmodule
"""


def run(command, log, cwd):
    with open(log, "w") as handle:
        return subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                              check=False).returncode


def design_files():
    listed = (ROOT / "rtl" / "eo_top.f").read_text().split()
    return [name for name in listed if not name.endswith("_checker.sv")]


def make_gate(row, out):
    """Mutated copy of rtl/ with every module renamed to NAME_gate."""
    copy = out / "gate"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number, problem = locate(lines, row)
    if problem:
        raise SystemExit(problem)
    lines[number - 1] = mutate(lines[number - 1], row)
    path.write_text("".join(lines))

    # Packages and interfaces are shared with the gold copy
    files = [copy / name for name in design_files()]
    files = [file for file in files if re.search(r"^module\s", file.read_text(), re.M)]
    modules = set()
    for file in files:
        modules.update(re.findall(r"^module\s+(\w+)", file.read_text(), re.M))
    pattern = re.compile(r"\b(" + "|".join(sorted(modules)) + r")\b")
    for file in files:
        file.write_text(pattern.sub(r"\1_gate", file.read_text()))
    return files, number


def state_names(out, gold_files, gate_files, preferred):
    """Register and RAM names of the gold copy inside the miter."""
    script = out / "names.ys"
    script.write_text(
        "read_slang " + " ".join(map(str, gold_files)) + " "
        + " ".join(map(str, gate_files)) + f" {out / 'eo_equiv_top.sv'} --top eo_equiv_top\n"
        "prep -top eo_equiv_top\nflatten\nmemory_nordff\nmemory_map\nopt_clean\n"
        f"write_json {out / 'names.json'}\n")
    if run(["yosys", "-q", "-s", str(script)], out / "names.log", out) != 0:
        raise SystemExit(f"yosys failed, see {out / 'names.log'}")
    module = json.loads((out / "names.json").read_text())["modules"]["eo_equiv_top"]

    # Whole wires where registers drive every bit, single bits otherwise
    owner = {}
    # The registers R names win over other names of the same bits
    wanted = {f"u_{copy}.{name}" for name in preferred for copy in ("gold", "gate")}
    inside = sorted(module["netnames"].items(),
                    key=lambda item: (item[0] not in wanted,
                                      not item[0].startswith(("u_gold.", "u_gate."))))
    for name, net in inside:
        if not net.get("hide_name"):
            for index, bit in enumerate(net["bits"]):
                if isinstance(bit, int):
                    owner.setdefault(bit, (name, index))
    driven = {}
    memories = set()
    for cell in module["cells"].values():
        if "dff" in cell["type"]:
            for bit in cell["connections"]["Q"]:
                if bit not in owner:
                    raise SystemExit("a register bit has no public name")
                name, index = owner[bit]
                driven.setdefault(name, set()).add(index)
        elif cell["type"].startswith("$mem"):
            memories.add(cell["parameters"]["MEMID"].lstrip("\\"))
    registers = set()
    for name, indices in driven.items():
        width = len(module["netnames"][name]["bits"])
        if len(indices) == width:
            registers.add(name)
        else:
            registers.update(f"{name}#{index}" for index in indices)
    # Registers and RAMs of the gate copy that read a listed register
    readers = {}
    for cell in module["cells"].values():
        for port, bits in cell["connections"].items():
            if cell["port_directions"].get(port) == "input":
                for bit in bits:
                    readers.setdefault(bit, []).append(cell)
    seen, front = set(), []
    for name in preferred:
        front += [bit for bit in module["netnames"][f"u_gate.{name}"]["bits"] if isinstance(bit, int)]
    reached = set()
    while front:
        bit = front.pop()
        if bit in seen:
            continue
        seen.add(bit)
        for cell in readers.get(bit, []):
            if "dff" in cell["type"]:
                reached.update(owner[output][0] for output in cell["connections"]["Q"])
            elif cell["type"].startswith("$mem"):
                reached.add(cell["parameters"]["MEMID"].lstrip("\\"))
            else:
                for port, bits in cell["connections"].items():
                    if cell["port_directions"].get(port) == "output":
                        front += [out for out in bits if isinstance(out, int)]
    fanout = {name[len("u_gate."):] for name in reached if name.startswith("u_gate.")}

    gold = sorted(name[len("u_gold."):] for name in registers | memories
                  if name.startswith("u_gold."))
    gate = {name[len("u_gate."):] for name in registers | memories if name.startswith("u_gate.")}
    missing = [name for name in gold if name not in gate]
    if missing or len(gate) != len(gold):
        raise SystemExit(f"state of the copies differs: {missing[:5]}")
    return gold, fanout


def relation(names, exceptions):
    clauses = []
    for name in names:
        if name in exceptions:
            for part, condition in exceptions[name]:
                gold = part.replace("@", f"[u_gold.{name}]")
                gate = part.replace("@", f"[u_gate.{name}]")
                clauses.append(f"(or (= {gold} {gate}) {condition})")
        elif "#" in name:
            wire, index = name.split("#")
            clauses.append(f"(= ((_ extract {index} {index}) [u_gold.{wire}]) "
                           f"((_ extract {index} {index}) [u_gate.{wire}]))")
        else:
            clauses.append(f"(= [u_gold.{name}] [u_gate.{name}])")
    return clauses


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--id", required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--solver")
    parser.add_argument("--loosen", nargs="*", metavar="REGISTER")
    args = parser.parse_args()

    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    status = out / "status"
    if status.exists():
        status.unlink()

    _, _, rows = read_table()
    row = next((row for row in rows if row["id"] == args.id), None)
    if row is None or args.id not in EQUIVALENCE:
        raise SystemExit(f"no equivalence set up for {args.id}")
    proof = EQUIVALENCE[args.id]
    exceptions = proof.differ
    # Vacuity check with the listed conditions made true, fields held equal stay so
    if args.loosen is not None:
        loose = args.loosen or list(exceptions)
        exceptions = {name: [(part, "true" if name in loose and condition != "false"
                              else condition)
                             for part, condition in parts]
                      for name, parts in exceptions.items()}
    solver = args.solver or SOLVER.get(args.id, "boolector")

    gold_files = [ROOT / name for name in design_files()]
    gate_files, line = make_gate(row, out)
    (out / "eo_equiv_top.sv").write_text(MITER)
    names, fanout = state_names(out, gold_files, gate_files, exceptions)
    unknown = [name for name in exceptions if name not in names]
    if unknown:
        raise SystemExit(f"registers not found: {unknown}")

    # Induction step
    invariants = [f"assert {clause}" for clause in proof.invariants]
    lines = ["initial"] + [f"assume {clause}" for clause in relation(names, exceptions)]
    lines += [f"assume {clause}" for clause in proof.invariants]
    lines += [f"assert (= [gold_{name}] [gate_{name}])" for name in OUTPUTS]
    # Registers outside the one-cycle fanout of the listed ones have the
    # same next-state logic and equal inputs in both copies
    touched = [name for name in names if name in exceptions or name.split("#")[0] in fanout]
    lines += ["state 1"] + [f"assert {clause}" for clause in relation(touched, exceptions)]
    (out / "step.smtc").write_text("\n".join(lines + invariants) + "\n")
    runs = ["step"]

    # Base after a reset from any state the copies share, where only the
    # registers behind the mutated line can differ one cycle later
    if proof.invariants:
        lines = ["initial"] + [f"assume {clause}" for clause in relation(names, {})]
        lines += ["assume (not [rst_n])", "state 1"]
        lines += [f"assert {clause}" for clause in relation(touched, exceptions)]
        (out / "base.smtc").write_text("\n".join(lines + invariants) + "\n")
        runs.append("base")

    files = gold_files + gate_files + [out / "eo_equiv_top.sv"]
    targets = [file.relative_to(out) if file.is_relative_to(out) else file.relative_to(ROOT)
               for file in files]
    sources = " ".join(str(target) for target in targets)
    file_lines = [f"{target} {file}" for target, file in zip(targets, files)]
    failed = []
    for name in runs:
        (out / f"{name}.sby").write_text(
            "[options]\nmode bmc\n"
            f"depth 2\nsmtc {name}.smtc\n\n"
            f"[engines]\nsmtbmc {solver}\n\n"
            "[script]\n"
            f"read_slang {sources} --top eo_equiv_top\n"
            "prep -top eo_equiv_top\n"
            "flatten\n"
            + "".join(f"connect -set u_{copy}.u_rx.g_port[{port}].u_port.header_good "
                      f"header_oracle[{port}]\n"
                      for copy in ("gold", "gate") for port in range(PORTS)) +
            "memory_nordff\n"
            "memory_map\n"
            "opt_clean\n"
            "setundef -undriven -zero\n\n"
            "[files]\n" + "\n".join(file_lines) + f"\n{name}.smtc {out / name}.smtc\n")
        if run(["sby", "-f", "-d", str(out / name), str(out / f"{name}.sby")],
               out / f"{name}.log", out) != 0:
            failed.append(name)

    verdict = f"FAIL ({' and '.join(failed)})" if failed else "PASS"
    detail = ("inductive relation from any reset, unbounded" if proof.invariants
              else "inductive relation, unbounded")
    status.write_text(f"{verdict} {args.id} line {line}: {detail}\n")
    print(status.read_text().strip())
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
