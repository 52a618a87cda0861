#!/usr/bin/env python3
"""Pass or fail one routed unit from its sign-off report and its router log."""

import re
import sys
from pathlib import Path

SECTIONS = ["cells", "setup WC", "hold WC", "setup BC", "hold BC", "routing"]
FIGURE = re.compile(r"^(cells|macros|routed|unrouted) (\d+)$|^area (\d+\.\d)$")
SLACK_HEADER = re.compile(r"^(Group\s+Slack|-+)$")
SLACK = re.compile(r"^(\S+)\s+(-?\d+\.\d)$")
VIOLATIONS = re.compile(r"Number of violations = (\d+)")
# register to register, and the ports on their virtual clock
GROUPS = {"clk", "clk_port"}


def fail(message):
    print(f"check_reports: {message}")
    sys.exit(1)


def read_sections(path):
    if not path.is_file():
        fail(f"{path} is missing")
    sections = {}
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            current = line[3:]
            sections[current] = []
        elif current is None:
            fail(f"{path}: line outside a section: {line!r}")
        else:
            sections[current].append(line.strip())
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        fail(f"{path}: sections missing: {', '.join(missing)}")
    return sections


def main():
    reports, logs = Path(sys.argv[1]), Path(sys.argv[2])
    sections = read_sections(reports / "fj_signoff.rpt")
    figures = {}
    slacks = {}
    groups = {}
    for name in SECTIONS:
        for line in sections[name]:
            if name.startswith(("setup", "hold")):
                if SLACK_HEADER.match(line):
                    continue
                match = SLACK.match(line)
                if not match:
                    fail(f"{name}: unparsed line {line!r}")
                slacks[name] = min(slacks.get(name, float("inf")), float(match.group(2)))
                groups.setdefault(name, set()).add(match.group(1))
            else:
                match = FIGURE.match(line)
                if not match:
                    fail(f"{name}: unparsed line {line!r}")
                if match.group(1):
                    figures[match.group(1)] = int(match.group(2))
                else:
                    figures["area"] = float(match.group(3))
        if name.startswith(("setup", "hold")) and groups.get(name) != GROUPS:
            fail(f"{name}: path groups {sorted(groups.get(name, []))}, not {sorted(GROUPS)}")
    for key in ["cells", "macros", "area", "routed", "unrouted"]:
        if key not in figures:
            fail(f"figure {key} is missing")

    route_log = logs / "5_2_route.log"
    if not route_log.is_file():
        fail(f"{route_log} is missing")
    counts = VIOLATIONS.findall(route_log.read_text())
    if not counts:
        fail(f"{route_log}: no count of violations")
    violations = int(counts[-1])

    print(
        f"cells {figures['cells']} macros {figures['macros']} area {figures['area']} um2, "
        + ", ".join(f"{name} {slacks[name]} ps" for name in SECTIONS[1:5])
        + f", violations {violations}, unrouted {figures['unrouted']} of "
        f"{figures['routed'] + figures['unrouted']}"
    )
    errors = [name for name in SECTIONS[1:5] if slacks[name] < 0]
    if violations:
        errors.append("router violations")
    if figures["unrouted"]:
        errors.append("unrouted nets")
    if errors:
        fail("negative slack or faults: " + ", ".join(errors))


if __name__ == "__main__":
    main()
