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


# =============================================================================
# Summary
# =============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--label", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--findings", required=True)
    parser.add_argument("--status", required=True)
    args = parser.parse_args()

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
    if status != 0 or report["exit_code"] != 0 or report["verdict"] != "EQUIVALENT":
        print(f"eq_summary: {args.label} is not proved", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
