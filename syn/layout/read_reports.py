#!/usr/bin/env python3
import argparse
import math
import re
import sys
from pathlib import Path

# The common pieces of both report readers stand one folder up.
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from report_common import NUMBER, UNTIMED_SLACK, ReportError, check_clock, negative, read_lines  # noqa: E402

CORNERS = ("WC", "BC")
SIDES = ("setup", "hold")

# Every unit of both blocks
UNITS = (
    "hnt_cfg_ctl",
    "hnt_msg_err",
    "hnt_rx_parse",
    "hnt_completer",
    "hnt_tx_req",
    "hnt_tx_arb",
    "hnt_rx_fc",
    "hnt_tag_cpl",
    "hnt_dll_ctl",
    "hnt_dll_rx_dllp",
    "hnt_dll_fc",
    "hnt_dll_tx_frame",
    "hnt_dll_lcrc",
    "hnt_dll_replay",
    "hnt_dll_lcrc_rx",
    "hnt_dll_rx_check",
    "hnt_dll_tx_mux",
)

SIGNOFF_LINES = {
    "design": re.compile(r"^design (?P<value>\S+)$"),
    "clock": re.compile(rf"^clock (?P<name>\S+) (?P<period>{NUMBER})$"),
    "slack": re.compile(
        rf"^slack (?P<corner>WC|BC) (?P<side>setup|hold) worst (?P<worst>{NUMBER}) total (?P<total>{NUMBER})$"
    ),
    "instances": re.compile(r"^instances (?P<value>\d+)$"),
    "macros": re.compile(r"^macros (?P<value>\d+)$"),
    "async_pins": re.compile(
        r"^async_pins (?P<value>\d+) tied (?P<tied>\d+) recovery (?P<recovery>\d+) removal (?P<removal>\d+)$"
    ),
    "wiring_faults": re.compile(r"^wiring_faults (?P<value>\d+)$"),
}

ENDPOINT_SKIP = (
    re.compile(r"^No paths found\.$"),
    re.compile(r"^(max|min)_delay/(setup|hold) group \S+$"),
    re.compile(r"^\s*Required\s+Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"),
)
ENDPOINT_LINE = re.compile(
    rf"^(?P<end>\S+) \([^)]+\)\s+{NUMBER}\s+{NUMBER}\s+(?P<slack>{NUMBER}) \((?P<state>VIOLATED|MET)\)$"
)

AREA_LINE = re.compile(rf"^Design area (?P<area>{NUMBER}) um\^2 (?P<util>{NUMBER})% utilization\.$")

POWER_SKIP = (
    re.compile(r"^Group\s+Internal\s+Switching\s+Leakage\s+Total$"),
    re.compile(r"^\s+Power\s+Power\s+Power\s+Power \(Watts\)$"),
    re.compile(r"^-+$"),
    re.compile(rf"^(Sequential|Combinational|Clock|Macro|Pad)(\s+{NUMBER}){{4}}\s+{NUMBER}%$"),
    re.compile(rf"^(\s+{NUMBER}%){{3}}$"),
)
POWER_TOTAL = re.compile(rf"^Total(\s+{NUMBER}){{3}}\s+(?P<total>{NUMBER})\s+{NUMBER}%$")

ROUTER_VIOLATIONS = re.compile(r"Number of violations = (?P<count>\d+)\.")
ROUTER_DONE = re.compile(r"Complete detail routing\.")
SECONDS_LINE = re.compile(r"^(?P<step>synthesis|layout|equivalence) (?P<seconds>\d+)$")
EXIT_LINE = re.compile(r"^(?P<check>reference|synthesized|routed) (?P<code>\d+|missing)$")


def read_signoff(path):
    values = {"slack": {}, "clock": {}}
    for number, line in enumerate(read_lines(path), 1):
        for key, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: not understood: {line!r}")
        if key == "slack":
            side = (match["corner"], match["side"])
            if side in values["slack"]:
                raise ReportError(f"{path}:{number}: second {side[1]} slack at corner {side[0]}")
            values["slack"][side] = (float(match["worst"]), float(match["total"]))
        elif key == "clock":
            if match["name"] in values["clock"]:
                raise ReportError(f"{path}:{number}: second line for clock {match['name']}")
            values["clock"][match["name"]] = float(match["period"])
        elif key in values:
            raise ReportError(f"{path}:{number}: second {key} line")
        elif key == "async_pins":
            values[key] = {name: int(match[name]) for name in ("value", "tied", "recovery", "removal")}
        else:
            values[key] = match["value"]
    for key in SIGNOFF_LINES:
        if key not in ("slack", "clock") and key not in values:
            raise ReportError(f"{path}: no {key} line")
    for corner in CORNERS:
        for side in SIDES:
            if (corner, side) not in values["slack"]:
                raise ReportError(f"{path}: no {side} slack at corner {corner}")
            worst = values["slack"][(corner, side)][0]
            if not abs(worst) < UNTIMED_SLACK:
                raise ReportError(f"{path}: no path is timed for {side} at corner {corner}")
    check_clock(path, values["clock"])
    reset = values["async_pins"]
    if reset["value"] == 0:
        raise ReportError(f"{path}: no asynchronous pin is driven by a signal")
    for check in ("recovery", "removal"):
        if reset[check] != reset["value"]:
            raise ReportError(
                f"{path}: {reset[check]} of {reset['value']} asynchronous pins have a {check} check"
            )
    return values


def count_failing(path, worst, total):
    slacks = []
    lines = read_lines(path)
    if not any(line.strip() for line in lines):
        raise ReportError(f"{path}: report is empty")
    no_paths = False
    for number, line in enumerate(lines, 1):
        if line == "No paths found.":
            no_paths = True
        if not line.strip() or any(pattern.match(line) for pattern in ENDPOINT_SKIP):
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: not understood: {line!r}")
        slacks.append((float(match["slack"]), match["state"] == "VIOLATED"))
    if not slacks and not no_paths:
        raise ReportError(f"{path}: lists no endpoint and does not say that no path is found")
    # A slack that rounds to zero still fails if the timer calls it violated.
    failing = [slack for slack, violated in slacks if negative(slack) or violated]
    if negative(worst) and not failing:
        raise ReportError(f"{path}: worst slack {worst} but no failing endpoint listed")
    if failing and not math.isclose(min(failing), worst, abs_tol=0.02):
        raise ReportError(f"{path}: worst listed slack {min(failing)} is not {worst}")
    if not math.isclose(sum(failing), total, rel_tol=1e-3, abs_tol=0.1):
        raise ReportError(f"{path}: failing slacks add up to {sum(failing):.2f}, not {total}")
    return len(failing)


def read_area(path):
    lines = [line for line in read_lines(path) if line.strip()]
    if len(lines) != 1 or not AREA_LINE.match(lines[0]):
        raise ReportError(f"{path}: not understood: {lines!r}")
    match = AREA_LINE.match(lines[0])
    return float(match["area"]), float(match["util"])


def read_power(path):
    total = None
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip() or any(pattern.match(line) for pattern in POWER_SKIP):
            continue
        match = POWER_TOTAL.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: not understood: {line!r}")
        total = float(match["total"])
    if total is None:
        raise ReportError(f"{path}: no total power")
    return total


def read_router_violations(path, drc_path):
    lines = read_lines(path)
    counts = [int(match["count"]) for match in map(ROUTER_VIOLATIONS.search, lines) if match]
    if not counts:
        raise ReportError(f"{path}: the router reports no violation count")
    if not any(ROUTER_DONE.search(line) for line in lines):
        raise ReportError(f"{path}: the router did not finish detailed routing")
    # The router lists every violation left at the end in this report.
    listed = [line for line in read_lines(drc_path) if line.strip()]
    if listed and counts[-1] == 0:
        raise ReportError(f"{drc_path}: lists violations, but the router counted none")
    return counts[-1]


def read_keyed(path, pattern, key, value):
    result = {}
    for number, line in enumerate(read_lines(path), 1):
        match = pattern.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: not understood: {line!r}")
        if match[key] in result:
            raise ReportError(f"{path}:{number}: second line for {match[key]}")
        result[match[key]] = match[value]
    return result


def read_unit(folder):
    unit = folder.name
    reports = folder / "reports" / "asap7" / unit / "base"
    logs = folder / "logs" / "asap7" / unit / "base"
    signoff = read_signoff(reports / "6_signoff.rpt")
    if signoff["design"] != unit:
        raise ReportError(f"{reports}: reports are of {signoff['design']}, not {unit}")
    result = {
        "unit": unit,
        "instances": int(signoff["instances"]),
        "macros": int(signoff["macros"]),
        "wiring_faults": int(signoff["wiring_faults"]),
        "drc": read_router_violations(logs / "5_2_route.log", reports / "5_route_drc.rpt"),
    }
    for corner in CORNERS:
        for side in SIDES:
            worst, total = signoff["slack"][(corner, side)]
            failing = count_failing(reports / f"6_signoff_{corner}_{side}.rpt", worst, total)
            result[(corner, side)] = (worst, failing)
        result[("power", corner)] = read_power(reports / f"6_signoff_power_{corner}.rpt")
    result["area"], result["utilization"] = read_area(reports / "6_signoff_area.rpt")
    seconds = read_keyed(folder / "seconds.txt", SECONDS_LINE, "step", "seconds")
    for step in ("synthesis", "layout", "equivalence"):
        if step not in seconds:
            raise ReportError(f"{folder}/seconds.txt: no time for {step}")
    result["seconds"] = sum(int(value) for value in seconds.values())
    exits = read_keyed(folder / "eq" / "exit.txt", EXIT_LINE, "check", "code")
    for check in ("synthesized", "routed"):
        if check not in exits:
            raise ReportError(f"{folder}/eq/exit.txt: no result for the {check} netlist")
    result["equivalence"] = exits
    return result


def met(result):
    timing = all(
        not negative(result[(corner, side)][0]) and result[(corner, side)][1] == 0
        for corner in CORNERS
        for side in SIDES
    )
    proved = all(code == "0" for code in result["equivalence"].values())
    return timing and proved and result["drc"] == 0 and result["wiring_faults"] == 0


def main():
    parser = argparse.ArgumentParser(description="Sign-off figures of laid-out units.")
    parser.add_argument("folders", type=Path, nargs="+", help="one folder for each unit")
    parser.add_argument(
        "--require-met",
        action="store_true",
        help="exit with 1 unless every unit of both blocks is read and meets",
    )
    args = parser.parse_args()

    header = (
        f"{'unit':14s} {'WC setup':>9s} {'WC hold':>8s} {'BC setup':>9s} {'BC hold':>8s} "
        f"{'failing':>7s} {'DRC':>4s} {'open':>4s} {'area um2':>9s} {'util':>5s} {'macros':>6s} "
        f"{'insts':>7s} {'WC mW':>7s} {'BC mW':>7s} {'eq syn':>6s} {'eq rt':>5s} {'s':>5s}"
    )
    print(header)
    errors = 0
    unmet = 0
    for folder in args.folders:
        try:
            result = read_unit(folder)
        except ReportError as error:
            print(f"{folder.name:14s} NOT READ: {error}")
            errors += 1
            continue
        failing = sum(result[(corner, side)][1] for corner in CORNERS for side in SIDES)
        print(
            f"{result['unit']:14s} "
            f"{result[('WC', 'setup')][0]:9.1f} {result[('WC', 'hold')][0]:8.1f} "
            f"{result[('BC', 'setup')][0]:9.1f} {result[('BC', 'hold')][0]:8.1f} "
            f"{failing:7d} {result['drc']:4d} {result['wiring_faults']:4d} "
            f"{result['area']:9.0f} {result['utilization']:4.0f}% {result['macros']:6d} "
            f"{result['instances']:7d} {result[('power', 'WC')] * 1e3:7.1f} "
            f"{result[('power', 'BC')] * 1e3:7.1f} "
            f"{result['equivalence']['synthesized']:>6s} {result['equivalence']['routed']:>5s} "
            f"{result['seconds']:5d}"
        )
        if not met(result):
            unmet += 1
    print("Slacks in ps at the slow (WC) and fast (BC) corner after routing; failing endpoints")
    print("over both corners and sides; insts counts every instance, fill and tap cells too;")
    print("eq gives the exit code of each equivalence check; s is the wall time of the unit.")
    if errors:
        print(f"read_reports: {errors} units could not be read", file=sys.stderr)
    names = [folder.name for folder in args.folders]
    missing = sorted(set(UNITS) - set(names))
    unknown = sorted(set(names) - set(UNITS))
    repeated = sorted({name for name in names if names.count(name) > 1})
    if args.require_met and (missing or unknown or repeated):
        for what, which in (("no layout read of", missing), ("not a unit", unknown), ("read twice", repeated)):
            if which:
                print(f"read_reports: {what} {', '.join(which)}", file=sys.stderr)
        return 1
    if args.require_met and (errors or unmet):
        print(f"read_reports: {unmet} units read miss a goal", file=sys.stderr)
        return 1
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
