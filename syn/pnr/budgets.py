#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# budgets.py : classify the ports of one unit for its port budgets
# ----------------------------------------------------------------------------
"""Usage: budgets.py NETLIST INSTANCE OUT

NETLIST is the Yosys JSON of eo_top with its hierarchy kept, INSTANCE the
path of the unit (u_rx.g_port[0].u_port), and OUT the Tcl file to write. Each
port of the unit, or each bit of a port whose bits differ, is put in one
class: element pin, reset, early (the net is driven straight from a flop or
a RAM macro output) or late (driven through logic), by direction. Both ends of a net see the same driver, so the unit
that drives an early bit and the unit that receives it agree on its class.
"""

import json
import sys

MACRO_PREFIXES = ("fakeram", "fakeregfile")


class Nets:
    def __init__(self):
        self.parent = {}

    def new(self):
        net = len(self.parent)
        self.parent[net] = net
        return net

    def find(self, net):
        while self.parent[net] != net:
            self.parent[net] = self.parent[self.parent[net]]
            net = self.parent[net]
        return net

    def join(self, first, second):
        self.parent[self.find(first)] = self.find(second)


def is_register(cell):
    kind = cell["type"]
    if kind == "$dff":
        return True
    if kind == "$memrd_v2":
        return int(str(cell["parameters"].get("CLK_ENABLE", "0")), 2) == 1
    return kind.startswith(MACRO_PREFIXES)


def walk(modules, nets, name, path, bitmap, drivers, ports_of):
    module = modules[name]
    ports_of[path] = (name, bitmap)

    def net_of(bit):
        if isinstance(bit, str):
            return bit
        if bit not in bitmap:
            bitmap[bit] = nets.new()
        return bitmap[bit]

    for cell_name, cell in module.get("cells", {}).items():
        child_path = f"{path}.{cell_name}" if path else cell_name
        kind = cell["type"]
        if kind in modules and not kind.startswith(MACRO_PREFIXES) and modules[kind].get("cells"):
            child_ports = modules[kind]["ports"]
            child_map = {}
            for port, bits in cell["connections"].items():
                for child_bit, bit in zip(child_ports[port]["bits"], bits):
                    outer = net_of(bit)
                    if isinstance(child_bit, str) or isinstance(outer, str):
                        continue
                    if child_bit in child_map:
                        nets.join(child_map[child_bit], outer)
                    else:
                        child_map[child_bit] = outer
            walk(modules, nets, kind, child_path, child_map, drivers, ports_of)
            continue
        directions = cell.get("port_directions") or {
            port: info["direction"] for port, info in modules.get(kind, {}).get("ports", {}).items()}
        for port, bits in cell["connections"].items():
            if directions.get(port) != "output":
                continue
            for bit in bits:
                net = net_of(bit)
                if not isinstance(net, str):
                    drivers.append((net, child_path, is_register(cell)))


def main():
    netlist, instance, out = sys.argv[1:4]
    modules = json.load(open(netlist))["modules"]
    nets = Nets()
    drivers = []
    ports_of = {}
    top_map = {}
    walk(modules, nets, "eo_top", "", top_map, drivers, ports_of)

    pins = set()
    for port, info in modules["eo_top"]["ports"].items():
        for bit in info["bits"]:
            if not isinstance(bit, str):
                pins.add(nets.find(top_map[bit]))
    driven = {nets.find(net): (where, register) for net, where, register in drivers}

    name, bitmap = ports_of[instance]
    classes = {}
    for port, info in modules[name]["ports"].items():
        if port == "clk":
            continue
        direction = info["direction"]
        bits = info["bits"]
        labels = {}
        for index, bit in enumerate(bits):
            if port == "rst_n":
                kind = "reset"
            elif isinstance(bit, str) or bit not in bitmap:
                kind = "late"
            else:
                net = nets.find(bitmap[bit])
                if net in pins:
                    kind = "pin"
                elif net in driven and driven[net][1] and \
                        driven[net][0].startswith(instance + ".") == (direction == "output"):
                    kind = "early"
                else:
                    kind = "late"
            labels.setdefault(kind, []).append(port if len(bits) == 1 else f"{port}[{index}]")
        # A port of one class is named whole
        if len(labels) == 1:
            labels = {kind: [port] for kind in labels}
        for kind, names in labels.items():
            group = kind if kind == "reset" else f"{kind}_{direction}s"
            classes.setdefault(group, []).extend(names)

    groups = ["reset", "pin_inputs", "pin_outputs", "early_inputs", "early_outputs",
              "late_inputs", "late_outputs"]
    with open(out, "w") as handle:
        handle.write(f"# Port classes of {instance}, written by budgets.py\n")
        for group in groups:
            names = " ".join("{" + name + "}" for name in classes.get(group, []))
            handle.write(f"set {group} {{{names}}}\n")
    print(instance + ": " + ", ".join(f"{len(classes.get(group, []))} {group}" for group in groups))


if __name__ == "__main__":
    main()
