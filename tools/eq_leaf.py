#!/usr/bin/env python3
"""Prove a leaf module of a netlist equal to its RTL by simulating every input value.

A leaf holds one operator (a squarer, a product by a constant) whose netlist
eqcheck does not meet structurally, and whose inputs are few enough to be
run through in full. The candidate module is renamed to leaf_netlist and run
by Poppy with the cell models beside the RTL module, in the testbench
dv/leaf/tb_<module>.sv, which compares both outputs for every input value
and prints how many it checked. The step passes only on exit 0, no mismatch,
and a count equal to 2 to the power of the candidate's input bits, so a
bench that skips values fails. The folder gets result.txt in the form of
eq_step.py.
"""

import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
MODULE_RE = re.compile(r"^module\s+(\S+)\s*\((.*?)\);(.*?)^endmodule", re.M | re.S)
INPUT_RE = re.compile(r"^\s*input\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);", re.M)
COUNT_RE = re.compile(r"^leaf (\S+): (\d+) values checked of (\d+), (\d+) mismatches$", re.M)
# Most values a bench may run through, so that a leaf with a wide input is refused
MAX_INPUT_BITS = 24


def write_result(folder, name, verdict, seconds, detail):
    detail = " ".join(detail.split())
    line = f"step={name} tool=poppy verdict={verdict} seconds={seconds:.0f} detail={detail}\n"
    (folder / "result.txt").write_text(line)
    print(line, end="")
    return 0 if verdict == "equal" else 1


def leaf_netlist(candidate, folder):
    """The candidate's one module, renamed, and the number of its input bits."""
    found = list(MODULE_RE.finditer(Path(candidate).read_text()))
    if len(found) != 1:
        raise ValueError(f"{candidate} holds {len(found)} modules, not one")
    module = found[0]
    bits = 0
    for match in INPUT_RE.finditer(module.group(3)):
        width = abs(int(match.group(1)) - int(match.group(2))) + 1 if match.group(1) else 1
        bits += width * len([name for name in match.group(3).split(",") if name.strip()])
    if bits == 0:
        raise ValueError(f"{candidate}: the module has no inputs")
    text = module.group(0)
    text = "module leaf_netlist" + text[len("module " + module.group(1)):]
    path = folder / "leaf_netlist.v"
    path.write_text(text + "\n")
    return path, bits


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", required=True, help="the step's name in result.txt")
    parser.add_argument("--dir", required=True, type=Path, help="the folder, made anew")
    parser.add_argument("--module", required=True, help="the RTL module of the leaf")
    parser.add_argument("--candidate", required=True, help="the netlist module alone")
    parser.add_argument("--cell-models", nargs="+", required=True)
    parser.add_argument("--wall", type=int, default=3600, help="budget in seconds")
    args = parser.parse_args()

    args.dir.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    bench = ROOT / "dv" / "leaf" / f"tb_{args.module}.sv"
    sources = [ROOT / "rtl" / "ank_pkg.sv", ROOT / "rtl" / f"{args.module}.sv", bench]
    for path in [Path(args.candidate)] + sources + [Path(model) for model in args.cell_models]:
        if not path.is_file():
            return write_result(args.dir, args.name, "failed", 0, f"{path} is missing")
    try:
        netlist, bits = leaf_netlist(args.candidate, args.dir)
    except (OSError, ValueError) as error:
        return write_result(args.dir, args.name, "failed", 0, str(error))
    if bits > MAX_INPUT_BITS:
        return write_result(args.dir, args.name, "failed", 0,
                            f"{bits} input bits, more than the {MAX_INPUT_BITS} a leaf may have")

    # Zero-delay cells, every register and net from X
    command = ["poppy", "sim", "--timescale", "1ns/10ps", "-nospecify"]
    for model in args.cell_models:
        command += ["-v", model]
    command += [str(netlist)] + [str(path) for path in sources]
    command += ["--top", f"tb_{args.module}"]
    (args.dir / "command.txt").write_text(" ".join(command) + "\n")
    log_path = args.dir / "sim.log"
    try:
        with open(log_path, "w") as log:
            done = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT,
                                  timeout=args.wall)
    except subprocess.TimeoutExpired:
        return write_result(args.dir, args.name, "failed", time.monotonic() - start,
                            f"the simulation did not end within {args.wall} s")
    seconds = time.monotonic() - start

    log = log_path.read_text(errors="replace")
    counts = [match for match in COUNT_RE.finditer(log) if match.group(1) == args.module]
    if len(counts) != 1:
        return write_result(args.dir, args.name, "failed", seconds,
                            f"exit {done.returncode}, no count line of {args.module} (sim.log)")
    checked, total, mismatches = (int(counts[0].group(index)) for index in (2, 3, 4))
    values = 2 ** bits
    summary = f"{checked:,} values of {bits} input bits checked in simulation, {mismatches:,} mismatches"
    if mismatches != 0:
        return write_result(args.dir, args.name, "different", seconds, summary + " (sim.log)")
    if checked != values or total != values:
        return write_result(args.dir, args.name, "failed", seconds,
                            f"{summary}, where the netlist has {values:,} input values")
    if done.returncode != 0:
        return write_result(args.dir, args.name, "failed", seconds,
                            f"{summary}, but the simulator exited {done.returncode} (sim.log)")
    return write_result(args.dir, args.name, "equal", seconds, summary)


if __name__ == "__main__":
    sys.exit(main())
