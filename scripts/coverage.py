#!/usr/bin/env python3
"""Merges the coverage of a test run and checks it against the closure targets."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parent.parent
RTL = ROOT / "rtl"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.yml"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

UNITS = [
    ("fw_ingress", "ingress"),
    ("fw_geom", "geom"),
    ("fw_codacc", "codacc"),
    ("fw_div", "div"),
    ("fw_cond", "cond"),
    ("fw_qr", "qrarr"),
    ("fw_pred", "pred"),
    ("fw_gate", "gate"),
    ("fw_tag", "tag"),
    ("fw_trace", "trace"),
    ("fw_csr", "csr"),
    ("fw_ddg", "top"),
]

POINT = re.compile(r"^C '(.*)' (\d+)$")


class CoverageError(Exception):
    pass


def unit_of(relative):
    if relative.startswith("rtl/common/"):
        return "common"
    if relative.startswith("rtl/pkg/"):
        return "pkg"
    stem = Path(relative).stem
    for prefix, unit in UNITS:
        if stem.startswith(prefix):
            return unit
    return "other"


def list_suites():
    output = subprocess.run([sys.executable, str(ROOT / "dv" / "run_tests.py"), "--list"],
                            check=True, capture_output=True, text=True).stdout
    return output.split()


def newest_rtl():
    return max(path.stat().st_mtime for path in RTL.rglob("*") if path.is_file())


def find_runs(build, partial):
    """Coverage files of the suites that ran, with every missing or stale one as an error."""
    errors = []
    data_files = []
    yaml_files = []
    rtl_time = newest_rtl()
    for suite in list_suites():
        folder = build / suite
        results = folder / "results.xml"
        data = folder / "coverage.dat"
        if not results.exists():
            if not partial:
                errors.append(f"{suite}: did not run (no results.xml)")
            continue
        if not data.exists():
            errors.append(f"{suite}: ran without coverage data (no coverage.dat)")
            continue
        if data.stat().st_mtime < rtl_time:
            errors.append(f"{suite}: coverage.dat is older than the RTL")
            continue
        data_files.append(data)
        yaml_files += sorted(folder.glob("coverage_*.yml"))
    if not data_files:
        errors.append(f"no coverage data under {build}")
    return data_files, yaml_files, errors


def merge(data_files, output):
    output.mkdir(parents=True, exist_ok=True)
    merged = output / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in data_files],
                   check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(output / "merged.info"),
                    str(merged)], check=True)
    return merged


def statement_lines(text):
    """Line numbers of a point's statements, written as in 178-179,186."""
    for part in text.split(","):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


def parse_points(merged):
    """Line and branch points of the RTL, summed over instances, parameter sets and suites."""
    points = defaultdict(int)
    for number, text in enumerate(merged.read_text().splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = POINT.match(text)
        if not match:
            raise CoverageError(f"{merged}:{number}: cannot parse '{text[:80]}'")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        try:
            kind = fields["t"]
            path = Path(fields["f"]).resolve()
            line = int(fields["l"])
            column = int(fields["n"])
            arm = fields["o"]
        except (KeyError, ValueError) as error:
            raise CoverageError(f"{merged}:{number}: incomplete point ({error})") from None
        if kind not in ("line", "branch"):
            continue
        if not path.is_relative_to(RTL):
            continue
        try:
            span = tuple(statement_lines(fields.get("S", str(line))))
        except ValueError:
            raise CoverageError(f"{merged}:{number}: bad line list '{fields['S']}'") from None
        key = (str(path.relative_to(ROOT)), kind, line, column, arm, span)
        points[key] += int(match.group(2))
    return points


def sources(points):
    return {name: (ROOT / name).read_text().splitlines() for name in {key[0] for key in points}}


def synthesis_regions(lines, opener):
    """Line ranges from each opening directive to its own `endif."""
    regions = []
    stack = []
    for number, text in enumerate(lines, 1):
        text = text.strip()
        if text.startswith(("`ifdef", "`ifndef")):
            stack.append((number, text == opener))
        elif text.startswith("`endif") and stack:
            start, wanted = stack.pop()
            if wanted:
                regions.append((start, number))
    return regions


def statement_end(lines, number):
    """Last line of what a line opens: a whole function for its header, else the line itself."""
    if not lines[number - 1].strip().startswith("function"):
        return number
    for last in range(number, len(lines) + 1):
        if lines[last - 1].strip().startswith("endfunction"):
            return last
    return number


def load_exclusions(path):
    entries = yaml.safe_load(path.read_text()) or []
    for index, entry in enumerate(entries):
        if not str(entry.get("reason", "")).strip():
            raise CoverageError(f"{path.name}: entry {index + 1} has no reason")
        if "cover" in entry:
            if "bin" not in entry:
                raise CoverageError(f"{path.name}: entry {index + 1} names no bin")
        elif "file" not in entry:
            raise CoverageError(f"{path.name}: entry {index + 1} names no file or cover point")
        elif sum(kind in entry for kind in ("region", "arms_with", "lines", "no_points")) != 1:
            raise CoverageError(f"{path.name}: entry {index + 1} needs one of region, "
                                f"arms_with, lines and no_points")
    return entries


def entry_matches(entry, name, lines, points):
    """Points of one file that an RTL exclusion entry takes, per pattern of the entry."""
    found = defaultdict(set)
    if "arms_with" in entry:
        word = re.compile(rf"\b{entry['arms_with']}\b")
        for key in points:
            if key[0] == name and key[4] != "block" and any(
                    word.search(lines[number - 1].split("//")[0]) for number in key[5]):
                found[entry["arms_with"]].add(key)
        return found
    if "region" in entry:
        ranges = {entry["region"]: synthesis_regions(lines, entry["region"])}
    else:
        ranges = {text: [(number, statement_end(lines, number))
                         for number, line in enumerate(lines, 1) if line.strip() == text.strip()]
                  for text in entry["lines"]}
    for pattern, spans in ranges.items():
        for key in points:
            if key[0] == name and entry.get("arm") in (None, key[4]) and any(
                    start <= key[2] <= end for start, end in spans):
                found[pattern].add(key)
    return found


def apply_exclusions(points, texts, entries):
    """Removes the excluded points. Every pattern of an RTL entry must match a point."""
    errors = []
    excluded = set()
    for entry in entries:
        if "file" not in entry or "no_points" in entry:
            continue
        if "region" in entry:
            wanted = {entry["region"]}
        elif "arms_with" in entry:
            wanted = {entry["arms_with"]}
        else:
            wanted = set(entry["lines"])
        found = defaultdict(set)
        for name in texts:
            if fnmatch.fnmatch(name, entry["file"]):
                for pattern, keys in entry_matches(entry, name, texts[name], points).items():
                    found[pattern] |= keys
        for pattern in sorted(wanted):
            if not found[pattern]:
                errors.append(f"exclusion matches no point: {entry['file']}: {pattern}")
            excluded |= found[pattern]
    kept = {key: count for key, count in points.items() if key not in excluded}
    return kept, len(excluded), errors


def tally(points):
    """Per file: line numbers with a hit flag, and branch arms with a hit flag."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    for (name, kind, line, column, arm, span), count in points.items():
        for number in span:
            lines[name][number] = lines[name].get(number, False) or count > 0
        if kind == "branch":
            key = (line, column, arm)
            branches[name][key] = branches[name].get(key, False) or count > 0
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report_rtl(lines, branches, output):
    rows = []
    by_unit = defaultdict(lambda: [0, 0, 0, 0])
    holes = []
    for name in sorted(set(lines) | set(branches)):
        line_hit = sum(lines[name].values())
        line_total = len(lines[name])
        branch_hit = sum(branches[name].values())
        branch_total = len(branches[name])
        rows.append((name, line_hit, line_total, branch_hit, branch_total))
        tallies = by_unit[unit_of(name)]
        for slot, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            tallies[slot] += value
        for number in sorted(n for n, hit in lines[name].items() if not hit):
            holes.append(f"{name}:{number} line")
        for line, column, arm in sorted(k for k, hit in branches[name].items() if not hit):
            holes.append(f"{name}:{line} branch {arm} (point {column})")

    text = [f"{'file':40} {'lines':>17} {'branches':>17}"]
    for name, line_hit, line_total, branch_hit, branch_total in rows:
        text.append(f"{name:40} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}"
                    f" {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}")
    text.append("")
    text.append(f"{'unit':40} {'lines':>17} {'branches':>17}")
    for unit in sorted(by_unit):
        line_hit, line_total, branch_hit, branch_total = by_unit[unit]
        text.append(f"{unit:40} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}"
                    f" {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}")
    totals = [sum(row[slot] for row in rows) for slot in range(1, 5)]
    line_rate = percent(totals[0], totals[1])
    branch_rate = percent(totals[2], totals[3])
    text.append(f"{'total':40} {totals[0]:>5}/{totals[1]:<5} {line_rate:5.1f}"
                f" {totals[2]:>5}/{totals[3]:<5} {branch_rate:5.1f}")
    (output / "holes.txt").write_text("\n".join(holes) + "\n")
    return text, line_rate, branch_rate


def check_file_list(points, entries):
    """Every file of the design list must hold points, or be named as holding none."""
    listed = {str((RTL / name).relative_to(ROOT)) for name in
              (RTL / "fw_ddg.f").read_text().split() if name.endswith(".sv")}
    pointless = {entry["file"] for entry in entries if "no_points" in entry}
    seen = {key[0] for key in points}
    errors = [f"no coverage point in {name}" for name in sorted(listed - seen - pointless)]
    errors += [f"exclusion names a file with points: {name}" for name in sorted(pointless & seen)]
    return errors


def merge_cover_points(yaml_files):
    hits = defaultdict(int)
    for path in yaml_files:
        database = yaml.safe_load(path.read_text()) or {}
        for name, item in database.items():
            bins = item.get("bins:_hits")
            if bins is None:
                continue
            for value, count in bins.items():
                hits[(name, str(value))] += int(count)
    return hits


def check_cover_points(hits, entries):
    errors = []
    excluded = {(entry["cover"], str(entry["bin"])) for entry in entries if "cover" in entry}
    for key in sorted(excluded):
        if key not in hits:
            errors.append(f"exclusion names no cover bin: {key[0]} {key[1]}")
        elif hits[key]:
            errors.append(f"excluded cover bin was hit: {key[0]} {key[1]}")
    missed = [key for key, count in sorted(hits.items()) if not count and key not in excluded]
    points = {name for name, _ in hits}
    text = [f"cover points: {len(points)}, bins: {len(hits)}, excluded: {len(excluded)},"
            f" missed: {len(missed)}"]
    text += [f"  missed {name} {value}" for name, value in missed]
    if missed:
        errors.append(f"{len(missed)} cover bins not hit")
    return text, errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "sim"),
                        help="build folder of the test run (default build/sim)")
    parser.add_argument("--partial", action="store_true",
                        help="merge only the suites that ran, for a look at one unit")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    output = build / "coverage"

    errors = []
    try:
        data_files, yaml_files, errors = find_runs(build, args.partial)
        if not data_files:
            raise CoverageError("nothing to merge")
        entries = load_exclusions(EXCLUSIONS)
        points = parse_points(merge(data_files, output))
        if not args.partial:
            errors += check_file_list(points, entries)
        points, excluded, exclusion_errors = apply_exclusions(points, sources(points), entries)
        if not args.partial:
            errors += exclusion_errors
        if not any(key[1] == "branch" for key in points):
            raise CoverageError("the merged data holds no branch point of the RTL")
        lines, branches = tally(points)
        text, line_rate, branch_rate = report_rtl(lines, branches, output)
        text.append(f"excluded points: {excluded}")
        if not yaml_files:
            errors.append("no cover point files")
        cover_text, cover_errors = check_cover_points(merge_cover_points(yaml_files), entries)
        text += [""] + cover_text
        errors += cover_errors
        if line_rate < LINE_TARGET:
            errors.append(f"line coverage {line_rate:.1f}% is below {LINE_TARGET:.0f}%")
        if branch_rate < BRANCH_TARGET:
            errors.append(f"branch coverage {branch_rate:.1f}% is below {BRANCH_TARGET:.0f}%")
        (output / "report.txt").write_text("\n".join(text) + "\n")
        print("\n".join(text))
    except (CoverageError, subprocess.CalledProcessError, OSError, yaml.YAMLError) as error:
        errors.append(str(error))

    for error in errors:
        print(f"FAIL   {error}")
    print("coverage " + ("failed" if errors else "passed"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
