#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time

# every engine named in an .sby file needs these programs
ENGINE_PROGRAMS = {
    "abc": ["yosys-abc"],
    "smtbmc": ["yosys-smtbmc"],
}
SOLVER_PROGRAMS = {
    "yices": "yices-smt2",
    "z3": "z3",
    "boolector": "boolector",
    "bitwuzla": "bitwuzla",
}


def fields_of(line):
    return line.split("#", 1)[0].split()


def read_list(path, columns):
    rows = []
    with open(path) as handle:
        for line in handle:
            fields = fields_of(line)
            if not fields:
                continue
            if columns and len(fields) != columns:
                sys.exit(f"{path}: cannot parse '{line.strip()}'")
            rows.append(fields)
    return rows


def read_known(path):
    known = {}
    with open(path) as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if text:
                name, _, reason = text.partition(" ")
                if not reason.strip():
                    sys.exit(f"{path}: '{name}' has no reason")
                known[name] = reason.strip()
    return known


def engines_of(sby_path):
    engines = []
    section = None
    with open(sby_path) as handle:
        for line in handle:
            text = line.strip()
            if text.startswith("[") and text.endswith("]"):
                section = text[1:-1]
            elif section == "engines" and text:
                engines.append(text.split())
    return engines


def missing_programs(sby, yosys, proofs, folder):
    missing = [program for program in (sby, yosys) if shutil.which(program) is None]
    for name, _ in proofs:
        for engine in engines_of(os.path.join(folder, name + ".sby")):
            for program in ENGINE_PROGRAMS.get(engine[0], []):
                if shutil.which(program) is None:
                    missing.append(program)
            if engine[0] == "smtbmc":
                solver = next((word for word in engine[1:] if not word.startswith("-")), "yices")
                if shutil.which(SOLVER_PROGRAMS.get(solver, solver)) is None:
                    missing.append(SOLVER_PROGRAMS.get(solver, solver))
    return sorted(set(missing))


def run_proof(sby, folder, out, name, timeout):
    work = os.path.abspath(os.path.join(out, name))
    log = os.path.join(out, name + ".log")
    start = time.monotonic()
    try:
        with open(log, "w") as handle:
            process = subprocess.run(
                [sby, "-f", "-d", work, name + ".sby"],
                cwd=folder,
                stdout=handle,
                stderr=subprocess.STDOUT,
                timeout=timeout,
            )
        seconds = time.monotonic() - start
    except subprocess.TimeoutExpired:
        return name, "TIMEOUT", time.monotonic() - start, f"no answer within {timeout} s"
    status_path = os.path.join(work, "status")
    if not os.path.exists(status_path):
        return name, "ERROR", seconds, f"no status file, sby exit {process.returncode}"
    with open(status_path) as handle:
        words = handle.read().split()
    status = words[0] if words else "ERROR"
    if status == "PASS" and process.returncode != 0:
        return name, "ERROR", seconds, f"status PASS but sby exit {process.returncode}"
    detail = "" if status == "PASS" else f"see {log}"
    return name, status, seconds, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    folder = os.path.dirname(os.path.abspath(__file__))
    proofs = [(row[0], int(row[1])) for row in read_list(os.path.join(folder, "proofs.txt"), 2)]
    known = read_known(os.path.join(folder, "known_issues.txt"))
    if args.only:
        proofs = [proof for proof in proofs if proof[0] in args.only.split(",")]
    if not proofs:
        sys.exit("formal: no proof selected")
    for name in known:
        if name not in [proof[0] for proof in proofs] and not args.only:
            sys.exit(f"formal: known issue '{name}' names no proof")

    missing = missing_programs(args.sby, args.yosys, proofs, folder)
    if missing:
        print("formal: missing " + ", ".join(missing))
        return 1

    os.makedirs(args.out, exist_ok=True)
    start = time.monotonic()
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_proof, args.sby, folder, args.out, name, timeout)
                   for name, timeout in proofs]
        for future in concurrent.futures.as_completed(futures):
            name, status, seconds, detail = future.result()
            if status == "PASS":
                verdict = "PASS"
                if name in known:
                    detail = "listed as a known issue, remove it from known_issues.txt"
            elif status == "FAIL" and name in known:
                verdict = "KNOWN FAIL"
                detail = known[name]
            else:
                verdict = status
                failed.append(name)
            line = f"PROOF {name:<16} {verdict:<10} {seconds:7.1f} s"
            print(line + (f"  {detail}" if detail else ""), flush=True)
    print(f"formal: {len(proofs) - len(failed)} of {len(proofs)} proofs passed or known, "
          f"{time.monotonic() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
