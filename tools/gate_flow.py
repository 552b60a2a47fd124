#!/usr/bin/env python3
import argparse
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
PLATFORM = FLOW_HOME / "platforms" / "asap7"
MACRO_NAME = re.compile(r"\b(fakeram7_\d+x\d+|fakeregfile_\d+x\d+)\b")

# slow corner, regular threshold voltage
CELL_LIBS = [
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
]
TECH_LEFS = ["asap7_tech_1x_201209.lef", "asap7sc7p5t_28_R_1x_220121a.lef"]

# log lines that the checks understand
LOG_LINE = re.compile(
    r"^(generated-by: \S+ .*"
    r"|(ERROR|Warning|Note): \[[A-Z]+-\d+(/\w+)?\].*"
    r"|safe\|.*)$"
)


def fresh_folder(path):
    if "build" not in Path(path).resolve().parts:
        fail(f"{path} is not a build folder")
    shutil.rmtree(path, ignore_errors=True)
    Path(path).mkdir(parents=True)


def fail(message):
    print(f"FAIL: {message}")
    sys.exit(1)


def expand_list(path, files, defines, includes):
    text = "\n".join(line.split("//", 1)[0] for line in Path(path).read_text().splitlines())
    words = shlex.split(text, comments=True)
    base = Path(path).parent
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            nested = words[index + 1]
            nested_path = base / nested if word == "-F" else Path(nested)
            expand_list(nested_path, files, defines, includes)
            index += 2
            continue
        if word.startswith("+define+"):
            defines.extend(d for d in word[len("+define+"):].split("+") if d)
        elif word.startswith("+incdir+"):
            includes.extend(str(base / d) for d in word[len("+incdir+"):].split("+") if d)
        elif word.startswith("-"):
            fail(f"{path}: option {word} is not understood by this script")
        else:
            files.append(str(base / word))
        index += 1


def read_list(path):
    files, defines, includes = [], [], []
    expand_list(path, files, defines, includes)
    missing = [f for f in files if not Path(f).is_file()]
    if missing:
        fail(f"{path} names missing sources: {' '.join(missing)}")
    return files, defines, includes


def macros_of(files):
    names = set()
    for source in files:
        names.update(MACRO_NAME.findall(Path(source).read_text()))
    return sorted(names)


def write_macro_stubs(names, path):
    """Port-only modules of the macros, taken from their LEF pins."""
    with open(path, "w") as stubs:
        for name in names:
            lef = PLATFORM / "lef" / f"{name}.lef"
            if not lef.is_file():
                fail(f"no LEF for macro {name}")
            widths, directions = {}, {}
            for pin, body in re.findall(r"^\s*PIN\s+(\S+)(.*?)^\s*END\s+\1", lef.read_text(), re.M | re.S):
                if re.search(r"USE\s+(POWER|GROUND)", body):
                    continue
                base, _, index = pin.partition("[")
                widths[base] = max(widths.get(base, 0), int(index.rstrip("]")) + 1 if index else 0)
                directions[base] = "output" if "DIRECTION OUTPUT" in body else "input"
            ports = [f"  {directions[b]} logic {f'[{widths[b] - 1}:0] ' if widths[b] else ''}{b}" for b in widths]
            stubs.write(f"module {name} (\n" + ",\n".join(ports) + "\n);\nendmodule\n")


def run_logged(command, log_path):
    print("running:", " ".join(shlex.quote(str(c)) for c in command))
    with open(log_path, "w") as log:
        result = subprocess.run([str(c) for c in command], stdout=log, stderr=subprocess.STDOUT)
    return result.returncode, Path(log_path).read_text().splitlines()


def check_log(lines, allowed_warnings=()):
    problems = []
    for line in lines:
        if not LOG_LINE.match(line):
            problems.append(f"unparsed line: {line}")
        elif line.startswith("ERROR"):
            problems.append(line)
        elif line.startswith("Warning"):
            code = re.search(r"\[([A-Z]+-\d+)", line).group(1)
            if code not in allowed_warnings:
                problems.append(line)
    return problems


def check_record(path, status):
    if not Path(path).is_file():
        return [f"run record {path} is missing"]
    try:
        record = json.loads(Path(path).read_text())
    except json.JSONDecodeError as error:
        return [f"run record {path} is not JSON: {error}"]
    problems = []
    if record.get("exit_code") != status:
        problems.append(f"run record says exit {record.get('exit_code')}, the run gave {status}")
    if record.get("end") != "pass":
        problems.append(f"run record ends '{record.get('end')}': {record.get('reasons')}")
    return problems


def elab(args):
    out = Path(args.out)
    fresh_folder(out)
    files, _, _ = read_list(args.file_list)
    command = [*shlex.split(args.tool), "--run-record", out / "run.json", "lint", "--top", args.top,
               "--rules", "chip", "--no-latches", "--lists", f"{out}/"]
    macros = macros_of(files)
    if macros:
        write_macro_stubs(macros, out / "macros.sv")
        command += ["--ours", out / "macros.sv"]
        for name in macros:
            command += ["--blackbox", name]
    command += ["-F", args.file_list]
    status, lines = run_logged(command, out / "elab.log")
    print("\n".join(lines))

    problems = [] if status == 0 else [f"exit status {status}"]
    problems += check_log(lines)
    problems += check_record(out / "run.json", status)
    latch_list = out / "latch.txt"
    if not latch_list.is_file():
        problems.append("latch list is missing")
    elif latch_list.read_text().strip():
        problems.append("latches found: " + latch_list.read_text().strip())
    if problems:
        print("problems:\n  " + "\n  ".join(problems))
        fail(f"elaboration check of {args.build}")
    print(f"PASS: elaboration check of {args.build}: no latch, loop, undriven or multiply driven net")


def synth(args):
    out = Path(args.out).resolve()
    fresh_folder(out)
    files, defines, includes = read_list(args.file_list)
    macros = macros_of(files)
    lib_dir = PLATFORM / "lib" / "NLDM"
    libs = [lib_dir / name for name in CELL_LIBS] + [lib_dir / f"{name}.lib" for name in macros]
    lefs = [PLATFORM / "lef" / name for name in TECH_LEFS] + [PLATFORM / "lef" / f"{name}.lef" for name in macros]
    for needed in libs + lefs + [Path(args.sdc)]:
        if not needed.is_file():
            fail(f"missing input {needed}")

    inputs = out / "inputs.tcl"
    with open(inputs, "w") as tcl:
        tcl.write(f"set top {args.top}\n")
        tcl.write(f"set reset {args.reset}\n")
        tcl.write(f"set out_dir {out}\n")
        tcl.write(f"set sdc_file {Path(args.sdc).resolve()}\n")
        tcl.write(f"set threads {args.threads or os.cpu_count()}\n")
        for name, values in (("libs", libs), ("lefs", lefs), ("sources", [Path(f).resolve() for f in files]),
                             ("defines", defines), ("includes", [Path(i).resolve() for i in includes]),
                             ("parameters", args.parameter), ("keep", args.keep)):
            tcl.write(f"set {name} {{{' '.join(str(v) for v in values)}}}\n")

    command = [*shlex.split(args.tool), "--run-record", out / "run.json", args.script, inputs]
    status, lines = run_logged(command, out / "synth.log")
    print("\n".join(line for line in lines if not line.startswith("safe|")))

    problems = [] if status == 0 else [f"exit status {status}"]
    problems += check_log(lines, allowed_warnings=args.allow)
    problems += check_record(out / "run.json", status)
    figures = {}
    summary = out / "summary.txt"
    if summary.is_file():
        for line in summary.read_text().splitlines():
            key, _, value = line.partition(" ")
            figures[key] = value.strip()
    for key in ("report_slack_ps", "total_negative_slack_ps", "area_um2", "cells"):
        if key not in figures:
            problems.append(f"summary lacks {key}")

    # the headline slack is the one with the estimated layout, reports time unbuffered nets
    result = [line for line in lines if "[FLOW-040]" in line]
    met = re.search(r"met with (-?[\d.]+) ps to spare", result[-1]) if result else None
    missed = re.search(r"missed by (-?[\d.]+) ps", result[-1]) if result else None
    if met or missed:
        figures["estimate_slack_ps"] = met.group(1) if met else "-" + missed.group(1)
        with open(summary, "a") as stream:
            stream.write(f"estimate_slack_ps {figures['estimate_slack_ps']}\n")
    else:
        problems.append("no result note with the slack of the estimated layout")
    if problems:
        print("problems:\n  " + "\n  ".join(problems))
        fail("synthesis")
    print(f"slack {figures['estimate_slack_ps']} ps with the estimated layout, "
          f"{figures['report_slack_ps']} ps before buffering, area {figures['area_um2']} um2, "
          f"{figures['cells']} cells")
    if args.netlist_only:
        print("PASS: synthesis wrote the netlist; its timing is judged by a later step")
        return
    if float(figures["estimate_slack_ps"]) < 0:
        fail("timing is not met")
    print("PASS: synthesis meets timing")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tool", required=True)
    parser.add_argument("--top", default="bxw_top")
    commands = parser.add_subparsers(dest="command", required=True)
    elab_parser = commands.add_parser("elab")
    elab_parser.add_argument("--top", default=argparse.SUPPRESS)
    elab_parser.add_argument("build")
    elab_parser.add_argument("file_list")
    elab_parser.add_argument("out")
    synth_parser = commands.add_parser("synth")
    synth_parser.add_argument("--script", required=True)
    synth_parser.add_argument("--top", default=argparse.SUPPRESS)
    synth_parser.add_argument("--allow", action="append", default=[])
    synth_parser.add_argument("--reset", default="rst_ni")
    synth_parser.add_argument("--parameter", action="append", default=[], help="NAME=VALUE of the top")
    synth_parser.add_argument("--threads", type=int, default=0)
    synth_parser.add_argument("--keep", action="append", default=[], help="module kept with the ports of its text")
    synth_parser.add_argument("--netlist-only", action="store_true", help="no verdict on the estimated slack")
    synth_parser.add_argument("file_list")
    synth_parser.add_argument("sdc")
    synth_parser.add_argument("out")
    args = parser.parse_args()
    if args.command == "elab":
        elab(args)
    else:
        synth(args)


if __name__ == "__main__":
    main()
