#!/usr/bin/env python3
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURE = re.compile(r"^(cells|area_um2|unrouted_nets) (-?[\d.]+)$")
SLACK = re.compile(r"^(setup|hold)_slack_ps (\w+) (-?[\d.]+)$")
UNROUTED = re.compile(r"^unrouted_net \S+$")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")
EQUIV = re.compile(r"^(pass|fail) exit (-?\d+) seconds (\d+)$")


def read_figures(path, problems):
    figures = {}
    for line in path.read_text().splitlines():
        if match := FIGURE.match(line):
            figures[match.group(1)] = float(match.group(2))
        elif match := SLACK.match(line):
            figures[(match.group(1), match.group(2))] = float(match.group(3))
        elif not UNROUTED.match(line):
            problems.append(f"{path}: unparsed line: {line}")
    for key in ["cells", "area_um2", "unrouted_nets"] + [(kind, c) for kind in ("setup", "hold") for c in CORNERS]:
        if key not in figures:
            problems.append(f"{path}: no figure for {key}")
    return figures


def count_drc(path, problems):
    violations = 0
    for line in path.read_text().splitlines():
        if line.startswith("violation type:"):
            violations += 1
        elif line.strip() and not line[0].isspace():
            problems.append(f"{path}: unparsed line: {line}")
    return violations


def layout_minutes(log_dir, problems):
    total = 0.0
    logs = sorted(log_dir.glob("*.log"))
    for log in logs:
        for line in log.read_text(errors="replace").splitlines():
            if match := ELAPSED.match(line):
                hours, minutes, seconds = match.groups()
                total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    if not logs:
        problems.append(f"{log_dir}: no logs of the flow")
    return total / 60


def check_block(block_dir):
    block = block_dir.name
    problems = []
    reports = block_dir / "reports" / "asap7" / block / "base"
    needed = {
        "figures": reports / "block_checks.txt",
        "drc": reports / "5_route_drc.rpt",
        "netlist": block_dir / "results" / "asap7" / block / "base" / "6_final.v",
        "equivalence": block_dir / "equiv" / "result.txt",
    }
    for name, path in needed.items():
        if not path.is_file():
            problems.append(f"{block}: {name} report {path} is missing")
    if problems:
        routed = ""
        if needed["drc"].is_file():
            routed = f", {count_drc(needed['drc'], problems)} routing DRC violations"
        return problems, f"{block:8s} not complete{routed}"

    figures = read_figures(needed["figures"], problems)
    drc = count_drc(needed["drc"], problems)
    minutes = layout_minutes(block_dir / "logs" / "asap7" / block / "base", problems)
    equiv_line = needed["equivalence"].read_text().strip()
    equiv = EQUIV.match(equiv_line)
    if not equiv:
        problems.append(f"{block}: unparsed equivalence result: {equiv_line}")
    elif equiv.group(1) != "pass" or equiv.group(2) != "0":
        problems.append(f"{block}: equivalence {equiv_line}")
    if problems:
        return problems, f"{block:8s} reports not understood"

    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if figures[(kind, corner)] < 0:
                problems.append(f"{block}: negative {kind} slack at {corner}: {figures[(kind, corner)]} ps")
    if drc:
        problems.append(f"{block}: {drc} routing DRC violations")
    if figures["unrouted_nets"]:
        problems.append(f"{block}: {figures['unrouted_nets']:.0f} unrouted nets")
    line = (f"{block:8s} {figures['cells']:8.0f} {figures['area_um2']:10.1f}"
            + "".join(f" {figures[(kind, c)]:8.1f}" for c in CORNERS for kind in ("setup", "hold"))
            + f" {drc:5d} {figures['unrouted_nets']:8.0f} {equiv.group(1):>6s} {minutes:7.1f} {int(equiv.group(3)) / 60:6.1f}")
    return problems, line


def main():
    if len(sys.argv) < 2:
        print("usage: check.py BLOCK_BUILD_DIR...")
        return 1
    print(f"{'block':8s} {'cells':>8s} {'area_um2':>10s}"
          + "".join(f" {kind + '_' + c:>8s}" for c in CORNERS for kind in ("setup", "hold"))
          + f" {'drc':>5s} {'unrouted':>8s} {'equiv':>6s} {'lay_min':>7s} {'eq_min':>6s}")
    failed = []
    for name in sys.argv[1:]:
        problems, line = check_block(Path(name))
        print(line)
        for problem in problems:
            print(f"  {problem}")
        if problems:
            failed.append(Path(name).name)
    if failed:
        print(f"FAIL: {' '.join(failed)}")
        return 1
    print("PASS: every block routed, clean and equal to its RTL, with no negative slack")
    return 0


if __name__ == "__main__":
    sys.exit(main())
