#!/usr/bin/env python3
import argparse
import math
import re
import sys
from pathlib import Path

from report_common import NUMBER, UNTIMED_SLACK, ReportError, check_clock, negative, read_lines

# Unit instances of each top
UNITS = {
    "hnt_top": (
        "u_rx_parse",
        "u_rx_fc",
        "u_completer",
        "u_tx_req",
        "u_tx_arb",
        "u_tag_cpl",
        "u_cfg_ctl",
        "u_msg_err",
    ),
    "hnt_dll_top": (
        "u_ctl",
        "u_rx_dllp",
        "u_fc",
        "u_tx_frame",
        "u_lcrc_tx",
        "u_replay",
        "u_lcrc_rx",
        "u_rx_check",
        "u_tx_mux",
    ),
}
units = ()

SYNCHRONIZER = "u_rst_sync"
SYNCHRONIZER_FLOPS = 2

SUMMARY_KEYS = ("wns", "tns", "cells", "area", "macros", "estimate_period")

ENDPOINT_LINE = re.compile(
    rf"^Endpoint (?P<end>\S+), slack (?P<slack>{NUMBER})(?:, from (?P<start>\S+))?$"
)
START_LINE = re.compile(r"^Startpoint (?P<start>\S+), (?:rising|falling) edge of (?P<clock>\S+)$")
HEADER_LINE = re.compile(r"^\s*delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
OFFSET_LINE = re.compile(rf"^\s*{NUMBER}\s+{NUMBER}\s+(?:input|output) delay and latency$")
CELL_LINE = re.compile(
    rf"^\s*(?P<delay>{NUMBER})\s+(?P<time>{NUMBER})\s+[\^v]\s+(?P<fanout>\d+)\s+"
    rf"{NUMBER}\s+{NUMBER}\s+(?P<pins>\S+(?: -> \S+)?) \((?P<cell>[^)]+)\) \S+$"
)
ARRIVAL_LINE = re.compile(rf"^\s*(?P<time>{NUMBER})\s+arrival at (?P<end>\S+) \((?P<cell>[^)]+)\)$")
REQUIRED_LINE = re.compile(rf"^\s*(?P<time>{NUMBER})\s+required$")
SLACK_LINE = re.compile(rf"^\s*(?P<slack>{NUMBER})\s+slack \((?:met|violated)\)$")

PORT_LINE = re.compile(r"^(?P<kind>synchronizer|tree|logic) (?P<name>\S+)$")
PORT_END_LINE = re.compile(r"^end (?P<synchronizer>\d+) (?P<pins>\d+)$")
TOP_PIN_LINE = re.compile(r"^(?P<kind>pin|constant) (?P<pin>\S+)$")
TOP_END_LINE = re.compile(r"^end (?P<pins>\d+) (?P<constant>\d+) (?P<checks>\d+)$")
TOP_CHECK_LINE = re.compile(
    rf"^(?P<check>recovery|removal) (?P<pin>\S+) (?P<slack>{NUMBER}) from (?P<start>\S+)$"
)
RESET_CHECKS = ("recovery", "removal")

# Cells that carry sums and compares, so that a path through a chain of them
# reads as arithmetic.
ARITHMETIC_CELLS = re.compile(r"^(FA|HA|MAJ|XOR|XNOR)")


def is_comment(line):
    return line.startswith("#")


def read_ended(path, end_pattern):
    """Lines of a report that must close with an end line and hold no line twice."""
    body = []
    end = None
    seen = set()
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip() or is_comment(line):
            continue
        if end is not None:
            raise ReportError(f"{path}:{number}: line after the end line: {line!r}")
        if line in seen:
            raise ReportError(f"{path}:{number}: second line {line!r}")
        seen.add(line)
        end = end_pattern.match(line)
        if not end:
            body.append((number, line))
    if end is None:
        raise ReportError(f"{path}: report has no end line, so it may be cut short")
    return body, end


def read_summary(path):
    values = {}
    clocks = {}
    end = False
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip() or is_comment(line):
            continue
        if end:
            raise ReportError(f"{path}:{number}: line after the end line: {line!r}")
        fields = line.split()
        if fields == ["end"]:
            end = True
            continue
        if len(fields) == 2 and fields[0] == "design":
            if "design" in values:
                raise ReportError(f"{path}:{number}: second design line")
            values["design"] = fields[1]
            continue
        if len(fields) == 3 and fields[0] == "clock":
            if fields[1] in clocks:
                raise ReportError(f"{path}:{number}: second line for clock {fields[1]}")
            try:
                clocks[fields[1]] = float(fields[2])
            except ValueError as error:
                raise ReportError(f"{path}:{number}: not a number: {line!r}") from error
            continue
        if len(fields) != 2 or fields[0] not in SUMMARY_KEYS:
            raise ReportError(f"{path}:{number}: not understood: {line!r}")
        if fields[0] in values:
            raise ReportError(f"{path}:{number}: second {fields[0]} line")
        try:
            values[fields[0]] = float(fields[1])
        except ValueError as error:
            raise ReportError(f"{path}:{number}: not a number: {line!r}") from error
    if not end:
        raise ReportError(f"{path}: report has no end line, so it may be cut short")
    missing = [key for key in ("design",) + SUMMARY_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: no value for {', '.join(missing)}")
    if values["design"] not in UNITS:
        raise ReportError(f"{path}: {values['design']} is not a top of this project")
    values["period"] = check_clock(path, clocks)
    if values["wns"] >= UNTIMED_SLACK:
        raise ReportError(f"{path}: no path is timed (worst slack {values['wns']})")
    return values


def read_endpoints(path):
    endpoints = []
    lines = [line for line in read_lines(path) if line.strip() and not is_comment(line)]
    # With no failing endpoint the report holds this one line and nothing else.
    if [line.strip() for line in lines] == ["no path is found"]:
        return endpoints
    if not lines:
        raise ReportError(f"{path}: report is empty")
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip() or is_comment(line):
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: not understood: {line!r}")
        endpoints.append((match["end"], float(match["slack"]), match["start"]))
    return endpoints


def read_paths(path):
    """Parse full path reports into dicts, one for each endpoint."""
    paths = []
    current = None
    for number, line in enumerate(read_lines(path), 1):
        where = f"{path}:{number}"
        if not line.strip() or is_comment(line):
            continue
        match = ENDPOINT_LINE.match(line)
        if match:
            if current is not None:
                raise ReportError(f"{where}: path of {current['end']} has no slack line")
            current = {"end": match["end"], "slack": float(match["slack"]), "cells": []}
            continue
        if current is None:
            raise ReportError(f"{where}: not understood outside a path: {line!r}")
        match = START_LINE.match(line)
        if match:
            current["start"] = match["start"]
            continue
        if HEADER_LINE.match(line) or OFFSET_LINE.match(line) or REQUIRED_LINE.match(line):
            continue
        match = CELL_LINE.match(line)
        if match:
            current["cells"].append(
                (match["cell"], float(match["delay"]), int(match["fanout"]))
            )
            continue
        match = ARRIVAL_LINE.match(line)
        if match:
            if match["end"] != current["end"]:
                raise ReportError(f"{where}: arrival at {match['end']}, not {current['end']}")
            continue
        match = SLACK_LINE.match(line)
        if match:
            if not math.isclose(float(match["slack"]), current["slack"], abs_tol=1e-3):
                raise ReportError(f"{where}: slack differs from the endpoint line")
            if "start" not in current:
                raise ReportError(f"{where}: path of {current['end']} has no startpoint")
            paths.append(current)
            current = None
            continue
        raise ReportError(f"{where}: not understood: {line!r}")
    if current is not None:
        raise ReportError(f"{path}: report ends inside the path of {current['end']}")
    return paths


def read_reset_port(path):
    """Flops of the reset synchronizer, and the flops whose asynchronous pins rst_n reaches."""
    synchronizer = set()
    tree = set()
    logic = set()
    pins = 0
    body, end = read_ended(path, PORT_END_LINE)
    for number, line in body:
        match = PORT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: not understood: {line!r}")
        if match["kind"] == "synchronizer":
            synchronizer.add(match["name"])
        elif match["kind"] == "tree":
            tree.add(cell_of(match["name"]))
            pins += 1
        else:
            logic.add(cell_of(match["name"]))
            pins += 1
    if (int(end["synchronizer"]), int(end["pins"])) != (len(synchronizer), pins):
        raise ReportError(f"{path}: the end line does not count the lines above it")
    strays = sorted(name for name in synchronizer if not name.startswith(f"{SYNCHRONIZER}."))
    if strays:
        raise ReportError(f"{path}: {', '.join(strays)} lie outside {SYNCHRONIZER}")
    if len(synchronizer) != SYNCHRONIZER_FLOPS:
        raise ReportError(
            f"{path}: {len(synchronizer)} flops in the reset synchronizer, not {SYNCHRONIZER_FLOPS}"
        )
    return synchronizer, tree, logic


def read_reset_top(path):
    """Recovery and removal slack of each asynchronous pin of the top's own flops."""
    pins = set()
    constant = set()
    checks = {check: {} for check in RESET_CHECKS}
    body, end = read_ended(path, TOP_END_LINE)
    for number, line in body:
        where = f"{path}:{number}"
        match = TOP_PIN_LINE.match(line)
        if match:
            (pins if match["kind"] == "pin" else constant).add(match["pin"])
            continue
        match = TOP_CHECK_LINE.match(line)
        if not match:
            raise ReportError(f"{where}: not understood: {line!r}")
        if match["pin"] not in pins:
            raise ReportError(f"{where}: {match['pin']} is not listed as a pin")
        if match["pin"] in checks[match["check"]]:
            raise ReportError(f"{where}: second {match['check']} line for {match['pin']}")
        checks[match["check"]][match["pin"]] = (float(match["slack"]), match["start"])
    counted = (len(pins), len(constant), sum(len(checks[check]) for check in RESET_CHECKS))
    if tuple(int(end[key]) for key in ("pins", "constant", "checks")) != counted:
        raise ReportError(f"{path}: the end line does not count the lines above it")
    for check in RESET_CHECKS:
        untimed = sorted(pins - set(checks[check]))
        if untimed:
            raise ReportError(f"{path}: no {check} check at {', '.join(untimed)}")
    return pins, constant, checks


def names(cells):
    return ", ".join(sorted(strip_pin(cell) for cell in cells))


def cell_of(pin):
    return re.sub(r"/[A-Za-z_]+$", "", pin)


def unit_of(name):
    prefix = name.split(".", 1)[0]
    if prefix in units:
        return prefix
    return "top" if "." in name or "$" in name else "port"


def strip_pin(name):
    """Register name without its cell tag and pin, as the RTL spells it."""
    name = re.sub(r"/[A-Za-z_]+$", "", name)
    return re.sub(r"\$_[A-Z0-9_]+_$", "", name)


def describe(path):
    cells = path["cells"][1:]
    levels = len(cells)
    arithmetic = sum(1 for cell, _, _ in cells if ARITHMETIC_CELLS.match(cell))
    fanout = max((fanout for _, _, fanout in cells), default=0)
    return f"{levels} levels, {arithmetic} arithmetic, fan-out up to {fanout}"


def group_endpoints(endpoints):
    """Failing endpoints by word, worst first, with the number of failing bits."""
    groups = {}
    for end, slack, start in endpoints:
        word = re.sub(r"\[\d+\]$", "", strip_pin(end))
        origin = re.sub(r"\[\d+\]$", "", strip_pin(start or "unknown"))
        key = (word, origin)
        if key in groups:
            groups[key][3] += 1
        else:
            groups[key] = [word, origin, slack, 1]
    return sorted(groups.values(), key=lambda group: group[2])


def check_totals(summary, endpoints):
    failing = [slack for _, slack, _ in endpoints]
    if any(not negative(slack) and slack > 0 for slack in failing):
        raise ReportError("the list of failing endpoints holds one that passes")
    total = sum(failing)
    if not math.isclose(total, summary["tns"], rel_tol=1e-4, abs_tol=0.05):
        raise ReportError(
            f"failing endpoints add up to {total:.1f} ps, the total negative slack is "
            f"{summary['tns']:.1f} ps"
        )
    if failing and not math.isclose(min(failing), summary["wns"], abs_tol=1e-3):
        raise ReportError("the worst failing endpoint is not the worst slack")
    if not failing and negative(summary["wns"]):
        raise ReportError("worst slack is negative, but no endpoint fails")


def main():
    global units
    parser = argparse.ArgumentParser(description="Timing summary of a synthesis run.")
    parser.add_argument("folder", type=Path, help="folder of the synthesis reports")
    parser.add_argument("--worst", type=int, default=10, help="failing registers to list (10)")
    parser.add_argument(
        "--require-met", action="store_true", help="exit with 1 if any endpoint fails"
    )
    args = parser.parse_args()

    summary = read_summary(args.folder / "summary.rpt")
    units = UNITS[summary["design"]]
    endpoints = read_endpoints(args.folder / "endpoints.rpt")
    check_totals(summary, endpoints)
    worst = read_paths(args.folder / "paths.rpt")
    if not worst:
        raise ReportError("paths.rpt holds no path")
    if not math.isclose(worst[0]["slack"], summary["wns"], abs_tol=1e-3):
        raise ReportError("the first path of paths.rpt is not the worst slack")

    print(f"design                {summary['design']:>10s}")
    print(f"clock period          {summary['period']:10.1f} ps")
    print(f"worst negative slack  {min(summary['wns'], 0.0):10.1f} ps")
    print(f"total negative slack  {summary['tns']:10.1f} ps")
    print(f"failing endpoints     {len(endpoints):10d}")
    print(f"worst slack           {summary['wns']:10.1f} ps")
    print(f"period estimated after repair {summary['estimate_period']:10.1f} ps")
    print(f"cells                 {int(summary['cells']):10d}")
    print(f"area                  {summary['area']:10.1f} um2")
    print(f"macros                {int(summary['macros']):10d}")

    print()
    print(f"Worst {args.worst} failing registers, bits of one word taken together")
    for end, start, slack, bits in group_endpoints(endpoints)[: args.worst]:
        print(f"  {slack:9.1f}  {unit_of(end):12s} {start} -> {end}  ({bits} bits)")

    path = worst[0]
    print()
    print("Worst path")
    print(
        f"  {path['slack']:9.1f}  {unit_of(path['end']):12s} "
        f"{strip_pin(path['start'])} -> {strip_pin(path['end'])}  ({describe(path)})"
    )

    for title, prefix in (
        ("Worst path ending in each unit", "unit_"),
        ("Worst path from a register to each unit", "unit_internal_"),
    ):
        print()
        print(title)
        for unit in units:
            name = f"{prefix}{unit}.rpt"
            paths = read_paths(args.folder / name)
            if len(paths) != 1:
                raise ReportError(f"{name} holds {len(paths)} paths, not one")
            path = paths[0]
            if unit_of(path["end"]) != unit:
                raise ReportError(f"{name} ends at {path['end']}, outside {unit}")
            if prefix == "unit_internal_" and unit_of(path["start"]) == "port":
                raise ReportError(f"{name} starts at the port {path['start']}")
            print(
                f"  {unit:12s} {path['slack']:9.1f}  "
                f"{strip_pin(path['start'])} -> {strip_pin(path['end'])}  ({describe(path)})"
            )

    # The reset checks fail the run with or without --require-met.
    status = 0
    synchronizer, tree, logic = read_reset_port(args.folder / "reset_port.rpt")
    print()
    print("Flops whose asynchronous pins rst_n reaches")
    for cell in sorted(tree | logic):
        where = "synchronizer" if cell in synchronizer else "outside the synchronizer"
        way = "through logic" if cell in logic else "through buffers"
        print(f"  {strip_pin(cell)}  ({where}, {way})")
    faults = []
    strays = sorted((tree | logic) - synchronizer)
    if strays:
        faults.append(f"drives flops outside the synchronizer: {names(strays)}")
    if synchronizer - tree:
        faults.append(f"does not drive the synchronizer's {names(synchronizer - tree)}")
    if logic:
        faults.append(f"reaches {names(logic)} through logic")
    for fault in faults:
        print(f"timing_report: rst_n {fault}", file=sys.stderr)
        status = 1

    pins, constant, checks = read_reset_top(args.folder / "reset_top.rpt")
    print()
    print("Recovery and removal at the flops outside the units and the synchronizer")
    print(f"  asynchronous pins in use {len(pins):6d}, tied off {len(constant):6d}")
    for check in RESET_CHECKS:
        if not pins:
            print(f"  worst {check:8s}  none timed")
            continue
        pin, (slack, start) = min(checks[check].items(), key=lambda item: item[1][0])
        print(f"  worst {check:8s} {slack:9.1f}  {strip_pin(start)} -> {strip_pin(pin)}")
        failing = [pin for pin, (slack, _) in checks[check].items() if negative(slack)]
        if failing:
            print(f"timing_report: {len(failing)} pins miss {check}", file=sys.stderr)
            status = 1
    from_port = sorted(
        strip_pin(pin)
        for pin in pins
        if any(checks[check][pin][1] == "rst_n" for check in RESET_CHECKS)
    )
    if from_port:
        print(f"timing_report: rst_n reaches {', '.join(from_port)}", file=sys.stderr)
        status = 1

    if args.require_met and endpoints:
        print(f"timing_report: {len(endpoints)} endpoints miss the clock", file=sys.stderr)
        status = 1
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"timing_report: {error}", file=sys.stderr)
        sys.exit(1)
