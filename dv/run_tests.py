#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import threading
import time

MEASURE = re.compile(r"^MEASURE (\S+) (.+?) (-?[0-9.]+) (target (\S+) ([0-9.]+) (met|MISSED)|no-target)$")
RESULT = re.compile(r"^TEST (\S+) (\S+) seed (\d+) (PASS|FAIL): (.*)$")

# a unit bench log passes with a closing line that says passed and no error line
UNIT_ERROR = re.compile(r"^\s*%?(error|fatal)\b|:\s*(error|fatal)\s*:", re.IGNORECASE)
UNIT_PASSED = re.compile(r"\bpass(ed)?\b", re.IGNORECASE)
UNIT_FAIL_WORD = re.compile(r"\bFAIL(ED)?\b")
UNIT_FAILED = re.compile(r"\b[1-9][0-9]* failed\b(?!\s*\w)", re.IGNORECASE)
DEFINE = re.compile(r"^\+define\+(\S+)$")


def fields_of(line):
    return line.split("#", 1)[0].split()


def read_tests(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            fields = fields_of(line)
            if not fields:
                continue
            if len(fields) != 3:
                sys.exit(f"{path}: cannot parse '{line.strip()}'")
            tests.append((fields[0], int(fields[1], 0), int(fields[2])))
    return tests


def read_units(path):
    """Rows of name, top module, file list, bench source (or -), builds, seed, timeout."""
    units = []
    with open(path) as handle:
        for line in handle:
            fields = fields_of(line)
            if not fields:
                continue
            if len(fields) != 7:
                sys.exit(f"{path}: cannot parse '{line.strip()}'")
            name, top, files, bench, builds, seed, timeout = fields
            units.append({"name": name, "top": top, "files": files, "bench": [] if bench == "-" else bench.split(","),
                          "builds": builds.split(","), "seed": int(seed, 0), "timeout": int(timeout)})
    return units


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def build_defines(build):
    """The defines of a build, as its top-level file list sets them."""
    path = os.path.join("rtl", f"bxw_{build}.f")
    if not os.path.isfile(path):
        return None
    with open(path) as handle:
        return [line.strip() for line in handle if DEFINE.match(line.strip())]


def run_until_error(command, timeout):
    """Run a test binary and stop it at its first error line, which is all a mutant run needs."""
    try:
        process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   text=True, errors="replace")
    except OSError as error:
        return f"runner: cannot start {command[0]}: {error}\n", -1
    timer = threading.Timer(timeout, process.kill)
    timer.start()
    lines = []
    stopped = False
    for line in process.stdout:
        lines.append(line)
        if line.startswith("ERROR"):
            stopped = True
            process.kill()
            break
    process.stdout.close()
    code = process.wait()
    expired = not timer.is_alive() and not stopped
    timer.cancel()
    if stopped:
        lines.append("runner: stopped at the first error\n")
        return "".join(lines), 1
    if expired:
        lines.append(f"\nrunner: timed out after {timeout} s\n")
        return "".join(lines), None
    return "".join(lines), code


def run_command(command, timeout, first_error=False):
    if first_error:
        return run_until_error(command, timeout)
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                timeout=timeout, text=True, errors="replace")
        return result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        return output + f"\nrunner: timed out after {timeout} s\n", None
    except OSError as error:
        return f"runner: cannot start {command[0]}: {error}\n", -1


def run_one(build, binary, name, seed, timeout, stop_at_error, logs):
    log_path = os.path.join(logs, f"{build}.{name}.log")
    command = [binary, "--test", name, "--seed", str(seed),
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    start = time.time()
    output, code = run_command(command, timeout, stop_at_error)
    elapsed = time.time() - start
    with open(log_path, "w") as handle:
        handle.write(output)
    verdict = None
    measures = []
    first_error = ""
    for line in output.splitlines():
        match = RESULT.match(line)
        if match and match.group(1) == name:
            verdict = match.group(4)
        if line.startswith("MEASURE"):
            found = MEASURE.match(line)
            if found:
                measures.append((found.group(2), line[len("MEASURE "):]))
            elif not first_error:
                first_error = f"unparsed line: {line[:100]}"
        if not first_error and line.startswith("ERROR"):
            first_error = line
    # a pass needs both the closing line and a zero exit code, and every figure must parse
    passed = verdict == "PASS" and code == 0 and not first_error.startswith("unparsed")
    if not passed and not first_error:
        first_error = "timed out" if code is None else f"exit code {code}, no result line"
    return build, name, passed, elapsed, measures, first_error, log_path


def run_unit(build, unit, command_template, logs):
    name = unit["name"]
    log_path = os.path.join(logs, f"{build}.{name}.log")
    start = time.time()
    defines = build_defines(build)
    missing = [path for path in [unit["files"]] + unit["bench"] if not os.path.isfile(path)]
    header = ""
    if defines is None:
        output, code, reason = "", -1, f"rtl/bxw_{build}.f is missing"
    elif missing:
        output, code, reason = "", -1, f"{' '.join(missing)} missing"
    else:
        sources = ["-F", unit["files"]] + unit["bench"]
        words = {"defines": defines, "sources": sources, "top": [unit["top"]], "seed": [str(unit["seed"])]}
        command = []
        for word in shlex.split(command_template):
            found = re.fullmatch(r"\{(\w+)\}", word)
            command += words[found.group(1)] if found else [word]
        header = "$ " + shlex.join(command) + "\n"
        output, code = run_command(command, unit["timeout"])
        reason = ""
    elapsed = time.time() - start
    with open(log_path, "w") as handle:
        handle.write(header + output + (f"runner: {reason}\n" if reason else ""))
    lines = output.splitlines()
    errors = [line for line in lines
              if UNIT_ERROR.search(line) or UNIT_FAILED.search(line) or UNIT_FAIL_WORD.search(line)]
    closed = any(UNIT_PASSED.search(line) for line in lines)
    passed = code == 0 and not errors and closed
    if not passed and not reason:
        if errors:
            reason = errors[0].strip()
        elif code is None:
            reason = "timed out"
        elif code != 0:
            reason = f"exit code {code}"
        else:
            reason = "no line says passed"
    return build, name, passed, elapsed, [], reason, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests")
    parser.add_argument("--known", required=True, action="append")
    parser.add_argument("--build", action="append", default=[], help="NAME=BINARY")
    parser.add_argument("--suite", action="append", default=[], nargs="+", metavar="TESTS NAME=BINARY",
                        help="another test list and the builds that run it")
    parser.add_argument("--units", help="list of unit benches")
    parser.add_argument("--unit-build", action="append", default=[], help="build whose unit benches run")
    parser.add_argument("--unit-command", default="", help="simulator command with {defines} {sources} {top} {seed}")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--logs", default="build/dv/logs")
    parser.add_argument("--only", default="", help="regular expression on test and bench names")
    parser.add_argument("--first-error", action="store_true", help="stop a top-level test at its first error")
    args = parser.parse_args()

    # each suite is a test list with the builds that run it; the first comes from --tests and --build
    suites = []
    if args.tests:
        suites.append((read_tests(args.tests), args.build))
    for entry in args.suite:
        suites.append((read_tests(entry[0]), entry[1:]))
    units = read_units(args.units) if args.units else []
    known = {}
    for path in args.known:
        known.update(read_known(path))
    names = {test[0] for tests, _ in suites for test in tests} | {unit["name"] for unit in units}
    if args.only:
        suites = [([test for test in tests if re.search(args.only, test[0])], builds) for tests, builds in suites]
        units = [unit for unit in units if re.search(args.only, unit["name"])]
    os.makedirs(args.logs, exist_ok=True)

    results = []
    jobs = []
    build_failed = False
    for tests, builds in suites:
        for entry in builds:
            build, _, binary = entry.partition("=")
            if not os.access(binary, os.X_OK):
                print(f"{build}: build failed, {binary} is missing")
                build_failed = True
                for name, _, _ in tests:
                    results.append((build, name, False, 0.0, [], "build failed", ""))
                continue
            for name, seed, timeout in tests:
                jobs.append((run_one, build, binary, name, seed, timeout, args.first_error))
    for build in args.unit_build:
        for unit in units:
            if build not in unit["builds"]:
                continue
            if not args.unit_command:
                results.append((build, unit["name"], False, 0.0, [], "no simulator command", ""))
                continue
            jobs.append((run_unit, build, unit, args.unit_command))

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(job[0], *job[1:], args.logs) for job in jobs]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            build, name, passed, elapsed, _, error, _ = result
            state = "pass" if passed else ("known" if name in known else "FAIL")
            print(f"{state:5} {build:8} {name:34} {elapsed:6.1f} s  {'' if passed else error[:150]}",
                  flush=True)
            results.append(result)

    # only a passing run that is not a known issue gives a figure
    figures = []
    for build, name, passed, _, measures, error, _ in results:
        for label, line in measures:
            if name in known:
                figures.append(f"{build} {label}: not measured, {name} is a known issue ({known[name]})")
            elif not passed:
                figures.append(f"{build} {label}: not measured, {name} failed ({error[:120]})")
            else:
                figures.append(line)
    if figures:
        print("\nmeasurements")
        for line in sorted(figures):
            print(f"  {line}")

    passed = sum(1 for result in results if result[2])
    failed = len(results) - passed
    unexpected = sorted({f"{r[0]}:{r[1]}" for r in results if not r[2] and r[1] not in known})
    fixed = sorted({name for name in known
                    if any(r[1] == name for r in results)
                    and all(r[2] for r in results if r[1] == name)})
    # a known issue is checked against the lists only where the top-level list was given
    missing = sorted(name for name in known if name not in names) if suites else []

    if unexpected:
        print("\nfailures not in the known issues: " + " ".join(unexpected))
    if fixed:
        print("\nknown issues that now pass in every build (take them off the list): " + " ".join(fixed))
    if missing:
        print("\nknown issues naming no test or bench in the lists: " + " ".join(missing))
    # known issues fail as listed and do not fail the run, so they are counted apart
    known_failed = sum(1 for r in results if not r[2] and r[1] in known)
    print(f"\n{known_failed} runs of listed known issues failed")
    print(f"{passed} passed, {failed - known_failed} failed")
    return 1 if unexpected or missing or build_failed else 0


if __name__ == "__main__":
    sys.exit(main())
