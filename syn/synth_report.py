#!/usr/bin/env python3
# =============================================================================
# synth_report.py : synthesis timing and area summary per unit
# =============================================================================
# Formats read: results as "name value" lines; layout estimate as "Module M: period P, ..." and "Path from PIN to PIN: ..., slack S" lines; cell usage as "count area cell" rows; endpoints as "Endpoint PIN, slack S, from PIN"; paths as blocks of "Endpoint PIN, slack S", "Startpoint PIN, ...", stage rows "... PIN -> PIN (CELL) NET" and "S slack (met|violated)"; netlist as instance rows "CELL NAME (", where flop and macro names start with their unit's instance; the unit netlist, of a run with the unit borders kept and written flat with paths, names every cell so.

import argparse
import re
import sys
from dataclasses import dataclass
from pathlib import Path

# =============================================================================
# Line patterns
# =============================================================================
RESULT_KEYS = {
    "cells": re.compile(r"^cells\s+(\d+)$"),
    "registers": re.compile(r"^registers\s+(\d+)$"),
    "area": re.compile(r"^area\s+(-?[\d.]+)$"),
    "worst slack": re.compile(r"^worst slack\s+(-?[\d.]+)$"),
    "total negative slack": re.compile(r"^total negative slack\s+(-?[\d.]+)$"),
}
CELL_TITLE = re.compile(r"^===\s+(\S+)\s+===$")
CELL_PORTS = re.compile(r"^(\d+)\s+-\s+port(s| bits)$")
CELL_ROW = re.compile(r"^(\d+)\s+([\d.]+)\s+(\S+)$")
CELL_END = re.compile(r"^(Chip area|of which)")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
PATH_END = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)$")
PATH_START = re.compile(r"^Startpoint (\S+), ")
PATH_STAGE = re.compile(r"^\s*-?[\d.]+\s+-?[\d.]+\s+[v^]\s.*\s(\S+) -> \S+ \((\S+)\)")
PATH_HEADER = re.compile(r"^\s*delay\s+time\s")
PATH_TIME = re.compile(r"^\s*-?[\d.]+\s+(-?[\d.]+\s+)?(arrival at|required|input delay|output delay)")
PATH_PORT = re.compile(r"^\s*-?[\d.]+\s+-?[\d.]+\s+[v^]\s.*\s\S+ \(port\) \S+$")
ESTIMATE_PERIOD = re.compile(r"^Module (\S+): period (-?[\d.]+),")
ESTIMATE_PATH = re.compile(r"^Path from (\S+) to (\S+): .*, slack (-?[\d.]+)$")
PATH_SLACK = re.compile(r"^\s*(-?[\d.]+)\s+slack \((met|violated)\)$")
NETLIST_CELL = re.compile(r"^\s+([A-Za-z_]\w*)\s+\\?(\S+)\s+\($")
FLOP_CELL = re.compile(r"^DFF")


class ReportError(Exception):
    pass


@dataclass
class TimedPath:
    end: str
    start: str = ""
    slack: float = 0.0
    depth: int = 0
    closed: bool = False


@dataclass
class Unit:
    name: str
    worst: float = float("inf")
    failing: int = 0
    endpoints: int = 0
    flops: int = 0
    macros: int = 0
    cells: int = 0
    path: TimedPath | None = None


def fail(path, number, text):
    raise ReportError(f"{path}:{number}: {text}")


def lines_of(path):
    file = Path(path)
    if not file.is_file():
        raise ReportError(f"{path}: report is missing")
    text = file.read_text().splitlines()
    if not any(line.strip() for line in text):
        raise ReportError(f"{path}: report is empty")
    return text


# =============================================================================
# Readers
# =============================================================================
def read_results(path):
    values = {}
    for number, line in enumerate(lines_of(path), 1):
        line = line.strip()
        for key, pattern in RESULT_KEYS.items():
            if re.match(re.escape(key) + r"\s", line):
                match = pattern.match(line)
                if not match:
                    fail(path, number, f"cannot read '{key}' from: {line}")
                values[key] = float(match.group(1))
    missing = [key for key in RESULT_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return values


def read_estimate(path):
    period = None
    worst = None
    for line in lines_of(path):
        if line.startswith("Module "):
            match = ESTIMATE_PERIOD.match(line.strip())
            if not match:
                raise ReportError(f"{path}: cannot read estimated period: {line}")
            period = float(match.group(2))
        elif line.startswith("Path from "):
            match = ESTIMATE_PATH.match(line.strip())
            if not match:
                raise ReportError(f"{path}: cannot read estimated path: {line}")
            slack = float(match.group(3))
            if worst is None or slack < worst[0]:
                worst = (slack, match.group(1), match.group(2))
    if period is None or worst is None:
        raise ReportError(f"{path}: no estimated period or path")
    return (period,) + worst


def read_cells(path):
    counts = {}
    total = None
    inside = False
    for number, line in enumerate(lines_of(path), 1):
        line = line.strip()
        if CELL_TITLE.match(line):
            if inside:
                fail(path, number, "a second module table; a flat table is expected")
            inside = True
            continue
        if not inside or not line:
            continue
        if CELL_END.match(line):
            inside = False
            continue
        if CELL_PORTS.match(line):
            continue
        match = CELL_ROW.match(line)
        if not match:
            fail(path, number, f"cannot read cell row: {line}")
        count, name = int(match.group(1)), match.group(3)
        if name == "cells":
            total = count
        else:
            counts[name] = counts.get(name, 0) + count
    if total is None:
        raise ReportError(f"{path}: no total cell row")
    if sum(counts.values()) != total:
        raise ReportError(f"{path}: cell rows add up to {sum(counts.values())}, total says {total}")
    return total, counts


def unit_of(pin, units):
    instance = pin.rsplit("/", 1)[0] if "/" in pin else ""
    head = instance.split(".", 1)[0]
    return head if head in units else None


def read_endpoints(path, units):
    table = {name: Unit(name) for name in units}
    for extra in ("ports", "top"):
        table[extra] = Unit(extra)
    for number, line in enumerate(lines_of(path), 1):
        if not line.strip():
            continue
        match = ENDPOINT.match(line.strip())
        if not match:
            fail(path, number, f"cannot read endpoint: {line}")
        end, slack = match.group(1), float(match.group(2))
        name = unit_of(end, units)
        if name is None:
            name = "ports" if "/" not in end else "top"
        unit = table[name]
        unit.endpoints += 1
        unit.worst = min(unit.worst, slack)
        if slack < 0:
            unit.failing += 1
    return table


def read_paths(path):
    paths = []
    current = None
    for number, line in enumerate(lines_of(path), 1):
        text = line.strip()
        if not text:
            continue
        match = PATH_END.match(text)
        if match:
            if current and not current.closed:
                fail(path, number, "path ends without a slack row")
            current = TimedPath(end=match.group(1), slack=float(match.group(2)))
            paths.append(current)
            continue
        if current is None or current.closed:
            fail(path, number, f"line outside a path: {text}")
        match = PATH_START.match(text)
        if match:
            current.start = match.group(1)
            continue
        if PATH_HEADER.match(line) or PATH_TIME.match(line) or PATH_PORT.match(line):
            continue
        match = PATH_STAGE.match(line)
        if match:
            if match.group(1) != current.start:
                current.depth += 1
            continue
        match = PATH_SLACK.match(line)
        if match:
            if abs(float(match.group(1)) - current.slack) > 0.01:
                fail(path, number, "slack row differs from the endpoint line")
            if not current.start:
                fail(path, number, "path has no start point")
            current.closed = True
            continue
        fail(path, number, f"cannot read path line: {text}")
    if current and not current.closed:
        raise ReportError(f"{path}: last path ends without a slack row")
    return paths


def read_netlist(path, units, macros, table):
    cells = flops = macro_total = 0
    for line in lines_of(path):
        match = NETLIST_CELL.match(line)
        if not match:
            continue
        kind, name = match.groups()
        cells += 1
        is_flop = bool(FLOP_CELL.match(kind))
        is_macro = kind in macros
        if not (is_flop or is_macro):
            continue
        head = name.split(".", 1)[0] if "." in name else ""
        unit = table[head if head in units else "top"]
        if is_flop:
            flops += 1
            unit.flops += 1
        else:
            macro_total += 1
            unit.macros += 1
    return cells, flops, macro_total


def read_unit_netlist(path, units, macros):
    counts = {name: [0, 0, 0] for name in units + ["top"]}
    for line in lines_of(path):
        match = NETLIST_CELL.match(line)
        if not match:
            continue
        kind, name = match.groups()
        head = name.split(".", 1)[0] if "." in name else ""
        row = counts[head if head in units else "top"]
        row[0] += 1
        if FLOP_CELL.match(kind):
            row[1] += 1
        elif kind in macros:
            row[2] += 1
    return counts


# Cells of each unit come from a second run whose netlist names every cell by
# its unit. That run must hold the same flops and macros in every unit as the
# netlist under report, or its grouping does not describe this netlist.
# With merged allowed, a unit may hold more flops in that run than in the
# netlist under report, where flops that duplicate a value across a unit
# border are merged into one. It may never hold fewer.
def add_unit_cells(path, results, units, macros, table, merged_allowed=False):
    counts = read_unit_netlist(path, units, macros)
    total = int(read_results(results)["cells"])
    counted = sum(row[0] for row in counts.values())
    if counted != total:
        raise ReportError(f"{path}: {counted} cells, its results say {total}")
    merged = {}
    for name, (cells, flops, macro_count) in counts.items():
        unit = table[name]
        flops_match = flops == unit.flops or (merged_allowed and flops > unit.flops)
        if not flops_match or macro_count != unit.macros:
            raise ReportError(f"{path}: {name} holds {flops} flops and {macro_count} macros, "
                              f"against {unit.flops} and {unit.macros} in the netlist under report")
        if flops != unit.flops:
            merged[name] = flops - unit.flops
        unit.cells = cells
    return total, merged


# =============================================================================
# Summary
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="Summarize synthesis timing and area per unit.")
    parser.add_argument("--label", default="synthesis")
    parser.add_argument("--results", required=True)
    parser.add_argument("--estimate", required=True)
    parser.add_argument("--cells", required=True)
    parser.add_argument("--endpoints", required=True)
    parser.add_argument("--paths", required=True)
    parser.add_argument("--unit-paths", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--macro", action="append", default=[])
    parser.add_argument("--netlist", help="count flops and macros of each unit")
    parser.add_argument("--unit-netlist", help="netlist of a run with the unit borders kept, to count the cells of each unit")
    parser.add_argument("--unit-results", help="results of that run")
    parser.add_argument("--merged-flops", action="store_true",
                        help="accept units of that run that hold flops merged across borders in the netlist under report")
    parser.add_argument("--expect-macros", type=int)
    parser.add_argument("--top", type=int, default=10)
    args = parser.parse_args()

    try:
        results = read_results(args.results)
        estimate = read_estimate(args.estimate)
        total, counts = read_cells(args.cells)
        units = read_endpoints(args.endpoints, args.units)
        failing = [p for p in read_paths(args.paths) if p.slack < 0]
        for worst in read_paths(args.unit_paths):
            name = unit_of(worst.end, args.units)
            if name is None:
                raise ReportError(f"{args.unit_paths}: {worst.end} is in no unit")
            units[name].path = worst
        if args.netlist:
            counted = read_netlist(args.netlist, args.units, args.macro, units)
        unit_total = None
        merged = {}
        if args.unit_netlist:
            if not (args.netlist and args.unit_results):
                raise ReportError("--unit-netlist needs --netlist and --unit-results")
            unit_total, merged = add_unit_cells(args.unit_netlist, args.unit_results, args.units,
                                                args.macro, units, args.merged_flops)
    except ReportError as error:
        print(f"synth_report: {error}", file=sys.stderr)
        return 1

    if total != int(results["cells"]):
        print(f"synth_report: {total} cells in usage, {int(results['cells'])} in results", file=sys.stderr)
        return 1
    macros = {name: counts.get(name, 0) for name in args.macro}
    macro_total = sum(macros.values())
    if args.netlist and counted != (total, int(results["registers"]), macro_total):
        print(f"synth_report: netlist holds {counted[0]} cells, {counted[1]} flops and "
              f"{counted[2]} macros, against {total}, {int(results['registers'])} and {macro_total}",
              file=sys.stderr)
        return 1

    # Totals
    print(f"Synthesis summary: {args.label}")
    print(f"  cells                {total:>10}")
    print(f"  flops                {int(results['registers']):>10}")
    print(f"  macros               {macro_total:>10}  " + ", ".join(f"{n} {c}" for n, c in macros.items()))
    print(f"  area (um2)           {results['area']:>10.1f}")
    print(f"  worst slack (ps)     {results['worst slack']:>10.1f}  netlist as built, ideal clock")
    print(f"  total neg. slack     {results['total negative slack']:>10.1f}")
    print(f"  estimated period     {estimate[0]:>10.1f}  with layout wires and buffering")
    print(f"  estimated slack      {estimate[1]:>10.1f}  at that period, {estimate[2]} -> {estimate[3]}")
    print()

    # Units
    counts_head = f" {'flops':>7} {'macros':>6}" if args.netlist else ""
    if unit_total is not None:
        counts_head = f" {'cells':>7}" + counts_head
    print(f"  {'unit':<15}{counts_head} {'worst ps':>9} {'failing':>8} {'ends':>7} {'depth':>6}  worst path")
    for name in args.units + ["ports", "top"]:
        unit = units[name]
        unit_counts = f" {unit.flops:>7} {unit.macros:>6}" if args.netlist else ""
        if unit_total is not None:
            unit_counts = f" {unit.cells:>7}" + unit_counts
        if unit.endpoints == 0:
            if name in args.units:
                print(f"synth_report: unit {name} has no timed endpoint", file=sys.stderr)
                return 1
            # Cells outside every unit are listed even where none ends a timed path
            if name == "top" and unit.cells:
                print(f"  {name:<15}{unit_counts} {'-':>9} {'-':>8} {0:>7} {'-':>6}  -")
            continue
        depth = f"{unit.path.depth:>6}" if unit.path else f"{'-':>6}"
        route = f"{unit.path.start} -> {unit.path.end}" if unit.path else "-"
        print(f"  {name:<15}{unit_counts} {unit.worst:>9.1f} {unit.failing:>8} {unit.endpoints:>7} {depth}  {route}")
    if unit_total is not None:
        print()
        print("  Cells per unit come from a second run that keeps the unit borders but optimizes")
        print(f"  across them. It has {unit_total} cells, {unit_total - total:+d} against the netlist above, and the")
        print("  same flops and macros in every unit. The top row holds the reset synchronizer and")
        print("  the cells that the run leaves outside every unit.")
        if merged:
            listed = ", ".join(f"{name} {count}" for name, count in merged.items())
            print(f"  The exception is flops that the netlist above merges across unit borders: {listed}.")
    print()

    # Failing paths
    if failing:
        print(f"  Worst {min(args.top, len(failing))} of {len(failing)} failing endpoints")
        print(f"  {'slack ps':>9} {'unit':<15} {'depth':>5}  start -> end")
        for path in sorted(failing, key=lambda p: p.slack)[: args.top]:
            name = unit_of(path.end, args.units) or unit_of(path.start, args.units) or "ports"
            print(f"  {path.slack:>9.1f} {name:<15} {path.depth:>5}  {path.start} -> {path.end}")
    else:
        print("  No failing path")

    if args.expect_macros is not None and macro_total != args.expect_macros:
        print(f"synth_report: {macro_total} macros, {args.expect_macros} expected", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
