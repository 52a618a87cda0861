#!/usr/bin/env python3
"""Merge the coverage of every Verilator run of make test and report it per unit.

The counts of every run are merged with verilator_coverage. A line of rtl/ is
covered when any coverage point on it was hit in any instance, and a branch (an
if, else or case arm) when it was taken in any instance. Lines named in the
exclusion file are left out, each entry with its reason. The check fails when the
line or branch figure of rtl/ is below the minimum, when a cover point of the test
plan was never hit, when a run left no coverage data, or when an exclusion matches
nothing.
"""

import argparse
import fnmatch
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BRANCH_KINDS = ("if", "else", "elsif", "case")


def points(path):
    """(fields, count) of every point in a coverage data file."""
    result = []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        fields = {}
        for part in key.split("\x01"):
            name, _, value = part.partition("\x02")
            if name:
                fields[name] = value
        result.append((fields, int(count)))
    return result


def lines_of(fields):
    """Source lines a point stands for: its statement range, or its own line."""
    lines = set()
    for span in filter(None, fields.get("S", "").split(",")):
        first, _, last = span.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines or {int(fields.get("l", "0"))}


def read_exclusions(path):
    entries = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        where, _, reason = text.partition(" ")
        if not reason.strip():
            sys.exit(f"coverage: {path}:{number} has no reason")
        pattern, _, span = where.partition(":")
        first, _, last = span.partition("-")
        low = int(first) if first else 0
        high = int(last or first) if first else 1 << 30
        entries.append({"where": where, "pattern": pattern, "low": low, "high": high,
                        "reason": reason.strip(), "lines": 0})
    return entries


def unit_of(file):
    parts = Path(file).parts
    return parts[1] if len(parts) > 2 else "top"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--results", nargs="+", required=True, help="result files of make test")
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--cover-points", nargs="*", default=[], help="files holding the plan's cover points")
    parser.add_argument("--minimum", type=float, default=90.0, help="lowest line and branch percentage")
    parser.add_argument("--out", type=Path, required=True, help="folder for the merged data")
    parser.add_argument("--check", choices=("lines", "points"), default="lines",
                        help="what decides the exit status: the line and branch shares, or the plan's cover points")
    arguments = parser.parse_args()

    # Every Verilator run must have left its data
    runs, missing = [], []
    for result in map(Path, arguments.results):
        if result.parent.name != "verilator":
            continue
        data = result.parent / f"coverage_{result.stem}.dat"
        (runs if data.exists() else missing).append(data)
    for data in missing:
        print(f"coverage: no data from {data.parent.parent.name} {data.stem.split('_')[-1]} ({data})")
    if not runs:
        print("coverage: no run left coverage data (was make test run with COVERAGE=1?)")
        return 1

    arguments.out.mkdir(parents=True, exist_ok=True)
    merged = arguments.out / "merged.dat"
    merge = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in runs],
                           capture_output=True, text=True)
    if merge.returncode != 0 or not merged.exists():
        print(f"coverage: merging failed: {merge.stderr.strip()}")
        return 1

    exclusions = read_exclusions(arguments.exclusions)
    plan_files = {str(Path(path)) for path in arguments.cover_points}

    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    cover_hits = defaultdict(int)
    for fields, count in points(merged):
        file = fields.get("f", "")
        kind = fields.get("page", "")
        if kind.startswith("v_user"):
            if file in plan_files or file.startswith("rtl/"):
                cover_hits[(file, fields.get("o", ""))] += count
            continue
        if not kind.startswith("v_line") or not file.startswith("rtl/"):
            continue
        kept = []
        for line in lines_of(fields):
            entry = next((e for e in exclusions if fnmatch.fnmatch(file, e["pattern"])
                          and e["low"] <= line <= e["high"]), None)
            if entry:
                entry["lines"] += 1
            else:
                kept.append(line)
        for line in kept:
            line_hits[(file, line)] += count
        comment = fields.get("o", "")
        if kept and comment in BRANCH_KINDS:
            where = (file, int(fields.get("l", "0")), fields.get("n", ""), comment)
            branch_hits[where] += count

    status = 0 if not missing else 1
    points_status = status
    units = sorted({unit_of(file) for file, _ in line_hits})
    total = {"lines": [0, 0], "branches": [0, 0]}
    report = [f"{'unit':<8} {'lines':>15} {'':>7} {'branches':>13} {'':>7}"]
    for unit in units:
        lines = [count for (file, _), count in line_hits.items() if unit_of(file) == unit]
        branches = [count for (file, *_), count in branch_hits.items() if unit_of(file) == unit]
        figures = []
        for name, counts in (("lines", lines), ("branches", branches)):
            hit = sum(1 for count in counts if count > 0)
            total[name][0] += hit
            total[name][1] += len(counts)
            share = 100.0 * hit / len(counts) if counts else 100.0
            figures.append(f"{hit:>6} of {len(counts):>6} {share:6.1f}%")
        report.append(f"{unit:<8} {figures[0]}  {figures[1]}")
    shares = {name: 100.0 * hit / all_ if all_ else 0.0 for name, (hit, all_) in total.items()}
    report.append(f"{'all':<8} {total['lines'][0]:>6} of {total['lines'][1]:>6} {shares['lines']:6.1f}%  "
                  f"{total['branches'][0]:>6} of {total['branches'][1]:>6} {shares['branches']:6.1f}%")
    print(f"coverage of rtl/ from {len(runs)} runs, merged in {merged}")
    print("\n".join(report))

    (arguments.out / "uncovered.txt").write_text(
        "".join(f"{file}:{line}\n" for (file, line), count in sorted(line_hits.items()) if count == 0)
        + "".join(f"{file}:{line} {comment} (column {column})\n"
                  for (file, line, column, comment), count in sorted(branch_hits.items()) if count == 0))
    print(f"lines and branches never reached: {arguments.out / 'uncovered.txt'}")

    for entry in exclusions:
        if entry["lines"] == 0:
            print(f"coverage: exclusion {entry['where']} matches no coverage point")
            status = 1
    for name in ("lines", "branches"):
        if shares[name] < arguments.minimum:
            print(f"coverage: {name} {shares[name]:.1f}% is below {arguments.minimum:g}%")
            status = 1

    # Cover points of the test plan, then the checkers' own
    plan = sorted((key, count) for key, count in cover_hits.items() if key[0] in plan_files)
    if not plan:
        print("coverage: no cover point of the test plan was counted")
        points_status = 1
    print("cover points of the test plan:")
    for (file, name), count in plan:
        print(f"  {name:<24} {count:>9}{'' if count else '  never hit'}")
        if count == 0:
            points_status = 1
    others = [(key, count) for key, count in cover_hits.items() if key[0] not in plan_files]
    if others:
        hit = sum(1 for _, count in others if count)
        print(f"cover properties of the checkers: {hit} of {len(others)} hit")
        for (file, name), count in sorted(others):
            if count == 0:
                print(f"  never hit: {name} ({file})")
    if arguments.check == "points":
        status = points_status
    print(f"coverage ({arguments.check}): {'pass' if status == 0 else 'FAIL'}")
    return status


if __name__ == "__main__":
    sys.exit(main())
