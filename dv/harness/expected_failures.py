#!/usr/bin/env python3
"""Test and CI step verdicts against the expected failures list."""

import argparse
import re
import sys
from pathlib import Path

SIMULATORS = ("verilator", "fourstate", "fourstate_random", "model")
ENTRY = re.compile(r'(?P<name>make:[\w-]+|\w+)(?::(?P<sim>\w+))?'
                   r'(?:\s+seeds=(?P<seeds>\d+(?:,\d+)*))?\s+check="(?P<check>[^"]+)"\s+(?P<reason>\S.*)')
# What a run or a step prints for each failure: the testbench's errors, the simulator's
# assertion and error messages and the FAIL lines of the make steps
FAILURE_LINE = re.compile(r"^(ERROR|FAIL|(\[[^]]*\] )?%Error)")


class Entry:
    def __init__(self, match):
        self.name = match["name"]
        self.sim = match["sim"]
        self.seeds = {int(seed) for seed in match["seeds"].split(",")} if match["seeds"] else set()
        self.check = match["check"]
        # '*' in a check stands for any text, the rest is taken literally
        self.pattern = re.compile(".*".join(map(re.escape, self.check.split("*"))))

    def covers(self, test, sim, seed):
        return self.name == test and self.sim in (None, sim) and seed in self.seeds

    def matches(self, line):
        return self.pattern.search(line) is not None


def read_list(path, known_tests):
    """Every entry of the list, or the reason why a line is not one."""
    entries, problems = [], []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        match = ENTRY.fullmatch(line.strip())
        where = f"{path}:{number}"
        if not match:
            problems.append(f'{where}: not of the form name[:simulator] seeds=N,N check="text" reason')
            continue
        step = match["name"].startswith("make:")
        if step and (match["sim"] or match["seeds"]):
            problems.append(f"{where}: a make step takes no simulator and no seeds")
        elif not step and not match["seeds"]:
            problems.append(f"{where}: no seeds= for {match['name']}")
        elif match["sim"] and match["sim"] not in SIMULATORS:
            problems.append(f"{where}: unknown simulator {match['sim']}")
        elif not step and known_tests is not None and match["name"] not in known_tests:
            problems.append(f"{where}: {match['name']} is not a registered test")
        else:
            entries.append(Entry(match))
    return entries, problems


def unlisted(lines, entries):
    """The first failure line that no entry's check matches, or None when every one is matched."""
    failures = [line for line in lines if FAILURE_LINE.match(line)]
    if not failures:
        return "no failure line printed"
    for line in failures:
        if not any(entry.matches(line) for entry in entries):
            return line
    return None


def run_verdict(result, entries):
    """The verdict line of one run, and whether it counts as passed, expected or failed."""
    line = result.read_text().strip()
    word, test, sim, seed_field = (line.split(maxsplit=4) + ["", "", "", ""])[:4]
    seed = int(seed_field.removeprefix("seed=")) if seed_field.removeprefix("seed=").isdigit() else -1
    listed = [entry for entry in entries if entry.covers(test, sim, seed)]
    if word == "PASS":
        note = f"\n  note: {test} {sim} seed={seed} is listed as an expected failure but passed" if listed else ""
        return line + note, "passed"
    if not listed:
        return f"{line} ({result.parent})", "failed"
    # Only the test's own FAIL with every error printed and matched is a listed failure. A
    # watchdog, crash, time-out or assertion stop, or errors past the print limit, is not.
    log = result.with_suffix(".log")
    lines = log.read_text(errors="replace").splitlines() if log.exists() else []
    closing = re.compile(rf"FAIL {re.escape(test)} seed={seed} errors=(\d+)")
    counts = [int(match[1]) for match in map(closing.fullmatch, lines) if match]
    errors = [text for text in lines if FAILURE_LINE.match(text) and not closing.fullmatch(text)]
    if " fail: " not in line or len(counts) != 1:
        reason = "the run did not end on its own FAIL line"
    elif counts[0] != len(errors):
        reason = f"{counts[0]} errors, {len(errors)} printed"
    else:
        reason = unlisted(errors, listed)
    if reason is None:
        return "XFAIL" + line[len("FAIL"):], "expected"
    return f"{line} ({result.parent})\n  not as listed: {reason}", "failed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True, help="expected failures file")
    parser.add_argument("--tests", help="registered test names, space separated")
    parser.add_argument("--step", help="a make step that failed, with --log holding its output")
    parser.add_argument("--log", help="output of the failed step")
    parser.add_argument("results", nargs="*", help="result files of make test; with none, the list is only parsed")
    arguments = parser.parse_args()

    known = set(arguments.tests.split()) if arguments.tests is not None else None
    entries, problems = read_list(arguments.list, known)
    for problem in problems:
        print(problem)
    if not arguments.step and not arguments.results:
        return 1 if problems else 0
    if arguments.step:
        listed = [entry for entry in entries if entry.name == f"make:{arguments.step}"]
        reason = unlisted(Path(arguments.log).read_text(errors="replace").splitlines(), listed) if listed else "not listed"
        if reason is not None and listed:
            print(f"make {arguments.step}: not as listed: {reason}")
        return 0 if reason is None and not problems else 1

    counts = {"passed": 0, "expected": 0, "failed": 0}
    for result in map(Path, arguments.results):
        text, verdict = run_verdict(result, entries)
        print(text)
        counts[verdict] += 1
    print(f"{counts['expected']} expected failures")
    print(f"{counts['passed']} passed, {counts['failed'] + len(problems)} failed")
    return 0 if counts["failed"] == 0 and not problems else 1


if __name__ == "__main__":
    sys.exit(main())
