#!/usr/bin/env python3
"""Builds every cocotb suite on Verilator and runs them in parallel."""

import argparse
import heapq
import importlib.util
import itertools
import os
import sys
import threading
import time
import xml.etree.ElementTree as ET
from pathlib import Path

from cocotb_tools.runner import Verilator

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

# The per-cycle code of a model is compiled at -O2 rather than Verilator's -Os, which takes a fifth
# off the run time of the top-level suites for 40% more compile time and leaves the same coverage
# counts. A run too short to repay the compile, such as a mutant row's, can keep -Os.
OPT_FAST = "-O2"

COVERAGE_BUILD_ARGS = ["--coverage-line"]
COVERAGE_FILE = "coverage.dat"
COVERAGE = True
TIMES = ROOT / "dv" / "run_times.txt"


class Runner(Verilator):
    """cocotb's Verilator runner with OPT_FAST on the make command line, the only place where
    Verilator's makefile takes it."""

    def _build_command(self):
        commands = super()._build_command()
        make = commands[-1]
        if make[0] != "make":
            raise RuntimeError("the cocotb Verilator build no longer ends in make")
        return commands[:-1] + [make + [f"OPT_FAST={OPT_FAST}"]]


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


def suite_sources(suite):
    sources = []
    for filelist in suite.get("filelists", []):
        sources += read_filelist(source_root(filelist) / filelist)
    return sources + [str(source_root(source) / source) for source in suite.get("sources", [])]


def model_key(suite):
    """What a Verilator model is made of. Suites with the same key share one build."""
    return (suite["toplevel"], tuple(suite_sources(suite)),
            tuple(sorted((name, str(value)) for name, value in
                         suite.get("parameters", {}).items())),
            tuple(suite.get("build_args", [])))


def plan_models(suites):
    """One model per distinct key, as {key: (folder, suites)}. A model of one suite is built in
    that suite's folder, and a shared one under models/."""
    groups = {}
    for suite in suites:
        groups.setdefault(model_key(suite), []).append(suite)
    models = {}
    taken = set()
    for key, members in groups.items():
        if len(members) == 1:
            folder = BUILD / members[0]["name"]
        else:
            toplevel, _, parameters, _ = key
            name = "_".join([toplevel] + [f"{name}{value}" for name, value in parameters])
            base = name
            count = 1
            while name in taken:
                count += 1
                name = f"{base}_{count}"
            taken.add(name)
            folder = BUILD / "models" / name
        models[key] = (folder, members)
    return models


def clear_outputs(folder):
    """Files left by an earlier run must never pass for this one."""
    (folder / COVERAGE_FILE).unlink(missing_ok=True)
    for stale in folder.glob("coverage_*.yml"):
        stale.unlink()
    (folder / "results.xml").unlink(missing_ok=True)


def build_model(suite, folder):
    runner = Runner()
    folder.mkdir(parents=True, exist_ok=True)
    build_args = SIM_BUILD_ARGS + (COVERAGE_BUILD_ARGS if COVERAGE else [])
    runner.build(
        sources=suite_sources(suite),
        hdl_toplevel=suite["toplevel"],
        parameters=suite.get("parameters", {}),
        build_args=build_args + suite.get("build_args", []),
        build_dir=folder,
        always=True,
        log_file=folder / "build.log",
    )


def run_seed(suite, seed, testcase=None, folder=None, model=None):
    """One run of a built suite in its own folder, or in seed<N> below it for a stimulus
    seed. A seed run reports its tests as <suite>::<test>@seed<seed>."""
    name = suite["name"]
    runner = Runner()
    build_dir = model or BUILD / name
    test_dir = BUILD / name / folder if folder else BUILD / name
    label = f"@seed{seed}" if folder else ""
    test_dir.mkdir(parents=True, exist_ok=True)
    clear_outputs(test_dir)
    results = test_dir / "results.xml"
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


def load_times(path):
    """Wall times of an earlier full run, by job name. They only set the order of the queue."""
    times = {}
    if path.exists():
        for line in path.read_text().splitlines():
            name, _, seconds = line.partition(" ")
            if seconds.strip():
                times[name] = float(seconds)
    return times


def estimate(times, name):
    """A job missing from the table is taken to be as long as the longest one, so a new suite
    never ends up at the tail."""
    return times.get(name, max(times.values(), default=0.0))


def suite_runs(suite, args, testcases):
    """(job name, work) of every run of a suite once its model is built."""
    testcase = testcases.get(suite["name"]) or None
    runs = [(suite["name"], lambda model: run_seed(suite, args.seed, testcase, model=model))]
    if args.stimulus_seeds:
        for seed in suite.get("seeds", ()):
            if seed != args.seed:
                runs.append((f"{suite['name']}@seed{seed}",
                             lambda model, seed=seed: run_seed(suite, seed, testcase,
                                                               f"seed{seed}", model)))
    return runs


def model_job(members, folder, runs, estimates):
    """Builds one model and queues the runs of every suite that uses it. A failed build fails
    each of those suites."""
    def work(add):
        try:
            build_model(members[0], folder)
        except Exception as error:
            note = str(error).splitlines()[0]
            return [(f"{suite['name']}::build", False, note) for suite in members]
        for name, run in runs:
            add(estimate(estimates, name), name, lambda add, run=run: run(folder))
        return []
    return work


def run_jobs(jobs, count):
    """Runs (estimate, name, work) jobs on count threads, the longest estimate first. work
    gets a function that queues further jobs, and returns outcomes. Returns the outcomes and
    the wall time of every job."""
    heap = []
    order = itertools.count()
    outcomes = []
    times = []
    condition = threading.Condition()
    busy = 0

    def add(seconds, name, work):
        with condition:
            heapq.heappush(heap, (-seconds, next(order), name, work))
            condition.notify()

    def worker():
        nonlocal busy
        while True:
            with condition:
                while not heap and busy:
                    condition.wait()
                if not heap:
                    condition.notify_all()
                    return
                _, _, name, work = heapq.heappop(heap)
                busy += 1
            began = time.time()
            try:
                found = work(add)
            except Exception as error:  # a build or run that crashes is a failure
                found = [(f"{name}::build", False, str(error).splitlines()[0])]
            with condition:
                outcomes.extend(found)
                times.append((name, time.time() - began))
                busy -= 1
                condition.notify_all()

    for seconds, name, work in jobs:
        add(seconds, name, work)
    threads = [threading.Thread(target=worker) for _ in range(max(1, count))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return outcomes, times


def main():
    global BUILD, RTL_ROOT, COVERAGE, OPT_FAST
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
    parser.add_argument("--quick-build", action="store_true",
                        help="compile the per-cycle model code at -Os, for runs too short to "
                        "repay -O2")
    args = parser.parse_args()

    COVERAGE = not args.no_coverage
    if args.quick_build:
        OPT_FAST = "-Os"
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
    estimates = load_times(TIMES)
    jobs = []
    for key, (folder, members) in plan_models(suites).items():
        for suite in members:
            clear_outputs(BUILD / suite["name"])
            for seed in suite.get("seeds", ()):
                clear_outputs(BUILD / suite["name"] / f"seed{seed}")
        runs = [run for suite in members for run in suite_runs(suite, args, testcases)]
        build = f"build:{folder.relative_to(BUILD)}"
        longest = max((estimate(estimates, name) for name, _ in runs), default=0)
        jobs.append((estimate(estimates, build) + longest, build,
                     model_job(members, folder, runs, estimates)))
    outcomes, times = run_jobs(jobs, args.jobs)
    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / "run_times.txt").write_text(
        "".join(f"{name} {seconds:.0f}\n" for name, seconds in sorted(times)))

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
    print(f"known failure list errors: {errors}")
    # the summary stays alone on the last line, where CI reads the count
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or errors else 0


if __name__ == "__main__":
    sys.exit(main())
