#!/usr/bin/env python3
# =============================================================================
# coverage_check.py : coverage figures, exclusions and cover points
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

COVER_SOURCE = "dv/coverage/bba_cover.sv"
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*(?:\n\s*)?cover\s+property", re.MULTILINE)
RANGE = re.compile(r"^(\S+?):(\d+)(?:-(\d+))?(?:@(\w+))?\s+(\S.*)$")


class CheckError(Exception):
    pass


# =============================================================================
# Scope
# =============================================================================
def in_scope(path: str, scope: list, outside: list) -> bool:
    """RTL sources only, without checkers, binds and macro models.

    scope and outside hold folders (ending in /) or whole file names.
    """
    def matches(prefixes: list) -> bool:
        return any(path == prefix or (prefix.endswith("/") and path.startswith(prefix))
                   for prefix in prefixes)

    if not matches(scope) or matches(outside):
        return False
    name = Path(path).name
    return not (name.endswith("_checker.sv") or name.endswith("_bind.sv"))


# =============================================================================
# lcov info
# =============================================================================
def read_info(path: Path) -> dict:
    """Lines and branches per source file, from the info file of verilator_coverage.

    Every line of the file must be understood, so a change of format fails
    instead of counting less.
    """
    files = {}
    current = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        where = f"{path}:{number}"
        if not line or line.startswith("TN:"):
            continue
        if line.startswith("SF:"):
            if current is not None:
                raise CheckError(f"{where}: SF before end_of_record")
            current = files.setdefault(line[3:], {"lines": {}, "branches": []})
            continue
        if current is None:
            raise CheckError(f"{where}: record outside a source file: {line}")
        if line == "end_of_record":
            current = None
        elif line.startswith("DA:"):
            fields = line[3:].split(",")
            if len(fields) not in (2, 3):
                raise CheckError(f"{where}: unparsed DA record: {line}")
            source_line, count = int(fields[0]), int(fields[1])
            current["lines"][source_line] = current["lines"].get(source_line, 0) + count
        elif line.startswith("BRDA:"):
            fields = line[5:].split(",")
            if len(fields) != 4:
                raise CheckError(f"{where}: unparsed BRDA record: {line}")
            count = 0 if fields[3] == "-" else int(fields[3])
            current["branches"].append((int(fields[0]), fields[2], count))
        elif re.fullmatch(r"(BRF|BRH|LF|LH|FNF|FNH):\d+", line):
            pass
        elif re.fullmatch(r"(FN|FNDA):.*", line):
            pass
        else:
            raise CheckError(f"{where}: unparsed line: {line}")
    if current is not None:
        raise CheckError(f"{path}: last record has no end_of_record")
    return files


# =============================================================================
# Verilator coverage data, for the user cover points
# =============================================================================
def read_points(path: Path) -> list:
    """Every point of the merged data as a dictionary of its keys and count."""
    points = []
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not raw.strip() or raw.startswith("# SystemC::Coverage"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            raise CheckError(f"{path}:{number}: unparsed line: {raw[:80]}")
        keys = {}
        for item in match.group(1).split("\001")[1:]:
            key, _, value = item.partition("\002")
            keys[key] = value
        keys["count"] = int(match.group(2))
        points.append(keys)
    return points


# =============================================================================
# Exclusions
# =============================================================================
def read_exclusions(path: Path, root: Path) -> list:
    """Each line is FILE:LINE or FILE:FIRST-LAST, then its reason.

    A suffix @NAME (such as @cond_then) takes only the branches of that name on
    those lines and leaves the lines counted.
    """
    exclusions = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = RANGE.match(line)
        where = f"{path}:{number}"
        if not match:
            raise CheckError(f"{where}: not FILE:LINE[-LAST][@BRANCH] REASON: {line}")
        source, first, last, name, reason = match.groups()
        first = int(first)
        last = int(last) if last else first
        if len(reason.split()) < 3:
            raise CheckError(f"{where}: the reason is missing or too short")
        text = (root / source).read_text().splitlines() if (root / source).exists() else None
        if text is None or last < first or last > len(text):
            raise CheckError(f"{where}: {source}:{first}-{last} is not in the source tree")
        exclusions.append((source, first, last, name, reason))
    return exclusions


def excluded(exclusions: list, source: str, line: int, branch: str = None) -> bool:
    """Whether a line (branch None) or a branch of that name is excluded."""
    for file, first, last, name, _ in exclusions:
        if source != file or not first <= line <= last:
            continue
        if name is None or (branch is not None and name == branch):
            return True
    return False


# =============================================================================
# Figures
# =============================================================================
def figures(files: dict, exclusions: list, errors: list, scope: list, outside: list) -> tuple:
    rows = []
    totals = [0, 0, 0, 0, 0, 0]
    for source in sorted(files):
        if not in_scope(source, scope, outside):
            continue
        lines = files[source]["lines"]
        branches = files[source]["branches"]
        line_keep = {line: count for line, count in lines.items()
                     if not excluded(exclusions, source, line)}
        branch_keep = [item for item in branches
                       if not excluded(exclusions, source, item[0], item[1])]
        for line, count in lines.items():
            if count and excluded(exclusions, source, line):
                errors.append(f"{source}:{line} is excluded but was hit {count} times")
        for line, name, count in branches:
            if count and excluded(exclusions, source, line, name):
                errors.append(f"{source}:{line} branch {name} is excluded but was taken {count} times")
        row = (source, sum(1 for count in line_keep.values() if count), len(line_keep),
               sum(1 for item in branch_keep if item[2]), len(branch_keep),
               len(lines) - len(line_keep) + len(branches) - len(branch_keep))
        rows.append(row)
        for index in range(5):
            totals[index] += row[index + 1]
    return rows, totals


def percent(hit: int, total: int) -> float:
    return 100.0 * hit / total if total else 100.0


# =============================================================================
# Main
# =============================================================================
def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, required=True, help="repository root")
    parser.add_argument("--dir", type=Path, required=True, help="coverage build folder")
    parser.add_argument("--tests", required=True, help="test modules that were run")
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--cover-source", default=COVER_SOURCE,
                        help="files whose cover properties are the test plan's cover points, "
                             "separated by spaces; a label in several files is one point")
    parser.add_argument("--scope", default="rtl/",
                        help="folders (ending in /) and files counted, separated by spaces")
    parser.add_argument("--outside", default="rtl/models/",
                        help="folders and files left out of the scope")
    args = parser.parse_args()
    errors = []

    # Runs
    for test in args.tests.split():
        verdict = args.dir / f"run_{test}.verdict"
        data = args.dir / f"run_{test}" / "coverage.dat"
        text = verdict.read_text() if verdict.exists() else ""
        if not text.rstrip().endswith("exit 0"):
            errors.append(f"run {test} failed or did not run, see {verdict}")
        if not data.exists() or data.stat().st_size == 0:
            errors.append(f"run {test} left no coverage data")

    info_path = args.dir / "merged.info"
    data_path = args.dir / "merged.dat"
    if not info_path.exists() or not data_path.exists():
        errors.append("no merged coverage data")
        for error in errors:
            print(f"coverage: FAIL {error}")
        return 1

    try:
        files = read_info(info_path)
        points = read_points(data_path)
        exclusions = read_exclusions(args.root / args.exclusions, args.root)
    except CheckError as error:
        print(f"coverage: FAIL {error}")
        return 1

    # Lines and branches
    rows, totals = figures(files, exclusions, errors, args.scope.split(), args.outside.split())
    if not rows:
        errors.append("no RTL source in the coverage data")
    width = max((len(row[0]) for row in rows), default=10)
    print(f"{'source':<{width}}  {'lines':>13}  {'branches':>13}  excluded")
    for source, line_hit, line_total, branch_hit, branch_total, skipped in rows:
        print(f"{source:<{width}}  {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
              f"  {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%"
              f"  {skipped:>4}")
    line_figure = percent(totals[0], totals[1])
    branch_figure = percent(totals[2], totals[3])
    print(f"{'total':<{width}}  {totals[0]:>5}/{totals[1]:<5} {line_figure:5.1f}%"
          f"  {totals[2]:>5}/{totals[3]:<5} {branch_figure:5.1f}%  {totals[4]:>4}")
    print(f"exclusions: {len(exclusions)} ranges, {totals[4]} lines and branches")
    if line_figure < args.minimum:
        errors.append(f"line coverage {line_figure:.1f}% is below {args.minimum:.0f}%")
    if branch_figure < args.minimum:
        errors.append(f"branch coverage {branch_figure:.1f}% is below {args.minimum:.0f}%")

    # Cover points of the test plan
    sources = args.cover_source.split()
    labels = []
    for source in sources:
        found = COVER_LABEL.findall((args.root / source).read_text())
        if not found:
            errors.append(f"no cover property found in {source}")
        labels += [label for label in found if label not in labels]
    counts = {}
    for point in points:
        if point.get("t") == "user" and point.get("f") in sources:
            counts[point.get("o")] = counts.get(point.get("o"), 0) + point["count"]
    print(f"cover points ({sum(1 for label in labels if counts.get(label))} of {len(labels)} hit):")
    for label in labels:
        count = counts.get(label)
        print(f"  {label:<32} {'no data' if count is None else count}")
        if not count:
            errors.append(f"cover point {label} was not hit")

    for error in errors:
        print(f"coverage: FAIL {error}")
    if not errors:
        print("coverage: PASS")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
