#!/usr/bin/env python3
# =============================================================================
# test_summary.py : total of every cocotb results file of a build
# =============================================================================
"""Print one closing line, 'tests: N passed, N failed', over build/sim."""

import pathlib
import sys
import xml.etree.ElementTree as tree


def main() -> int:
    root = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/sim")
    passed = failed = 0
    files = sorted(root.glob("*/results.xml"))
    if not files:
        print(f"no results under {root}")
        return 1
    for path in files:
        for case in tree.parse(path).getroot().iter("testcase"):
            if case.find("failure") is not None or case.find("error") is not None:
                failed += 1
            else:
                passed += 1
    print(f"tests: {passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
