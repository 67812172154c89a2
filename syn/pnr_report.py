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
                "clock slew", "WC setup slack", "WC hold slack", "BC setup slack", "BC hold slack")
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


def read_hold_buffers(folder):
    """hold buffers that clock tree synthesis and global routing inserted"""
    count = 0
    for stage, prefix in (("4_1_cts", "cts"), ("5_1_grt", "globalroute")):
        path = folder / "logs" / BASE / f"{stage}.json"
        try:
            metrics = json.loads(read_text(path))
            count += int(metrics[f"{prefix}__design__instance__count__hold_buffer"])
        except (ValueError, KeyError) as error:
            raise ReportError(f"{path}: no hold buffer count") from error
    return count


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


def attempt(failures, reader, folder):
    """a reader's result, or None with the fault noted"""
    try:
        return reader(folder)
    except ReportError as error:
        failures.append(str(error))
        return None


def read_unit(folder):
    failures = []
    failed = folder / "failed.txt"
    if failed.is_file():
        failures += [line for line in failed.read_text().splitlines() if line]
    check = attempt(failures, read_check, folder)
    drc = attempt(failures, read_drc, folder)
    hold = attempt(failures, read_hold_buffers, folder)
    usage = attempt(failures, read_usage, folder)
    proved = (folder / "equivalence.txt").is_file() and \
        (folder / "equivalence.txt").read_text().strip() == "equivalence proved"
    if check:
        if check["unrouted nets"]:
            failures.append(f"{check['unrouted nets']:.0f} unrouted nets")
        if check["wiring faults"]:
            failures.append(f"{check['wiring faults']:.0f} wiring faults")
        for corner in ("WC", "BC"):
            for kind in ("setup", "hold"):
                if check[f"{corner} {kind} slack"] < 0:
                    failures.append(f"negative {corner} {kind} slack")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if not proved:
        failures.append("equivalence not proved")
    return check, drc, hold, proved, usage, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=pathlib.Path)
    parser.add_argument("--no-header", action="store_true")
    arguments = parser.parse_args()

    columns = ("{:<14} {:>9} {:>9} {:>5} {:>8} {:>8} {:>8} {:>8} {:>7} {:>4} {:>9} {:>6} "
               "{:>6} {:>6} {:>6}  {}")
    if not arguments.no_header:
        print(columns.format("unit", "cells", "area um2", "util", "WC setup", "WC hold",
                             "BC setup", "BC hold", "hold bf", "DRC", "nets", "equiv", "slew",
                             "min", "GB", "verdict"))
    status = 0
    for folder in arguments.folders:
        check, drc, hold, proved, usage, failures = read_unit(folder)
        if failures:
            status = 1
        figure = (lambda name, form: "-" if check is None else form.format(check[name]))
        print(columns.format(
            folder.name, figure("cells", "{:,.0f}"), figure("area", "{:,.0f}"),
            figure("utilization", "{:.0f}%"), figure("WC setup slack", "{:.1f}"),
            figure("WC hold slack", "{:.1f}"), figure("BC setup slack", "{:.1f}"),
            figure("BC hold slack", "{:.1f}"), "-" if hold is None else f"{hold:,}",
            "-" if drc is None else drc,
            figure("routed nets", "{:,.0f}"), "proved" if proved else "no",
            figure("clock slew", "{:.1f}"),
            "-" if usage is None else f"{usage[0] / 60:.1f}",
            "-" if usage is None else f"{usage[1] / 1048576:.1f}",
            "FAILED: " + "; ".join(failures) if failures else "ok"))
    return status


if __name__ == "__main__":
    sys.exit(main())
