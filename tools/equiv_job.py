#!/usr/bin/env python3
import argparse
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import gate_flow  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--synth-tool", required=True)
    parser.add_argument("--equiv-tool", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--parameter", action="append", default=[])
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--hints", help="stages folder of synthesis")
    parser.add_argument("--wall", type=int, default=1800)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("file_list")
    parser.add_argument("netlist")
    parser.add_argument("out")
    args = parser.parse_args()

    # the checker refuses inputs in its working folder, so they go one below
    out = Path(args.out).resolve()
    gate_flow.fresh_folder(out)
    inputs = out / "in"
    inputs.mkdir()
    netlist = Path(args.netlist)
    if not netlist.is_file():
        gate_flow.fail(f"netlist {netlist} is missing")
    shutil.copyfile(netlist, inputs / "net.v")
    files, defines, includes = gate_flow.read_list(args.file_list)
    macros = gate_flow.macros_of(files)
    libs = [gate_flow.PLATFORM / "lib" / "NLDM" / name for name in gate_flow.CELL_LIBS]
    for lib in libs:
        if not lib.is_file():
            gate_flow.fail(f"missing library {lib}")

    # reference: the RTL as word-level cells, macros as boxes
    command = [*shlex.split(args.synth_tool), "ref", "--top", args.top, "--ignore-assertions",
               "-o", inputs / "ref.v", "--findings", out / "findings.txt"]
    for define in defines:
        command += ["-D", define]
    for include in includes:
        command += ["-I", include]
    for parameter in args.parameter:
        command += ["-G", parameter]
    for name in macros:
        command += ["--blackbox", name]
    for lib in libs:
        command += ["--lib", lib]
    command += files
    if macros:
        gate_flow.write_macro_stubs(macros, out / "macros.sv")
        command.append(out / "macros.sv")
    status, lines = gate_flow.run_logged(command, out / "ref.log")
    if status != 0:
        print("\n".join(lines[-20:]))
        gate_flow.fail(f"reference of {args.top} not written (exit {status})")
    findings = (out / "findings.txt").read_text().split("\n") if (out / "findings.txt").is_file() else []
    dont_care = any(line.split(" ", 1)[0] in ("x", "undriven", "full_case", "parallel_case")
                    for line in findings if line.strip())

    job = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: [{', '.join(repr(str(lib)) for lib in libs)}]",
        "mode: replace",
        f"golden_x: {'dont_care' if dont_care else 'free'}",
        "coarse_cells: true",
        f"clock: ['{args.clock}']",
        f"report_json: 'report.json'",
        f"budget_wall_s: {args.wall}",
        f"threads: {args.threads}",
    ]
    if args.hints:
        hints = Path(args.hints).resolve()
        if not hints.is_dir():
            gate_flow.fail(f"hints folder {hints} is missing")
        job.append(f"hints: ['{hints}']")
    (out / "job.yaml").write_text("\n".join(job) + "\n")

    # the result file is read by the layout check, and only exit 0 passes
    print("running: " + " ".join([*shlex.split(args.equiv_tool), "--config", "job.yaml"]))
    start = time.monotonic()
    with open(out / "equiv.log", "w") as log:
        result = subprocess.run([*shlex.split(args.equiv_tool), "--config", "job.yaml"], cwd=out,
                                stdout=log, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    verdict = "pass" if result.returncode == 0 else "fail"
    (out / "result.txt").write_text(f"{verdict} exit {result.returncode} seconds {seconds:.0f}\n")
    print("\n".join((out / "equiv.log").read_text().splitlines()[-8:]))
    if result.returncode != 0:
        gate_flow.fail(f"{args.top}: routed netlist not proved equal to the RTL (exit {result.returncode})")
    print(f"PASS: {args.top}: routed netlist equal to the RTL")


if __name__ == "__main__":
    main()
