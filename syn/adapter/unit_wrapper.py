#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# unit_wrapper.py : flat-port wrapper of one adapter unit
# ----------------------------------------------------------------------------
"""Usage: unit_wrapper.py AST UNIT OUT

AST is the slang JSON of eo_fa_top, UNIT the module name of the unit and OUT
the SystemVerilog file to write. The wrapper takes the parameter values of
the unit's first instance in the top, and gives every signal of each of the
unit's modports a port of its own, named INTERFACE_SIGNAL, with the
direction of the modport. Plain ports of the unit keep their names.
"""

import json
import re
import sys

DIRECTIONS = {"In": "input", "Out": "output"}


def nodes(tree):
    stack = [tree]
    while stack:
        node = stack.pop()
        if isinstance(node, dict):
            yield node
            stack.extend(reversed(list(node.values())))
        elif isinstance(node, list):
            stack.extend(reversed(node))


def declaration(type_name, where):
    """SystemVerilog type of a port from a slang type string."""
    if "$" in type_name or "(" in type_name:
        sys.exit(f"unit_wrapper: {where} has type {type_name}, which has no flat port form")
    # Named types come as "ADDRESS scope::name[dims]"
    match = re.fullmatch(r"(?:\d+ )?([A-Za-z_][\w:]*)((?:\[\d+:\d+\])*)", type_name)
    if not match:
        sys.exit(f"unit_wrapper: {where} has type {type_name}, which is not understood")
    base, dimensions = match.groups()
    return f"{base} {dimensions}" if dimensions else base


def first_instance(tree, unit):
    """First instance of the unit by depth-first order, with its path."""

    def search(node, path):
        if isinstance(node, dict):
            body = node.get("body")
            if node.get("kind") == "Instance" and isinstance(body, dict) and body.get("name") == unit:
                return node, path + [node["name"]]
            child_path = path
            if node.get("kind") in ("Instance", "GenerateBlock") and node.get("name"):
                child_path = path + [node["name"]]
            if node.get("kind") == "GenerateBlockArray":
                for block in node["members"]:
                    if block.get("kind") == "GenerateBlock":
                        block_path = path + [f"{node['name']}[{block['constructIndex']}]"]
                        found = search(block["members"], block_path)
                        if found:
                            return found
                return None
            for value in node.values():
                found = search(value, child_path)
                if found:
                    return found
        elif isinstance(node, list):
            for value in node:
                found = search(value, path)
                if found:
                    return found
        return None

    return search(tree, [])


def parameters(body, where):
    values = []
    for member in body["members"]:
        if member["kind"] == "TypeParameter" and not member.get("isLocal"):
            sys.exit(f"unit_wrapper: {where} has a type parameter, which is not supported")
        if member["kind"] == "Parameter" and member.get("isPort") and not member.get("isLocal"):
            values.append((member["name"], member["value"]))
    return values


def parameter_list(values):
    if not values:
        return ""
    return " #(" + ", ".join(f".{name}({value})" for name, value in values) + ")"


def main():
    ast_file, unit, out = sys.argv[1:4]
    tree = json.load(open(ast_file))
    by_address = {node["addr"]: node for node in nodes(tree) if "addr" in node}

    found = first_instance(tree, unit)
    if not found:
        sys.exit(f"unit_wrapper: no instance of {unit} in the top")
    instance, path = found
    where = ".".join(path)
    body = instance["body"]

    # Ports and interfaces
    ports = []
    interfaces = []
    assigns = []
    connections = []
    for connection in instance["connections"]:
        port = connection["port"]
        name = port["name"]
        if port["kind"] == "Port":
            if port["direction"] not in DIRECTIONS:
                sys.exit(f"unit_wrapper: port {name} of {where} is {port['direction']}")
            ports.append((DIRECTIONS[port["direction"]], declaration(port["type"], name), name))
            connections.append((name, name))
            continue
        if port["kind"] != "InterfacePort" or "ifaceInstance" not in connection:
            sys.exit(f"unit_wrapper: port {name} of {where} is not supported")
        target = by_address[int(connection["ifaceInstance"].split()[0])]
        if target.get("kind") != "Instance":
            sys.exit(f"unit_wrapper: interface port {name} of {where} does not reach an "
                     "interface instance of the top")
        # Equal interface instances share one body, written out at the first
        # of them, so the modport is found by name
        interface = target["body"]
        if isinstance(interface, str):
            interface = by_address[int(interface.split()[0])]
        modport_name = connection["modport"].split()[1]
        modport = next(member for member in interface["members"]
                       if member["kind"] == "Modport" and member["name"] == modport_name)
        interfaces.append((interface["name"], parameter_list(parameters(interface, name)), name))
        for member in modport["members"]:
            if member["kind"] != "ModportPort":
                continue
            if member["direction"] not in DIRECTIONS:
                sys.exit(f"unit_wrapper: {name}.{member['name']} is {member['direction']}")
            flat = f"{name}_{member['name']}"
            direction = DIRECTIONS[member["direction"]]
            ports.append((direction, declaration(member["type"], flat), flat))
            if direction == "input":
                assigns.append((f"{name}.{member['name']}", flat))
            else:
                assigns.append((flat, f"{name}.{member['name']}"))
        connections.append((name, name))

    names = [name for _, _, name in ports]
    clashes = sorted({name for name in names if names.count(name) > 1})
    if clashes:
        sys.exit(f"unit_wrapper: flat port names clash: {', '.join(clashes)}")

    # Text
    module = f"{unit}_synth"
    lines = [
        "// " + "-" * 76,
        f"// {module}.sv : {unit} with flat ports, generated",
        "// " + "-" * 76,
        f"// Parameters and interfaces as in {where}",
        "",
        f"module {module} (",
    ]
    type_width = max(len(f"{direction} {kind}") for direction, kind, _ in ports)
    for index, (direction, kind, name) in enumerate(ports):
        separator = "," if index < len(ports) - 1 else ""
        lines.append(f"    {direction + ' ' + kind:<{type_width}} {name}{separator}")
    lines += [");", ""]
    for interface, values, name in interfaces:
        lines.append(f"  {interface}{values} {name} ();")
    if interfaces:
        lines.append("")
    left_width = max((len(left) for left, _ in assigns), default=0)
    for left, right in assigns:
        lines.append(f"  assign {left:<{left_width}} = {right};")
    if assigns:
        lines.append("")
    lines.append(f"  {unit}{parameter_list(parameters(body, where))} u_unit (")
    name_width = max(len(name) for name, _ in connections)
    for index, (name, signal) in enumerate(connections):
        separator = "," if index < len(connections) - 1 else ""
        lines.append(f"      .{name:<{name_width}}({signal}){separator}")
    lines += ["  );", "", "endmodule", ""]

    with open(out, "w") as handle:
        handle.write("\n".join(lines))
    print(f"{module}: {where}, {len(ports)} ports, {len(interfaces)} interfaces")


if __name__ == "__main__":
    main()
