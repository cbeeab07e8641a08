#!/usr/bin/env python3
# =============================================================================
# eq_summary.py : eqcheck verdict, cell count and run time
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

CELLS_LINE = re.compile(r"^\s*(\d+)\s+[\d.]+\s+cells$")
BOXES_LINE = re.compile(r"^boxes, compared at their pins alone: (\d+)$")

# Findings of the reference that only name what is in use
NAME_KINDS = {"wire", "memory", "module", "file", "box"}


class SummaryError(Exception):
    pass


# =============================================================================
# Inputs
# =============================================================================
def read_cells(path):
    for line in Path(path).read_text().splitlines():
        match = CELLS_LINE.match(line)
        if match:
            return int(match.group(1))
    raise SummaryError(f"{path}: no cell total")


def read_findings(path):
    kinds = {}
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if words and words[0] not in NAME_KINDS:
            kinds[words[0]] = kinds.get(words[0], 0) + 1
    return kinds


def read_report(path):
    try:
        report = json.loads(Path(path).read_text())
    except (OSError, ValueError) as error:
        raise SummaryError(f"{path}: {error}") from error
    for key in ("verdict", "exit_code", "claim", "assumes", "resources", "counted", "comparison"):
        if key not in report:
            raise SummaryError(f"{path}: no '{key}'")
    return report


def read_status(path):
    text = Path(path).read_text().strip()
    if not text.isdigit():
        raise SummaryError(f"{path}: no exit status")
    return int(text)


def proved(status, report):
    return status == 0 and report["exit_code"] == 0 and report["verdict"] == "EQUIVALENT"


# Points that one side lacks, or that were left open or skipped, in either
# design. A unit whose ports differ from its RTL module shows here.
def loose_points(report):
    loose = 0
    for design in report.get("designs") or []:
        points = design.get("compare_points") or {}
        loose += (design.get("free_variables") or {}).get("one_sided", 0)
        for key in ("one_sided", "agreed_open", "open", "broken"):
            loose += points.get(key, 0)
        loose += sum((points.get("skipped") or {}).values())
    return loose


def box_count(report):
    for assumption in report["assumes"]:
        match = BOXES_LINE.match(assumption)
        if match:
            return int(match.group(1))
    return 0


# =============================================================================
# Block proved unit by unit
# =============================================================================
# Each part is a folder holding status, cells.txt, report.json and
# in/findings.txt. The last part is the top with the units as boxes, whose
# cell count is that of the whole netlist.
def read_part(folder):
    folder = Path(folder)
    try:
        return {
            "cells": read_cells(folder / "cells.txt"),
            "status": read_status(folder / "status"),
            "findings": read_findings(folder / "in" / "findings.txt"),
            "report": read_report(folder / "report.json"),
            "problem": "",
        }
    except (OSError, SummaryError) as error:
        return {"cells": None, "status": None, "findings": {}, "report": None, "problem": str(error)}


def block(args):
    parts = []
    for text in args.part:
        name, rest = text.split("=", 1)
        module, folder = rest.split(":", 1)
        parts.append((name, module, read_part(folder)))
    units, top = parts[:-1], parts[-1]

    print(f"Equivalence: {args.label}, unit by unit")
    print(f"  netlist          {args.netlist}")
    print()
    print(f"  {'part':<11} {'module':<17} {'cells':>7} {'time (s)':>9}  verdict")
    failed = []
    unit_cells = 0
    for name, module, part in parts:
        report = part["report"]
        if report is None:
            failed.append(name)
            print(f"  {name:<11} {module:<17} {'-':>7} {'-':>9}  NOT RUN  {part['problem']}")
            continue
        wall = (report["resources"] or {}).get("wall_s")
        cells = part["cells"]
        if name == top[0]:
            cells -= unit_cells
        else:
            unit_cells += part["cells"]
        ok = proved(part["status"], report)

        # The units hold no box, and the top boxes every unit
        boxes = box_count(report)
        expected_boxes = len(units) if name == top[0] else 0
        note = ""
        if boxes != expected_boxes:
            ok = False
            note = f"  {boxes} boxes, {expected_boxes} expected"
        loose = loose_points(report)
        if loose:
            ok = False
            note += f"  {loose} points one-sided, open or skipped"
        if not ok:
            failed.append(name)
        wall_text = f"{wall:>9.0f}" if wall is not None else f"{'-':>9}"
        print(f"  {name:<11} {module:<17} {cells:>7} {wall_text}  "
              f"{report['verdict']} exit {part['status']}{note}")
    print()

    # Whole netlist, and what each proof compared
    if top[2]["cells"] is not None:
        print(f"  cells of the netlist {top[2]['cells']}, of which {unit_cells} in the units "
              f"and the rest in the top")
    for name, module, part in parts:
        report = part["report"]
        if report is None:
            continue
        counted = report["counted"] or {}
        stores = counted.get("stores") or ["-", "-"]
        comparison = report["comparison"] or {}
        line = (f"  {name:<11} outputs {counted.get('outputs_compared', '-')}, "
                f"box pins {counted.get('box_pins_compared', '-')}, "
                f"registers {stores[0]} reference and {stores[1]} netlist, "
                f"differences {comparison.get('differences_found', '-')}")
        if part["findings"]:
            line += ", reference notes " + ", ".join(
                f"{kind} {count}" for kind, count in sorted(part["findings"].items()))
        print(line)
        for difference in comparison.get("differences") or []:
            print(f"    {difference.get('golden')} / {difference.get('candidate')}")
        if report.get("why"):
            print(f"    why: {report['why']}")

    # Assumptions shared by the proofs, once each
    assumed = []
    for _, _, part in parts:
        for assumption in (part["report"] or {}).get("assumes", []):
            if assumption not in assumed:
                assumed.append(assumption)
    for assumption in assumed:
        print(f"  assumes          {assumption}")

    if failed:
        print(f"{args.label}: FAIL, not proved: {', '.join(failed)}")
        return 1
    print(f"{args.label}: PASS, {len(units)} units and the top proved")
    return 0


# =============================================================================
# One proof
# =============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--label", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--part", action="append",
                        help="NAME=MODULE:FOLDER of one proof of a block, the top last")
    parser.add_argument("--cells")
    parser.add_argument("--report")
    parser.add_argument("--findings")
    parser.add_argument("--status")
    args = parser.parse_args()

    if args.part:
        if len(args.part) < 2:
            print("eq_summary: a block needs its units and its top", file=sys.stderr)
            return 1
        return block(args)
    if not (args.cells and args.report and args.findings and args.status):
        print("eq_summary: --cells, --report, --findings and --status are needed", file=sys.stderr)
        return 1

    try:
        status = read_status(args.status)
        cells = read_cells(args.cells)
        report = read_report(args.report)
        findings = read_findings(args.findings)
    except (OSError, SummaryError) as error:
        print(f"eq_summary: {error}", file=sys.stderr)
        return 1

    resources = report["resources"] or {}
    counted = report["counted"] or {}
    comparison = report["comparison"] or {}
    stores = counted.get("stores") or ["-", "-"]
    wall = resources.get("wall_s")

    print(f"Equivalence: {args.label}")
    print(f"  netlist          {args.netlist}")
    print(f"  cells            {cells:>10}")
    print(f"  verdict          {report['verdict']:>10}  exit {status}")
    print(f"  run time (s)     {wall:>10.0f}" if wall is not None else "  run time (s)              -")
    print(f"  peak memory (MB) {resources.get('peak_rss_mb', '-'):>10}")
    print(f"  outputs          {counted.get('outputs_compared', '-'):>10}")
    print(f"  macro pins       {counted.get('box_pins_compared', '-'):>10}")
    print(f"  registers        {stores[0]:>10}  reference, {stores[1]} netlist")
    if findings:
        listed = ", ".join(f"{kind} {count}" for kind, count in sorted(findings.items()))
        print(f"  reference notes  {listed}")
    print(f"  differences      {comparison.get('differences_found', '-'):>10}")
    for difference in comparison.get("differences") or []:
        print(f"    {difference.get('golden')} / {difference.get('candidate')}")
    if report["claim"]:
        print(f"  claim            {report['claim']}")
    for assumption in report["assumes"]:
        print(f"  assumes          {assumption}")
    if report.get("why"):
        print(f"  why              {report['why']}")

    # Only exit 0 with the verdict to match is a proof
    if not proved(status, report):
        print(f"eq_summary: {args.label} is not proved", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
