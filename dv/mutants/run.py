#!/usr/bin/env python3
import argparse
import csv
import os
import queue
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.csv"
KNOWN_ISSUES = ROOT / "dv" / "tests" / "known_issues.txt"
TEST_LIST = ROOT / "dv" / "tests" / "tests.txt"
# the sm l1's own suite, run by the builds l1_large and l1_small
L1_KNOWN_ISSUES = ROOT / "dv" / "l1" / "known_issues.txt"
L1_TEST_LIST = ROOT / "dv" / "l1" / "tests.txt"
UNIT_LIST = ROOT / "dv" / "unit" / "units.txt"
# mutants change only rtl/, so every copy compiles the harness from here and keeps its objects
HARNESS = ROOT / "dv" / "harness"
MAX_WAIVERS = 2

# names from dv.mk: the simulation model of one build and the test targets
DV_BUILD = "build/dv"
MODEL_TARGET = DV_BUILD + "/{build}/Vbxw_tb"
TEST_TARGET = "test-{build}"
# names from dv/l1/l1.mk
L1_BUILD = "build/l1-verify"
L1_MODEL_TARGET = L1_BUILD + "/{size}/Vbxw_l1_tb"
UNIT_TARGET = "test-units-{build}"
PROOF = "equivalence"
ASSIGNED = re.compile(r"^(?:assign\s+)?([A-Za-z_]\w*)")
RUNNER_LINE = re.compile(r"^(pass|known|FAIL)\s+(\S+)\s+(\S+)\s+([0-9.]+) s\s*(.*)$")

# a mutant run may take this many times the unchanged run, plus the margin, before it is stopped
SLOWDOWN = 4
MARGIN = 20


def read_table():
    if not TABLE.is_file():
        sys.exit(f"FAIL: {TABLE.relative_to(ROOT)} is missing")
    lines = TABLE.read_text().splitlines()
    if not lines or not lines[0].startswith("#"):
        sys.exit("FAIL: the table must begin with its note on deliberate faults")
    rows = list(csv.DictReader(line for line in lines if not line.startswith("#")))
    for row in rows:
        if None in row or None in row.values():
            sys.exit(f"FAIL: malformed row in the table: {row}")
    return rows


def known_issues():
    names = set()
    for path in (KNOWN_ISSUES, L1_KNOWN_ISSUES):
        if path.is_file():
            names |= {line.split()[0] for line in path.read_text().splitlines()
                      if line.strip() and not line.startswith("#")}
    return names


def model_target(build):
    if build.startswith("l1_"):
        return L1_MODEL_TARGET.format(size=build[len("l1_"):])
    return MODEL_TARGET.format(build=build)


def listed(path, width):
    """Rows of a test or bench list by name, as their fields."""
    rows = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if len(fields) == width:
                rows[fields[0]] = fields
    return rows


def code_of(raw):
    return raw.split("//", 1)[0].strip()


def copy_tree(folder):
    """Copy the sources over the tree; its build folder stays, so a later build can reuse it."""
    shutil.copytree(ROOT, folder, ignore=shutil.ignore_patterns(".git", "build"), symlinks=True, dirs_exist_ok=True)


def shown(path):
    return os.path.relpath(path, ROOT)


def apply(row, folder):
    """Write the fault into the copy; return a note, or raise ValueError if the line is gone."""
    path = folder / row["file"]
    if not path.is_file():
        raise ValueError(f"{row['file']} is gone")
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    note = ""
    if not (0 <= index < len(lines) and code_of(lines[index]) == row["old"]):
        places = [i for i, raw in enumerate(lines) if code_of(raw) == row["old"]]
        if len(places) != 1:
            raise ValueError(f"line {row['line']} of {row['file']} is gone ({len(places)} matches)")
        index = places[0]
        note = f"found at line {index + 1}"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    if code_of(lines[index]) != row["new"]:
        raise ValueError("the fault does not apply as written")
    path.write_text("".join(lines))
    return note


def make(folder, words, log, timeout):
    environment = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    with open(log, "a") as stream:
        stream.write(f"$ make {' '.join(words)}\n")
        stream.flush()
        try:
            result = subprocess.run(["make", "-C", str(folder), *words], stdout=stream, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, env=environment, timeout=timeout)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode


def runner_lines(log, start):
    """Result lines that the test runner printed into the log after offset start."""
    with open(log, errors="replace") as stream:
        stream.seek(start)
        return [found.groups() for found in map(RUNNER_LINE.match, stream.read().splitlines()) if found]


class Plan:
    """Where each entry of the table's test column runs: a top-level test or a unit bench, and its build."""

    def __init__(self, default_build):
        self.default_build = default_build
        self.tests = listed(TEST_LIST, 3)
        self.l1_tests = listed(L1_TEST_LIST, 3)
        self.tests.update(self.l1_tests)
        self.units = listed(UNIT_LIST, 7)

    def resolve(self, entry):
        build, _, name = entry.rpartition(":")
        if not build:
            build = f"l1_{self.default_build}" if name in self.l1_tests else self.default_build
        if name in self.l1_tests and not build.startswith("l1_"):
            raise ValueError(f"{name} runs in the l1 builds only")
        if name == PROOF:
            return build, name, "proof"
        if name in self.tests:
            return build, name, "test"
        if name in self.units:
            if build not in self.units[name][4].split(","):
                raise ValueError(f"bench {name} does not run in the {build} build")
            return build, name, "unit"
        raise ValueError(f"{name} is in neither {TEST_LIST.relative_to(ROOT)} nor {UNIT_LIST.relative_to(ROOT)}")

    def write_lists(self, folder, name, kind, limit):
        """One-row lists for the runner; the limit replaces the listed time-out."""
        tests = folder / "tests.txt"
        units = folder / "units.txt"
        tests.write_text("")
        units.write_text("")
        if kind == "test":
            seed = self.tests[name][1]
            tests.write_text(f"{name} {seed} {limit}\n")
        else:
            fields = list(self.units[name])
            fields[6] = str(limit)
            units.write_text(" ".join(fields) + "\n")
        (folder / "known.txt").write_text("")
        return [f"DV_BUILD={DV_BUILD}", f"DV_TESTS={tests}", f"DV_UNITS={units}", f"DV_KNOWN={folder / 'known.txt'}",
                f"DV_HARNESS_DIR={HARNESS}", "DV_UNIT_BUILDS=", "DV_RUN_ARGS=--first-error", f"L1_BUILD={L1_BUILD}"]

    def listed_limit(self, name, kind):
        return int(self.tests[name][2] if kind == "test" else self.units[name][6])


def prepare(folder, tree, row):
    """Copy the sources into the tree and apply the fault; return a note."""
    folder.mkdir(parents=True, exist_ok=True)
    copy_tree(tree)
    (folder / "run.log").unlink(missing_ok=True)
    return apply(row, tree) if row is not None else ""


def build_model(tree, build, log, args):
    # the model is always rebuilt; the harness objects of the tree's last build are kept when they are current
    target = model_target(build)
    (tree / target).unlink(missing_ok=True)
    words = [f"DV_BUILD={DV_BUILD}", f"DV_JOBS={args.model_jobs}", f"DV_HARNESS_DIR={HARNESS}",
             f"L1_BUILD={L1_BUILD}", f"L1_JOBS={args.model_jobs}", target]
    status = make(tree, words, log, args.build_timeout)
    if status is None:
        return f"build took over {args.build_timeout} s"
    if status != 0:
        return f"does not build, see {shown(log)}"
    return ""


def run_entry(plan, tree, folder, build, name, kind, limit, log):
    """Run one test or bench through make; return (state, seconds, reason) with state pass, fail or hung."""
    settings = plan.write_lists(folder, name, kind, limit)
    target = (TEST_TARGET if kind == "test" else UNIT_TARGET).format(build=build)
    start = log.stat().st_size if log.exists() else 0
    status = make(tree, [*settings, target], log, limit + 120)
    lines = [line for line in runner_lines(log, start) if line[2] == name and line[1] == build]
    if status is None or len(lines) != 1:
        return "error", 0.0, "the runner gave no result" if status is not None else "the runner hung"
    state, _, _, seconds, reason = lines[0]
    seconds = float(seconds)
    if state == "pass" and status == 0:
        return "pass", seconds, ""
    if "timed out" in reason:
        return "hung", seconds, reason
    return "fail", seconds, reason


def baseline(plan, build, entries, args):
    """Run every needed test and bench of one build on the unchanged design."""
    folder = args.out / f"baseline-{build}"
    log = folder / "run.log"
    outcome = {}
    tree = folder / "tree"
    prepare(folder, tree, None)
    problem = ""
    if any(kind == "test" for _, kind in entries):
        problem = build_model(tree, build, log, args)
    for name, kind in sorted(entries):
        if problem and kind == "test":
            outcome[name] = ("error", 0.0, problem)
            continue
        outcome[name] = run_entry(plan, tree, folder, build, name, kind, plan.listed_limit(name, kind), log)
    shutil.rmtree(tree, ignore_errors=True)
    return outcome


def prove(tree, row, build, folder, log):
    """Prove the changed module equal to the original, its changed register left unmatched."""
    module = Path(row["file"]).stem
    signal = ASSIGNED.match(row["old"])
    if not signal:
        return False, "no assigned signal in the old text"
    sides = []
    for side, root in (("gold", ROOT), ("gate", tree)):
        sides += [f"[{side}]", f"read_slang -D SYNTHESIS -F {root}/rtl/bxw_{build}.f --top {module}",
                  f"prep -top {module}", ""]
    # k-induction, so the proof is unbounded and depth is only the induction length
    config = folder / "equivalence.eqy"
    config.write_text("\n".join(sides + ["[match *]", f"gold-nomatch {signal.group(1)}",
                                          f"gate-nomatch {signal.group(1)}", "", "[strategy sby]", "use sby",
                                          "depth 10", "engine smtbmc bitwuzla", ""]))
    work = folder / "equivalence"
    shutil.rmtree(work, ignore_errors=True)
    with open(log, "a") as stream:
        stream.write(f"$ eqy -f {config} -d {work}\n")
        stream.flush()
        try:
            result = subprocess.run(["eqy", "-f", str(config), "-d", str(work)], stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, text=True, timeout=1200)
        except (OSError, subprocess.TimeoutExpired) as error:
            stream.write(f"{error}\n")
            return False, f"the proof did not run ({type(error).__name__})"
        stream.write(result.stdout)
    if result.returncode == 0 and "DONE (PASS, rc=0)" in result.stdout:
        return True, ""
    return False, f"not proved, see {shown(log)}"


def mutant(plan, row, baselines, args):
    """Build a copy with the fault in a free slot and run its test; return (verdict, detail, killed, failure)."""
    slot = args.slots.get()
    try:
        return mutant_in(plan, row, baselines, args, slot)
    finally:
        args.slots.put(slot)


def mutant_in(plan, row, baselines, args, tree):
    started = time.monotonic()
    build, name, kind = plan.resolve(row["test"])
    folder = args.out / row["id"]
    log = folder / "run.log"
    try:
        note = prepare(folder, tree, row)
    except ValueError as error:
        return "line gone, not a kill", str(error), False, True

    if kind == "proof":
        proved, reason = prove(tree, row, build, folder, log)
        detail = f"{note} {time.monotonic() - started:.0f} s".strip()
        if proved:
            return "proved equivalent", detail, False, False
        return "equivalence not proved", f"{detail}, {reason}", False, True

    # the build goes ahead while the baselines run; only the test waits for them
    problem = build_model(tree, build, log, args) if kind == "test" else ""
    base_state, base_seconds, base_reason = baselines[build].result()[name]
    if name in args.blocked:
        return "invalid: its test is a known issue", "", False, True
    if base_state != "pass":
        return f"invalid: the test fails on the unchanged design ({base_reason})", "", False, True
    if problem:
        return "not built, not a kill", problem, False, True
    limit = min(plan.listed_limit(name, kind), int(SLOWDOWN * base_seconds) + MARGIN)
    state, _, reason = run_entry(plan, tree, folder, build, name, kind, limit, log)

    detail = f"{note} {time.monotonic() - started:.0f} s".strip()
    if state == "fail":
        return "killed", f"{detail}, {reason[:80]}", True, False
    # only the testbench's cycle watchdog counts; a wall-clock time-out is no kill
    if state == "hung":
        hung = f"{detail}, over {limit} s where the unchanged design took {base_seconds:.1f} s"
        return "timed out, not a kill", hung, False, True
    if state == "pass":
        if row["waiver"].strip():
            return "survived, waived", detail, False, False
        return "survived", detail, False, True
    return "error, not a kill", f"{detail}, {reason}", False, True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--joined", action="store_true", help="run every row marked joined")
    parser.add_argument("--build", default="small", choices=["small", "large"],
                        help="build of the rows that name none; the l1 rows take the l1 build of that size")
    parser.add_argument("--jobs", type=int, default=0, help="mutants built at once, by default the cores over two")
    parser.add_argument("--model-jobs", type=int, default=2, help="compile jobs of one build")
    parser.add_argument("--build-timeout", type=int, default=1200)
    parser.add_argument("--out", default=str(ROOT / "build" / "mutants"))
    args = parser.parse_args()
    args.out = Path(args.out).resolve()
    cores = len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else (os.cpu_count() or 2)
    args.jobs = args.jobs or max(1, cores // args.model_jobs)

    rows = read_table()
    waivers = [row for row in rows if row["waiver"].strip()]
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"FAIL: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    chosen = [row for row in rows if (args.joined and row["joined"] == "yes") or row["id"] in args.ids]
    missing = set(args.ids) - {row["id"] for row in rows}
    if missing:
        sys.exit(f"FAIL: no such mutants: {' '.join(sorted(missing))}")
    if not chosen:
        print("mutants: no joined rows in the table, nothing was run")
        return

    plan = Plan(args.build)
    needed = {}
    for row in chosen:
        try:
            build, name, kind = plan.resolve(row["test"])
        except ValueError as error:
            sys.exit(f"FAIL: {row['id']}: {error}")
        if kind != "proof":
            needed.setdefault(build, set()).add((name, kind))

    # a kill only counts where the same test passes on the unchanged design
    args.blocked = known_issues()
    args.model_jobs = max(1, args.model_jobs)
    started = time.monotonic()
    args.out.mkdir(parents=True, exist_ok=True)
    # each slot is a copy of the tree that one worker reuses, so its builds are incremental
    args.slots = queue.Queue()
    slots = [args.out / f"slot-{index}" for index in range(args.jobs)]
    for slot in slots:
        args.slots.put(slot / "tree")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = {build: pool.submit(baseline, plan, build, entries, args) for build, entries in needed.items()}
        runs = {row["id"]: pool.submit(mutant, plan, row, baselines, args) for row in chosen}
        results = {key: future.result() for key, future in runs.items()}
    for slot in slots:
        shutil.rmtree(slot, ignore_errors=True)

    failures = 0
    killed = 0
    proved = 0
    lines = []
    for row in chosen:
        verdict, detail, kill, failure = results[row["id"]]
        killed += kill
        failures += failure
        proved += verdict == "proved equivalent"
        lines.append((row["id"], row["unit"], row["test"], verdict, detail))

    with open(args.out / "results.csv", "w", newline="") as stream:
        writer = csv.writer(stream, lineterminator="\n")
        writer.writerow(["id", "unit", "test", "verdict", "detail"])
        writer.writerows(lines)
    for line in lines:
        print("{:6} {:8} {:28} {:40} {}".format(*line))
    print(f"killed {killed} and proved {proved} equivalent of {len(chosen)} mutants (the {args.build} build unless "
          f"a row names one), {args.jobs} at once, {time.monotonic() - started:.0f} s")
    print(f"mutants: {killed + proved} passed, {failures} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
