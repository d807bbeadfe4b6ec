#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_mutant_equiv.py : sequential equivalence of a reset-value mutant
# ----------------------------------------------------------------------------
"""Prove that a mutant of dv/mutants/mutants.tsv cannot be seen at the pins.

The mutant is applied to a copy of rtl/ under the output folder, every module
of the copy gets the suffix _gate, and both element copies (proof size) are
placed side by side in a miter that asserts equal outputs in every cycle. The
two copies start from the same arbitrary state.

induction  Relation R holds in state 0, which leaves every register and RAM
           of the two copies equal except the listed ones, each of which may
           differ only while its condition holds. The run checks equal
           outputs in state 0 and R in state 1, so R is inductive and the
           outputs agree in every cycle after power-up (unbounded).
reset      Reset is asserted in state 0 only. The run checks equal outputs
           up to DEPTH and that every register and RAM agree again in state
           DEPTH, after which the copies cannot differ until the next reset.
           Resets closer together than DEPTH cycles are not covered.

The verdict is written to OUT/status as PASS or FAIL with a reason.
"""

import argparse
import json
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from eo_run_mutants import locate, mutate, read_table  # noqa: E402

PORTS = 4

# Per mutant: method, depth and the registers R lets differ with their condition
RX = "u_rx.g_port[{port}].u_port."
EQUIVALENCE = {
    "M03": ("induction", 2, {
        f"{RX.format(port=port)}tag_position_q": [
            (f"((_ extract {entry * 20 + 19} {entry * 20}) @)",
             f"(= ((_ extract {entry} {entry}) [u_gold.{RX.format(port=port)}tag_valid_q]) #b0)")
            for entry in range(4)]
        for port in range(PORTS)}),
    "M04": ("induction", 2, {
        f"{RX.format(port=port)}cell_present": [
            ("@", "(= [u_gold.u_timer.cycle_q] #b000)")]
        for port in range(PORTS)}),
    "M08": ("induction", 2, {
        "u_calendar.host_passed_q": [("@", "(= [u_gold.u_calendar.host_state_q] #b00)")]}),
    "M11": ("reset", 24, {"u_crossbar.first_select_q": []}),
    "M17": ("induction", 2, {
        "u_csr.u_counters.sum_q": [("@", "(not (= [u_gold.u_csr.state_q] #b100))")]}),
}

OUTPUTS = ["tx_valid", "tx_data", "prdata", "pready", "pslverr", "irq"]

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


def state_names(out, gold_files, gate_files, preferred, transitive):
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
    # Registers and RAMs of the gate copy whose next value depends on a
    # listed register within one cycle, or within any number with transitive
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
                reached.add(owner[cell["connections"]["Q"][0]][0])
                if transitive:
                    front += [out for out in cell["connections"]["Q"] if isinstance(out, int)]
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
    parser.add_argument("--solver", default="yices")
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
    method, depth, exceptions = EQUIVALENCE[args.id]

    gold_files = [ROOT / name for name in design_files()]
    gate_files, line = make_gate(row, out)
    (out / "eo_equiv_top.sv").write_text(MITER)
    names, fanout = state_names(out, gold_files, gate_files, exceptions, method == "reset")
    unknown = [name for name in exceptions if name not in names]
    if unknown:
        raise SystemExit(f"registers not found: {unknown}")

    # Constraints on states by number
    clauses = relation(names, exceptions if method == "induction" else {})
    lines = ["initial"] + [f"assume {clause}" for clause in clauses]
    pins = [f"(= [gold_{name}] [gate_{name}])" for name in OUTPUTS]
    if method == "induction":
        lines += [f"assert {clause}" for clause in pins]
        # Registers outside the one-cycle fanout of the listed ones have the
        # same next-state logic and equal inputs in both copies
        touched = [name for name in names if name in exceptions or
                   name.split("#")[0] in fanout]
        lines += ["state 1"] + [f"assert {clause}" for clause in relation(touched, exceptions)]
    else:
        lines += ["assume (not [rst_n])", "always 1", "assume [rst_n]", "always"]
        lines += [f"assert {clause}" for clause in pins]
        # Registers the mutated one never reaches cannot differ
        touched = [name for name in names if name in exceptions or
                   name.split("#")[0] in fanout]
        lines += [f"state {depth - 1}"] + [f"assert {clause}" for clause in relation(touched, {})]
    (out / "equiv.smtc").write_text("\n".join(lines) + "\n")

    files = gold_files + gate_files + [out / "eo_equiv_top.sv", out / "equiv.smtc"]
    targets = [file.relative_to(out) if file.is_relative_to(out) else file.relative_to(ROOT)
               for file in files]
    sources = " ".join(str(target) for target in targets[:-1])
    file_lines = [f"{target} {file}" for target, file in zip(targets, files)]
    (out / "equiv.sby").write_text(
        "[options]\nmode bmc\n"
        f"depth {depth}\nsmtc equiv.smtc\n\n"
        f"[engines]\nsmtbmc {args.solver}\n\n"
        "[script]\n"
        f"read_slang {sources} --top eo_equiv_top\n"
        "prep -top eo_equiv_top\n"
        "flatten\n"
        "memory_nordff\n"
        "memory_map\n"
        "opt_clean\n"
        "setundef -undriven -zero\n\n"
        "[files]\n" + "\n".join(file_lines) + "\n")

    result = run(["sby", "-f", "-d", str(out / "run"), str(out / "equiv.sby")], out / "sby.log",
                 out)
    verdict = "PASS" if result == 0 else "FAIL"
    detail = {"induction": "inductive relation, unbounded",
              "reset": f"reset in cycle 0, equal state at depth {depth}"}[method]
    status.write_text(f"{verdict} {args.id} line {line}: {detail}\n")
    print(status.read_text().strip())
    return 0 if result == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
