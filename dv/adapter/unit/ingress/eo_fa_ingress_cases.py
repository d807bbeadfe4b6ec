#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_fa_ingress_cases.py : ingress and segmenter cycle files from the model
# ----------------------------------------------------------------------------

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import eo_fa_model as model  # noqa: E402

# ============================================================================
# Scenario
# ============================================================================
# The transmit timer equals the local timer except after a TX_OFFSET load,
# and the lock is a plain timeline, so the ingress side of the reference
# model runs without a fabric. Every input that the units sample outside
# its step cycle carries noise, so a sample in the wrong cycle shows.

SCENARIOS = {
    "full":  dict(cycles=20000, lock=900, plane0=700, plane1=1500, word_rate=0.45),
    "proof": dict(cycles=4000, lock=260, plane0=200, plane1=420, word_rate=0.20),
}


class Scenario:
    def __init__(self, size, seed, load):
        self.size = size
        self.sizes = model.SIZES[size]
        self.rng = np.random.default_rng(seed)
        self.plan = SCENARIOS[size]
        self.cycles = self.plan["cycles"]
        self.load = load
        self.settings = model.AdapterSettings(self.sizes)
        self.ingress_map = model.SlotMap(self.sizes)
        self.egress_map = model.SlotMap(self.sizes)
        self.offset_changes = []

    # ------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------

    def program(self):
        sizes = self.sizes
        settings = self.settings
        rng = self.rng
        rows = sizes.buffer_words // 8
        code_max = int(np.log2(min(sizes.region_max, sizes.buffer_words // 4))) - 3
        used = 0
        fitted = []
        for channel in range(sizes.channels):
            config = settings.channels[channel]
            config.conn_tag = int(rng.integers(1, 1 << 24))
            code = int(rng.integers(0, code_max + 1)) if rng.random() < 0.3 else 0
            size_rows = 1 << code
            base = -(-used // size_rows) * size_rows
            if base + size_rows > rows:
                continue
            config.in_base, config.in_size = base, code
            used = base + size_rows
            fitted.append(channel)
        enabled = [c for c in fitted if len(fitted) <= 4 or rng.random() < 0.8]
        self.enabled = enabled
        for channel in enabled:
            settings.in_enable[channel].set(int(rng.integers(0, 200)), True)

        # One channel is flushed for a while, one is enabled late
        flushed = enabled[0]
        first = self.cycles // 3
        settings.in_enable[flushed].set(first, False)
        settings.in_enable[flushed].set(first + int(rng.integers(2, 90)), True)
        late = enabled[-1]
        settings.in_enable[late] = model.Timeline(False)
        settings.in_enable[late].set(self.cycles // 2, True)

        # Planes, lock and a pause of plane 1
        plan = self.plan
        settings.tx_enable[0].set(plan["plane0"], True)
        settings.tx_enable[1].set(plan["plane1"], True)
        pause = (2 * self.cycles) // 3
        settings.tx_enable[1].set(pause, False)
        settings.tx_enable[1].set(pause + 200, True)
        self.lock = model.Timeline(False)
        self.lock.set(plan["lock"], True)

        # A TX_OFFSET write while both planes are off
        if self.load:
            at = (3 * self.cycles) // 4
            for plane in range(model.PLANES):
                settings.tx_enable[plane].set(at - 60, False)
                settings.tx_enable[plane].set(at + 300, True)
            settings.tx_offset.set(at, int(rng.integers(-256, 257)))

    def build_map(self):
        sizes = self.sizes
        rng = self.rng
        entries = {}
        choices = self.enabled + [c for c in range(sizes.channels) if c not in self.enabled][:1]
        for slot in sizes.data_slots():
            for plane in range(model.PLANES):
                if rng.random() < 0.7:
                    entries[(plane, slot)] = int(rng.choice(choices))
            if (0, slot) in entries and rng.random() < 0.2:
                entries[(1, slot)] = entries[(0, slot)]
        self.ingress_map.load(model.SlotMap.table(sizes, entries))

    # ------------------------------------------------------------------------
    # Client words and best-effort answers
    # ------------------------------------------------------------------------

    def client_trace(self):
        sizes = self.sizes
        rng = self.rng
        cycles, channels, indices = [], [], []
        counts = {}
        for cycle in range(self.cycles):
            if rng.random() >= self.plan["word_rate"]:
                continue
            if rng.random() < 0.03:
                channel = sizes.channels + int(rng.integers(0, 64 - sizes.channels)) \
                    if sizes.channels < 64 else int(rng.integers(0, 64))
            else:
                channel = int(rng.integers(0, sizes.channels))
            cycles.append(cycle)
            channels.append(channel)
            indices.append(counts.get(channel, 0))
            counts[channel] = counts.get(channel, 0) + 1
        as_array = lambda values: np.asarray(values, dtype=np.int64)  # noqa: E731
        return model.ClientTrace(as_array(cycles), as_array(channels), as_array(indices))

    def answers(self, adapter):
        rng = self.rng
        last = self.cycles // model.SLOT_CYCLES + 8
        for index in range(last):
            for plane in range(model.PLANES):
                if rng.random() < 0.5:
                    continue
                request = (int(rng.integers(0, 32)), int(rng.integers(0, 1 << 16))) \
                    if rng.random() < 0.6 else None
                credit = int(rng.integers(0, 1 << 16)) if rng.random() < 0.6 else None
                offered = rng.random() < 0.7
                tag = int(rng.integers(0, 1 << 24)) if offered else None
                beats = tuple(random_word(rng) for _ in range(self.sizes.beats)) \
                    if offered else None
                adapter.answers[(plane, index)] = model.BestEffortAnswer(
                    request=request, credit=credit, tag=tag, beats=beats)


def random_word(rng):
    value = 0
    for _ in range(4):
        value = value << 64 | int(rng.integers(0, 1 << 63)) << 1 | int(rng.integers(0, 2))
    return value

# ============================================================================
# Cycle file
# ============================================================================


class Timer:
    """Local and transmit timers of the testbench, loads included."""

    def __init__(self, sizes, settings):
        self.sizes = sizes
        self.settings = settings

    def transmit_count(self, cycle):
        """Transmit timer as a cycle count, and whether it loads in cycle."""
        offset = 0
        loaded_edges = [edge for edge, _ in self.settings.tx_offset.edges()]
        for edge in loaded_edges:
            if edge + 1 <= cycle:
                offset = self.settings.tx_offset.at(edge)
        return cycle - offset, cycle in loaded_edges

    def fields(self, count):
        sizes = self.sizes
        count %= model.FRAME_MODULUS * sizes.frame_cycles
        return (count % 8, (count // 8) % sizes.slots, (count // sizes.frame_cycles))


def write_cases(scenario, path):
    sizes = scenario.sizes
    settings = scenario.settings
    adapter = model.Adapter(settings, scenario.ingress_map, scenario.egress_map)
    adapter.timer.lock = scenario.lock
    scenario.answers(adapter)
    trace = scenario.client_trace()
    result = adapter.transmit(trace, scenario.cycles + 64)
    rng = scenario.rng
    timer = Timer(sizes, settings)
    channels = sizes.channels
    total = scenario.cycles

    # Expected outputs, cycle by cycle
    valid = np.zeros((total, 2), dtype=np.int64)
    data = [[0, 0] for _ in range(total)]
    for cell in result.cells:
        beats = cell.beat_values(sizes)
        for beat in range(cell.length):
            cycle = cell.cycle + beat
            if cycle < total:
                valid[cycle, cell.plane] = 1
                data[cycle][cell.plane] = beats[beat]
    announce = {}
    for cycle, frame, slot, reserved, active in result.announces:
        announce[cycle] = (frame, slot, reserved[0] | reserved[1] << 1,
                           active[0] | active[1] << 1)
    events = {}
    for (name, index), items in adapter.record.lists.items():
        for cycle, amount in items:
            events.setdefault((name, cycle), {})
            bucket = events[(name, cycle)]
            bucket[index] = bucket.get(index, 0) + amount

    def mask(name, cycle, width=1):
        value = 0
        for index, amount in events.get((name, cycle), {}).items():
            value |= amount << (width * index)
        return value

    # Client words by cycle
    words = {int(c): (int(ch), int(ix)) for c, ch, ix in
             zip(trace.cycles, trace.channels, trace.indices)}

    with open(path, "w") as out:
        out.write(f"{channels} {sizes.beats} {sizes.slots} {sizes.buffer_words}\n")
        for channel in range(channels):
            config = settings.channels[channel]
            out.write(f"{config.conn_tag:x} {config.in_base:x} {config.in_size:x}\n")
        for cycle in range(total):
            count, load = timer.transmit_count(cycle)
            tx_cycle, tx_slot, tx_frame = timer.fields(count)
            local = cycle % sizes.ts_modulus
            tx_en = sum(int(settings.tx_enable[p].at(cycle)) << p for p in range(2))
            in_en = sum(int(settings.in_enable[c].at(cycle)) << c for c in range(channels))
            locked = int(scenario.lock.at(cycle))

            # Row of the slot whose T - 38 is this cycle
            row = [0, 0, 0, 0, 0]
            if tx_cycle == 2:
                index = (count + 38) // 8
                row[0] = 1
                for plane in range(2):
                    channel = scenario.ingress_map.channel(plane, index)
                    row[1 + 2 * plane] = int(channel >= 0)
                    row[2 + 2 * plane] = channel if channel >= 0 else int(rng.integers(0, 64))
            if cycle in words:
                channel, index = words[cycle]
                client = (1, channel, model.word_data(channel, index))
            else:
                client = (0, int(rng.integers(0, 64)), random_word(rng))

            # Answer fields in T - 16, noise elsewhere
            answer_index = (count + 16) // 8 if tx_cycle == 0 else None
            fields = []
            request_valid = credit_valid = cell_valid = 0
            ports, requests, credits, tags, beats = [], [], [], [], []
            for plane in range(2):
                answer = adapter.answers.get((plane, answer_index)) \
                    if answer_index is not None else None
                if answer is None and answer_index is not None:
                    answer = model.BestEffortAnswer()
                if answer is None:
                    noise = int(rng.integers(0, 1 << 16))
                    request_valid |= (noise & 1) << plane
                    credit_valid |= (noise >> 1 & 1) << plane
                    cell_valid |= (noise >> 2 & 1) << plane
                    ports.append(int(rng.integers(0, 32)))
                    requests.append(int(rng.integers(0, 1 << 16)))
                    credits.append(int(rng.integers(0, 1 << 16)))
                    tags.append(int(rng.integers(0, 1 << 24)))
                else:
                    request_valid |= int(answer.request is not None) << plane
                    credit_valid |= int(answer.credit is not None) << plane
                    cell_valid |= int(answer.tag is not None) << plane
                    port, value = answer.request if answer.request else (
                        int(rng.integers(0, 32)), int(rng.integers(0, 1 << 16)))
                    ports.append(port)
                    requests.append(value)
                    credits.append(answer.credit if answer.credit is not None
                                   else int(rng.integers(0, 1 << 16)))
                    tags.append(answer.tag if answer.tag is not None
                                else int(rng.integers(0, 1 << 24)))
                # Best-effort beat j in T - 8 + j
                beat = random_word(rng)
                if tx_cycle < sizes.beats:
                    target = (count - tx_cycle + 8) // 8
                    offered = adapter.answers.get((plane, target))
                    if offered is not None and offered.beats is not None:
                        beat = offered.beats[tx_cycle]
                beats.append(beat)
            fields += [f"{tx_cycle:x}", f"{tx_slot:x}", f"{tx_frame:x}", f"{int(load):x}",
                       f"{locked:x}", f"{local:x}", f"{tx_en:x}", f"{in_en:x}"]
            fields += [f"{v:x}" for v in row]
            fields += [f"{client[0]:x}", f"{client[1]:x}", f"{client[2]:x}"]
            fields += [f"{request_valid:x}", f"{ports[0]:x}", f"{ports[1]:x}",
                       f"{requests[0]:x}", f"{requests[1]:x}", f"{credit_valid:x}",
                       f"{credits[0]:x}", f"{credits[1]:x}", f"{cell_valid:x}",
                       f"{tags[0]:x}", f"{tags[1]:x}", f"{beats[0]:x}", f"{beats[1]:x}"]

            # Expected outputs
            fields += [f"{valid[cycle, 0] | valid[cycle, 1] << 1:x}",
                       f"{data[cycle][0]:x}", f"{data[cycle][1]:x}"]
            if cycle in announce:
                frame, slot, reserved, active = announce[cycle]
                fields += ["1", f"{frame:x}", f"{slot:x}", f"{reserved:x}", f"{active:x}"]
            else:
                fields += ["0", "0", "0", "0", "0"]
            fields += [f"{mask('IN_WORDS', cycle):x}", f"{mask('IN_DROP', cycle):x}",
                       f"{mask('IN_OVERFLOW', cycle):x}", f"{mask('TX_TDM', cycle):x}",
                       f"{mask('TX_BE', cycle):x}", f"{mask('TX_IDLE', cycle):x}",
                       f"{mask('CELLS_SENT', cycle, 2):x}"]
            out.write(" ".join(fields) + "\n")

    cells = result.cells
    kinds = {kind: sum(1 for c in cells if c.note == kind) for kind in ("tdm", "be", "idle")}
    words_sent = sum(len(c.words) for c in cells)
    drops = sum(int(v) for v in result.counters["IN_DROP"])
    print(f"{path}: {total} cycles, {len(trace)} client words, {drops} dropped, "
          f"cells {kinds}, {words_sent} words sent, {len(result.announces)} announces")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--size", choices=sorted(model.SIZES), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--load", action="store_true", help="add a TX_OFFSET load")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    scenario = Scenario(args.size, args.seed, args.load)
    scenario.program()
    scenario.build_map()
    write_cases(scenario, args.out)


if __name__ == "__main__":
    main()
