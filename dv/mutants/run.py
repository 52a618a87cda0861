#!/usr/bin/env python3
"""Run every mutant of the joined units against its catching test.

Each row is applied to its own copy of rtl/ in <scratch>/<id>/ (build/mutants by
default), beside links to the rest of the tree. The mutant's model is built there
through the compiler cache of make test, so that only the files that the fault
changed are compiled again, and is linked with the test C++ that make test compiled
for the unchanged design. The catching test runs in Verilator on its cases in order
of length: the short case (the registered test <stem>_short of a test <stem>_unit,
where there is one), then every seed. The first case that kills the mutant ends its
runs. A row is killed when a run fails on a check, an assertion or the cycle
watchdog. A build error or a wall-clock time-out is not a kill.

The unchanged design must pass the same cases. A case that make test ran after its
test binary was last linked is taken from make test; any other runs here, on the
models of make test.
"""

import argparse
import os
import shutil
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv/mutants"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]
MAX_WAIVERS = 2
KILLING = ("fail", "signal", "exit", "nopass")
# A mutant's run ends at its test's cycle watchdog, which is about twice the cycles of the
# unchanged design. The wall clock is only a far backstop: a run may take this many times
# the unchanged design's run, and at least MIN_TIMEOUT seconds, before it counts as a
# time-out, so that a slow or loaded machine never decides a row.
TIMEOUT_FACTOR = 20
MIN_TIMEOUT = 600
# Folder names of the models and test C++ of make test; a coverage build of make test
# (--coverage) has its own, and the mutants are then built the same way so that the
# compiler cache hits
MODEL = "model"
HARNESS = "harness"
COVERAGE = []


def listed(path):
    """First word and the rest of every line that is not blank or a comment."""
    entries = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                word, _, rest = line.partition(" ")
                entries[word] = rest.strip()
    return entries


def table():
    rows = []
    for line in (HERE / "mutants.tsv").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants.tsv: unparsed row: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def mirror(folder):
    """A tree whose rtl/ is a copy and whose other entries link to the work tree."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for entry in ROOT.iterdir():
        if entry.name in ("build", ".git"):
            continue
        if entry.name == "rtl":
            shutil.copytree(entry, folder / "rtl", symlinks=False)
        else:
            os.symlink(entry, folder / entry.name)


def locate(lines, row):
    """Line number of the row's old text. The line may have moved. Where the text occurs more
    than once, the occurrence nearest the drawn line is taken, and two at the same distance
    place nothing."""

    def code(text):
        return text.split("//", 1)[0].strip()

    number = int(row["line"])
    matches = [i + 1 for i, text in enumerate(lines) if code(text) == row["old"]]
    if not matches:
        return None
    distances = sorted((abs(match - number), match) for match in matches)
    if len(distances) > 1 and distances[0][0] == distances[1][0]:
        return None
    return distances[0][1]


def apply(folder, row):
    """Replaces the row's line in the copy."""
    path = folder / row["file"]
    if not path.exists():
        return f"file {row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    number = locate(lines, row)
    if number is None:
        return f"old text not found exactly once in {row['file']}"
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def registered(tests):
    """Seeds and build of each test and of its short counterpart, read from the Makefile
    in one pass: {name: (seeds, build)}, empty seeds where the test is not registered."""
    names = sorted(set(tests) | {short_of(test) for test in tests})
    lines = "".join(f"echo '{name}|$({name}_SEEDS)|$(call build_of,{name})'; " for name in names)
    result = subprocess.run(
        ["make", "--no-print-directory", "-s", "-C", str(ROOT), f"--eval=fj-print: ; @{lines}", "fj-print"],
        capture_output=True, text=True, stdin=subprocess.DEVNULL)
    if result.returncode != 0:
        sys.exit(f"mutants: cannot read the tests from the Makefile: {result.stderr.strip()}")
    entries = {}
    for line in result.stdout.splitlines():
        name, seeds, build = line.split("|")
        entries[name] = (seeds.split(), build.strip())
    return entries


def short_of(test):
    """Name of the test that runs a unit test's short case (+short=1) on its build."""
    return test[:-len("_unit")] + "_short" if test.endswith("_unit") else test + "_short"


def cases_of(test, entries):
    """(name, registered test, seed) of a test's cases, shortest first."""
    seeds, _ = entries[test]
    if not seeds:
        sys.exit(f"mutants: test {test} has no seeds")
    short = short_of(test)
    short_seeds, short_build = entries.get(short, ([], ""))
    cases = [("short", short, short_seeds[0])] if short_seeds and short_build == test else []
    return cases + [(f"seed {seed}", test, seed) for seed in seeds]


def same_headers(build, prebuilt):
    """True when every model header that the test C++ includes is unchanged."""
    models = build / "test" / MODEL
    for model in models.iterdir() if models.exists() else []:
        top = model.name.rsplit("-", 1)[0]
        header = model / f"V{top}.h"
        if not header.exists():
            continue
        original = prebuilt / MODEL / header.parent.name / header.name
        if not original.exists() or original.read_bytes() != header.read_bytes():
            return False
    return True


def verdict_of(result):
    """Verdict, category and wall seconds of a result file and its .time beside it."""
    if not result.exists():
        return None, "", 0.0
    words = result.read_text().split()
    category = words[4].rstrip(":") if len(words) > 4 else ""
    seconds = 0.0
    timing = result.with_suffix(".time")
    if timing.exists() and timing.read_text().split():
        seconds = float(timing.read_text().split()[0])
    return words[0], category, seconds


def run_case(folder, build, case, jobs, timeout=None, prebuilt=None):
    """Runs one case in folder with its results under folder/build; prebuilt is the
    test folder of make test, whose models and test C++ are used or linked."""
    name, test, seed = case
    results = folder / build / "test" / test / "verilator"
    if results.exists():
        shutil.rmtree(results)
    command = ["make", "--no-print-directory", "-C", str(folder), "test", f"BUILD={build}", f"TESTS={test}",
               "SIMULATORS=verilator", "EXPECTED_FAILURES=/dev/null", f"JOBS={jobs}",
               f"{test}_SEEDS={seed}"] + COVERAGE
    if timeout:
        command.append(f"RUN_TIMEOUT={timeout}")
    if folder != ROOT:
        # A mutant's run ends at its first error, which is all the row needs
        command.append("RUN_ARGS=+stop_on_error=1")
    if prebuilt and folder == ROOT:
        # The same relative paths as make test, so that Verilator finds its inputs and
        # options unchanged and skips the model
        prebuilt = Path(os.path.relpath(prebuilt, ROOT))
        command.append(f"MODEL_BUILD={prebuilt / MODEL}")
    if prebuilt:
        command += [f"HARNESS_BUILD={prebuilt / HARNESS}", f"HARNESS_MODEL_BUILD={prebuilt / MODEL}"]
    log = folder / build / f"make-{test}-{name.replace(' ', '')}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    with log.open("w") as stream:
        subprocess.run(command, stdout=stream, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    if prebuilt and folder != ROOT and not same_headers(folder / build, prebuilt):
        # The prebuilt test C++ no longer fits the mutant's model, so it is built afresh
        return run_case(folder, build, case, jobs, timeout)
    return verdict_of(results / f"seed{seed}.result")


def earlier_result(prebuilt, case, build_of):
    """The verdict of make test for a case, if it ran after its test binary was last linked
    and after the Makefile and every test.mk were last changed; else None."""
    _, test, seed = case
    result = prebuilt / test / "verilator" / f"seed{seed}.result"
    if not result.exists() or not result.with_suffix(".time").exists():
        return None
    inputs = [prebuilt / build_of / "verilator" / "sim", ROOT / "Makefile"] + list(ROOT.glob("dv/tests/*/test.mk"))
    if not all(path.exists() and path.stat().st_mtime < result.stat().st_mtime for path in inputs):
        return None
    return verdict_of(result)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="mutants built and run at once (default: every core)")
    parser.add_argument("--scratch", type=Path, default=ROOT / "build/mutants",
                        help="folder for the copies (default: build/mutants)")
    parser.add_argument("--build", type=Path, default=ROOT / "build",
                        help="build folder of make test, whose models are reused (default: build)")
    parser.add_argument("--units", nargs="+", help="run the rows of these joined units only")
    parser.add_argument("--ids", nargs="+", help="run these rows only")
    parser.add_argument("--coverage", action="store_true",
                        help="make test was run with COVERAGE=1; build the mutants the same way")
    parser.add_argument("--check", action="store_true",
                        help="only apply every row to a copy and report the rows whose line is gone")
    arguments = parser.parse_args()
    global MODEL, HARNESS
    if arguments.coverage:
        MODEL, HARNESS = "model-coverage", "harness-coverage"
        COVERAGE.append("COVERAGE=1")
    jobs = max(1, arguments.jobs)
    # Each mutant's build may use two of the job slots once there are four or more
    case_jobs = 2 if jobs >= 4 else 1
    scratch = arguments.scratch.resolve()
    prebuilt = (arguments.build if arguments.build.is_absolute() else ROOT / arguments.build).resolve() / "test"
    baseline_build = os.path.relpath(scratch / "baseline", ROOT)
    # A mutant builds in its copy under the same relative folder as make test, so that the
    # compiler sees the same relative paths and the cache hits
    mutant_build = os.path.relpath(prebuilt.parent, ROOT)
    if mutant_build.startswith(".."):
        mutant_build = "build"
    # The compiler cache of make test, so that a mutant recompiles only what it changed
    os.environ.setdefault("CCACHE_DIR", str(prebuilt.parent / "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))

    if arguments.check:
        gone = 0
        for row in table():
            path = ROOT / row["file"]
            number = locate(path.read_text().splitlines(), row) if path.exists() else None
            if number is None:
                gone += 1
                print(f"{row['id']} {row['file']}:{row['line']} line gone: {row['old']}")
            elif number != int(row["line"]):
                print(f"{row['id']} {row['file']}:{row['line']} moved to line {number}")
        print(f"{gone} rows whose line is gone")
        return 1 if gone else 0

    units = set(listed(HERE / "units.txt"))
    waivers = listed(HERE / "waivers.txt")
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"waivers.txt holds {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    if not units:
        sys.exit("mutants: no unit has joined (dv/mutants/units.txt is empty)")
    if arguments.units:
        unknown = set(arguments.units) - units
        if unknown:
            sys.exit(f"mutants: units {sorted(unknown)} have not joined (dv/mutants/units.txt)")
        units = set(arguments.units)
    rows = [row for row in table() if row["unit"] in units and (not arguments.ids or row["id"] in arguments.ids)]
    if not rows:
        sys.exit(f"mutants: no rows for the joined units {sorted(units)}")

    # The catching tests must pass every case on the unchanged design. Every result of make
    # test is read before anything runs, because a run here may rebuild what make test built.
    tests = sorted({row["test"] for row in rows})
    entries = registered(tests)
    cases = {test: cases_of(test, entries) for test in tests}
    baseline = {}
    for test in tests:
        for case in cases[test]:
            earlier = earlier_result(prebuilt, case, entries[case[1]][1])
            if earlier:
                baseline[case] = (earlier, "make test")

    # The rest run on the models of make test (built here if make test has not run), one
    # make at a time for each model
    locks = {test: threading.Lock() for test in tests}

    def run_baseline(test):
        with locks[test]:
            for case in cases[test]:
                if case not in baseline:
                    baseline[case] = (run_case(ROOT, baseline_build, case, case_jobs, prebuilt=prebuilt), "run")

    with ThreadPoolExecutor(jobs) as pool:
        list(pool.map(run_baseline, tests))
    for test in tests:
        for case in cases[test]:
            (verdict, category, seconds), source = baseline[case]
            state = "pass" if verdict == "PASS" else f"FAIL ({category or 'no result'})"
            print(f"baseline {test} {case[0]}: {state}, {seconds:.0f} s ({source})", flush=True)

    def outcome_of(row):
        test = row["test"]
        folder = scratch / row["id"]
        for case in cases[test]:
            if baseline[case][0][0] != "PASS":
                return "baseline-fails", case[0]
        mirror(folder)
        if apply(folder, row):
            return "old-text-missing", ""
        outcomes = []
        for case in cases[test]:
            timeout = max(MIN_TIMEOUT, int(TIMEOUT_FACTOR * baseline[case][0][2]))
            verdict, category, _ = run_case(folder, mutant_build, case, case_jobs, timeout, prebuilt)
            if verdict is None:
                outcomes.append("no-run")
            elif verdict == "FAIL" and category in KILLING:
                return "killed", case[0]
            elif category == "build":
                return "no-build", case[0]
            elif category == "timeout":
                outcomes.append("timeout")
            else:
                outcomes.append("survived")
        for outcome in ("no-run", "timeout"):
            if outcome in outcomes:
                return outcome, ""
        return "survived", ""

    # Rows of the slowest tests first, so that they do not finish last
    seconds = {test: sum(baseline[case][0][2] for case in cases[test]) for test in tests}
    order = sorted(range(len(rows)), key=lambda index: -seconds[rows[index]["test"]])
    with ThreadPoolExecutor(jobs) as pool:
        done = dict(zip(order, pool.map(lambda index: outcome_of(rows[index]), order)))
    outcomes = [done[index] for index in range(len(rows))]

    report = []
    for row, (outcome, case) in zip(rows, outcomes):
        waived = outcome == "survived" and row["id"] in waivers
        report.append((row, outcome, case, waived))
        note = f" (waived: {waivers[row['id']]})" if waived else ""
        where = f" by the {case} case" if outcome == "killed" else ""
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['class']} {outcome}{where}{note}",
              flush=True)

    with (scratch / "report.tsv").open("w") as stream:
        stream.write("id\tunit\tclass\ttest\tcase\toutcome\n")
        for row, outcome, case, waived in report:
            stream.write(f"{row['id']}\t{row['unit']}\t{row['class']}\t{row['test']}\t{case}\t"
                         f"{outcome}{' (waived)' if waived else ''}\n")

    killed = sum(outcome == "killed" for _, outcome, _, _ in report)
    bad = [row["id"] for row, outcome, _, waived in report if outcome != "killed" and not waived]
    print(f"{killed} killed, {len(report) - killed} not killed, {len(bad)} unwaived")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
