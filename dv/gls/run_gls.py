#!/usr/bin/env python3
"""Gate-level runs of a synthesized fw_ddg netlist in Icarus."""

import argparse
import os
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
GLS = ROOT / "dv" / "gls"
VARIANTS = {"clinical": 0, "total_body": 1}
MACRO_MODELS = [GLS / "fakeregfile_128x64.v"]
TEST_MODULE = "test_gls"
TEST_NAME = "test_event_and_tag_same_beat_netlist"
MINIMUM_CYCLES = 1000
CLOCK_NS = 2
INSTANCE = re.compile(r"^  ([A-Za-z_]\w*) (?:\\\S+|[A-Za-z_]\w*)\s+\($", re.MULTILINE)
MODULE = re.compile(r"^\s*module\s+([A-Za-z_]\w*)", re.MULTILINE)
KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "module"}
VARIANT_OVERRIDE = re.compile(r"\bfw_ddg\s*#\(\s*\.VARIANT\(VARIANT\)\s*\)\s*dut\b")


class GlsError(Exception):
    pass


def cell_models(flow_home):
    stdcell = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    cells = sorted(stdcell.glob("asap7sc7p5t_*_RVT_*.v"))
    if not cells or not (stdcell / "empty.v").exists():
        raise GlsError(f"no ASAP7 RVT cell models or empty.v in {stdcell}")
    return cells + [stdcell / "empty.v"] + MACRO_MODELS


def check_netlist(netlist, variant, models):
    if not netlist.exists():
        raise GlsError(f"netlist {netlist} not found (run make synth-<variant> or give NETLIST)")
    text = netlist.read_text()
    defined = set()
    for model in models:
        defined |= set(MODULE.findall(model.read_text(errors="replace")))
    instances = [cell for cell in INSTANCE.findall(text) if cell not in KEYWORDS]
    used = set(instances) - {"fw_ddg"}
    missing = sorted(used - defined)
    if missing:
        raise GlsError(f"no simulation model for {len(missing)} cells: {' '.join(missing[:10])}")

    # the netlist carries no VARIANT parameter, so its stream width tells the variant
    match = re.search(r"input \[(\d+):0\] i_s_axis_tdata;", text)
    width = int(match.group(1)) + 1 if match else None
    if width != 64 * (variant + 1):
        raise GlsError(f"netlist stream width {width} does not match the variant")
    return len(instances), len(used)


def run(command, log):
    start = time.time()
    with open(log, "w") as output:
        result = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT, check=False)
    return result.returncode, time.time() - start


def xstart_check(netlist, variant, models, build, args):
    image = build / "xstart.vvp"
    code, seconds = run(["iverilog", "-g2012", "-o", str(image), "-s", "fw_ddg_xstart_tb",
                         f"-Pfw_ddg_xstart_tb.VARIANT={variant}", str(GLS / "fw_ddg_xstart_tb.sv"),
                         *map(str, models), str(netlist)], build / "xstart_build.log")
    if code:
        raise GlsError(f"X-start build failed, see {build / 'xstart_build.log'}")
    print(f"X-start build {seconds:.0f} s")
    log = build / "xstart.log"
    code, seconds = run(["vvp", "-n", str(image), f"+reset_cycles={args.reset_cycles}",
                         f"+idle_cycles={args.idle_cycles}"], log)
    lines = log.read_text().splitlines()
    for line in lines:
        print(f"  {line}")
    print(f"X-start run {seconds:.0f} s")
    if code or not any(line.startswith("PASS") for line in lines):
        raise GlsError(f"X-start reset check failed, see {log}")


def netlist_wrapper(build):
    """The top-level wrapper of dv/tb with the VARIANT override removed, since the netlist has
    no parameters."""
    text = (ROOT / "dv" / "tb" / "fw_ddg_tb.sv").read_text()
    text, count = VARIANT_OVERRIDE.subn("fw_ddg dut", text)
    if count != 1:
        raise GlsError("the fw_ddg instance of dv/tb/fw_ddg_tb.sv is not in the expected form")
    path = build / "fw_ddg_tb.sv"
    path.write_text(text)
    return path


def netlist_test(netlist, variant, models, build, args):
    runner = get_runner("icarus")
    sources = [netlist_wrapper(build), *models, netlist]
    start = time.time()
    runner.build(sources=sources, hdl_toplevel="fw_ddg_tb", parameters={"VARIANT": variant},
                 build_dir=build / "cocotb", timescale=("1ns", "1ps"), always=True,
                 log_file=build / "cocotb_build.log")
    print(f"test build {time.time() - start:.0f} s")

    results = build / "cocotb" / "results.xml"
    if results.exists():
        results.unlink()
    # the runner hands its own sys.path to the simulator as PYTHONPATH
    for path in (ROOT / "dv", ROOT / "dv" / "top", GLS):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    start = time.time()
    try:
        runner.test(test_module=TEST_MODULE, hdl_toplevel="fw_ddg_tb",
                    build_dir=build / "cocotb", test_dir=build / "cocotb",
                    results_xml=str(results), seed=args.seed, log_file=build / "cocotb.log")
    except Exception as error:  # the simulator stopped early
        raise GlsError(f"simulation stopped: {error}, see {build / 'cocotb.log'}") from error
    seconds = time.time() - start
    if not results.exists():
        raise GlsError(f"no results file, see {build / 'cocotb.log'}")
    cases = {case.get("name"): case for case in ET.parse(results).getroot().iter("testcase")}
    case = cases.get(TEST_NAME)
    if case is None:
        raise GlsError(f"{TEST_NAME} did not run, see {build / 'cocotb.log'}")
    bad = [child.tag for child in case if child.tag in ("failure", "error", "skipped")]
    if bad:
        raise GlsError(f"{TEST_NAME}: {bad[0]}, see {build / 'cocotb.log'}")
    # loading the ring table alone takes over a thousand cycles, so a shorter run ended early
    properties = {item.get("name"): item.get("value") for item in case.iter("property")}
    cycles = float(properties.get("sim_time_duration", 0)) / CLOCK_NS
    if cycles < MINIMUM_CYCLES:
        raise GlsError(f"{TEST_NAME} ended after {cycles:.0f} cycles, see {build / 'cocotb.log'}")
    print(f"{TEST_NAME} passed, {cycles:.0f} cycles, run {seconds:.0f} s")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--variant", choices=sorted(VARIANTS), required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
    parser.add_argument("--reset-cycles", type=int, default=1)
    parser.add_argument("--idle-cycles", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--step", choices=("xstart", "test", "both"), default="both")
    args = parser.parse_args()

    variant = VARIANTS[args.variant]
    netlist = Path(args.netlist).resolve()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    try:
        models = cell_models(args.flow_home)
        cells, types = check_netlist(netlist, variant, models)
    except GlsError as error:
        print(f"gls {args.variant}: FAIL {error}")
        return 1
    print(f"{args.variant} netlist {netlist}, {cells} cells of {types} types, all modelled")

    # both steps run even when the first fails
    steps = {"xstart": [xstart_check], "test": [netlist_test],
             "both": [xstart_check, netlist_test]}[args.step]
    failed = 0
    for step in steps:
        try:
            step(netlist, variant, models, build, args)
        except GlsError as error:
            print(f"gls {args.variant}: FAIL {error}")
            failed += 1
    if failed:
        return 1
    print(f"gls {args.variant}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
