# ----------------------------------------------------------------------------
# switch_load.py : MAP_STATUS before any switch, a load in the first swap
# ----------------------------------------------------------------------------

import eo_fa_model as model
from eo_fa_gen_cases import ACCESS_CYCLES

SEED = 239
SIZES = ("full", "proof")


def build(b):
    regs = b.regs
    b.new_epoch()
    b.channel(0, "ODU1", 0, planes={0: 30} if b.size == "full" else {0: 4})
    b.assign_regions()
    b.write("INT_ENABLE", regs["INT_SWITCH_DONE_MASK"] | regs["INT_SWITCH_MISSED_MASK"],
            label="switch interrupts")
    b.program(arm=False)
    b.read("MAP_STATUS", label="no map active, both active banks read 1")
    rx_only = regs["PLANE_CTRL_RX_EN_MASK"]
    for plane in range(2):
        b.write("PLANE_CTRL", rx_only, index=plane,
                label="TX_EN cleared on both planes" if not plane else "")

    # TX_OFFSET written again so that the transmit timer loads in the first swap
    b.arm(label="arm the first switch")
    switch = b.plan().switch["swaps"][-1]
    swap = min(switch["in"], switch["out"])
    b.traffic(swap - 48)
    b.read("MAP_STATUS", cycle=swap - 8, label="armed, no map active yet")
    b.write("TX_OFFSET", b.settings().tx_offset_target & 0x3FF, cycle=swap - ACCESS_CYCLES,
            label="same TX_OFFSET, the transmit timer loads in the first swap cycle")
    b.read("MAP_STATUS", cycle=swap, label="both maps swapped in the load cycle")
    enable = regs["PLANE_CTRL_RX_EN_MASK"] | regs["PLANE_CTRL_TX_EN_MASK"]
    for plane in range(2):
        b.write("PLANE_CTRL", enable, index=plane, cycle=swap + 4 * (plane + 1),
                label="TX_EN set again on both planes" if not plane else "")
    b.read("INT_STATUS", cycle=swap + 12,
           mask=regs["INT_SWITCH_DONE_MASK"] | regs["INT_SWITCH_MISSED_MASK"],
           label="switch done, not missed")
    late = max(switch["in"], switch["out"])
    b.read("MAP_STATUS", cycle=late, label="no second swap where it was due")
    b.write("INT_STATUS", regs["INT_SWITCH_DONE_MASK"])

    # A second switch drains as usual and returns both maps to bank 1
    b.load_maps(label="same maps again")
    b.arm(label="arm the second switch")
    second = b.plan().switch["swaps"][-1]
    first, last = sorted((second["in"], second["out"]))
    b.read("MAP_STATUS", cycle=first + 4, label="draining, the maps in different banks")
    b.read("MAP_STATUS", cycle=last + 4, label="both maps in bank 1")
    end = last + b.frames(3 if b.size == "full" else 40)
    b.read_all(end - 600, [0])
    b.finish(end)


def check(b):
    plan = b.epochs[0].adapters[0]
    first, second = plan.switch["swaps"]
    problems = []
    load = min(first["in"], first["out"])
    if first["in"] != first["out"] or first["disarmed"] is not None:
        problems.append("the first switch did not swap both maps in one cycle")
    if plan.switch["done"] != [load, max(second["in"], second["out"])] \
            or plan.switch["missed"]:
        problems.append("SWITCH_DONE or SWITCH_MISSED differs from the two swaps")
    if not any(cycle <= load < cycle - model.BE_ANNOUNCE
               for cycle, *_ in plan.ingress.announces):
        problems.append("no announce kept across the load")
    if plan.egress.counters["ACQUISITIONS"][0] != 1 \
            or not plan.egress.counters["PLAYED"][0]:
        problems.append("channel 0 did not acquire once and play")
    return problems
