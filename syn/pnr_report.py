#!/usr/bin/env python3
"""One line per laid-out unit from its layout, check and equivalence reports.

Each argument is the layout folder of one unit, named after the unit. The run fails on a
missing report or line, an unrouted net, a router DRC violation, negative slack at either
corner, a step that failed, or an equivalence check that did not end in a proof.
"""

import argparse
import json
import pathlib
import re
import sys

BASE = pathlib.Path("asap7/alt_me/base")
CHECK_FIELDS = ("cells", "area", "utilization", "routed nets", "unrouted nets", "wiring faults",
                "WC setup slack", "WC hold slack", "BC setup slack", "BC hold slack")
FIELD_LINE = re.compile(r"^(?P<name>[A-Za-z ]+?) (?P<value>-?[\d.]+)$")
USAGE_LINE = re.compile(r"^(?P<step>[a-z]+) (?P<seconds>[\d.]+) s (?P<memory>\d+) KB$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text()


def read_check(folder):
    path = folder / "reports" / BASE / "7_layout_check.rpt"
    fields = {}
    for line in read_text(path).splitlines():
        match = FIELD_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        fields[match["name"]] = float(match["value"])
    for name in CHECK_FIELDS:
        if name not in fields:
            raise ReportError(f"{path}: no {name} line")
    return fields


def read_drc(folder):
    path = folder / "logs" / BASE / "5_2_route.json"
    try:
        metrics = json.loads(read_text(path))
        return int(metrics["detailedroute__route__drc_errors"])
    except (ValueError, KeyError) as error:
        raise ReportError(f"{path}: no router DRC count") from error


def read_usage(folder):
    path = folder / "usage.txt"
    seconds = 0.0
    memory = 0
    steps = set()
    for line in read_text(path).splitlines():
        match = USAGE_LINE.match(line)
        if not match:
            continue
        steps.add(match["step"])
        seconds += float(match["seconds"])
        memory = max(memory, int(match["memory"]))
    for step in ("synthesis", "layout", "check", "equivalence"):
        if step not in steps:
            raise ReportError(f"{path}: no {step} step")
    return seconds, memory


def read_unit(folder):
    failures = []
    failed = folder / "failed.txt"
    if failed.is_file():
        failures += [line for line in failed.read_text().splitlines() if line]
    check = read_check(folder)
    drc = read_drc(folder)
    proved = (folder / "equivalence.txt").is_file() and \
        (folder / "equivalence.txt").read_text().strip() == "equivalence proved"
    seconds, memory = read_usage(folder)
    if check["unrouted nets"]:
        failures.append(f"{check['unrouted nets']:.0f} unrouted nets")
    if check["wiring faults"]:
        failures.append(f"{check['wiring faults']:.0f} wiring faults")
    if drc:
        failures.append(f"{drc} router DRC violations")
    for corner in ("WC", "BC"):
        for kind in ("setup", "hold"):
            if check[f"{corner} {kind} slack"] < 0:
                failures.append(f"negative {corner} {kind} slack")
    if not proved:
        failures.append("equivalence not proved")
    return check, drc, proved, seconds, memory, sorted(set(failures))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=pathlib.Path)
    parser.add_argument("--no-header", action="store_true")
    arguments = parser.parse_args()

    columns = "{:<12} {:>9} {:>9} {:>5} {:>8} {:>8} {:>8} {:>8} {:>4} {:>9} {:>6} {:>6} {:>6}  {}"
    if not arguments.no_header:
        print(columns.format("unit", "cells", "area um2", "util", "WC setup", "WC hold",
                             "BC setup", "BC hold", "DRC", "nets", "equiv", "min", "GB",
                             "verdict"))
    status = 0
    for folder in arguments.folders:
        try:
            check, drc, proved, seconds, memory, failures = read_unit(folder)
        except ReportError as error:
            print(f"{folder.name:<12} FAILED: {error}")
            status = 1
            continue
        if failures:
            status = 1
        print(columns.format(
            folder.name, f"{check['cells']:,.0f}", f"{check['area']:,.0f}",
            f"{check['utilization']:.0f}%", f"{check['WC setup slack']:.1f}",
            f"{check['WC hold slack']:.1f}", f"{check['BC setup slack']:.1f}",
            f"{check['BC hold slack']:.1f}", drc, f"{check['routed nets']:,.0f}",
            "proved" if proved else "no", f"{seconds / 60:.1f}", f"{memory / 1048576:.1f}",
            "FAILED: " + ", ".join(failures) if failures else "ok"))
    return status


if __name__ == "__main__":
    sys.exit(main())
