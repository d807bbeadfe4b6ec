#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_fa_dpll_sensitivity.py : cases against deliberately wrong expectations
# ----------------------------------------------------------------------------
"""Each variant changes one rule of the reference model in this process only,
writes one case's files with it and runs the testbench on them. A unit that
passes the case must fail every variant, which shows that the case reaches
the rule. Run it only on a unit that passes the cases as they are."""

import argparse
import subprocess
import sys
from pathlib import Path

import eo_fa_dpll_gen as gen

model = gen.dpll_model


# ============================================================================
# Variants
# ============================================================================

def truncating_round():
    model.round_shift = lambda value, shift: value >> shift


def short_shadow():
    model.SHADOW_WINDOW = 5


def late_thresholds():
    gen.THRESHOLD_READ = 6


def early_lock_cells():
    gen.LOCK_CELLS_READ = 5


def last_slot_of_sample():
    model.LAST_SLOT_WRITE = 0


def late_holdover_request():
    model.HOLDOVER_REQUEST = 3


def long_discard():
    original = model.Dpll.timer_load

    def timer_load(self, cycle, value):
        original(self, cycle, value)
        self.discards = [(channel, first - 1, last) if first == cycle - 7 else
                         (channel, first, last) for channel, first, last in self.discards]
    model.Dpll.timer_load = timer_load


def acquisition_three_ahead():
    original = model.ChannelState.write

    def write(self, cycle, phase, integral):
        if integral & model.EXTENSION_MASK == 0 and self.mode != model.MODE_TRACK:
            phase -= integral >> model.EXTENSION_BITS
        original(self, cycle, phase, integral)
    model.ChannelState.write = write


# Variant, case and size
VARIANTS = [
    (truncating_round, "shadow", "proof"),
    (short_shadow, "shadow", "proof"),
    (late_thresholds, "thresholds", "proof"),
    (early_lock_cells, "thresholds", "proof"),
    (last_slot_of_sample, "holdover", "proof"),
    (late_holdover_request, "holdover", "full"),
    (long_discard, "forced_waits", "proof"),
    (acquisition_three_ahead, "acquire_track", "full"),
]


def main(argv=None):
    parser = argparse.ArgumentParser(description="Clock recovery case sensitivity")
    parser.add_argument("--variant", help="run one variant in this process")
    parser.add_argument("--build", required=True, help="testbench build folder, holding "
                        "tb_proof and tb_full")
    parser.add_argument("--out", required=True, help="folder for the variant files")
    args = parser.parse_args(argv)

    if args.variant is None:
        # Each variant runs in a process of its own, so no change outlives it
        caught = missed = 0
        for variant, case, size in VARIANTS:
            result = subprocess.run([sys.executable, __file__, "--variant", variant.__name__,
                                     "--build", args.build, "--out", args.out],
                                    capture_output=True, text=True)
            line = (result.stdout.strip().splitlines() or ["no result"])[-1]
            print(line)
            if line.startswith("caught"):
                caught += 1
            else:
                missed += 1
        print(f"{caught} passed, {missed} failed")
        return 0 if missed == 0 else 1

    variant, case, size = next(entry for entry in VARIANTS
                               if entry[0].__name__ == args.variant)
    variant()
    out = Path(args.out) / variant.__name__
    try:
        gen.generate(case, size, out)
    except gen.CaseError as error:
        print(f"missed {variant.__name__}: {case} refused ({error})")
        return 1
    testbench = Path(args.build) / f"tb_{size}" / "Veo_fa_dpll_tb"
    run = subprocess.run([str(testbench), f"+name={variant.__name__}",
                          f"+stim={out}/{case}.stim", f"+exp={out}/{case}.exp",
                          "+verilator+rand+reset+2", "+verilator+quiet"],
                         capture_output=True, text=True)
    verdicts = [line for line in run.stdout.splitlines() if line.startswith(("PASS", "FAIL"))]
    verdict = verdicts[-1] if verdicts else "no verdict"
    if verdict.startswith("FAIL") and "mismatches" in verdict:
        print(f"caught {variant.__name__} with {size}/{case}: {verdict}")
        return 0
    print(f"missed {variant.__name__} with {size}/{case}: {verdict}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
