#!/usr/bin/env python3
# =============================================================================
# eq_split.py : top netlist with its unit modules left as boxes
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

MODULE_START = re.compile(r"^\s*module\s+\\?([\w$]+)\s*[(;#]?")
MODULE_END = re.compile(r"^\s*endmodule\b")
INSTANCE = re.compile(r"^\s*\\?([\w$]+)\s+\\?(\S+)\s*\(")


class SplitError(Exception):
    pass


# =============================================================================
# Netlist reading
# =============================================================================
def read_modules(path):
    """Modules of the netlist as name -> (first line, last line), in order."""
    lines = Path(path).read_text().splitlines(keepends=True)
    modules = {}
    current = None
    for number, line in enumerate(lines):
        if current is None:
            match = MODULE_START.match(line)
            if match:
                name = match.group(1)
                if name in modules:
                    raise SplitError(f"{path}: module {name} is defined twice")
                current = (name, number)
        elif MODULE_END.match(line):
            modules[current[0]] = (current[1], number)
            current = None
        elif MODULE_START.match(line):
            raise SplitError(f"{path}:{number + 1}: module inside module {current[0]}")
    if current is not None:
        raise SplitError(f"{path}: module {current[0]} has no endmodule")
    return lines, modules


def instances_of(lines, span, names):
    """Instances of the named modules in one module, as (module, instance)."""
    found = []
    for line in lines[span[0] + 1 : span[1]]:
        match = INSTANCE.match(line)
        if match and match.group(1) in names:
            found.append((match.group(1), match.group(2)))
    return found


# =============================================================================
# Split
# =============================================================================
def main():
    parser = argparse.ArgumentParser(
        description="Write the netlist without the bodies of its unit modules, "
        "after checking that the top holds each unit once and nothing else holds one.")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--unit", action="append", required=True,
                        help="INSTANCE=MODULE of one unit of the top")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    units = dict(pair.split("=", 1) for pair in args.unit)
    modules_wanted = set(units.values())
    try:
        lines, modules = read_modules(args.netlist)
        if args.top not in modules:
            raise SplitError(f"{args.netlist}: no module {args.top}")
        missing = sorted(modules_wanted - modules.keys())
        if missing:
            raise SplitError(f"{args.netlist}: no module {', '.join(missing)}")

        # Each unit once in the top, under its own instance name
        placed = instances_of(lines, modules[args.top], modules_wanted)
        expected = sorted((module, instance) for instance, module in units.items())
        if sorted(placed) != expected:
            raise SplitError(f"{args.netlist}: {args.top} holds {sorted(placed)}, expected {expected}")

        # No unit inside another module
        for name, span in modules.items():
            if name != args.top and instances_of(lines, span, modules_wanted):
                raise SplitError(f"{args.netlist}: module {name} holds a unit")
    except (OSError, SplitError) as error:
        print(f"eq_split: {error}", file=sys.stderr)
        return 1

    dropped = set()
    for name in modules_wanted:
        first, last = modules[name]
        dropped.update(range(first, last + 1))
    kept = [line for number, line in enumerate(lines) if number not in dropped]
    Path(args.output).write_text("".join(kept))
    print(f"eq_split: {args.top} keeps {len(modules) - len(modules_wanted)} modules, "
          f"boxes {', '.join(f'{i} ({m})' for i, m in sorted(units.items()))}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
