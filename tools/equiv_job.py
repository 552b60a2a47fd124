#!/usr/bin/env python3
import argparse
import gzip
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import gate_flow  # noqa: E402


def write_reference(args, top, files, defines, includes, macros, libs, out):
    """Writes in/ref.v and in/ref.v.boxes under out, and tells whether the reference holds x."""
    command = [*shlex.split(args.synth_tool), "ref", "--top", top, "--ignore-assertions",
               "-o", out / "in" / "ref.v", "--findings", out / "findings.txt"]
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
        gate_flow.fail(f"reference of {top} not written (exit {status})")
    findings = (out / "findings.txt").read_text().split("\n") if (out / "findings.txt").is_file() else []
    return any(line.split(" ", 1)[0] in ("x", "undriven", "full_case", "parallel_case")
               for line in findings if line.strip())


def copy_hints(stages, boxes, target):
    """Copies the synthesis stages and declares the macros in each stage netlist.

    The stage netlists instantiate the macros without declaring them, and the
    checker reads no stage that names an undefined module, so the ports of the
    boxes are appended to every netlist of the copy.
    """
    target.mkdir()
    declarations = boxes.read_bytes()
    for source in sorted(stages.iterdir()):
        if not source.is_file():
            continue
        destination = target / source.name
        if source.suffix != ".v":
            shutil.copyfile(source, destination)
            continue
        with open(source, "rb") as stream:
            packed = stream.read(2) == b"\x1f\x8b"
        if packed:
            with gzip.open(source, "rb") as reader, gzip.open(destination, "wb", compresslevel=1) as writer:
                shutil.copyfileobj(reader, writer)
                writer.write(b"\n" + declarations)
        else:
            with open(source, "rb") as reader, open(destination, "wb") as writer:
                shutil.copyfileobj(reader, writer)
                writer.write(b"\n" + declarations)


def run_check(args, top, out, libs, dont_care, hints=None):
    """Writes the job file in out and runs the checker there; gives exit status and seconds."""
    job = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{top}'",
        f"verilog_design2_top: '{top}'",
        f"liberty_files: [{', '.join(repr(str(lib)) for lib in libs)}]",
        "mode: replace",
        f"golden_x: {'dont_care' if dont_care else 'free'}",
        "coarse_cells: true",
        f"clock: ['{args.clock}']",
        "report_json: 'report.json'",
        f"budget_wall_s: {args.wall}",
        f"threads: {args.threads}",
    ]
    if hints:
        job.append(f"hints: ['{hints}']")
    (out / "job.yaml").write_text("\n".join(job) + "\n")

    print(f"running in {out}: " + " ".join([*shlex.split(args.equiv_tool), "--config", "job.yaml"]))
    start = time.monotonic()
    with open(out / "equiv.log", "w") as log:
        result = subprocess.run([*shlex.split(args.equiv_tool), "--config", "job.yaml"], cwd=out,
                                stdout=log, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    print("\n".join((out / "equiv.log").read_text().splitlines()[-8:]))
    return result.returncode, seconds


def defining_file(files, module):
    pattern = re.compile(rf"^\s*module\s+{re.escape(module)}\b", re.M)
    found = [f for f in files if pattern.search(Path(f).read_text())]
    if len(found) != 1:
        gate_flow.fail(f"module {module} is defined in {len(found)} files of the list, not in one")
    return found[0]


def prove_apart(args, module, files, defines, includes, libs, out):
    """Synthesizes one module alone and proves its netlist equal to its RTL.

    Gives the netlist, which then stands in the reference of the block. A
    synchronizer is checked this way, because its flip-flops drive the clears
    of the block and the checker pairs such a flip-flop only with a register of
    the golden that stores the same value. The flip-flops with a clear in the
    libraries store the complement, so the golden of the block takes the
    synchronizer in gates, as the netlist has it.
    """
    out.mkdir(parents=True)
    (out / "in").mkdir()
    command = [*shlex.split(args.synth_tool), "--top", module, "--ignore-assertions",
               "-o", out / "in" / "net.v"]
    for define in defines:
        command += ["-D", define]
    for include in includes:
        command += ["-I", include]
    for lib in libs:
        command += ["--lib", lib]
    command.append(defining_file(files, module))
    status, lines = gate_flow.run_logged(command, out / "synth.log")
    if status != 0:
        print("\n".join(lines[-20:]))
        gate_flow.fail(f"netlist of {module} not written (exit {status})")
    dont_care = write_reference(args, module, [defining_file(files, module)], defines, includes, [], libs, out)
    status, seconds = run_check(args, module, out, libs, dont_care)
    verdict = "pass" if status == 0 else "fail"
    (out / "result.txt").write_text(f"{verdict} exit {status} seconds {seconds:.0f}\n")
    return out / "in" / "net.v", status, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--synth-tool", required=True)
    parser.add_argument("--equiv-tool", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--parameter", action="append", default=[])
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--hints", help="stages folder of synthesis")
    parser.add_argument("--apart", action="append", default=[],
                        help="module without parameters proved alone, whose netlist stands in the reference")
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
    files, defines, includes = gate_flow.read_list(args.file_list)
    macros = gate_flow.macros_of(files)
    libs = [gate_flow.PLATFORM / "lib" / "NLDM" / name for name in gate_flow.CELL_LIBS]
    for lib in libs:
        if not lib.is_file():
            gate_flow.fail(f"missing library {lib}")

    # modules proved alone
    seconds = 0.0
    failed = None
    for module in args.apart:
        module_netlist, status, module_seconds = prove_apart(args, module, files, defines, includes, libs,
                                                             out / "apart" / module)
        seconds += module_seconds
        if status != 0:
            failed = failed or status
            print(f"FAIL: {module}: netlist not proved equal to the RTL (exit {status})")
        files = [f for f in files if f != defining_file(files, module)] + [str(module_netlist)]
    if failed is not None:
        (out / "result.txt").write_text(f"fail exit {failed} seconds {seconds:.0f}\n")
        gate_flow.fail(f"{args.top}: a module proved alone is not equal to its RTL")

    # reference: the RTL as word-level cells, macros as boxes
    shutil.copyfile(netlist, inputs / "net.v")
    dont_care = write_reference(args, args.top, files, defines, includes, macros, libs, out)

    hints = None
    if args.hints:
        stages = Path(args.hints).resolve()
        if not stages.is_dir():
            gate_flow.fail(f"hints folder {stages} is missing")
        hints = out / "hints"
        copy_hints(stages, inputs / "ref.v.boxes", hints)

    # the result file is read by the layout check, and only exit 0 passes
    status, block_seconds = run_check(args, args.top, out, libs, dont_care, hints)
    seconds += block_seconds
    verdict = "pass" if status == 0 else "fail"
    (out / "result.txt").write_text(f"{verdict} exit {status} seconds {seconds:.0f}\n")
    if status != 0:
        gate_flow.fail(f"{args.top}: routed netlist not proved equal to the RTL (exit {status})")
    print(f"PASS: {args.top}: routed netlist equal to the RTL")


if __name__ == "__main__":
    main()
