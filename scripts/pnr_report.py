#!/usr/bin/env python3
"""Summary and acceptance check of one layout run of the OpenROAD flow."""

import argparse
import math
import re
import sys
from pathlib import Path

CHECKS = {
    "setup_wc": "WC setup",
    "hold_wc": "WC hold",
    "setup_bc": "BC setup",
    "hold_bc": "BC hold",
}
MACRO_CHECKS = {
    "macro_hold_wc": "WC hold",
    "macro_hold_bc": "BC hold",
}
SUMMARY_KEYS = ("cells", "macros", "core_area", "utilization", "unrouted_nets", *CHECKS,
                *MACRO_CHECKS)


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def number(text, where):
    try:
        value = float(text)
    except ValueError:
        raise ReportError(f"cannot parse '{text}' in {where}") from None
    if not math.isfinite(value):
        raise ReportError(f"cannot parse '{text}' in {where}")
    return value


def synth_cells(path):
    counts = re.findall(r"^\s*(\d+)\s+\S+\s+cells\s*$", read(path), re.M)
    if not counts:
        raise ReportError(f"no cell count in {path}")
    return int(counts[-1])


def summary(path):
    values = {}
    for line in read(path).splitlines():
        fields = line.split()
        if not fields:
            continue
        key = fields[0]
        if key not in SUMMARY_KEYS or key in values:
            raise ReportError(f"unexpected line '{line}' in {path}")
        if key in MACRO_CHECKS and fields[1:] == ["none"]:
            values[key] = None
        elif key in CHECKS or key in MACRO_CHECKS:
            if len(fields) != 4:
                raise ReportError(f"cannot parse '{line}' in {path}")
            values[key] = (number(fields[1], path), fields[2], fields[3])
        elif len(fields) == 2:
            values[key] = number(fields[1], path)
        else:
            raise ReportError(f"cannot parse '{line}' in {path}")
    missing = [key for key in SUMMARY_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return values


def route_violations(log, drc_report):
    counts = re.findall(r"Number of violations = (\d+)", read(log))
    if not counts:
        raise ReportError(f"no violation count in {log}")
    count = int(counts[-1])
    if drc_report.is_file():
        listed = len(re.findall(r"^\s*violation type", drc_report.read_text(), re.M))
        if listed != count:
            raise ReportError(f"{drc_report} lists {listed} violations, the log {count}")
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="WORK_HOME of the run")
    parser.add_argument("nickname", help="DESIGN_NICKNAME of the run")
    args = parser.parse_args()

    base = Path("asap7") / args.nickname / "base"
    reports = args.work / "reports" / base
    logs = args.work / "logs" / base
    try:
        synthesized = synth_cells(reports / "synth_stat.txt")
        values = summary(reports / "pnr_summary.txt")
        violations = route_violations(logs / "5_2_route.log", reports / "5_route_drc.rpt")
    except ReportError as error:
        print(f"{args.nickname}: {error}")
        return 1

    print(f"{args.nickname}: {synthesized} cells after synthesis, {int(values['cells'])} cells "
          f"and {int(values['macros'])} macros after layout, core {values['core_area']:.1f} um2, "
          f"utilization {values['utilization']:.1f}%")
    for key, name in CHECKS.items():
        slack, start, end = values[key]
        print(f"{args.nickname}: {name} WNS {slack:.1f} ps ({start} to {end})")
    for key, name in MACRO_CHECKS.items():
        if values[key] is not None:
            slack, start, end = values[key]
            print(f"{args.nickname}: {name} WNS at register file pins {slack:.1f} ps "
                  f"({start} to {end})")
    print(f"{args.nickname}: {violations} router DRC violations, "
          f"{int(values['unrouted_nets'])} unrouted nets")

    failures = []
    if values["unrouted_nets"] != 0:
        failures.append("unrouted nets")
    if violations != 0:
        failures.append("router DRC violations")
    for key, name in CHECKS.items():
        if values[key][0] < 0:
            failures.append(f"negative {name} slack")
    if failures:
        print(f"{args.nickname}: FAIL ({', '.join(failures)})")
        return 1
    print(f"{args.nickname}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
