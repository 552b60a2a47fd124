#!/usr/bin/env python3
import argparse
import fnmatch
import glob
import os
import re
import shutil
import subprocess
import sys

BRANCH_ARMS = {"if", "else", "elsif", "case"}
KINDS = {"assertion", "elaboration", "unreachable", "parameter", "tool"}
POINT = re.compile(r"^C '(.*)' (\d+)$")


class Failure(Exception):
    pass


def read_list(path, fields):
    rows = []
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words:
                rows.append(words[:fields])
    return rows


def merge(verilator_coverage, files, out):
    result = subprocess.run([verilator_coverage, "--write", out] + files, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, errors="replace")
    if result.returncode != 0 or not os.path.isfile(out):
        raise Failure(f"merge into {out} failed: {result.stdout.strip()[-300:]}")


def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            found = POINT.match(line)
            if not found:
                raise Failure(f"{path}:{number}: cannot parse '{line[:80]}'")
            keys = {}
            for pair in found.group(1).split("\x01"):
                if pair:
                    key, _, value = pair.partition("\x02")
                    keys[key] = value
            keys["count"] = int(found.group(2))
            points.append(keys)
    return points


def line_ranges(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


class Exclusions:
    """Rows of kind | file patterns | match | reason. A match is 'START .. END' for a region, and may
    begin with 'arms=A,B ' to name the point comments it applies to."""

    def __init__(self, path):
        self.rows = []
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                if not line.strip() or line.lstrip().startswith("#"):
                    continue
                fields = [field.strip() for field in line.split(" | ")]
                if len(fields) != 4 or fields[0] not in KINDS or not fields[3]:
                    raise Failure(f"{path}:{number}: needs kind | files | match | reason")
                kind, files, match, reason = fields
                builds = None
                if kind == "parameter":
                    builds, _, match = match.partition(" ")
                    builds = builds.split(",")
                arms = None
                if match.startswith("arms="):
                    arms, _, match = match.partition(" ")
                    arms = set(arms[len("arms="):].split(","))
                start, _, end = match.partition(" .. ")
                self.rows.append({"kind": kind, "files": files.split(), "start": re.compile(start),
                                  "end": re.compile(end) if end else None, "builds": builds, "arms": arms,
                                  "reason": reason, "where": f"{path}:{number}", "used": 0})
        self.cache = {}

    def excluded_lines(self, row, source, lines):
        key = (id(row), source)
        if key not in self.cache:
            chosen = set()
            inside = False
            depth = 0
            for number, text in enumerate(lines, 1):
                if row["end"] is None:
                    if row["start"].search(text):
                        chosen.add(number)
                    continue
                if not inside and row["start"].search(text):
                    inside, depth = True, 0
                if inside:
                    chosen.add(number)
                    if re.match(r"\s*`if", text):
                        depth += 1
                    if row["end"].search(text):
                        depth -= 1
                        if depth <= 0:
                            inside = False
            self.cache[key] = chosen
        return self.cache[key]

    def match(self, build, source, lines, first, arm):
        for row in self.rows:
            if row["builds"] and build not in row["builds"]:
                continue
            if row["arms"] and arm not in row["arms"]:
                continue
            if not any(fnmatch.fnmatch(source, pattern) for pattern in row["files"]):
                continue
            if first in self.excluded_lines(row, source, lines):
                return row
        return None


def summarize(build, points, sources, exclusions):
    """Line and branch figures per file over the shipped sources, merged across instances."""
    lines_hit = {}
    arms = {}
    users = {}
    wrong = []
    for point in points:
        kind = point.get("t")
        if kind in ("user", "covergroup"):
            name = point.get("o") or point.get("h", "")
            if kind == "covergroup":
                name = point.get("h", "")
            users[name] = users.get(name, 0) + point["count"]
            continue
        source = os.path.relpath(point.get("f", ""))
        if source not in sources:
            continue
        first = int(point.get("l", "0"))
        row = exclusions.match(build, source, sources[source], first, point.get("o"))
        if row:
            row["used"] += 1
            if row["kind"] != "assertion" and point["count"] > 0:
                wrong.append(f"{source}:{first} {point.get('o')} is excluded as {row['kind']} "
                             f"({row['where']}) but was hit {point['count']} times")
            continue
        if kind == "line":
            for number in line_ranges(point.get("S"), first):
                key = (source, number)
                lines_hit[key] = lines_hit.get(key, False) or point["count"] > 0
        if kind == "branch" or (kind == "line" and point.get("o") in BRANCH_ARMS):
            key = (source, first, point.get("n"), point.get("o"))
            arms[key] = arms.get(key, False) or point["count"] > 0
        elif kind not in ("line", "branch"):
            raise Failure(f"{build}: unknown point type '{kind}' at {source}:{first}")
    return lines_hit, arms, users, wrong


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of per-test data files, BUILD.TEST.dat")
    parser.add_argument("--builds", nargs="+", default=["large", "small"])
    parser.add_argument("--tests", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--units", help="unit benches whose data is also merged")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--readme", default="README.rst")
    parser.add_argument("--sources", nargs="+", default=["rtl/*.sv", "rtl/common/*.sv"])
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--points", default=r"cp_(?!l1_)\w+",
                        help="cover point names of this report, as listed under Known issues")
    parser.add_argument("--missed", type=int, default=0, help="print up to N missed lines and arms per build")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    args = parser.parse_args()

    failures = []
    try:
        if not shutil.which(args.verilator_coverage):
            raise Failure(f"{args.verilator_coverage} is not installed")
        exclusions = Exclusions(args.exclusions)
        tests = [row[0] for row in read_list(args.tests, 1)]
        known = {row[0] for row in read_list(args.known, 1)}
        benches = [row for row in read_list(args.units, 5)] if args.units else []
        sources = {}
        for pattern in args.sources:
            for path in sorted(glob.glob(pattern)):
                with open(path, errors="replace") as handle:
                    sources[os.path.relpath(path)] = handle.read().splitlines()
        if not sources:
            raise Failure("no shipped RTL found")
        with open(args.readme) as handle:
            readme = handle.read()
        known_section = re.search(r"^Known issues\n-+\n(.*?)(?=^\S.*\n[-=]+\n|\Z)", readme, re.M | re.S)
        if not known_section:
            raise Failure(f"{args.readme} has no Known issues section")
        listed = {name for name in re.findall(r"``(cp_\w+)``", known_section.group(1))
                  if re.fullmatch(args.points, name)}
    except (Failure, OSError) as error:
        print(f"coverage: FAIL: {error}")
        return 1

    cover_counts = {}
    for build in args.builds:
        print(f"\n{build} build")
        try:
            expected = [f"{build}.{test}" for test in tests]
            expected += [f"{build}.{row[0]}" for row in benches if build in row[4].split(",")]
            files = []
            for name in expected:
                path = os.path.join(args.data, f"{name}.dat")
                if os.path.isfile(path):
                    files.append(path)
                elif name.split(".", 1)[1] in known:
                    print(f"  no data from {name}, a known issue")
                else:
                    raise Failure(f"no coverage data from {name}")
            merged = os.path.join(args.data, f"{build}.merged.dat")
            merge(args.verilator_coverage, files, merged)
            points = read_points(merged)
            lines_hit, arms, users, wrong = summarize(build, points, sources, exclusions)
        except (Failure, OSError) as error:
            failures.append(f"{build}: {error}")
            print(f"  FAIL: {error}")
            continue
        failures += [f"{build}: {line}" for line in wrong]

        print(f"  {'file':36} {'lines':>16} {'branches':>16}")
        total = [0, 0, 0, 0]
        covered_files = sorted({key[0] for key in lines_hit} | {key[0] for key in arms})
        for source in covered_files:
            line_values = [hit for key, hit in lines_hit.items() if key[0] == source]
            arm_values = [hit for key, hit in arms.items() if key[0] == source]
            figures = [sum(line_values), len(line_values), sum(arm_values), len(arm_values)]
            total = [a + b for a, b in zip(total, figures)]
            print(f"  {source:36} {figures[0]:5}/{figures[1]:<5} {percent(figures[0], figures[1]):5.1f}%"
                  f" {figures[2]:5}/{figures[3]:<5} {percent(figures[2], figures[3]):5.1f}%")
        modules = [path for path, text in sources.items()
                   if any(re.match(r"\s*module\s", line) for line in text)]
        for source in sorted(set(modules) - set(covered_files)):
            print(f"  {source:36} not in the data")
        line_total = percent(total[0], total[1])
        arm_total = percent(total[2], total[3])
        print(f"  {'total':36} {total[0]:5}/{total[1]:<5} {line_total:5.1f}% {total[2]:5}/{total[3]:<5} "
              f"{arm_total:5.1f}%")
        if not total[1] or not total[3]:
            failures.append(f"{build}: no line or branch points in the data")
        if line_total < args.target:
            failures.append(f"{build}: lines {line_total:.1f}% below {args.target:.0f}%")
        if arm_total < args.target:
            failures.append(f"{build}: branches {arm_total:.1f}% below {args.target:.0f}%")
        if args.missed:
            missed = sorted(key for key, hit in lines_hit.items() if not hit)
            for source, number in missed[:args.missed]:
                print(f"    missed line {source}:{number}: {sources[source][number - 1].strip()[:90]}")
            missed = sorted(key for key, hit in arms.items() if not hit)
            for source, number, _, arm in missed[:args.missed]:
                print(f"    missed {arm} {source}:{number}: {sources[source][number - 1].strip()[:90]}")
        for name, count in users.items():
            cover_counts.setdefault(name, {})[build] = count

    print("\ncover points")
    if not cover_counts:
        failures.append("no cover points in the data")
    for name in sorted(cover_counts):
        counts = cover_counts[name]
        figures = "  ".join(f"{build} {counts.get(build, '-'):>7}" for build in args.builds)
        never = all(not counts.get(build) for build in args.builds)
        state = "listed" if never and name in listed else ("MISSED" if never else "hit")
        print(f"  {name:44} {figures}  {state}")
        if state == "MISSED":
            failures.append(f"cover point {name} never hit")
    for name in sorted(listed - set(cover_counts)):
        failures.append(f"{args.readme} lists {name}, which is not a cover point")

    print("\nexclusions")
    for row in exclusions.rows:
        print(f"  {row['kind']:12} {row['used']:6} points  {row['where']}")

    if failures:
        print("\ncoverage: FAIL")
        for line in failures:
            print(f"  {line}")
        return 1
    print("\ncoverage: target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
