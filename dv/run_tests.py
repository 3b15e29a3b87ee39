#!/usr/bin/env python3
"""Builds every cocotb suite on Verilator and runs them in parallel."""

import argparse
import concurrent.futures
import importlib.util
import os
import sys
import threading
import time
import xml.etree.ElementTree as ET
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "sim"
RTL_ROOT = ROOT

SIM_BUILD_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-O2",
]

COVERAGE_BUILD_ARGS = ["--coverage-line"]
COVERAGE_FILE = "coverage.dat"
COVERAGE = True


def read_filelist(path):
    """Source files of a .f list, paths relative to the list; options are skipped."""
    sources = []
    base = path.parent
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-F") or line.startswith("-f"):
            sources += read_filelist(base / line[2:].strip())
        elif not line.startswith("-"):
            sources.append(str(base / line))
    return sources


def load_suites():
    suites = []
    for path in sorted((ROOT / "dv").glob("**/suite.py")):
        spec = importlib.util.spec_from_file_location(f"suite_{len(suites)}", path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        for suite in module.SUITES:
            suite.setdefault("test_dir", str(path.parent))
            suites.append(suite)
    return suites


def load_known_failures():
    known = {}
    path = ROOT / "dv" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def split_name(name):
    """suite::test@seedN into (suite, test, label), the label empty for the run at --seed."""
    suite, _, rest = name.partition("::")
    test, at, seed = rest.partition("@")
    return suite, test, f"@{seed}" if at else ""


def judge(outcomes, known, suites, ran, selected):
    """Result lines, failures and known failure list errors of a run. suites maps every suite
    to its stimulus seeds, ran holds the (suite, label) runs made, and selected the tests
    named for each suite, none meaning all."""
    lines = []
    failed = expected = 0
    names = set()
    fixed = []
    for name, ok, note in sorted(outcomes):
        names.add(name)
        if ok:
            lines.append(f"PASS   {name}")
            if name in known:
                fixed.append(name)

        # a skipped test never counts as its known failure, since it did not run
        elif name in known and note != "skipped":
            expected += 1
            lines.append(f"KNOWN  {name}  ({known[name]})")
        else:
            failed += 1
            lines.append(f"FAIL   {name}  {note}")

    unmatched = []
    for name in sorted(known):
        suite, test, label = split_name(name)
        labels = {""} | {f"@seed{seed}" for seed in suites.get(suite, ())}
        if suite not in suites or not test or label not in labels:
            unmatched.append(f"{name}  (no such suite, test or seed)")
        elif (suite, label) in ran and (not selected.get(suite) or test in selected[suite]) \
                and name not in names:
            unmatched.append(f"{name}  (no result of this name in the run)")

    lines.append(f"known failures: {expected}")
    for name in fixed:
        lines.append(f"ERROR  listed as a known failure but passed: {name}")
    for entry in unmatched:
        lines.append(f"ERROR  listed as a known failure but matched no test: {entry}")
    return lines, failed, len(fixed) + len(unmatched)


def source_root(path):
    """RTL comes from RTL_ROOT (a mutant copy when given), everything else from the tree."""
    return RTL_ROOT if path.startswith("rtl/") else ROOT


def run_suite(suite, seed, testcase=None, after_build=None):
    name = suite["name"]
    build_dir = BUILD / name
    sources = []
    for filelist in suite.get("filelists", []):
        sources += read_filelist(source_root(filelist) / filelist)
    sources += [str(source_root(source) / source) for source in suite.get("sources", [])]
    runner = get_runner("verilator")
    log = build_dir / "build.log"
    build_dir.mkdir(parents=True, exist_ok=True)

    # files left by an earlier run must never pass for this one
    (build_dir / COVERAGE_FILE).unlink(missing_ok=True)
    for stale in build_dir.glob("coverage_*.yml"):
        stale.unlink()

    build_args = SIM_BUILD_ARGS + (COVERAGE_BUILD_ARGS if COVERAGE else [])
    runner.build(
        sources=sources,
        hdl_toplevel=suite["toplevel"],
        parameters=suite.get("parameters", {}),
        build_args=build_args + suite.get("build_args", []),
        build_dir=build_dir,
        always=True,
        log_file=log,
    )
    if after_build is not None:
        after_build()
    return run_seed(suite, seed, testcase, runner=runner)


def run_seed(suite, seed, testcase=None, folder=None, runner=None):
    """One run of a built suite. A run in a folder of its own reports its tests as
    <suite>::<test>@seed<seed>."""
    name = suite["name"]
    runner = runner or get_runner("verilator")
    build_dir = BUILD / name
    test_dir = build_dir / folder if folder else build_dir
    label = f"@seed{seed}" if folder else ""
    test_dir.mkdir(parents=True, exist_ok=True)
    if folder:
        (test_dir / COVERAGE_FILE).unlink(missing_ok=True)
        for stale in test_dir.glob("coverage_*.yml"):
            stale.unlink()
    results = test_dir / "results.xml"
    if results.exists():
        results.unlink()
    env = dict(suite.get("env", {}))
    try:
        run_tests(runner, suite, build_dir, test_dir, results, seed, testcase, env)
    except Exception as error:  # the simulator stopped early, e.g. on a failed assertion
        outcomes = parse_results(name, results, label) if results.exists() else []
        return outcomes + [(f"{name}::run{label}", False, str(error).splitlines()[0])]
    return parse_results(name, results, label)


def run_tests(runner, suite, build_dir, test_dir, results, seed, testcase, env):
    runner.test(
        test_module=suite["test_module"],
        hdl_toplevel=suite["toplevel"],
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=test_dir,
        results_xml=str(results),
        seed=seed,
        testcase=testcase,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=env,
        log_file=test_dir / "test.log",
    )


def parse_results(name, results, label=""):
    outcomes = []
    if not results.exists():
        return [(f"{name}::results{label}", False, "no results file")]
    for case in ET.parse(results).getroot().iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        outcomes.append((f"{name}::{case.get('name')}{label}", not failed and not skipped,
                         "skipped" if skipped else ""))
    if not outcomes:
        outcomes.append((f"{name}::results{label}", False, "no test ran"))
    return outcomes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("suites", nargs="*", help="suite names (default: all)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--stimulus-seeds", action="store_true",
                        help="also run every suite that lists stimulus seeds at each of them, "
                             "from the same build")
    parser.add_argument("--only-seeded", action="store_true",
                        help="with --stimulus-seeds, run only the suites that list seeds")
    parser.add_argument("--jobs", type=int, default=max(1, os.cpu_count() or 1))
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--rtl-root", help="tree whose rtl/ replaces this one's")
    parser.add_argument("--build", help="build folder (default build/sim)")
    parser.add_argument("--no-coverage", action="store_true",
                        help="build without line and branch coverage")
    args = parser.parse_args()

    global BUILD, RTL_ROOT, COVERAGE
    COVERAGE = not args.no_coverage
    if args.rtl_root:
        RTL_ROOT = Path(args.rtl_root).resolve()
    if args.build:
        BUILD = Path(args.build).resolve()

    suites = load_suites()
    every_suite = {suite["name"]: tuple(suite.get("seeds", ())) for suite in suites}
    if args.list:
        for suite in suites:
            print(suite["name"])
        return 0
    testcases = {}
    if args.suites:
        for selector in args.suites:
            suite_name, _, testcase = selector.partition("::")
            testcases.setdefault(suite_name, [])
            if testcase:
                testcases[suite_name].append(testcase)
        suites = [s for s in suites if s["name"] in testcases]
        missing = set(testcases) - {s["name"] for s in suites}
        if missing:
            print(f"no such suite: {' '.join(sorted(missing))}")
            return 2
    if args.only_seeded:
        suites = [s for s in suites if s.get("seeds")]
    known = load_known_failures()

    # the cocotb runner hands its own sys.path to the simulator as PYTHONPATH
    for path in {str(ROOT / "dv"), *(s["test_dir"] for s in suites)}:
        if path not in sys.path:
            sys.path.insert(0, path)

    start = time.time()
    outcomes = []
    futures = {}
    lock = threading.Lock()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:

        # runs at further stimulus seeds join the queue once their suite is built
        def queue_seeds(suite, testcase):
            seeds = suite.get("seeds", ()) if args.stimulus_seeds else ()
            with lock:
                for seed in seeds:
                    if seed != args.seed:
                        future = pool.submit(run_seed, suite, seed, testcase, f"seed{seed}")
                        futures[future] = f"{suite['name']}@seed{seed}"

        with lock:
            for suite in suites:
                testcase = testcases.get(suite["name"]) or None
                future = pool.submit(run_suite, suite, args.seed, testcase,
                                     lambda suite=suite, testcase=testcase:
                                     queue_seeds(suite, testcase))
                futures[future] = suite["name"]
        done = set()
        while True:
            with lock:
                waiting = [future for future in futures if future not in done]
            if not waiting:
                break
            for future in concurrent.futures.as_completed(waiting):
                done.add(future)
                try:
                    outcomes += future.result()
                except Exception as error:  # a build or run that crashes is a failure
                    outcomes.append((f"{futures[future]}::build", False,
                                     str(error).splitlines()[0]))

    ran = set()
    for suite in suites:
        ran.add((suite["name"], ""))
        if args.stimulus_seeds:
            ran |= {(suite["name"], f"@seed{seed}") for seed in suite.get("seeds", ())
                    if seed != args.seed}
    lines, failed, errors = judge(outcomes, known, every_suite, ran, testcases)
    print("\n".join(lines))
    print(f"time {time.time() - start:.0f} s")
    passed = sum(1 for _, ok, _ in outcomes if ok)
    print(f"{passed} passed, {failed} failed, {errors} known failure list errors")
    return 1 if failed or errors else 0


if __name__ == "__main__":
    sys.exit(main())
