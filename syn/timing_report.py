#!/usr/bin/env python3
"""Per-unit summary of the synthesis reports, failing on negative slack.

Each argument is the report folder of one unit, named after the unit.
"""

import argparse
import pathlib
import re
import sys

PATH_LINE = re.compile(
    r"^Path from (?P<start>\S+) to (?P<end>\S+): starts at (?P<starts>-?[\d.]+), "
    r"arrives at (?P<arrives>-?[\d.]+), is needed at (?P<needed>-?[\d.]+), "
    r"slack (?P<slack>-?[\d.]+)$")
MODULE_LINE = re.compile(r"^Module (?P<module>\S+): period (?P<period>[\d.]+)")
FIELD_LINE = re.compile(r"^(?P<name>[a-z_ ]+?) (?P<value>-?[\d.]+|none)$")


class ReportError(Exception):
    pass


def read_lines(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    lines = [line.rstrip("\n") for line in path.read_text().splitlines()]
    if not any(line.strip() for line in lines):
        raise ReportError(f"{path}: empty")
    return path, lines


def read_fields(folder, name, wanted, ignored=()):
    """name value lines, every one of wanted present exactly once"""
    path, lines = read_lines(folder, name)
    fields = {}
    for number, line in enumerate(lines, 1):
        if not line.strip() or line.startswith("#"):
            continue
        if any(line.startswith(prefix) for prefix in ignored):
            continue
        match = FIELD_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        field = match["name"]
        if field in fields:
            raise ReportError(f"{path}:{number}: {field} given twice")
        fields[field] = match["value"]
    for field in wanted:
        if field not in fields:
            raise ReportError(f"{path}: no {field} line")
    return fields


def read_paths(folder):
    """paths of the layout estimate, worst first"""
    path, lines = read_lines(folder, "estimate.rpt")
    periods = []
    paths = []
    for number, line in enumerate(lines, 1):
        if line.startswith("Module "):
            match = MODULE_LINE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
            periods.append(float(match["period"]))
        elif line.startswith("Path "):
            match = PATH_LINE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
            paths.append((float(match["slack"]), match["start"], match["end"]))
    if not periods:
        raise ReportError(f"{path}: no module section")
    if not paths:
        raise ReportError(f"{path}: no path section")
    return min(periods), sorted(paths)


def number(text, kind=float):
    try:
        return kind(text)
    except ValueError as error:
        raise ReportError(f"'{text}' is not a number") from error


def read_unit(folder):
    results = read_fields(folder, "results.rpt",
                          ("cells", "registers", "area", "worst slack"),
                          ignored=("slacks are", "cpu ", "peak memory ", "total negative slack"))
    counts = read_fields(folder, "counts.rpt", ("macros",))
    speed = read_fields(folder, "speed.rpt", ("speed first slack",))
    period, paths = read_paths(folder)
    unrepaired = results["worst slack"]
    return {
        "unit": folder.name,
        "period": period,
        "slack": paths[0][0],
        "worst": paths[0],
        "paths": paths,
        "unrepaired": None if unrepaired == "none" else number(unrepaired),
        "speed": None if speed["speed first slack"] == "none"
        else number(speed["speed first slack"]),
        "cells": number(results["cells"], int),
        "area": number(results["area"]),
        "registers": number(results["registers"], int),
        "macros": number(counts["macros"], int),
    }


def show(value, digits=0):
    return "-" if value is None else f"{value:,.{digits}f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=pathlib.Path)
    parser.add_argument("--paths", type=int, default=3, help="worst paths listed per unit")
    arguments = parser.parse_args()

    units = []
    failed = False
    for folder in arguments.folders:
        try:
            units.append(read_unit(folder))
        except ReportError as error:
            print(f"timing_report: {error}", file=sys.stderr)
            failed = True
    if failed:
        return 1

    header = ("unit", "slack ps", "unrepaired ps", "speed ps", "cells", "area um2", "registers",
              "macros")
    rows = [(unit["unit"], show(unit["slack"]), show(unit["unrepaired"]), show(unit["speed"]),
             show(unit["cells"]), show(unit["area"]), show(unit["registers"]),
             show(unit["macros"])) for unit in units]
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) if column == 0 else cell.rjust(width)
                        for column, (cell, width) in enumerate(zip(row, widths))))

    print()
    for unit in units:
        print(f"{unit['unit']} worst paths:")
        for slack, start, end in unit["paths"][:arguments.paths]:
            print(f"  {slack:9.1f}  {start} -> {end}")

    late = [unit for unit in units if unit["slack"] < 0]
    for unit in late:
        negative = sum(1 for path in unit["paths"] if path[0] < 0)
        print(f"timing_report: {unit['unit']} has {negative} listed paths with negative slack, "
              f"worst {unit['slack']:.1f} ps", file=sys.stderr)
    return 1 if late else 0


if __name__ == "__main__":
    sys.exit(main())
