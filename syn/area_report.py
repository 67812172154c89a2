#!/usr/bin/env python3
"""Cells, registers and area of each submodule, from synthesis runs that kept the hierarchy.

Each argument is the report folder of one unit synthesized with the hierarchy kept. Variants
of a module are counted under its name, and every figure includes the modules below.
"""

import argparse
import pathlib
import re
import sys

HEADER = re.compile(r"^=== (?P<name>.+) ===$")
CELLS = re.compile(r"^\s+(?P<count>\d+)\s+(?P<area>[\d.]+) cells$")
CELL = re.compile(r"^\s+(?P<count>\d+)\s+(?P<area>[\d.]+)\s+(?P<cell>\S+)$")
SUBMODULE = re.compile(r"^\s+(?P<count>\d+)\s+-\s{3}(?P<name>\S+)$")


def base_name(module):
    return re.sub(r"(__[0-9a-f]+)?(\$\d+)?$", "", module.lstrip("\\"))


def read_modules(path):
    modules = {}
    current = None
    for line in path.read_text().splitlines():
        header = HEADER.match(line)
        if header:
            name = header["name"]
            current = None if name == "design hierarchy" else name
            if current:
                modules[current] = {"cells": 0, "registers": 0, "area": 0.0, "children": []}
            continue
        if current is None:
            continue
        module = modules[current]
        if match := CELLS.match(line):
            module["cells"] = int(match["count"])
            module["area"] = float(match["area"])
        elif match := SUBMODULE.match(line):
            module["children"].append((match["name"], int(match["count"])))
        elif (match := CELL.match(line)) and match["cell"].startswith("DFF"):
            module["registers"] += int(match["count"])
    if not modules:
        raise ValueError(f"{path}: no module section")
    return modules


def gather(modules, name, path, multiplier, tree):
    """own figures of every instance path by module names, summed over variants and copies"""
    module = modules[name]
    entry = tree.setdefault(path, {"instances": 0, "own": [0, 0, 0.0]})
    entry["instances"] += multiplier
    entry["own"] = [mine + multiplier * theirs for mine, theirs in
                    zip(entry["own"], (module["cells"], module["registers"], module["area"]))]
    for child, count in module["children"]:
        gather(modules, child, path + (base_name(child),), multiplier * count, tree)


def show(tree, levels):
    for path in sorted(tree, key=lambda path: [name for name in path]):
        if len(path) > levels:
            continue
        inclusive = [0, 0, 0.0]
        for other, entry in tree.items():
            if other[:len(path)] == path:
                inclusive = [a + b for a, b in zip(inclusive, entry["own"])]
        instances = tree[path]["instances"]
        parent = path[:-1]
        label = "  " * (len(path) - 1) + path[-1]
        if parent in tree and tree[parent]["instances"]:
            copies = instances // tree[parent]["instances"]
            label += f" x{copies}" if copies > 1 else ""
        print(f"{label:<34} {inclusive[0]:>10,} {inclusive[1]:>10,} {inclusive[2]:>11,.0f}")
        has_children = any(len(other) == len(path) + 1 and other[:len(path)] == path
                           for other in tree)
        if has_children and len(path) < levels:
            own = tree[path]["own"]
            print(f"{'  ' * len(path) + '(own logic)':<34} {own[0]:>10,} {own[1]:>10,} "
                  f"{own[2]:>11,.0f}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=pathlib.Path)
    parser.add_argument("--levels", type=int, default=3)
    arguments = parser.parse_args()
    print(f"{'module':<34} {'cells':>10} {'registers':>10} {'area um2':>11}")
    for folder in arguments.folders:
        modules = read_modules(folder / "modules.rpt")
        children = {child for module in modules.values() for child, _ in module["children"]}
        tops = [name for name in modules if name not in children]
        if len(tops) != 1:
            print(f"area_report: {folder}: {len(tops)} top modules", file=sys.stderr)
            return 1
        tree = {}
        gather(modules, tops[0], (base_name(tops[0]),), 1, tree)
        show(tree, arguments.levels)
    return 0


if __name__ == "__main__":
    sys.exit(main())
