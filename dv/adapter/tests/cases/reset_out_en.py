# ----------------------------------------------------------------------------
# reset_out_en.py : OUT_EN cleared and set again under traffic
# ----------------------------------------------------------------------------

SEED = 231
SIZES = ("full", "proof")


def build(b):
    regs = b.regs
    both = regs["CH_CTRL_IN_EN_MASK"] | regs["CH_CTRL_OUT_EN_MASK"]
    b.new_epoch()
    b.channel(0, "ODU1", -5, planes={0: 30} if b.size == "full" else {0: 4})
    b.channel(1, "ODU1", 5, planes={1: 30} if b.size == "full" else {1: 4})
    b.assign_regions()
    start = b.program()
    b.traffic(start)
    frames = 1 if b.size == "full" else 30
    cut = start + b.frames(2 * frames) + 5
    b.write("CH_CTRL", regs["CH_CTRL_IN_EN_MASK"], index=0, cycle=cut,
            label="OUT_EN cleared under traffic")
    b.read("CH_STATUS", index=0, cycle=cut + 3, mask=regs["CH_STATUS_ACQUIRED_MASK"],
           label="first cycle after the change, not acquired")
    b.write("CH_CTRL", both, index=0, cycle=cut + frames * b.sizes.frame_cycles // 2,
            label="OUT_EN set again")
    end = start + b.frames(5 * frames)
    b.read_all(end - 600, [0, 1])
    b.finish(end)


def check(b):
    counters = b.epochs[0].adapters[0].egress.counters
    problems = []
    if counters["ACQUISITIONS"][0] != 2 or not counters["DROP_DISABLED"][0]:
        problems.append("channel 0 did not drop cells and acquire again")
    if counters["ACQUISITIONS"][1] != 1:
        problems.append("channel 1 acquired again")
    return problems
