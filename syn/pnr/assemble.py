#!/usr/bin/env python3
import argparse
import os
import re
import shlex
import subprocess
import sys
from pathlib import Path

FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
LIB_DIR = FLOW_HOME / "platforms" / "asap7" / "lib" / "NLDM"
CORNER_LIBS = {
    "WC": ["AO_RVT_SS_nldm_211120.lib.gz", "INVBUF_RVT_SS_nldm_220122.lib.gz", "OA_RVT_SS_nldm_211120.lib.gz",
           "SEQ_RVT_SS_nldm_220123.lib", "SIMPLE_RVT_SS_nldm_211120.lib.gz"],
    "BC": ["AO_RVT_FF_nldm_211120.lib.gz", "INVBUF_RVT_FF_nldm_220122.lib.gz", "OA_RVT_FF_nldm_211120.lib.gz",
           "SEQ_RVT_FF_nldm_220123.lib", "SIMPLE_RVT_FF_nldm_211120.lib.gz"],
}
MACRO_NAME = re.compile(r"\b(fakeram7_\d+x\d+|fakeregfile_\d+x\d+)\b")
MODULE = re.compile(r"^module (\w+)\s*\(.*?^endmodule\s*$", re.M | re.S)
INSERTION = re.compile(r"^insertion_ps (\S+) (-?[\d.]+) (-?[\d.]+)$")
SLACK = re.compile(r"^(setup|hold)_slack_ps (\w+) (-?[\d.]+)$")
PATH = re.compile(r"^(setup|hold)_path (\w+) (-?[\d.]+) (\S+) (\S+)$")


def split_modules(netlist, out_dir):
    """One file per module of the synthesized top, so that a routed unit can take the place of its module."""
    files = {}
    for match in MODULE.finditer(netlist.read_text()):
        path = out_dir / f"{match.group(1)}.v"
        path.write_text(match.group(0) + "\n")
        files[match.group(1)] = path
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="layout build folder with one folder per unit")
    parser.add_argument("--units", required=True, help="units that bxw_top instantiates as u_<unit>")
    parser.add_argument("--standins", default="", help="units timed from their synthesized module")
    parser.add_argument("--sta", required=True, help="command that runs an OpenROAD Tcl script")
    parser.add_argument("--sdc", required=True)
    args = parser.parse_args()

    build = Path(args.build).resolve()
    top_dir = build / "top"
    problems = []
    netlist = top_dir / "synth" / "bxw_top.v"
    if not netlist.is_file():
        print(f"FAIL: the synthesized top {netlist} is missing")
        return 1
    module_dir = top_dir / "modules"
    module_dir.mkdir(exist_ok=True)
    modules = split_modules(netlist, module_dir)
    if "bxw_top" not in modules:
        print(f"FAIL: {netlist} holds no module bxw_top")
        return 1

    units = args.units.split()
    standins = set(args.standins.split())
    entries, sources = [], []
    for unit in units:
        module = f"bxw_{unit}"
        results = build / unit / "results" / "asap7" / unit / "base"
        if unit in standins:
            if module not in modules:
                problems.append(f"{unit}: no module {module} in {netlist}")
                continue
            entries += [f"u_{unit}", str(modules[module]), "-"]
            sources.append(f"{unit}: synthesized module, no parasitics, clock balanced as the others")
            continue
        routed, parasitics = results / "6_final.v", results / "6_final.spef"
        for path in (routed, parasitics):
            if not path.is_file():
                problems.append(f"{unit}: {path} is missing")
        entries += [f"u_{unit}", str(routed), str(parasitics)]
        sources.append(f"{unit}: routed netlist with its parasitics")
    extra = set(modules) - {f"bxw_{unit}" for unit in units} - {"bxw_top"}
    if extra:
        problems.append(f"modules of the top that are not units: {' '.join(sorted(extra))}")
    if problems:
        print("\n".join(f"  {problem}" for problem in problems))
        print("FAIL: the assembled small build is not complete")
        return 1

    text = "".join(Path(entry).read_text() for entry in entries[1::3] + [str(modules["bxw_top"])])
    macros = sorted(set(MACRO_NAME.findall(text)))
    print("\n".join(sources))

    figures, paths = {}, []
    for corner, libs in CORNER_LIBS.items():
        report = top_dir / f"timing_{corner}.txt"
        report.unlink(missing_ok=True)
        env = dict(os.environ, CORNER=corner, SDC_FILE=str(Path(args.sdc).resolve()), REPORT=str(report),
                   STANDINS=" ".join(f"u_{unit}" for unit in units if unit in standins),
                   TOP_NETLIST=str(modules["bxw_top"]), UNITS=" ".join(entries),
                   LIBS=" ".join(str(LIB_DIR / f"asap7sc7p5t_{lib}") for lib in libs)
                   + "".join(f" {LIB_DIR / macro}.lib" for macro in macros))
        log = top_dir / f"timing_{corner}.log"
        with open(log, "w") as stream:
            status = subprocess.run(shlex.split(args.sta) + [str(Path(__file__).with_name("assemble.tcl"))],
                                    env=env, stdout=stream, stderr=subprocess.STDOUT).returncode
        if status != 0:
            problems.append(f"{corner}: timing exited with {status}, see {log}")
        if not report.is_file():
            problems.append(f"{corner}: no report {report}")
            continue
        for line in report.read_text().splitlines():
            if match := SLACK.match(line):
                figures[(match.group(1), match.group(2))] = float(match.group(3))
            elif match := PATH.match(line):
                paths.append(match.groups())
            elif match := INSERTION.match(line):
                print(f"{corner} {match.group(1)}: median insertion {match.group(2)} ps, "
                      f"balanced by {match.group(3)} ps")
            else:
                problems.append(f"{report}: unparsed line: {line}")
    for check in ("setup", "hold"):
        for corner in CORNER_LIBS:
            if (check, corner) not in figures:
                problems.append(f"no {check} slack at {corner}")
            elif figures[(check, corner)] < 0:
                problems.append(f"negative {check} slack at {corner}: {figures[(check, corner)]} ps")
    for check, corner, slack, start, end in paths:
        if float(slack) < 0:
            print(f"{check} {corner} {slack:>8s} {start} -> {end}")
    print("".join(f"{check}_{corner} {figures.get((check, corner), 'none')} "
                  for corner in CORNER_LIBS for check in ("setup", "hold")))
    if problems:
        print("\n".join(f"  {problem}" for problem in problems))
        print("FAIL: assembled small build")
        return 1
    print("PASS: the assembled small build meets setup and hold at WC and BC")
    return 0


if __name__ == "__main__":
    sys.exit(main())
