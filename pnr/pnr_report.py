#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout sign-off figures from the flow's reports
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
TIME_UNITS = {"asap7": "ps"}

# Timing reports give a slack of about 1e30 where no path is constrained
NO_PATH_SLACK = 1e29

# =============================================================================
# Line patterns
# =============================================================================
NUMBER = r"(-?\d+(?:\.\d+)?)"
FINISH_LINES = {
    "report_tns": re.compile(rf"^tns max {NUMBER}$"),
    "report_worst_slack": re.compile(rf"^worst slack max {NUMBER}$"),
    "setup_violation_count": re.compile(r"^setup violation count (\d+)$"),
    "hold_violation_count": re.compile(r"^hold violation count (\d+)$"),
}
CLOCK_LINE = re.compile(rf"^clock (\S+) period {NUMBER}$")
CORNER_LINE = re.compile(rf"^corner (\S+) (setup|hold) worst {NUMBER} total {NUMBER}$")
NETS_LINE = re.compile(r"^nets (\d+) unrouted (\d+) connected ([01])$")
PORT_LINE = re.compile(rf"^port (\S+) (input|output) corner (\S+) (?:latest {NUMBER} earliest {NUMBER}|untimed)$")
DRC_TYPE = re.compile(r"^violation type: \S.*$")
DRC_DETAIL = re.compile(r"^\s+(srcs:.*|bbox = \(.+\) - \(.+\) on Layer \S+)$")

DESIGN_METRICS = [f"finish__design__instance__{name}" for name in ("count__stdcell", "count__macros", "area", "utilization")]
DRC_METRIC = "detailedroute__route__drc_errors"


class ReportError(Exception):
    pass


def lines_of(path):
    if not path.is_file():
        raise ReportError(f"{path}: report is missing")
    return path.read_text().splitlines()


def fail(path, number, line):
    raise ReportError(f"{path}:{number}: cannot read: {line}")


# =============================================================================
# Readers
# =============================================================================
def read_finish(path):
    lines = lines_of(path)
    rules = [index for index, line in enumerate(lines) if line.startswith("=====")]
    sections = {}
    for start, end in zip(rules, rules[1:] + [len(lines)]):
        if start + 2 >= len(lines) or not lines[start + 2].startswith("-----"):
            raise ReportError(f"{path}:{start + 1}: section rule without a title")
        body = [(number + 1, lines[number].strip()) for number in range(start + 3, end) if lines[number].strip()]
        sections.setdefault(lines[start + 1].strip().split(" ", 1)[-1], []).extend(body)

    values = {}
    for title, pattern in FINISH_LINES.items():
        rows = sections.get(title, [])
        if len(rows) != 1:
            raise ReportError(f"{path}: section '{title}' is missing or has {len(rows)} lines, one expected")
        match = pattern.match(rows[0][1])
        if not match:
            fail(path, *rows[0])
        values[title] = float(match[1])
    return values


def read_corners(path):
    clocks, slacks, nets = {}, {}, None
    for number, line in enumerate(lines_of(path), 1):
        if match := CLOCK_LINE.match(line):
            clocks[match[1]] = float(match[2])
        elif match := CORNER_LINE.match(line):
            slacks[match[1], match[2]] = (float(match[3]), float(match[4]))
        elif match := NETS_LINE.match(line):
            nets = tuple(int(value) for value in match.groups())
        else:
            fail(path, number, line)
    missing = [f"{corner} {check}" for corner in CORNERS for check in CHECKS if (corner, check) not in slacks]
    missing += ["clock"] * (not clocks) + ["nets"] * (nets is None)
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return clocks, slacks, nets


def read_ports(path):
    ports = {}
    for number, line in enumerate(lines_of(path), 1):
        match = PORT_LINE.match(line)
        if not match:
            fail(path, number, line)
        times = None if match[4] is None else (float(match[4]), float(match[5]))
        ports.setdefault((match[1], match[2]), {})[match[3]] = times
    missing = [name for (name, _), corners in ports.items() if set(corners) != set(CORNERS)]
    if not ports or missing:
        raise ReportError(f"{path}: no ports, or ports without every corner: {', '.join(missing)}")
    return ports


def read_drc(path):
    count = 0
    for number, line in enumerate(lines_of(path), 1):
        if DRC_TYPE.match(line):
            count += 1
        elif not (count and DRC_DETAIL.match(line)):
            fail(path, number, line)
    return count


def read_metrics(path, keys):
    if not path.is_file():
        raise ReportError(f"{path}: metrics are missing")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: cannot read: {error}")
    for key in keys:
        if type(metrics.get(key)) not in (int, float):
            raise ReportError(f"{path}: metric '{key}' is missing or not a number")
    return [float(metrics[key]) for key in keys]


# =============================================================================
# Summary
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="Check a finished layout against its sign-off figures.")
    for option in ("--label", "--flow-dir", "--platform", "--design", "--variant"):
        parser.add_argument(option, required=True)
    parser.add_argument("--period", type=float, default=2545.6, help="clock period, in the platform's time unit")
    args = parser.parse_args()

    reports, logs = (Path(args.flow_dir, folder, args.platform, args.design, args.variant) for folder in ("reports", "logs"))
    try:
        if args.platform not in TIME_UNITS:
            raise ReportError(f"no time unit known for platform {args.platform}")
        finish = read_finish(reports / "6_finish.rpt")
        clocks, slacks, (nets, unrouted, connected) = read_corners(reports / "6_corners.rpt")
        ports = read_ports(reports / "6_ports.rpt")
        drc = read_drc(reports / "5_route_drc.rpt")
        (drc_metric,) = read_metrics(logs / "5_2_route.json", [DRC_METRIC])
        cells, macros, area, utilization = read_metrics(logs / "6_report.json", DESIGN_METRICS)

        # The finish report covers all corners at once and rounds to two decimals
        worst = {check: min(slacks[corner, check][0] for corner in CORNERS) for check in CHECKS}
        if abs(worst["setup"] - finish["report_worst_slack"]) > 0.006:
            raise ReportError(f"worst setup slack {worst['setup']} of the corner report differs from the finish report's {finish['report_worst_slack']}")
        for check in CHECKS:
            if (worst[check] < 0) != (finish[f"{check}_violation_count"] > 0):
                raise ReportError(f"worst {check} slack {worst[check]} of the corner report disagrees with the finish report's violation count")
        if drc != drc_metric:
            raise ReportError(f"DRC report holds {drc} violations, route metrics say {drc_metric:.0f}")
    except ReportError as error:
        print(f"{args.label}: FAIL: {error}")
        return 2

    # Figures as name, value, target and verdict
    unit = TIME_UNITS[args.platform]
    rows = [(f"Clock {name} period ({unit})", f"{period:.3f}", f"{args.period:.3f}", abs(period - args.period) < 0.001)
            for name, period in clocks.items()]
    rows += [("Standard cells", f"{cells:.0f}", "", None), ("Macros", f"{macros:.0f}", "", None),
             ("Cell area (um^2)", f"{area:.2f}", "", None), ("Utilization (%)", f"{100 * utilization:.1f}", "", None)]
    for (corner, check), (worst, _) in slacks.items():
        shown = "no path" if worst >= NO_PATH_SLACK else f"{worst:.2f}"
        rows.append((f"{corner} {check} worst slack ({unit})", shown, ">= 0", 0 <= worst < NO_PATH_SLACK))
    rows += [
        (f"Setup TNS ({unit})", f"{finish['report_tns']:.2f}", "0", finish["report_tns"] >= 0),
        ("Router DRC violations", f"{drc}", "0", drc == 0),
        (f"Unrouted nets (of {nets})", f"{unrouted}", "0", unrouted == 0),
        ("Connectivity check", "clean" if connected else "opens", "clean", connected == 1),
    ]

    print(f"Layout summary: {args.label}")
    print(f"  {'Figure':32} {'Value':>14} {'Target':>10}  Result")
    for name, value, target, passed in rows:
        print(f"  {name:32} {value:>14} {target:>10}  {'' if passed is None else 'pass' if passed else 'FAIL'}")

    # Port windows, for a direct connection between two blocks
    print(f"  Port timing ({unit} from the clock edge): latest and earliest output change or allowed input arrival")
    print(f"  {'Port':24} {'Side':7}" + "".join(f" {corner + ' latest':>10} {corner + ' earliest':>12}" for corner in CORNERS))
    for (name, side), corners in ports.items():
        times = "".join(f" {'untimed':>10} {'':>12}" if corners[corner] is None else
                        f" {corners[corner][0]:>10.1f} {corners[corner][1]:>12.1f}" for corner in CORNERS)
        print(f"  {name:24} {side:7}{times}")
    failed = [name for name, _, _, passed in rows if passed is False]
    print(f"{args.label}: {'FAIL: ' + ', '.join(failed) if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
