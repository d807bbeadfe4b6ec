#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_run_mutants.py : apply each mutant to a copy and run its test
# ----------------------------------------------------------------------------
"""Run the deliberate one-line bugs of a mutant table.

Each mutant is applied to its own copy of the sources under BUILD/mutants and
run against the test named in its row. A mutant is killed when that test
ends in FAIL, which includes an assertion stop and the testbench's cycle
watchdog. A build error or a timeout is reported and counts as
not killed, and only a test whose own log in the main tree ends in PASS can
kill. A row whose test reads equiv:ID counts when the equivalence proof of
that mutant passed, and a row that reads survivor or waived is a known
issue, reported and counted but neither a pass nor a failure.

The line of a mutant is found by its old text, compared with whitespace
and comments left out, so the formatter's column alignment does not break a
row, and on such a line the new text replaces the code whole. The recorded
line number only picks the nearest match when the text stands more than
once, so edits above the line do not break the row. A row whose text is
no longer in the file fails as "line gone". It then keeps its ID and fault
and moves to the line that now does the same job: the old text becomes that
line and the new text the same fault on it.

With --id and --result one mutant is run and its outcome written to a file,
so make can run the mutants in parallel with the cases, and --summary then
reads those files. With --find, each row whose test is '-' is run against the
candidate tests in order and the first test that kills it is written back,
and --trial runs rows against another test without changing the table.

--table picks the table, the element's by default. The fabric adapter's
table names unit:NAME for a unit testbench run (build/fa_unit/NAME.log) and
dpll:SIZE/CASE for a clock recovery testbench case
(build/fa_dpll/results/SIZE/CASE.log), and its mutants are worked on under
BUILD/fa_mutants.
"""

import argparse
import os
import shutil
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
COPIED = ("rtl", "dv", "syn", "sw", "Makefile")

# A repeated text is taken only when it stands alone this near the
# recorded line
NEAR_LINES = 50

# Candidates in order of run time, shortest first
TOP_CANDIDATES = ["proof:basic", "full:registers", "full:port_reset", "full:crc_delineation",
                  "full:gap", "full:skew_limit", "full:full_port", "full:switch_wrap",
                  "full:drain", "full:rst_n", "full:switch_last_slot", "full:basic",
                  "full:engine_demand_error"]
ENGINE_CANDIDATES = ["engine:proof_seed1", "engine:seed1", "engine:single_perm",
                     "engine:row_over", "engine:column_over", "engine:seed3_abort",
                     "engine:zero", "engine:full_port"]
CREDIT_CANDIDATES = ["sched:proof_random_1", "sched:proof_contention_1", "sched:proof_reset_1",
                     "sched:proof_errors_1", "sched:random_1", "sched:lead_min_1",
                     "sched:lead_max_1", "sched:ports_1", "full:credit_pool"]
UNIT_CANDIDATES = {
    "engine":   ENGINE_CANDIDATES + TOP_CANDIDATES,
    "spreader": ENGINE_CANDIDATES + TOP_CANDIDATES,
    "credit":   CREDIT_CANDIDATES + TOP_CANDIDATES,
}

# Adapter candidates: the runs whose testbench holds the unit, shortest first
FA_RECEIVE = ["unit:receive_proof", "unit:receive_full"]
FA_INGRESS = ["unit:ingress_proof_1", "unit:ingress_proof_2", "unit:ingress_proof_3",
              "unit:ingress_load_2", "unit:ingress_full_1", "unit:ingress_full_2"]
FA_EGRESS = ["unit:egress_proof", "unit:egress_full"]
FA_DPLL_CASES = ["acquire_track", "lock_unlock", "clamp", "every_cycle", "field_extremes",
                 "forced_waits", "holdover", "reset_traffic", "shadow", "thresholds",
                 "random_long"]
FA_DPLL = [f"dpll:{size}/{case}" for size in ("proof", "full") for case in FA_DPLL_CASES]
FA_UNIT_CANDIDATES = {
    "timer":       FA_RECEIVE,
    "link_rx":     FA_RECEIVE,
    "slot_maps":   ["unit:slot_maps_proof", "unit:slot_maps_full"],
    "ingress":     FA_INGRESS,
    "segmenter":   FA_INGRESS,
    "reassembler": FA_EGRESS,
    "playout":     FA_EGRESS,
    "dpll":        FA_DPLL,
    "csr":         ["unit:csr_proof", "unit:csr_full"],
}


class Profile:
    """What a table's rows need: work folder, case links, candidates, setup."""

    def __init__(self, folder, links, candidates, default, setup):
        self.folder = folder
        self.links = links
        self.candidates = candidates
        self.default = default
        self.setup = setup


PROFILES = {
    "dv/mutants/mutants.tsv": Profile(
        "mutants", ["cases"], UNIT_CANDIDATES, TOP_CANDIDATES,
        ["build/cases/full/.generated", "build/cases/proof/.generated"]),
    "dv/adapter/mutants/mutants.tsv": Profile(
        "fa_mutants", ["fa_unit/cases", "fa_dpll/cases"], FA_UNIT_CANDIDATES, [],
        ["fa-unit-cases", "fa-dpll-cases"]),
}


def profile_of(table):
    try:
        name = str(table.resolve().relative_to(ROOT))
    except ValueError:
        name = str(table)
    return PROFILES.get(name, PROFILES["dv/mutants/mutants.tsv"])

# Outcome names in the count line
LABELS = {"proved": "proved equivalent", "survivor": "surviving"}

# ============================================================================
# Table
# ============================================================================


def read_table(table):
    lines = table.read_text().splitlines()
    notes = [line for line in lines if line.startswith("#")]
    body = [line for line in lines if line and not line.startswith("#")]
    header = body[0].split("\t")
    return notes, header, [dict(zip(header, line.split("\t"))) for line in body[1:]]


def write_table(table, notes, header, rows):
    text = notes + ["\t".join(header)] + ["\t".join(row[key] for key in header) for row in rows]
    table.write_text("\n".join(text) + "\n")


def log_target(test):
    kind, name = test.split(":", 1)
    if kind in ("full", "proof"):
        return f"build/results/{kind}/{name}.log"
    if kind == "equiv":
        return f"build/equiv/{name}/status"
    if kind == "sched":
        return f"build/sched_results/{name}.log"
    if kind == "unit":
        return f"build/fa_unit/{name}.log"
    if kind == "dpll":
        return f"build/fa_dpll/results/{name}.log"
    return f"build/engine_results/{name}.log"


# ============================================================================
# Mutant line
# ============================================================================


def code_of(text):
    return " ".join(text.split("//")[0].split())


def locate(lines, row):
    """Line number of the row's old text, or None and the reason.

    A text that stands once in the file is taken wherever it is. A repeated
    text is taken at the recorded line, or else only when a single match
    lies within NEAR_LINES of it. The nearest of several matches is never
    guessed, because repeated lines (reset branches, for one) move together.
    """
    recorded = int(row["line"])
    wanted = code_of(row["old"])
    matches = [number for number, text in enumerate(lines, 1) if code_of(text) == wanted]
    if not matches:
        return None, f"line gone: '{row['old']}' is no longer in {row['file']}{elsewhere(row)}"
    if len(matches) == 1 or recorded in matches:
        return (matches[0] if len(matches) == 1 else recorded), None
    near = [number for number in matches if abs(number - recorded) <= NEAR_LINES]
    if len(near) == 1:
        return near[0], None
    places = ", ".join(str(number) for number in matches)
    return None, (f"line ambiguous: '{row['old']}' stands at lines {places} of {row['file']}, "
                  f"not alone within {NEAR_LINES} lines of line {recorded}")


def elsewhere(row):
    """Where else in the file's folder the old text stands, as a hint for the table."""
    wanted = code_of(row["old"])
    folder = (ROOT / row["file"]).parent
    places = [f"{path.relative_to(ROOT)}:{number}" for path in sorted(folder.glob("*.sv"))
              for number, text in enumerate(path.read_text().splitlines(), 1)
              if code_of(text) == wanted and str(path.relative_to(ROOT)) != row["file"]]
    return f" (the same text stands at {', '.join(places)})" if places else ""


def mutate(text, row):
    code = text.split("//")[0].strip()
    if code == row["old"]:
        return text.replace(row["old"], row["new"], 1)

    # Reformatted line: the new text replaces the code and keeps the indent
    indent = text[:len(text) - len(text.lstrip())]
    comment = "  //" + text.split("//", 1)[1].rstrip("\n") if "//" in text else ""
    return f"{indent}{row['new']}{comment}\n"


def find_line(row):
    """Lines of the row's file and the mutant's line number, or the reason."""
    origin = ROOT / row["file"]
    if not origin.exists():
        return None, None, f"line gone: {row['file']} no longer exists"
    lines = origin.read_text().splitlines(keepends=True)
    number, problem = locate(lines, row)
    return lines, number, problem


def prepare(row, build, profile):
    """Copy of the sources with the mutant applied, or None and the reason."""
    lines, number, problem = find_line(row)
    if problem:
        return None, None, problem

    work = build / profile.folder / row["id"]
    source = work / "src"
    if source.exists():
        shutil.rmtree(source)
    source.mkdir(parents=True)
    for name in COPIED:
        if (ROOT / name).is_dir():
            shutil.copytree(ROOT / name, source / name,
                            ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(ROOT / name, source / name)
    (source / "build").mkdir()
    for link in profile.links:
        (source / "build" / link).parent.mkdir(parents=True, exist_ok=True)
        (source / "build" / link).symlink_to((build / link).resolve())

    lines[number - 1] = mutate(lines[number - 1], row)
    (source / row["file"]).write_text("".join(lines))
    return source, number, None


# ============================================================================
# Runs
# ============================================================================


def run_test(source, test, timeout):
    environment = dict(os.environ)
    environment.setdefault("CCACHE_DIR", str((ROOT / "build" / "ccache").resolve()))
    target = log_target(test)

    # The copy builds with the caller's COVERAGE setting, which make passes
    # on, so its compiles hit the cache of the main build. A timeout kills
    # the whole process group, so no simulator is left behind.
    command = ["make", "-C", str(source), target, "BUILD=build"]
    with open(source / "make.log", "w") as output:
        process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT,
                                   env=environment, start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"

    log = source / target
    if not log.exists():
        return "build error" if status else "no log"
    verdict = log.read_text().strip().splitlines()[-1]
    # The logs mark a wall-clock stop and a testbench that did not build,
    # neither of which is a kill
    if "timed out" in verdict or "status 124" in verdict:
        return "timeout"
    if "build error" in verdict:
        return "build error"
    return "killed" if verdict.startswith("FAIL") else "survived"


def baseline_passes(test):
    log = ROOT / log_target(test)
    if not log.exists():
        return False
    lines = log.read_text().strip().splitlines()
    return bool(lines) and lines[-1].startswith("PASS")


def proved(test):
    status = ROOT / log_target(test)
    return status.exists() and status.read_text().split()[:1] == ["PASS"]


def settle(outcome, detail):
    """Final outcome once the baselines and equivalence proofs are known."""
    if outcome == "killed" and not baseline_passes(detail):
        return "no baseline"
    if outcome == "equivalence":
        return "proved" if proved(detail) else "not proved"
    return outcome


def run_row(row, build, profile, find, timeout, check_baseline=True, trial=None):
    """Outcome of one row as (outcome, detail, line number)."""
    if trial:
        row = dict(row, test=trial)

    # Rows that are not run only need their line
    if row["test"] in ("survivor", "waived") or row["test"].startswith("equiv:"):
        _lines, number, problem = find_line(row)
        if problem:
            return problem.split(":")[0], problem, None
        moved = number if number != int(row["line"]) else None
        if row["test"] == "survivor":
            return "survivor", "no test kills it, listed as a known issue", moved
        if row["test"] == "waived":
            return "waived", "reason in the table notes", moved
        return "equivalence", row["test"], moved

    source, number, problem = prepare(row, build, profile)
    if problem:
        return problem.split(":")[0], problem, None
    moved = number if number != int(row["line"]) else None
    if row["test"] != "-":
        tests = [row["test"]]
    elif find:
        tests = profile.candidates.get(row["unit"], profile.default)
    else:
        return "untested", "no catching test recorded", moved

    outcome = "survived"
    for test in tests:
        # A kill counts only against a test that passes on the sources as they are
        if check_baseline and not baseline_passes(test):
            if not find:
                return "no baseline", test, moved
            continue
        outcome = run_test(source, test, timeout)
        if outcome == "killed":
            return "killed", test, moved
        if outcome in ("build error", "timeout", "no log"):
            return outcome, test, moved
    return outcome, ",".join(tests), moved


# ============================================================================
# Results
# ============================================================================


def result_path(build, profile, identity):
    return build / profile.folder / f"{identity}.result"


def write_result(path, outcome, detail, moved):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(f"{outcome}\t{detail}\t{moved or ''}\n")


def read_result(path):
    if not path.exists():
        return "no result", f"{path} is missing", None
    fields = path.read_text().rstrip("\n").split("\t")
    if len(fields) != 3:
        return "no result", f"{path} is unreadable", None
    outcome, detail, moved = fields
    return outcome, detail, int(moved) if moved else None


def report(table, rows, outcomes, update_lines, passing=("killed", "proved"),
           known=("survivor", "waived")):
    tally = {outcome: 0 for outcome in passing + known}
    passed = 0
    failed = 0
    for row in rows:
        outcome, detail, moved = outcomes[row["id"]]
        note = f" (line {row['line']} is now {moved})" if moved else ""
        print(f"{row['id']} {row['unit']:9s} {outcome:14s} {detail}{note}")
        if moved and update_lines:
            row["line"] = str(moved)
        tally[outcome] = tally.get(outcome, 0) + 1
        if outcome in passing:
            passed += 1
        elif outcome not in known:
            failed += 1
    gone = [row["id"] for row in rows if outcomes[row["id"]][0] == "line gone"]
    if gone:
        print(f"line gone in {' '.join(gone)}: move these rows of {table.name} to the lines "
              "that now do their job")

    # Every row is counted once, so the counts add up to the rows of the table.
    # Waived and surviving rows are neither passes nor failures.
    counts = ", ".join(f"{count} {LABELS.get(outcome, outcome)}"
                       for outcome, count in tally.items())
    print(f"{len(rows)} mutants: {counts}")
    print(f"{passed} passed, {failed} failed")
    return failed


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append")
    parser.add_argument("--id", action="append")
    parser.add_argument("--result", type=Path, help="with one --id, write its outcome here")
    parser.add_argument("--summary", action="store_true",
                        help="report the outcomes written by --result runs")
    parser.add_argument("--find", action="store_true")
    parser.add_argument("--trial", help="run the chosen rows against this test instead, "
                                        "without changing the table")
    parser.add_argument("--check", action="store_true",
                        help="only find every row's line, without building")
    parser.add_argument("--update-lines", action="store_true",
                        help="write moved line numbers back to the table")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--build", type=Path, default=ROOT / "build")
    parser.add_argument("--table", type=Path, default=TABLE)
    args = parser.parse_args()

    profile = profile_of(args.table)
    notes, header, rows = read_table(args.table)
    chosen = [row for row in rows if (not args.unit or row["unit"] in args.unit) and
              (not args.id or row["id"] in args.id) and (not args.find or row["test"] == "-")]
    if args.id and len(chosen) != len(set(args.id)):
        missing = set(args.id) - {row["id"] for row in chosen}
        print(f"no row {' '.join(sorted(missing))} in {args.table.name}")
        return 1

    if args.check:
        outcomes = {}
        for row in chosen:
            _lines, number, problem = find_line(row)
            moved = number if number and number != int(row["line"]) else None
            outcomes[row["id"]] = (problem.split(":")[0], problem, None) if problem \
                else ("found", f"{row['file']}:{number}", moved)
        failed = report(args.table, chosen, outcomes, args.update_lines, passing=("found",),
                        known=())
        if args.update_lines:
            write_table(args.table, notes, header, rows)
        return 0 if failed == 0 else 1

    # One mutant for make, whose baseline is checked in the summary
    if args.result:
        if len(chosen) != 1:
            print("--result takes exactly one --id")
            return 1
        outcome, detail, moved = run_row(chosen[0], args.build, profile, False, args.timeout,
                                         check_baseline=False)
        write_result(args.result, outcome, detail, moved)
        print(f"{chosen[0]['id']} {outcome} {detail}")
        return 0

    if args.summary:
        outcomes = {}
        for row in chosen:
            outcome, detail, moved = read_result(result_path(args.build, profile, row["id"]))
            outcomes[row["id"]] = (settle(outcome, detail), detail, moved)
    else:
        subprocess.run(["make", "-C", str(ROOT)] + profile.setup, check=True, capture_output=True)
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            results = list(pool.map(
                lambda row: run_row(row, args.build, profile, args.find, args.timeout,
                                    trial=args.trial), chosen))
        outcomes = {row["id"]: (settle(outcome, detail), detail, moved)
                    for row, (outcome, detail, moved) in zip(chosen, results)}
        if args.find:
            for row in chosen:
                outcome, detail, _moved = outcomes[row["id"]]
                if outcome == "killed" and row["test"] == "-":
                    row["test"] = detail

    failed = report(args.table, chosen, outcomes, args.update_lines)
    if args.find or args.update_lines:
        write_table(args.table, notes, header, rows)
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
