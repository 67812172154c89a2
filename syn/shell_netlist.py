#!/usr/bin/env python3
"""Take the black boxes out of a synthesized netlist for layout, and put them back.

split writes the netlist's own logic as a module of the same name, in which every net that
joins that logic to a black box is a port, and a map of the boxes. join reads the routed logic
and the map and writes the whole netlist again as one module, the boxes connected as before,
for the equivalence check and the top-level timing. cells names the boxes of one module and
size, for the timing models, and instances the boxes' instances.
"""

import argparse
import json
import re
import sys

IDENTIFIER = r"(?:\\\S+|[A-Za-z_][\w$]*)"
TOKEN = re.compile(r"(?<![.\w$\\])(" + IDENTIFIER + r")(\s*\[\s*(\d+)\s*(?::\s*(\d+)\s*)?\])?")
CONSTANT = re.compile(r"^(\d*)'([bhdBHD])([0-9a-fA-FxXzZ_]+)$")
HEADER = re.compile(r"^\s*module\s+(" + IDENTIFIER + r")\s*\((.*?)\)\s*;", re.S | re.M)
DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s+)?(" +
                         IDENTIFIER + r")\s*;\s*$")
INSTANCE = re.compile(r"^\s*(" + IDENTIFIER + r")\s+(?:#\((.*)\)\s+)?(" + IDENTIFIER +
                      r")\s*\(\s*$")
CONNECTION = re.compile(r"^\s*\.(" + IDENTIFIER + r")\s*\((.*)\)\s*,?\s*$")
PARAMETER = re.compile(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)")
BOX_NOTE = re.compile(r"^//\s*(" + IDENTIFIER + r"):\s*(" + IDENTIFIER + r")\s*(?:#\((.*)\))?\s*$")


class NetlistError(Exception):
    pass


def plain_name(name):
    return name[1:].rstrip() if name.startswith("\\") else name


def bit_key(name, index):
    return plain_name(name) if index is None else f"{plain_name(name)}[{index}]"


def written_name(name):
    """a name as Verilog takes it, escaped where it is not a plain identifier"""
    if re.fullmatch(r"[A-Za-z_][\w$]*", name):
        return name
    return f"\\{name} "


def written_bit(key):
    match = re.fullmatch(r"(.*)\[(\d+)\]", key)
    if match and re.fullmatch(r"[A-Za-z_][\w$]*", match[1]):
        return key
    return written_name(key)


def parameters_key(text):
    return tuple(sorted((name, value.lower()) for name, value in PARAMETER.findall(text or "")))


class Module:
    """one flat netlist module: ports, wires and instances with their connections"""

    def __init__(self, text):
        header = HEADER.search(text)
        if not header:
            raise NetlistError("no module header")
        self.name = plain_name(header[1])
        self.port_order = [plain_name(name.strip()) for name in header[2].split(",") if name.strip()]
        self.ports = {}
        self.wires = {}
        self.instances = []
        body = text[header.end():].splitlines()
        line_number = 0
        while line_number < len(body):
            line = body[line_number]
            line_number += 1
            stripped = line.strip()
            if not stripped or stripped.startswith("//") or stripped.startswith("/*"):
                continue
            if stripped == "endmodule":
                break
            declaration = DECLARATION.match(line)
            if declaration:
                kind, msb, lsb, name = declaration.groups()
                width = None if msb is None else (int(msb), int(lsb))
                if kind == "wire":
                    self.wires[plain_name(name)] = width
                else:
                    self.ports[plain_name(name)] = (kind, width)
                continue
            instance = INSTANCE.match(line)
            if not instance:
                raise NetlistError(f"cannot read '{stripped[:80]}'")
            cell, parameters, name = instance.groups()
            lines = [line]
            connections = []
            while True:
                if line_number >= len(body):
                    raise NetlistError(f"instance {name} is not closed")
                line = body[line_number]
                line_number += 1
                lines.append(line)
                if line.strip() == ");":
                    break
                connection = CONNECTION.match(line)
                if not connection:
                    raise NetlistError(f"cannot read '{line.strip()[:80]}' in {name}")
                connections.append((plain_name(connection[1]), connection[2]))
            self.instances.append({"cell": plain_name(cell), "parameters": parameters,
                                   "name": plain_name(name), "connections": connections,
                                   "text": lines})
        for name in self.port_order:
            if name not in self.ports:
                raise NetlistError(f"port {name} is not declared")

    def width(self, name):
        if name in self.ports:
            return self.ports[name][1]
        return self.wires.get(name)

    def bits(self, expression):
        """the bits of a connection, lowest first, as names or constants"""
        expression = expression.strip()
        if not expression:
            return []
        if expression.startswith("{"):
            if not expression.endswith("}"):
                raise NetlistError(f"cannot read '{expression[:80]}'")
            parts = split_concatenation(expression[1:-1])
            bits = []
            for part in reversed(parts):
                bits += self.bits(part)
            return bits
        constant = CONSTANT.match(expression)
        if constant:
            size, base, digits = constant.groups()
            value = int(digits.replace("_", ""), {"b": 2, "h": 16, "d": 10}[base.lower()]) \
                if not re.search(r"[xXzZ]", digits) else None
            count = int(size) if size else 32
            if value is None:
                return ["1'bx"] * count
            return [f"1'b{(value >> bit) & 1}" for bit in range(count)]
        token = TOKEN.fullmatch(expression)
        if not token:
            raise NetlistError(f"cannot read '{expression[:80]}'")
        name = plain_name(token[1])
        if token[3] is not None:
            high = int(token[3])
            low = int(token[4]) if token[4] is not None else high
            step = 1 if high >= low else -1
            return [bit_key(name, index) for index in range(low, high + step, step)] \
                if token[4] is not None else [bit_key(name, high)]
        width = self.width(name)
        if width is None:
            return [name]
        high, low = width
        step = 1 if high >= low else -1
        return [bit_key(name, index) for index in range(low, high + step, step)]

    def port_bits(self, name):
        return self.bits(written_name(name))


def split_concatenation(text):
    parts = []
    depth = 0
    start = 0
    for position, character in enumerate(text):
        if character == "{":
            depth += 1
        elif character == "}":
            depth -= 1
        elif character == "," and depth == 0:
            parts.append(text[start:position].strip())
            start = position + 1
    parts.append(text[start:].strip())
    return [part for part in parts if part]


def read_boxes(path):
    """box modules by name with their pin directions and widths, and box names by parameters"""
    text = open(path).read()
    names = {}
    for line in text.splitlines():
        note = BOX_NOTE.match(line.strip())
        if note:
            names[(plain_name(note[2]), parameters_key(note[3]))] = plain_name(note[1])
    modules = {}
    for match in re.finditer(r"module\s+(" + IDENTIFIER + r")\s*\((.*?)\)\s*;(.*?)endmodule",
                             text, re.S):
        pins = {}
        for line in match[3].splitlines():
            declaration = DECLARATION.match(line)
            if declaration and declaration[1] != "wire":
                width = None if declaration[2] is None else \
                    (int(declaration[2]), int(declaration[3]))
                pins[plain_name(declaration[4])] = (declaration[1], width)
        modules[plain_name(match[1])] = pins
    return modules, names


def box_module(instance, modules, names):
    key = (instance["cell"], parameters_key(instance["parameters"]))
    if key in names:
        return names[key]
    if not key[1] and instance["cell"] in modules:
        return instance["cell"]
    raise NetlistError(f"black box {instance['name']} ({instance['cell']}) is not in the box file")


def port_name(instance, pin, index):
    """a plain port name for one bit of a box pin"""
    words = re.sub(r"[^A-Za-z0-9]+", "_", f"{instance}_{pin}").strip("_")
    return words if index is None else f"{words}_{index}"


def split(arguments):
    module = Module(open(arguments.netlist).read())
    modules, names = read_boxes(arguments.boxes)
    box_cells = set(arguments.box)
    boxes = [instance for instance in module.instances if instance["cell"] in box_cells]
    logic = [instance for instance in module.instances if instance["cell"] not in box_cells]
    if not boxes:
        raise NetlistError("the netlist holds no black box")

    # nets read or driven by the logic
    logic_bits = set()
    for instance in logic:
        for _, expression in instance["connections"]:
            logic_bits.update(module.bits(expression))

    # box pins on each net, and the nets that boxes drive
    box_pins = {}
    box_driven = set()
    box_records = []
    for instance in boxes:
        name = box_module(instance, modules, names)
        pins = modules[name]
        connections = {}
        for pin, expression in instance["connections"]:
            if pin not in pins:
                raise NetlistError(f"{instance['name']}: {name} has no pin {pin}")
            direction, width = pins[pin]
            bits = module.bits(expression)
            count = 1 if width is None else abs(width[0] - width[1]) + 1
            if bits and len(bits) != count:
                raise NetlistError(f"{instance['name']}.{pin}: {len(bits)} bits for {count}")
            low = 0 if width is None else min(width)
            for offset, bit in enumerate(bits):
                index = None if width is None else low + offset
                box_pins.setdefault(bit, []).append((instance["name"], pin, index, direction))
                if direction == "output":
                    if bit.startswith("1'b"):
                        raise NetlistError(f"{instance['name']}.{pin} drives a constant")
                    box_driven.add(bit)
            connections[pin] = bits
        box_records.append({"instance": instance["name"], "module": name,
                            "connections": connections})

    # an output that boxes drive whole leaves the logic
    port_bits = {name: module.port_bits(name) for name in module.port_order}
    top_bits = {bit for bits in port_bits.values() for bit in bits}
    kept_ports = []
    for name in module.port_order:
        direction = module.ports[name][0]
        driven = [bit in box_driven for bit in port_bits[name]]
        if direction == "output" and all(driven):
            continue
        if direction == "output" and any(driven):
            raise NetlistError(f"output {name} is driven partly by a black box")
        kept_ports.append(name)

    # every other net between the logic and a box becomes a port of the logic
    new_ports = {}
    renamed = {}
    for bit, pins in box_pins.items():
        if bit.startswith("1'b") or bit not in logic_bits:
            continue
        if bit in top_bits and bit not in box_driven:
            continue
        instance, pin, index, _ = pins[0]
        name = port_name(instance, pin, index)
        if name in new_ports or name in module.ports:
            raise NetlistError(f"port name {name} is taken twice")
        new_ports[name] = ("input" if bit in box_driven else "output", bit)
        renamed[bit] = name

    # the logic with the renamed nets
    lines = [f"module {written_name(module.name)}(" +
             ", ".join(written_name(name) for name in kept_ports + list(new_ports)) + ");"]
    for name in kept_ports:
        direction, width = module.ports[name]
        bus = "" if width is None else f"[{width[0]}:{width[1]}] "
        lines.append(f"  {direction} {bus}{written_name(name)};")
    for name, (direction, _) in new_ports.items():
        lines.append(f"  {direction} {name};")
    used_wires = {bit.split("[")[0] if bit.endswith("]") else bit for bit in logic_bits}
    for name, width in module.wires.items():
        if name in used_wires and name not in renamed:
            bus = "" if width is None else f"[{width[0]}:{width[1]}] "
            lines.append(f"  wire {bus}{written_name(name)};")

    def rename(match):
        name = plain_name(match[1])
        key = bit_key(name, int(match[3])) if match[3] is not None and match[4] is None else name
        if key in renamed:
            return renamed[key]
        return match[0]

    for instance in logic:
        lines.append(instance["text"][0])
        for number, (pin, expression) in enumerate(instance["connections"]):
            comma = "," if number + 1 < len(instance["connections"]) else ""
            lines.append(f"    .{written_name(pin)}({TOKEN.sub(rename, expression)}){comma}")
        lines.append("  );")
    lines.append("endmodule")
    with open(arguments.logic, "w") as output:
        output.write("\n".join(lines) + "\n")

    record = {"top": module.name,
              "ports": [[name, *module.ports[name]] for name in module.port_order],
              "logic_ports": [[name, name] for name in kept_ports] +
              [[name, bit] for name, (_, bit) in new_ports.items()],
              "wires": sorted(bit for bit in box_pins
                              if not bit.startswith("1'b") and bit not in top_bits),
              "boxes": box_records}
    with open(arguments.map, "w") as output:
        json.dump(record, output, indent=1)
    inputs = sum(direction == "input" for direction, _ in new_ports.values())
    print(f"{len(boxes)} black boxes, {len(logic)} cells, {inputs} box outputs and "
          f"{len(new_ports) - inputs} box inputs made ports, "
          f"{len(module.port_order) - len(kept_ports)} outputs left to the boxes")
    return 0


def join(arguments):
    record = json.load(open(arguments.map))
    top = record["top"]
    routed = open(arguments.routed).read()
    header = HEADER.search(routed)
    if not header or plain_name(header[1]) != top:
        raise NetlistError(f"{arguments.routed}: the first module is not {top}")
    if len(re.findall(r"^\s*module\s", routed, re.M)) != 1:
        raise NetlistError(f"{arguments.routed}: more than one module")
    end = routed.rindex("endmodule")

    # The routed logic keeps its instance names, so the boxes join it in one flat module. Nets
    # that only join boxes get a prefix, because the router may name its own nets freely.
    new_ports = {name: bit for name, bit in record["logic_ports"] if name != bit}
    top_bits = set()
    for name, direction, width in record["ports"]:
        if width is None:
            top_bits.add(name)
        else:
            step = 1 if width[0] >= width[1] else -1
            top_bits.update(f"{name}[{index}]" for index in range(width[1], width[0] + step, step))

    # an output that a box drives and the logic reads is that output again
    aliases = {name: bit for name, bit in new_ports.items() if bit in top_bits}
    port_of_bit = {bit: name for name, bit in new_ports.items() if name not in aliases}

    def net(bit):
        if bit in port_of_bit:
            return port_of_bit[bit]
        if bit.startswith("1'b") or bit in top_bits:
            return written_bit(bit)
        return written_name(f"between_boxes_{bit}")

    lines = [f"module {written_name(arguments.name or top)}(" +
             ", ".join(written_name(name) for name, _, _ in record["ports"]) + ");"]
    kept = {name for name, bit in record["logic_ports"] if name == bit}
    for name, direction, width in record["ports"]:
        bus = "" if width is None else f"[{width[0]}:{width[1]}] "
        lines.append(f"  {direction} {bus}{written_name(name)};")
    for name in new_ports:
        if name not in aliases:
            lines.append(f"  wire {written_name(name)};")
    for bit in record["wires"]:
        if bit not in port_of_bit:
            lines.append(f"  wire {net(bit)};")

    def alias(match):
        name = plain_name(match[1])
        if name in aliases and match[2] is None:
            return written_bit(aliases[name])
        return match[0]

    # the routed body without its own port declarations
    body = []
    for line in routed[header.end():end].splitlines():
        declaration = DECLARATION.match(line)
        if declaration and declaration[1] != "wire":
            name = plain_name(declaration[4])
            if name not in kept and name not in new_ports:
                raise NetlistError(f"{arguments.routed}: port {name} is not in the map")
            continue
        body.append(TOKEN.sub(alias, line) if aliases else line)
    lines += body

    kept_boxes = [box for box in record["boxes"]
                  if arguments.keep is None or box["module"] in arguments.keep]
    if arguments.skip_empty and not kept_boxes:
        print(f"{arguments.name or top}: no box is kept")
        return 0
    for box in kept_boxes:
        lines.append(f"  {written_name(box['module'])} {written_name(box['instance'])} (")
        pins = list(box["connections"].items())
        for number, (pin, bits) in enumerate(pins):
            comma = "," if number + 1 < len(pins) else ""
            value = "{ " + ", ".join(net(bit) for bit in reversed(bits)) + " }" if bits else ""
            lines.append(f"    .{written_name(pin)}({value}){comma}")
        lines.append("  );")
    lines.append("endmodule")
    with open(arguments.output, "w") as output:
        output.write("\n".join(lines) + "\n")
    return 0


def cells(arguments):
    """the boxes that one unit stands for: every box of its module and of its size N"""
    modules = {}
    names = {}
    for path in arguments.boxes:
        more_modules, more_names = read_boxes(path)
        modules.update(more_modules)
        names.update(more_names)
    wanted = dict(parameter.split("=", 1) for parameter in arguments.parameter)
    found = set()
    for (module, parameters), name in names.items():
        values = dict(parameters)
        if module != arguments.module:
            continue
        if "N" in wanted and ("N" not in values or int(values["N"].split("'h")[-1], 16)
                              != int(wanted["N"])):
            continue
        found.add(name)
    if arguments.module in modules:
        found.add(arguments.module)
    print(" ".join(sorted(found)))
    return 0


def instances(arguments):
    record = json.load(open(arguments.map))
    print(" ".join(box["instance"] for box in record["boxes"]))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    split_command = commands.add_parser("split")
    split_command.add_argument("--netlist", required=True)
    split_command.add_argument("--boxes", required=True)
    split_command.add_argument("--box", action="append", required=True)
    split_command.add_argument("--logic", required=True)
    split_command.add_argument("--map", required=True)
    join_command = commands.add_parser("join")
    join_command.add_argument("--routed", required=True)
    join_command.add_argument("--map", required=True)
    join_command.add_argument("--output", required=True)
    join_command.add_argument("--keep", nargs="*", help="the boxes to keep, all if not given")
    join_command.add_argument("--name", help="the module's name, the top's if not given")
    join_command.add_argument("--skip-empty", action="store_true",
                              help="write nothing where no box is kept")
    cells_command = commands.add_parser("cells")
    cells_command.add_argument("--boxes", nargs="+", required=True)
    cells_command.add_argument("--module", required=True)
    cells_command.add_argument("--parameter", action="append", default=[])
    instances_command = commands.add_parser("instances")
    instances_command.add_argument("--map", required=True)
    arguments = parser.parse_args()
    commands = {"split": split, "join": join, "cells": cells, "instances": instances}
    try:
        return commands[arguments.command](arguments)
    except NetlistError as error:
        print(f"shell_netlist: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
