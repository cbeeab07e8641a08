#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw one-line RTL faults into the mutant table
# =============================================================================
"""Draw RTL lines with shuf and give each a fault from a fixed operator list.

The draw is reproducible: shuf reads its randomness from a byte stream made
from the seed alone. A later draw appends rows and never rewrites the rows
already in the table.
"""

import argparse
import csv
import hashlib
import io
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
TRK_TABLE = ROOT / "dv" / "mutants" / "trk_mutants.csv"
IM_TABLE = ROOT / "dv" / "mutants" / "im_mutants.csv"

UNITS = ("ingress", "code", "corner", "fft", "detector", "sequencer", "common")
TRK_UNITS = ("trk/ingress", "trk/code", "trk/channel", "trk/corr", "trk/loop", "trk/record",
             "trk/control")
IM_UNITS = ("im/ingress", "im/blanker", "im/notch", "im/requant", "im/monitor", "im/control")

COLUMNS = ("id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver",
           "result", "seconds")

TABLE_HEADER = """\
# Mutant table of Brownbul-ACQ{block}.
# Every row is a deliberate test bug: a one-line fault that scripts/run_mutants.py
# applies to a copy of the repository under build/mutants/. No row is ever part
# of the design. Rows are drawn by scripts/draw_mutants.py and only appended.
# A row leaves the table only when its copy does not build or its line is gone.
# kind: control or datapath. test: the make target that must fail on the copy.
# waiver: "equivalent: why" for a row that eqy proves equivalent on every run,
# otherwise the reason a surviving row is accepted (at most two such rows).
# result: written by the last run (killed, equivalent, survived, timeout or error).
# seconds: the last run's time, which orders the next run longest first.
"""

# =============================================================================
# Fault operators, in their fixed order
# =============================================================================
OPERATORS = (
    "relational-flip",    # < and >=, > and <=
    "equality-swap",      # == and !=
    "logic-swap",         # && and ||
    "constant-plus-one",  # a literal plus one
    "constant-minus-one", # a literal minus one
    "condition-invert",   # if (c) to if (!(c)), or a dropped !
    "arith-swap",         # binary + and -
    "term-drop",          # one operand of && or || left out
)

IDENT = r"[A-Za-z_][\w$]*(?:\.[A-Za-z_][\w$]*)*(?:\[[^\[\]]*\])*"

SKIP_START = re.compile(
    r"^\s*(?:module|endmodule|import|input|output|inout|logic|wire|reg|bit|int|integer|"
    r"localparam|parameter|typedef|genvar|function|endfunction|task|endtask|for\s*\(|"
    r"end\b|begin\b|default\s*:|case|endcase|always|\.|\)|`|struct|enum|unique|"
    r"priority|[A-Za-z_]\w*_[te]\s*(?:\[|[A-Za-z_]))")

CONTROL_WORDS = re.compile(
    r"valid|ready|enable|\ben\b|start|stop|last|first|done|busy|full|empty|push|pop|"
    r"count|pending|running|state|idle|take|handoff|release|return|flush|abort|token|"
    r"irq|interrupt|ptr|pointer|addr|address|select|grant|request|error|late|overrun|"
    r"end|wrap|match|active|remaining|period|write|read|owner|free|busy|hold|wait|"
    r"submit|refus|slot|level|credit|carry|tlast|req|grant|ack|load|strobe|strb|mask|"
    r"miss|hit|swap|claim|step|consume|produce|have|inflight|drain|legal|allow|"
    r"position|used|room|"
    r"tvalid|tready|psel|penable|pready|pslverr|pwrite", re.IGNORECASE)


def code_part(text: str) -> str:
    """The line without its comment."""
    return text.split("//", 1)[0].rstrip()


def assignment_mask(code: str) -> int:
    """Offset of a nonblocking assignment's <=, or -1."""
    position = code.find("<=")
    if position < 0:
        return -1
    prefix = code[:position]
    if re.fullmatch(r"\s*(?:end\s+)?(?:else\s+)?(?:begin\s+)?[\w$\.\[\]:\s'+\-]*", prefix):
        return position
    return -1


def sites(code: str):
    """Every (operator, start, end, replacement) that applies to the line."""
    found = []
    nonblocking = assignment_mask(code)

    for match in re.finditer(r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])", code):
        if match.start() == nonblocking:
            continue
        flip = {"<": ">=", ">=": "<", ">": "<=", "<=": ">"}[match.group(1)]
        found.append(("relational-flip", match.start(), match.end(), flip))

    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        swap = "!=" if match.group(1) == "==" else "=="
        found.append(("equality-swap", match.start(), match.end(), swap))

    for match in re.finditer(r"&&|\|\|", code):
        swap = "||" if match.group(0) == "&&" else "&&"
        found.append(("logic-swap", match.start(), match.end(), swap))

    # Sized literals stay inside their width, unsized decimals stay positive
    for match in re.finditer(r"(?<![\w'])(\d+)'(s?)([bdh])([0-9a-fA-F_]+)\b", code):
        width = int(match.group(1))
        base = {"b": 2, "d": 10, "h": 16}[match.group(3)]
        value = int(match.group(4).replace("_", ""), base)
        for operator, step in (("constant-plus-one", 1), ("constant-minus-one", -1)):
            new_value = value + step
            if 0 <= new_value < (1 << width):
                digits = {2: format(new_value, "b"), 10: str(new_value),
                          16: format(new_value, "x")}[base]
                text = f"{width}'{match.group(2)}{match.group(3)}{digits}"
                found.append((operator, match.start(), match.end(), text))
    for match in re.finditer(r"(?<![\w'$.])(\d+)(?![\w'.])", code):
        value = int(match.group(1))
        found.append(("constant-plus-one", match.start(), match.end(), str(value + 1)))
        if value > 0:
            found.append(("constant-minus-one", match.start(), match.end(), str(value - 1)))
    for match in re.finditer(r"(?<![\w'])'([01])(?![\w])", code):
        operator = "constant-plus-one" if match.group(1) == "0" else "constant-minus-one"
        found.append((operator, match.start(), match.end(), "'1" if match.group(1) == "0" else "'0"))

    # Whole condition of an if on this line, or one dropped negation
    match = re.search(r"\bif\s*\(", code)
    if match:
        depth = 0
        for offset in range(match.end() - 1, len(code)):
            depth += {"(": 1, ")": -1}.get(code[offset], 0)
            if depth == 0:
                condition = code[match.end():offset]
                found.append(("condition-invert", match.end(), offset, f"!({condition})"))
                break
    for match in re.finditer(r"!(?!=)(?=[A-Za-z_(])", code):
        found.append(("condition-invert", match.start(), match.end(), ""))

    for match in re.finditer(r"(?<=[\w\)\]])(\s*)([+\-])(?![+\-=:>])", code):
        if re.search(r"\d'?[sS]?[bdh]?$|\d$", code[:match.start()]) and \
                re.search(r"[eE]$", code[:match.start()]):
            continue
        swap = "-" if match.group(2) == "+" else "+"
        start = match.start(2)
        found.append(("arith-swap", start, start + 1, swap))

    term = rf"!?{IDENT}"
    for match in re.finditer(rf"\s*(&&|\|\|)\s*{term}(?=\s*(?:&&|\|\||\)|;|$))", code):
        found.append(("term-drop", match.start(), match.end(), ""))
    for match in re.finditer(rf"(?<=[=(])(\s*){term}\s*(&&|\|\|)\s*", code):
        found.append(("term-drop", match.start(), match.end(), match.group(1)))

    return found


def reset_lines(lines):
    """Line numbers of every reset branch, whose faults only change reset values."""
    marked = set()
    depth = 0
    for number, text in enumerate(lines, start=1):
        code = code_part(text)
        if depth == 0 and re.search(r"\bif\s*\(\s*!\s*rst_n\w*\s*\)", code):
            marked.add(number)
            depth = 1 if re.search(r"\bbegin\b", code) else 0
            continue
        if depth > 0:
            marked.add(number)
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
    return marked


def stripped_lines(lines):
    """Line numbers inside generate branches that only the stripped build has."""
    marked = set()
    depth = 0
    for number, text in enumerate(lines, start=1):
        code = code_part(text)
        if depth == 0 and re.search(r"\bbegin\s*:\s*g_no_\w+", code):
            depth = 1
            continue
        if depth > 0:
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if depth > 0:
                marked.add(number)
    return marked


def eligible(lines, number: int, skipped=frozenset()) -> bool:
    """A statement line that is not a declaration, port map, reset value or lint sink."""
    if number in skipped:
        return False
    code = code_part(lines[number - 1])
    if not code.strip() or SKIP_START.match(code):
        return False
    if re.search(r"\bunused_\w*\s*=|:\s*g_\w+|\$\w+|\bgenvar\b", code):
        return False
    # Named constants, enum members and conditions on parameters alone
    if re.match(r"\s*[A-Z][A-Za-z0-9]*\s*=[^=]", code) or \
            re.search(r"\bif\s*\(\s*!?\s*[A-Z][A-Za-z0-9]*\s*\)", code):
        return False
    return bool(sites(code))


def statement_head(lines, number: int) -> str:
    """The first line of the statement that holds this line."""
    for back in range(number, max(number - 8, 0), -1):
        code = code_part(lines[back - 1])
        if re.search(r"\bassign\b|\bif\s*\(|\breturn\b", code) or assignment_mask(code) >= 0 \
                or re.match(r"\s*[\w$\.\[\]:+\-']+\s*=(?!=)", code):
            return code
    return code_part(lines[number - 1])


def kind_of(lines, number: int) -> str:
    """control for conditions, states, handshakes and counters, else datapath."""
    head = statement_head(lines, number)
    if re.match(r"\s*\d+'[dbh]\w+\s*:", code_part(lines[number - 1])) or \
            re.search(r"\bif\s*\(|\bcase\s*\(", head):
        return "control"
    parts = re.split(r"<=|(?<![<>=!])=(?!=)", head, maxsplit=1)
    target = re.sub(r"\bassign\b", "", parts[0]).strip()
    base = re.match(r"[\w$]*", target).group(0)
    if CONTROL_WORDS.search(base):
        return "control"
    value = parts[-1]
    if code_part(lines[number - 1]) != head:
        value += " " + code_part(lines[number - 1])
    value = re.sub(r"<<|>>>?|<<<", " ", value)
    value = re.sub(r"\([^()]*\)'|\[[^\[\]]*\]", " ", value)
    if re.match(r"\s*(?:&&|\|\|)", code_part(lines[number - 1])):
        return "control"
    if re.search(r"==|!=|&&|\|\||(?<![<>=!])[<>]=?|!(?!=)", value) and \
            not re.search(r"(?<=[\w\)\]])\s*[+\-*](?![+\-=:>])", value):
        return "control"
    return "datapath"


def test_for(unit: str, path: pathlib.Path, text: str, stripped: bool = False) -> str:
    """The make target expected to catch a fault on this line."""
    target = default_test(unit, path, text)
    if stripped:
        return target.replace("test-top-", "test-stripped-") if target.startswith("test-top-") \
            else target + "-stripped"
    return target


def default_test(unit: str, path: pathlib.Path, text: str) -> str:
    name = path.stem
    words = text.lower()
    if unit.startswith("trk/"):
        return tracking_test(unit, words)
    if unit.startswith("im/"):
        return front_end_test(unit, words)
    if unit == "fft":
        return "test-unit-fft"
    if name in ("bba_nc_map", "bba_detector_scan", "bba_detector_sweep", "bba_detector_report"):
        return "test-unit-sweep"
    if name == "bba_apb_regs":
        return "test-top-regs"
    if name == "bba_report_out":
        return "test-top-stream"
    if name == "bba_reset_sync":
        return "test-top-control"
    if re.search(r"abort|flush|stop|drop", words):
        return "test-top-abort"
    if re.search(r"overflow|late|time_|passed", words):
        return "test-top-control"
    if unit == "code" and re.search(r"sec|wrap|length", words):
        return "test-top-corners"
    if re.search(r"token|hold", words):
        return "test-top-stream"
    return "test-top-jobs"


def tracking_test(unit: str, words: str) -> str:
    if unit == "trk/loop":
        return "test-trk-unit-loop"
    if unit == "trk/control":
        return "test-trk-regs"
    if unit == "trk/record":
        return "test-trk-stream"
    if unit == "trk/ingress":
        return "test-trk-lost"
    if unit == "trk/code":
        return "test-trk-regs" if re.search(r"access|write|strb|merge", words) else "test-trk-many"
    if re.search(r"stop", words):
        return "test-trk-many"
    if re.search(r"aid", words):
        return "test-trk-aid"
    if re.search(r"gap|lost", words):
        return "test-trk-lost"
    if re.search(r"remainder|latch|run_cfg|divisor", words):
        return "test-trk-runtime"
    return "test-trk-track"


def front_end_test(unit: str, words: str) -> str:
    if unit == "im/ingress":
        return "test-im-stream" if re.search(r"lost|full|fifo|count", words) else "test-im-pass"
    if unit == "im/blanker":
        return "test-im-blanker"
    if unit == "im/notch":
        return "test-im-tone"
    if unit == "im/requant":
        return "test-im-agc"
    if unit == "im/monitor":
        return "test-im-windows"
    if re.search(r"commit|lockout|restart|bank", words):
        return "test-im-lockout"
    return "test-im-regs"


# =============================================================================
# Draw
# =============================================================================
def random_source(seed: str, directory: pathlib.Path) -> pathlib.Path:
    """A byte stream for shuf, made from the seed alone."""
    path = directory / "random_source.bin"
    with open(path, "wb") as stream:
        for block in range(4096):
            stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    return path


def shuf(items, count: int, source: pathlib.Path):
    if not items:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.splitlines()


def rtl_files(units=UNITS):
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            name = path.name
            if name.endswith(("_checker.sv", "_bind.sv", "_pkg.sv")):
                continue
            head = "".join(path.read_text().splitlines(keepends=True)[:6]).lower()
            if "generated by" in head:
                continue
            yield unit, path


def read_table(path: pathlib.Path):
    if not path.exists():
        return []
    body = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(io.StringIO("\n".join(body))))


def read_draws(path: pathlib.Path):
    """The draw log lines kept under the fixed header."""
    if not path.exists():
        return []
    return [line for line in path.read_text().splitlines() if line.startswith("# draw ")]


def write_table(path: pathlib.Path, rows, draws) -> None:
    buffer = io.StringIO()
    writer = csv.DictWriter(buffer, fieldnames=COLUMNS, lineterminator="\n")
    writer.writeheader()
    for row in rows:
        writer.writerow({column: row.get(column, "") for column in COLUMNS})
    path.parent.mkdir(parents=True, exist_ok=True)
    log = "".join(f"{line}\n" for line in draws)
    block = {"trk_": " tracking bank", "im_m": " front end"}.get(path.name[:4], "")
    path.write_text(TABLE_HEADER.format(block=block) + log + buffer.getvalue())


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", required=True, help="seed of this draw")
    parser.add_argument("--control", type=int, default=15, help="control lines to draw")
    parser.add_argument("--datapath", type=int, default=15, help="datapath lines to draw")
    parser.add_argument("--block", choices=("acq", "trk", "im"), default="acq",
                        help="the acquisition engine, the tracking bank or the front end")
    parser.add_argument("--table", type=pathlib.Path)
    arguments = parser.parse_args()
    if arguments.table is None:
        arguments.table = {"trk": TRK_TABLE, "im": IM_TABLE}.get(arguments.block, TABLE)

    rows = read_table(arguments.table)
    taken = {(row["file"], row["line"]) for row in rows}
    # Numbers of rows that left the table are not given out again
    drawn = [int(number) for line in read_draws(arguments.table)
             for number in re.findall(r"rows M(\d+) to M(\d+)", line)[0]]
    next_id = 1 + max([int(row["id"][1:]) for row in rows] + drawn, default=0)

    pools = {"control": [], "datapath": []}
    sources = {}
    units = {"trk": TRK_UNITS, "im": IM_UNITS}.get(arguments.block, UNITS)
    for unit, path in rtl_files(units):
        relative = path.relative_to(ROOT).as_posix()
        lines = path.read_text().splitlines()
        sources[relative] = (unit, path, lines)
        skipped = reset_lines(lines)
        for number in range(1, len(lines) + 1):
            if (relative, str(number)) in taken or not eligible(lines, number, skipped):
                continue
            pools[kind_of(lines, number)].append(f"{relative}:{number}")

    new_rows = []
    with tempfile.TemporaryDirectory() as scratch:
        source = random_source(arguments.seed, pathlib.Path(scratch))
        for kind, count in (("control", arguments.control), ("datapath", arguments.datapath)):
            if len(pools[kind]) < count:
                print(f"only {len(pools[kind])} eligible {kind} lines", file=sys.stderr)
                return 1
            for entry in shuf(sorted(pools[kind]), count, source):
                relative, number = entry.rsplit(":", 1)
                unit, path, lines = sources[relative]
                text = lines[int(number) - 1]
                code = code_part(text)
                # Operator first, then one of its places on the line
                choices = sorted(sites(code), key=lambda site: (OPERATORS.index(site[0]), site[1]))
                operators = sorted({site[0] for site in choices}, key=OPERATORS.index)
                operator = shuf(operators, 1, source)[0]
                places = [site for site in choices if site[0] == operator]
                pick = places[int(shuf([str(index) for index in range(len(places))], 1, source)[0])]
                operator, start, end, replacement = pick
                new_code = code[:start] + replacement + code[end:]
                new_text = new_code + text[len(code):]
                new_rows.append({
                    "id": f"M{next_id:03d}",
                    "unit": unit,
                    "file": relative,
                    "line": number,
                    "kind": kind,
                    "operator": operator,
                    "old": text.strip(),
                    "new": new_text.strip(),
                    "test": test_for(unit, path, statement_head(lines, int(number)) + code,
                                     int(number) in stripped_lines(lines)),
                    "waiver": "",
                    "result": "",
                })
                next_id += 1

    new_rows.sort(key=lambda row: row["id"])
    draws = read_draws(arguments.table)
    draws.append(f"# draw {len(draws) + 1}: seed {arguments.seed}, rows {new_rows[0]['id']} "
                 f"to {new_rows[-1]['id']}, from {len(pools['control'])} control and "
                 f"{len(pools['datapath'])} datapath lines")
    write_table(arguments.table, rows + new_rows, draws)
    for row in new_rows:
        print(f"{row['id']} {row['kind']:8} {row['file']}:{row['line']} {row['operator']}")
    print(f"{len(new_rows)} rows appended to {arguments.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
