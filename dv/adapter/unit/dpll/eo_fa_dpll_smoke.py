#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_fa_dpll_smoke.py : clock recovery smoke vectors and their check
# ----------------------------------------------------------------------------

import argparse
import math
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import eo_fa_dpll_model as model  # noqa: E402

STATE_WRITE = model.STATE_WRITE
COUNT_MASK = model.COUNT_MASK
FRACTION_BITS = model.FRACTION_BITS


def time_width(slots):
    return min(19 + (slots - 1).bit_length(), 24)


# ============================================================================
# Scenario
# ============================================================================


class Source:
    """One channel's far client: word k is accepted in cycle start + ceil(k / rate)."""

    def __init__(self, rng, nominal):
        self.rate = nominal * (1 + rng.uniform(-50e-6, 50e-6)) / (1 << FRACTION_BITS)
        self.start = rng.randrange(0, 40)

    def accepted(self, cycle):
        """Words accepted up to cycle and the cycle of the last of them."""
        if cycle < self.start:
            return 0, None
        count = math.floor((cycle - self.start) * self.rate) + 1
        return count, self.start + math.ceil((count - 1) / self.rate)


class Scenario:

    def __init__(self, seed, channels, slots, cycles):
        self.rng = rng = random.Random(seed)
        self.channels = channels
        self.slots = slots
        self.cycles = cycles
        self.bits = time_width(slots)
        self.dpll = model.Dpll(channels=channels, timestamp_bits=self.bits)
        glob = self.dpll.globals
        glob.lock_cells = rng.randrange(2, 9)
        glob.holdover_slots = rng.randrange(24, 64)
        self.sources = []
        for config in self.dpll.configs:
            config.delay = rng.randrange(1200, 2400)
            config.nominal = model.rate_to_raw(rng.uniform(0.02, 0.3))
            config.range = config.nominal // 10000
            config.set_shifts(rng.randrange(4, 8), rng.randrange(17, 24))
            self.sources.append(Source(rng, config.nominal))

        # Forced waits
        self.loads = {}
        for _ in range(rng.randrange(1, 3)):
            cycle = rng.randrange(cycles // 4, cycles - 200)
            self.loads[cycle] = None
        self.disabled = [set() for _ in range(channels)]
        for channel in range(channels):
            if rng.random() < 0.6:
                first = rng.randrange(200, cycles - 200)
                last = first + rng.randrange(0, 40)
                self.disabled[channel].update(range(first, last + 1))
                self.dpll.disable(channel, first, last)
        for cycle in sorted(self.loads):
            value = (self.dpll.time(cycle + 1) + rng.randrange(-3000, 3000)) % (1 << self.bits)
            self.loads[cycle] = value
            self.dpll.timer_load(cycle, value)

        # Silent stretches that run into holdover
        self.silent = []
        for channel in range(channels):
            if rng.random() < 0.7:
                first = rng.randrange(300, cycles - 1000)
                length = glob.holdover_slots * 8 + rng.randrange(-80, 900)
                self.silent.append((channel, first, first + length))

        self.calendar = [[rng.randrange(channels) for _ in range(slots)] for _ in range(2)]

    def quiet(self, channel, cycle):
        return any(c == channel and first <= cycle <= last for c, first, last in self.silent)

    def run(self):
        rng = self.rng
        dpll = self.dpll
        acquired_at = [None] * self.channels
        lost_at = [-1] * self.channels
        seen_events = 0
        stimulus = {}
        results = []
        for cycle in range(60, self.cycles - 20):
            # Candidate sample of this cycle
            phase = cycle % 8
            channel = None
            if phase in (1, 2) and rng.random() < 0.7:
                channel = self.calendar[phase - 1][(cycle // 8) % self.slots]
            elif rng.random() < 0.03:
                channel = rng.randrange(self.channels)
            if channel is None or self.quiet(channel, cycle):
                continue
            check = cycle - 1
            if check in self.disabled[channel]:
                continue

            # Far counts
            source = self.sources[channel]
            accepted = cycle - 130 - rng.randrange(0, 12)
            count, last = source.accepted(accepted)
            if count == 0:
                continue

            # Reassembler: losses at the end of the cycles before the check
            dpll.advance(cycle)
            for event in dpll.events[seen_events:]:
                if event.kind == "reacquire" and event.cycle != acquired_at[event.channel]:
                    lost_at[event.channel] = max(lost_at[event.channel], event.cycle)
            seen_events = len(dpll.events)
            for load in self.loads:
                if load < check:
                    for target in range(self.channels):
                        lost_at[target] = max(lost_at[target], load)
            earlier = [c for c in self.disabled[channel] if c < check]
            if earlier:
                lost_at[channel] = max(lost_at[channel], max(earlier))
            acquire = acquired_at[channel] is None or acquired_at[channel] <= lost_at[channel]
            if acquire:
                acquired_at[channel] = check
                if check in self.loads:
                    lost_at[channel] = check

            timestamp = dpll.time(last)
            roll = rng.random()
            if roll < 0.01:
                count += rng.randrange(3000, 9000)
            elif roll < 0.03:
                timestamp += rng.choice((-1, 1)) * rng.randrange(40, 200)
            elif roll < 0.2:
                timestamp += rng.randrange(-2, 3)
            received = count & COUNT_MASK
            timestamp %= 1 << self.bits
            results.append(dpll.sample(cycle, channel, received, timestamp, acquire=acquire))
            stimulus[cycle] = (channel, int(acquire), received, timestamp)
        dpll.advance(self.cycles)
        return stimulus, results

    # ========================================================================
    # Files
    # ========================================================================

    def write(self, directory, stimulus, results):
        glob = self.dpll.globals
        with open(os.path.join(directory, "config.txt"), "w") as out:
            out.write(f"{glob.lock_threshold:x} {glob.unlock_threshold:x} "
                      f"{glob.reacquire_threshold:x} {glob.lock_cells:x} "
                      f"{glob.holdover_slots:x}\n")
            for config in self.dpll.configs:
                out.write(f"{config.delay:x} {config.nominal:x} {config.range:x} "
                          f"{config.kp:x} {config.ki:x}\n")
        all_channels = (1 << self.channels) - 1
        with open(os.path.join(directory, "stimulus.txt"), "w") as out:
            for cycle in range(self.cycles):
                channel, acquire, received, timestamp = stimulus.get(cycle, (0, 0, 0, 0))
                valid = int(cycle in stimulus)
                load = int(cycle in self.loads)
                value = self.loads.get(cycle) or 0
                out_en = all_channels
                for target in range(self.channels):
                    if cycle in self.disabled[target]:
                        out_en &= ~(1 << target)
                out.write(f"{valid} {channel:x} {acquire} {received:x} {timestamp:x} "
                          f"{load} {value:x} {out_en:x}\n")

        expected = []
        for result in results:
            if result.kind in (model.KIND_ACQUIRE, model.KIND_TRACK):
                expected.append((result.cycle + STATE_WRITE, "load", result.channel,
                                 result.phase >> FRACTION_BITS))
            if result.lock_gained:
                expected.append((result.cycle + STATE_WRITE, "locked", result.channel, 0))
        for event in self.dpll.events:
            if event.cycle < self.cycles:
                expected.append((event.cycle, event.kind, event.channel, 0))
        with open(os.path.join(directory, "expected.txt"), "w") as out:
            for line in sorted(set(expected)):
                out.write("%d %s %d %x\n" % line)
        end = self.cycles
        with open(os.path.join(directory, "final.txt"), "w") as out:
            for channel, state in enumerate(self.dpll.states):
                out.write("%d frequency %d %x\n" % (end, channel, state.frequency))
                out.write("%d phase %d %x\n" % (end, channel,
                                                 state.phase_at(end) >> FRACTION_BITS))
                out.write("%d locked %d %x\n" % (end, channel, int(state.locked)))
                out.write("%d holdover %d %x\n" % (end, channel,
                                                   int(state.mode == model.MODE_HOLDOVER)))
        kinds = {}
        for result in results:
            kinds[result.kind] = kinds.get(result.kind, 0) + 1
        events = {}
        for event in self.dpll.events:
            events[event.kind] = events.get(event.kind, 0) + 1
        return kinds, events


# ============================================================================
# Check
# ============================================================================


def read_lines(path):
    with open(path) as lines:
        return [tuple(line.split()) for line in lines if line.strip()]


def check(directory):
    expected = set(read_lines(os.path.join(directory, "expected.txt")))
    observed = set(read_lines(os.path.join(directory, "observed.txt")))
    final_expected = set(read_lines(os.path.join(directory, "final.txt")))
    final_observed = set(read_lines(os.path.join(directory, "final_observed.txt")))
    failures = 0
    for name, want, got in (("event", expected, observed),
                            ("final", final_expected, final_observed)):
        missing = sorted(want - got, key=lambda line: int(line[0]))
        extra = sorted(got - want, key=lambda line: int(line[0]))
        for line in missing[:10]:
            print(f"missing {name}: {' '.join(line)}")
        for line in extra[:10]:
            print(f"unexpected {name}: {' '.join(line)}")
        failures += len(missing) + len(extra)
        if not want:
            print(f"no expected {name} lines")
            failures += 1
    print(f"{len(expected)} events and {len(final_expected)} final values checked, "
          f"{failures} differences")
    return failures


def main(argv=None):
    parser = argparse.ArgumentParser(description="Clock recovery smoke test")
    parser.add_argument("command", choices=("generate", "check"))
    parser.add_argument("--dir", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--channels", type=int, default=4)
    parser.add_argument("--slots", type=int, default=16)
    parser.add_argument("--cycles", type=int, default=20000)
    args = parser.parse_args(argv)
    if args.command == "generate":
        os.makedirs(args.dir, exist_ok=True)
        scenario = Scenario(args.seed, args.channels, args.slots, args.cycles)
        stimulus, results = scenario.run()
        kinds, events = scenario.write(args.dir, stimulus, results)
        print("samples", kinds, "events", events)
        return 0
    failures = check(args.dir)
    print("PASS" if failures == 0 else "FAIL")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
