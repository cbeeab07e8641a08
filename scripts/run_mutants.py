#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : run every mutant of the table on its own copy
# =============================================================================
"""Apply each row of the mutant table to a copy of the repository and run its test.

A row is killed when its make target fails on the copy, which includes a
testbench cycle watchdog and a failed assertion. The run stops at the first
test case that the simulation log reports as failed. It survives when the
target passes. A copy whose test never starts does not build: the row leaves
the table. A wall-clock time-out is reported as such and is never a kill.

Several tables run in one pool, longest rows first by their last run. Under
make -j the runs take their slots from make's job server, so the mutants and
the other targets of one make call never run more jobs than -j allows.
"""

import argparse
import concurrent.futures
import csv
import errno
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as tree

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import draw_mutants  # noqa: E402

ROOT = draw_mutants.ROOT
# Every top-level entry but the build products (build and any build_<name>)
# and the history, so that the Makefile finds each of its includes in the copy
LEFT_OUT = ("build", ".git")
WAIVERS_MAX = 2
ROWS_MIN = 30
POLL_S = 5.0
FAILED_CASE = re.compile(r"cocotb\.regression\s+(\S+)\s+failed\s*$", re.MULTILINE)


# =============================================================================
# Job slots
# =============================================================================
class JobSlots:
    """Slots of make's job server, or of this script alone outside make -j.

    Make hands this script one implicit slot. Every further run reads a token
    from the server and writes it back when the run ends.
    """

    def __init__(self):
        self.lock = threading.Lock()
        self.implicit_free = True
        self.reader = self.writer = None
        flags = os.environ.get("MAKEFLAGS", "")
        match = re.search(r"--jobserver-auth=(\S+)", flags)
        if not match:
            return
        auth = match.group(1)
        try:
            if auth.startswith("fifo:"):
                self.reader = self.writer = os.open(auth[5:], os.O_RDWR)
            else:
                reader, writer = (int(number) for number in auth.split(","))
                os.fstat(reader)
                os.fstat(writer)
                self.reader, self.writer = reader, writer
        except (OSError, ValueError):
            self.reader = self.writer = None

    @property
    def shared(self) -> bool:
        return self.reader is not None

    def acquire(self):
        if not self.shared:
            return None
        with self.lock:
            if self.implicit_free:
                self.implicit_free = False
                return None
        while True:
            try:
                return os.read(self.reader, 1)
            except OSError as error:
                if error.errno != errno.EINTR:
                    raise

    def release(self, token):
        if not self.shared:
            return
        if token is None:
            with self.lock:
                self.implicit_free = True
        else:
            os.write(self.writer, token)


# =============================================================================
# Copy and fault
# =============================================================================
def locate(row):
    """Line number holding the row's old text, or None when the line is gone."""
    lines = (ROOT / row["file"]).read_text().splitlines()
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def make_copy(row, number: int, work: pathlib.Path) -> pathlib.Path:
    copy = work / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", ".pytest_cache", "build")
    for source in sorted(ROOT.iterdir()):
        name = source.name
        if name in LEFT_OUT or name.startswith("build_"):
            continue
        if source.is_dir():
            shutil.copytree(source, copy / name, ignore=ignore)
        elif source.exists():
            shutil.copy2(source, copy / name)

    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[number - 1] = indent + row["new"] + ending
    target.write_text("".join(lines))
    return copy


# =============================================================================
# Equivalence proof of a surviving row
# =============================================================================
def design_files(base: pathlib.Path, unit: str):
    """Packages first, then the synthesizable files of the unit, common and models."""
    files = [base / "rtl" / "bba_pkg.sv"]
    folders = (unit, "common", "models")
    if unit.startswith("trk/"):
        files.append(base / "rtl" / "trk" / "bba_trk_pkg.sv")
        folders += ("ingress",) if unit == "trk/channel" else ()
    if unit.startswith("im/"):
        files.append(base / "rtl" / "im" / "bba_im_pkg.sv")
    files += sorted((base / "rtl" / "common").glob("*_pkg.sv"))
    files += sorted((base / "rtl" / unit).glob("*_pkg.sv"))
    for folder in dict.fromkeys(folders):
        files += [path for path in sorted((base / "rtl" / folder).glob("*.sv"))
                  if not path.name.endswith(("_checker.sv", "_bind.sv", "_pkg.sv"))]
    return files


def prove_by_identity(row, copy: pathlib.Path, timeout: float):
    """Whether the module of the repository and of the copy optimize to the same netlist.

    A fault on a line whose value is never used, or is always overwritten,
    leaves nothing behind once the netlist is optimized, and two identical
    netlists are equal by construction.
    """
    top = pathlib.Path(row["file"]).stem
    folder = copy / "equivalence"
    folder.mkdir(exist_ok=True)
    environment = dict(os.environ, TMPDIR="/tmp")
    netlists = []
    for name, base in (("gold", ROOT), ("gate", copy)):
        files = " ".join(str(path) for path in design_files(base, row["unit"]))
        netlist = folder / f"{name}_optimized.v"
        script = (f"read_slang {files} --top {top}; prep -top {top}; memory_map; opt -full; "
                  f"opt_clean -purge; write_verilog -noattr {netlist}")
        with open(folder / f"{name}_optimized.log", "w") as log:
            try:
                code = subprocess.run(["yosys", "-q", "-p", script], stdout=log,
                                      stderr=subprocess.STDOUT, env=environment, cwd=folder,
                                      timeout=timeout).returncode
            except subprocess.TimeoutExpired:
                return False
        if code != 0 or not netlist.exists():
            return False
        netlists.append(netlist.read_text())
    return netlists[0] == netlists[1]


def prove_by_induction(row, copy: pathlib.Path, timeout: float):
    """Yosys equivalence cells between the module of the repository and of the copy.

    Wires are matched by name, so a wire that the fault gives another meaning
    without changing any output is named in the waiver as "(unmatched: NAME)"
    and left out of the matching. Every register and output is still matched.
    """
    top = pathlib.Path(row["file"]).stem
    folder = copy / "equivalence"
    folder.mkdir(exist_ok=True)
    unmatched = re.findall(r"\(unmatched: ([^)]*)\)", row.get("waiver", ""))
    names = [name.strip() for group in unmatched for name in group.split(",") if name.strip()]
    blacklist = folder / "unmatched.txt"
    blacklist.write_text("".join(f"{name}\n" for name in names))
    steps = []
    for name, base in (("gold", ROOT), ("gate", copy)):
        files = " ".join(str(path) for path in design_files(base, row["unit"]))
        steps.append(f"read_slang {files} --top {top}; prep -top {top}; memory_map; async2sync; "
                     f"opt_clean; rename {top} {name}; design -stash {name}")
    script = "; ".join(steps + [
        "design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
        f"equiv_make -blacklist {blacklist} gold gate equiv", "hierarchy -top equiv",
        "equiv_simple -seq 2", "equiv_induct -seq 2", "equiv_status -assert"])
    environment = dict(os.environ, TMPDIR="/tmp")
    with open(folder / "induction.log", "w") as log:
        process = subprocess.Popen(["yosys", "-q", "-p", script], stdout=log,
                                   stderr=subprocess.STDOUT, env=environment, cwd=folder,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return False
    return code == 0


def prove_equivalent(row, copy: pathlib.Path, timeout: float):
    """Equivalence of the module of the mutated file, the repository against the copy.

    Identical optimized netlists are tried first, then the induction over
    matched equivalence cells, because both take seconds to minutes on modules
    where eqy's per-bit partitions take an hour. eqy decides when neither
    proves the row.
    """
    if prove_by_identity(row, copy, timeout):
        return True, f"identical netlists after optimization, see {copy / 'equivalence'}"
    if prove_by_induction(row, copy, timeout):
        return True, f"proved equivalent by induction, see {copy / 'equivalence' / 'induction.log'}"
    top = pathlib.Path(row["file"]).stem
    folder = copy / "equivalence"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir()
    sections = []
    for name, base in (("gold", ROOT), ("gate", copy)):
        files = " ".join(str(path) for path in design_files(base, row["unit"]))
        sections.append(f"[{name}]\nread_slang {files} --top {top}\nprep -top {top}\n"
                        "memory_map\n")
    config = folder / "mutant.eqy"
    config.write_text("\n".join(sections)
                      + "\n[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n")
    environment = dict(os.environ, TMPDIR="/tmp")
    with open(folder / "eqy.log", "w") as log:
        process = subprocess.Popen(["eqy", "-f", str(config), "-d", str(folder / "run")],
                                   stdout=log, stderr=subprocess.STDOUT, env=environment,
                                   cwd=folder, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return False, f"equivalence proof ran past {timeout:.0f} s"
    if code == 0:
        return True, f"proved equivalent, see {folder / 'eqy.log'}"
    return False, f"equivalence not proved (exit {code}), see {folder / 'eqy.log'}"


# =============================================================================
# One run
# =============================================================================
def run_folder_verdict(copy: pathlib.Path):
    """Whether the simulator was called, whether the test started, and its failed cases."""
    called = any((copy / "build" / "sim").glob("*/sim.log"))
    started = False
    failed = []
    for results in sorted((copy / "build" / "sim").glob("*/results.xml")):
        started = True
        try:
            cases = list(tree.parse(results).getroot().iter("testcase"))
        except tree.ParseError:
            continue
        failed += [case.get("name") for case in cases
                   if case.find("failure") is not None or case.find("error") is not None]
    for log in sorted((copy / "build" / "sim").glob("*/sim.log")):
        if "cocotb.regression" in log.read_text(errors="replace"):
            started = True
    return called, started, failed


STRIPPED = ("-GSecondaryEnable=0", "-GDopplerRateEnable=0", "-GNeighborhoodEnable=0")


BUILDS = {
    "acq": (("bba_top", "rtl/bba_sim.f", ()), ("bba_top", "rtl/bba_sim.f", STRIPPED)),
    "trk": (("bba_trk_top", "rtl/trk/bba_trk_sim.f", ()),),
    "im": (("bba_im_top", "rtl/im/bba_im_sim.f", ()),),
}


def elaboration_error(copy: pathlib.Path, block: str = "acq"):
    """The first error of the lint reader on every build of the copy, or None."""
    for top, file_list, extra in BUILDS[block]:
        result = subprocess.run(["slang", "--quiet", "--top", top, "-f", file_list, *extra],
                                cwd=copy, capture_output=True, text=True)
        if result.returncode != 0:
            lines = [line for line in (result.stdout + result.stderr).splitlines()
                     if "error" in line]
            return lines[0] if lines else f"exit {result.returncode}"
    return None


def block_of(row) -> str:
    return row["unit"].split("/", 1)[0] if row["unit"].startswith(("trk/", "im/")) else "acq"


def first_failed_case(copy: pathlib.Path):
    """The first test case that a simulation log of the copy reports as failed."""
    for log in sorted((copy / "build" / "sim").glob("*/sim.log")):
        match = FAILED_CASE.search(log.read_text(errors="replace"))
        if match:
            return match.group(1)
    return None


def stop(process):
    os.killpg(process.pid, signal.SIGKILL)
    process.wait()


def run_one(row, number: int, work: pathlib.Path, timeout: float, slots: JobSlots):
    token = slots.acquire()
    try:
        return run_copy(row, number, work, timeout)
    finally:
        slots.release(token)


def run_copy(row, number: int, work: pathlib.Path, timeout: float):
    began = time.monotonic()
    copy = make_copy(row, number, work)

    # A copy that is not legal SystemVerilog does not build, whatever the simulator takes
    error = elaboration_error(copy, block_of(row))
    if error:
        return "no-build", error, time.monotonic() - began

    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    log_path = work / f"{row['id']}.log"
    with open(log_path, "w") as log:
        process = subprocess.Popen(["make", "-C", str(copy), "BUILD=build", row["test"]], stdout=log,
                                   stderr=subprocess.STDOUT, env=environment,
                                   start_new_session=True)
        failed_case = None
        while True:
            try:
                code = process.wait(timeout=POLL_S)
                break
            except subprocess.TimeoutExpired:
                pass
            failed_case = first_failed_case(copy)
            if failed_case:
                stop(process)
                code = None
                break
            if time.monotonic() - began > timeout:
                stop(process)
                return "timeout", f"no verdict within {timeout:.0f} s", time.monotonic() - began

    seconds = time.monotonic() - began
    if failed_case:
        shutil.rmtree(copy, ignore_errors=True)
        return "killed", f"{failed_case.split('.')[-1]} (first failed case)", seconds
    called, started, failed = run_folder_verdict(copy)
    if code == 0:
        if row.get("waiver", "").strip().lower().startswith("equivalent"):
            proved, detail = prove_equivalent(row, copy, timeout)
            return ("equivalent" if proved else "survived"), detail, time.monotonic() - began
        return "survived", "test passed", seconds
    if not called:
        return "error", f"make stopped before the simulator, see {log_path}", seconds
    if not started:
        return "no-build", f"test never started, see {log_path}", seconds
    # A killed copy needs no inspection, and its capture files are large
    detail = ", ".join(failed) if failed else "simulation ended with an error"
    shutil.rmtree(copy, ignore_errors=True)
    return "killed", detail, seconds


# =============================================================================
# Table
# =============================================================================
def table_block(rows) -> str:
    return block_of(rows[0]) if rows else "acq"


def load(path: pathlib.Path, work: pathlib.Path, arguments):
    """One table with its selected rows, each located in the repository as it is."""
    table = {"path": path.resolve(), "rows": draw_mutants.read_table(path),
             "draws": draw_mutants.read_draws(path), "outcomes": {}, "runnable": []}
    table["block"] = table_block(table["rows"])
    table["work"] = work / table["block"]
    table["selected"] = [row for row in table["rows"]
                         if (not arguments.units or row["unit"] in arguments.units)
                         and (not arguments.ids or row["id"] in arguments.ids)]
    for row in table["selected"]:
        number = locate(row)
        if number is None:
            table["outcomes"][row["id"]] = ("line-gone", f"{row['file']}:{row['line']} no longer "
                                            "holds the old text", 0.0)
            continue
        if number != int(row["line"]):
            print(f"{table['block']} {row['id']}: old text moved from line {row['line']} to {number}")
            row["line"] = str(number)
        table["runnable"].append((row, number))
    return table


def close(table, arguments, elapsed: float):
    """Results into the table and the verdict lines of one table."""
    outcomes = table["outcomes"]
    kept = []
    removed = []
    for row in table["rows"]:
        if row["id"] in outcomes:
            result, _, seconds = outcomes[row["id"]]
            if result in ("no-build", "line-gone"):
                removed.append((row, result))
                continue
            row["result"] = result
            row["seconds"] = f"{seconds:.0f}"
        kept.append(row)

    table["work"].mkdir(parents=True, exist_ok=True)
    with open(table["work"] / "results.csv", "w", newline="") as stream:
        writer = csv.writer(stream)
        writer.writerow(("id", "unit", "kind", "test", "result", "seconds", "detail"))
        for row in table["selected"]:
            result, detail, seconds = outcomes[row["id"]]
            writer.writerow((row["id"], row["unit"], row["kind"], row["test"], result,
                             f"{seconds:.0f}", detail))

    if not arguments.no_update:
        draw_mutants.write_table(table["path"], kept, table["draws"])

    name = table["path"].name
    counts = {}
    for result, _, _ in outcomes.values():
        counts[result] = counts.get(result, 0) + 1
    print(f"{name}: {len(outcomes)} mutants in {elapsed:.0f} s: "
          + ", ".join(f"{count} {result}" for result, count in sorted(counts.items())))
    for row, result in removed:
        print(f"{name} {row['id']}: {result}, removed from the table ({row['file']}:{row['line']})")

    failures = []
    # A proved equivalence is not a waiver
    waived = [row for row in kept if row.get("waiver", "").strip()
              and not row["waiver"].strip().lower().startswith("equivalent")]
    if len(waived) > WAIVERS_MAX:
        failures.append(f"{len(waived)} waivers, at most {WAIVERS_MAX} allowed")
    for row in table["selected"]:
        result = outcomes[row["id"]][0]
        if result == "survived" and row not in waived:
            failures.append(f"{row['id']} survived {row['test']} without a waiver or proof")
        if result == "timeout":
            failures.append(f"{row['id']} gave no verdict in time")
        if result == "error":
            failures.append(f"{row['id']} could not run its test")
    if not arguments.units and not arguments.ids and len(kept) < ROWS_MIN:
        failures.append(f"the table holds {len(kept)} rows, fewer than {ROWS_MIN}: draw more")
    return [f"{name}: {failure}" for failure in failures]


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=pathlib.Path, action="append",
                        help="a mutant table, once for each (default: the acquisition table)")
    parser.add_argument("--work", type=pathlib.Path, default=ROOT / "build" / "mutants",
                        help="folder of the copies, one subfolder for each block")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="runs at once outside make -j")
    parser.add_argument("--timeout", type=float, default=1800.0, help="seconds per run")
    parser.add_argument("--units", nargs="*", help="only the rows of these units")
    parser.add_argument("--ids", nargs="*", help="only these rows")
    parser.add_argument("--no-update", action="store_true",
                        help="leave the tables as they are and write the results to --work only")
    arguments = parser.parse_args()

    work = arguments.work.resolve()
    tables = [load(path, work, arguments) for path in arguments.table or [draw_mutants.TABLE]]
    if not any(table["selected"] for table in tables):
        print("no mutant rows selected")
        return 1

    # A design that does not elaborate as it is would make every row a no-build
    blocks = sorted({table["block"] for table in tables if table["selected"]})
    error = next(filter(None, (elaboration_error(ROOT, block) for block in blocks)), None)
    if error:
        print(f"the design itself does not elaborate: {error}")
        return 1

    # Longest rows first, so that the pool does not end on one long run
    runs = [(table, row, number) for table in tables for row, number in table["runnable"]]
    runs.sort(key=lambda run: -float(run[1].get("seconds") or 0))

    slots = JobSlots()
    workers = len(runs) if slots.shared else max(arguments.jobs, 1)
    print(f"{len(runs)} runs, slots from "
          + ("make's job server" if slots.shared else f"{workers} workers of this script"))
    began = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(workers, 1)) as pool:
        futures = {}
        for table, row, number in runs:
            table["work"].mkdir(parents=True, exist_ok=True)
            future = pool.submit(run_one, row, number, table["work"], arguments.timeout, slots)
            futures[future] = (table, row)
        for future in concurrent.futures.as_completed(futures):
            table, row = futures[future]
            table["outcomes"][row["id"]] = future.result()
            result, detail, seconds = table["outcomes"][row["id"]]
            print(f"{table['block']:3} {row['id']} {row['test']:18} {result:9} {seconds:6.0f} s  "
                  f"{detail}", flush=True)
    elapsed = time.monotonic() - began

    failures = []
    for table in tables:
        if table["selected"]:
            failures += close(table, arguments, elapsed)
    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
