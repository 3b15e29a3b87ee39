#!/usr/bin/env python3
"""Draws one-line RTL faults into the mutant table and runs each against its catching test.

draw: candidate lines of a unit's files, less the assignments of reset branches, whose faults
only flip a reset value, are split into control and data lines, and shuf (with a fixed random
source) picks half of the unit's share from each, or all of it from one kind with --kind. The
first operator of OPERATORS that applies to the line gives the fault. --lines keeps only the
candidates inside the given line ranges, so a draw can be held to the lines that a change added.
Rows are only ever appended.

run: each row is applied to a copy of rtl/ and its test is run on that copy under a wall-clock
limit. Only a failure of the named test (of any test of the suite, for a row that names a suite)
kills the mutant. A line that no longer holds the old text, a copy that does not build, a named
test that did not run, a known failure, a time-out and a test that passes all fail the run. A
survivor passes only if every proof its row names ("equivalent: FILE ...", eqy, SymbiYosys or a
Yosys script that ends in equiv_status -assert) succeeds again on the copy, or if it carries one
of at most two written waivers ("waived: REASON"). A row that names proofs is decided by them even
when its test fails, because such a failure comes from the simulator and not from the design (a
write past the end of an array that Verilator wraps to element 0). It fails the run as "proof
failed" when a proof does not pass.

narrow: moves each row's line number to where its old text now stands, when that text is unique,
and names the first failing test of each killed row from the logs of the last run. Its changes
are meant to be read and committed, because run itself never looks for a row's text elsewhere.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]
MAX_WAIVED = 2
TEST_LIMIT = 1800
PROOF_LIMIT = 1800

OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!\(", "("),
    (r"~\(", "("),
    (r"'0;", "'1;"),
]

CONTROL_WORDS = re.compile(
    r"(^|[^a-z0-9])(if|case|state|valid|ready|enable|en|credit|pending|taken|epoch|abort|close|"
    r"stall|scanning|busy|full|empty|owner|bank|commit|grant|select|go|free|first|direct)"
    r"([^a-z0-9]|$)", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|assert|assume|cover|property|\$|localparam|parameter|input|output|"
                  r"typedef|import|module|endmodule|function|endfunction|logic|wire|`)")


RESET_IF = re.compile(r"if\s*\(\s*!\s*i_rst_n\s*\)")


def mutate(text):
    for pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return re.sub(pattern, replacement, text, count=1)
    return None


def in_assertion_block(lines, index):
    depth = 0
    for line in lines[:index]:
        if re.match(r"\s*`ifndef\s+SYNTHESIS", line):
            depth += 1
        elif re.match(r"\s*`endif", line) and depth:
            depth -= 1
    return depth > 0


def reset_branch_lines(lines):
    """Indices of the lines inside an `if (!i_rst_n)` branch, whose faults only flip reset values."""
    inside = set()
    depth = None
    for index, line in enumerate(lines):
        code = line.split("//")[0]
        if depth is None:
            if RESET_IF.search(code):
                inside.add(index)
                if re.search(r"\bbegin\b", code):
                    depth = 1
                elif not code.rstrip().endswith(";") and index + 1 < len(lines):
                    inside.add(index + 1)
            continue
        inside.add(index)
        depth -= len(re.findall(r"\bend\b", code))
        if depth <= 0:
            depth = None
            continue
        depth += len(re.findall(r"\bbegin\b", code))
    return inside


def parse_ranges(specs):
    """{file: set of line numbers} from FILE:A-B,C entries, None when no entry is given."""
    if not specs:
        return None
    ranges = {}
    for spec in specs:
        file, _, parts = spec.rpartition(":")
        numbers = ranges.setdefault(file, set())
        for part in parts.split(","):
            first, _, last = part.partition("-")
            numbers.update(range(int(first), int(last or first) + 1))
    return ranges


def candidates(files, ranges=None):
    control, data = [], []
    for file in files:
        lines = (ROOT / file).read_text().splitlines()
        reset_lines = reset_branch_lines(lines)
        for index, line in enumerate(lines):
            if ranges is not None and index + 1 not in ranges.get(file, ()):
                continue
            code = line.split("//")[0].rstrip()
            if not code.strip() or SKIP.match(code) or in_assertion_block(lines, index):
                continue
            if index in reset_lines:
                continue
            if mutate(code) is None:
                continue
            entry = f"{file}:{index + 1}"
            (control if CONTROL_WORDS.search(code) else data).append(entry)
    return control, data


def shuf(entries, count, seed):
    if not entries or count <= 0:
        return []
    source = BUILD / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(bytes((seed * 7919 + i * 104729) % 251 for i in range(1 << 16)))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(entries) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    with TABLE.open() as handle:
        for row in csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t"):
            rows.append(row)
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w") as handle:
        handle.write("# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py\n")
        handle.write("# applies to a copy of the RTL, never to the RTL itself. The test named on the\n")
        handle.write("# row must fail on that copy.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    control, data = candidates(args.files, parse_ranges(args.lines))
    control = [c for c in control if tuple(c.split(":")) not in taken]
    data = [d for d in data if tuple(d.split(":")) not in taken]
    half = {"both": (args.count + 1) // 2, "control": args.count, "data": 0}[args.kind]
    picked = [(e, "control") for e in shuf(control, half, args.seed)]
    picked += [(e, "data") for e in shuf(data, args.count - len(picked), args.seed)]
    next_id = 1 + max((int(r["id"]) for r in rows), default=0)
    for entry, kind in picked:
        file, line = entry.split(":")
        old = (ROOT / file).read_text().splitlines()[int(line) - 1]
        rows.append(dict(id=str(next_id), unit=args.unit, file=file, line=line, kind=kind,
                         old=old.strip(), new=mutate(old.split("//")[0].rstrip()).strip(),
                         test=args.test, waiver=""))
        next_id += 1
    write_table(rows)
    print(f"{len(picked)} rows added for {args.unit}")


def run_limited(command, limit, log, cwd=None):
    """Runs a command in its own process group, which is killed whole past the limit, so no
    simulator or solver is left behind. Returns the exit code and output, None for a time-out."""
    process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True,
                               env={**os.environ, "TMPDIR": "/tmp"})
    try:
        output, _ = process.communicate(timeout=limit)
        code = process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        code = None
    log.write_text(output)
    return code, output


def apply_fault(row, work):
    shutil.copytree(ROOT / "rtl", work / "rtl")
    path = work / row["file"]
    lines = path.read_text().splitlines()
    index = int(row["line"]) - 1
    if not 0 <= index < len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines) + "\n")
    return True


def run_errors(suite):
    return {f"{suite}::{step}" for step in ("build", "run", "results")}


def test_verdict(row, output):
    """Kill only on a failure of the named test, never on a build, crash or missing result."""
    suite, _, test = row["test"].partition("::")
    outcomes = re.findall(r"^(PASS|FAIL|KNOWN)\s+(\S+)", output, re.MULTILINE)
    if any(name == f"{suite}::build" for _, name in outcomes):
        return "no build"
    if re.search(r"^\d+ passed, \d+ failed", output, re.MULTILINE) is None:
        return "no result"
    # run_tests.py reports a build, a simulator crash and a missing results file under these
    # names, and none of them is a test
    cases = [(status, name) for status, name in outcomes
             if name.startswith(f"{suite}::") and name not in run_errors(suite)
             and (not test or name == row["test"])]
    if any(status == "FAIL" for status, _ in cases):
        return "killed"
    if any(status == "KNOWN" for status, _ in cases):
        return "known failure"
    if not cases or any(status == "FAIL" for status, _ in outcomes):
        return "no result"
    return "survived"


def run_one(row, limit):
    start = time.time()
    row, verdict = check_row(row, limit)
    return row, verdict, time.time() - start


def check_row(row, limit):
    work = BUILD / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    if not apply_fault(row, work):
        return row, "line moved"
    code, output = run_limited(
        [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--jobs", "1", "--no-coverage",
         "--quick-build", "--rtl-root", str(work), "--build", str(work / "sim"), row["test"]],
        limit, work / "run.log")
    if code is None:
        return row, "time-out"
    verdict = test_verdict(row, output)
    if verdict != "no build":
        # a row's simulation build is about 200 MB, so it is removed once the log is kept
        shutil.rmtree(work / "sim", ignore_errors=True)
    if verdict in ("survived", "killed") and row["waiver"].startswith("equivalent:"):
        proof = prove_equivalent(row, work)
        verdict = "proof failed" if verdict == "killed" and proof == "survived" else proof
    return row, verdict


def prove_equivalent(row, work):
    """Every proof of the row must pass on this copy. A SymbiYosys miter reads the faulty file
    with its module renamed NAME_mutant beside the unchanged sources."""
    files = row["waiver"].partition(":")[2].split()
    if not files:
        return "survived"
    gold = work / "gold"
    gold.mkdir(exist_ok=True)
    shutil.copy(ROOT / row["file"], gold)
    faulty = work / row["file"]
    module = faulty.stem
    renamed = work / "miter" / f"{module}_mutant.sv"
    renamed.parent.mkdir(exist_ok=True)
    renamed.write_text(re.sub(rf"^module {module}\b", f"module {module}_mutant",
                              faulty.read_text(), count=1, flags=re.MULTILINE))
    names = dict(rtl=ROOT / "rtl", gold=gold, gate=faulty.parent, mutant=renamed,
                 mutants=TABLE.parent)
    for number, name in enumerate(files):
        template = ROOT / name
        if template.suffix not in (".eqy", ".sby", ".ys") or not template.exists():
            return "no proof"
        config = work / f"proof{number}{template.suffix}"
        config.write_text(template.read_text().format(**names))
        if template.suffix == ".ys":
            # a Yosys equivalence script passes only through its closing equiv_status -assert
            if "equiv_status -assert" not in config.read_text():
                return "no proof"
            command = ["yosys", "-q", "-s", str(config)]
        else:
            tool = "eqy" if template.suffix == ".eqy" else "sby"
            command = [tool, "-f", str(config), "-d", str(work / f"proof{number}")]
        code, output = run_limited(command, PROOF_LIMIT, work / f"proof{number}.log", cwd=work)
        shutil.rmtree(work / f"proof{number}", ignore_errors=True)
        if code is None:
            return "proof time-out"
        if code != 0:
            return "survived"
        if template.suffix != ".ys" and "DONE (PASS, rc=0)" not in output:
            return "survived"
    return "proved"


def run(args):
    rows = read_table()
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids.split(",")]
    if not rows:
        print("mutant table is empty for the selection")
        return 1
    waivers = sum(1 for r in read_table() if r["waiver"].startswith("waived:"))
    if waivers > MAX_WAIVED:
        print(f"mutant table has {waivers} written waivers, at most {MAX_WAIVED} are allowed")
        return 1
    start = time.time()
    bad = 0
    moved = 0
    # rows with proofs and rows on the whole block take longest, so they start first
    order = sorted(rows, key=lambda r: (r["waiver"].startswith("equivalent:"),
                                        r["test"].startswith("top_")), reverse=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, args.limit) for row in order]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, seconds = future.result()
            if verdict == "survived" and row["waiver"].startswith("waived:"):
                verdict = "waived"
            if verdict not in ("killed", "proved", "waived"):
                bad += 1
            moved += verdict == "line moved"
            print(f"{verdict:14} m{row['id']:>3} {seconds:5.0f} s  {row['unit']:8} "
                  f"{row['file']}:{row['line']}  {row['old']}  ->  {row['new']}  [{row['test']}]")
    if moved:
        print(f"{moved} rows name a line that no longer holds their old text; run "
              "scripts/mutants.py narrow, check the moved rows and commit the table")
    print(f"mutants: {len(rows) - bad} killed, proved equivalent or waived, {bad} not, "
          f"{time.time() - start:.0f} s with {args.jobs} jobs")
    return 1 if bad else 0


def narrow(args):
    """Names the first failing test of each killed row, from the logs of the last run, and moves
    each row's line number to where its text now stands."""
    rows = read_table()
    for row in rows:
        lines = (ROOT / row["file"]).read_text().splitlines()
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) == 1:
            row["line"] = str(matches[0] + 1)
        log = BUILD / f"m{row['id']}" / "run.log"
        if "::" in row["test"] or not log.exists():
            continue
        failed = re.findall(r"^FAIL\s+(\S+::test_\w+)", log.read_text(), re.MULTILINE)
        if failed:
            row["test"] = sorted(failed)[0]
    write_table(rows)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--kind", choices=["both", "control", "data"], default="both",
                             help="draw half of each kind (default), or one kind only to even out "
                             "a table whose earlier draws came out uneven")
    draw_parser.add_argument("--lines", action="append", metavar="FILE:A-B,C",
                             help="draw only from these lines of FILE (repeatable), e.g. the "
                             "lines that a change added")
    draw_parser.add_argument("files", nargs="+")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--ids", help="comma-separated row ids, to rerun a few rows")
    run_parser.add_argument("--limit", type=int, default=TEST_LIMIT,
                            help="wall-clock seconds for one row's test run")
    run_parser.add_argument("units", nargs="*")
    sub.add_parser("narrow")
    args = parser.parse_args()
    if args.command == "narrow":
        narrow(args)
        return 0
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
