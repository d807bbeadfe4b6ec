# ----------------------------------------------------------------------------
# holdover.py : a plane down past DPLL_HOLDOVER_SLOTS, then recovery
# ----------------------------------------------------------------------------

SEED = 221
SIZES = ("full", "proof")


def build(b):
    b.new_epoch()
    b.settings().dpll["holdover_slots"] = 512 if b.size == "full" else 48
    if b.size == "full":
        b.channel(0, "ODU1", 10, planes={1: 30})
        b.channel(1, "ODU0", -10, planes={0: 16})
    else:
        b.channel(0, "ODU1", 10, planes={1: 4})
        b.channel(1, "ODU0", -10, planes={0: 2})
    b.assign_regions()
    start = b.program()
    b.traffic(start)
    down = b.local_index(start + b.frames(2 if b.size == "full" else 60))
    b.fault("loss", 1, down, down + (2 if b.size == "full" else 8) * b.sizes.slots)
    end = start + b.frames(6 if b.size == "full" else 140)
    b.read("CH_STATUS", index=0, cycle=start + b.frames(3 if b.size == "full" else 66),
           mask=b.regs["CH_STATUS_HOLDOVER_MASK"] | b.regs["CH_STATUS_ACQUIRED_MASK"],
           label="holdover set, acquisition lost")
    b.read_all(end - 600, [0, 1])
    b.finish(end)


def check(b):
    counters = b.epochs[0].adapters[0].egress.counters
    problems = []
    if counters["ACQUISITIONS"][0] < 2:
        problems.append("channel 0 did not acquire again after the outage")
    if counters["ACQUISITIONS"][1] != 1:
        problems.append("channel 1 on the other plane acquired again")
    return problems
