#!/usr/bin/env python3
"""Run one equivalence step of make pnr and write its verdict.

The step proves a candidate netlist against a golden design, with eqcheck or,
for a gate-to-gate step, with yosys-abc's dsec on AIGER files that Yosys writes
(gate_aig.tcl). Its folder gets the job, the inputs below it, the logs and
result.txt, a line of key=value words that syn/pnr_report.py reads. Only a
proof of equivalence exits 0: a difference, an undecided or timed-out search,
a missing input or an unreadable report each exit 1.
"""

import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

TOOLS_DIR = Path(__file__).resolve().parent
# Time that a tool may run past its own budget before it is stopped
GRACE_S = 300


def write_result(folder, name, tool, verdict, seconds, detail):
    detail = " ".join(detail.split())
    line = f"step={name} tool={tool} verdict={verdict} seconds={seconds:.0f} detail={detail}\n"
    (folder / "result.txt").write_text(line)
    print(line, end="")
    return 0 if verdict == "equal" else 1


def copy_inputs(folder, args):
    """eqcheck refuses inputs in its working folder, so they go one folder below."""
    inputs = folder / "in"
    inputs.mkdir(parents=True)
    for source in [args.golden, args.candidate] + ([args.boxes] if args.boxes else []):
        if not Path(source).is_file():
            raise FileNotFoundError(f"{source} is missing")
    shutil.copy(args.golden, inputs / "golden.v")
    shutil.copy(args.candidate, inputs / "candidate.v")
    if args.boxes:
        shutil.copy(args.boxes, inputs / "golden.v.boxes")
    if args.hints:
        if not Path(args.hints).is_dir():
            raise FileNotFoundError(f"{args.hints} is missing")
        shutil.copytree(args.hints, inputs / "hints")


def quoted_list(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def claim_lines(top, candidate_top, libs, clock, boxes, hints, settings):
    """The lines of a job that decide its claim; threads and budgets follow them."""
    golden = ["in/golden.v"] + (["in/golden.v.boxes"] if boxes else [])
    candidate = ["in/candidate.v"] + (["in/golden.v.boxes"] if boxes else [])
    lines = [
        "input_paths:",
        f"  - {quoted_list(golden)}",
        f"  - {quoted_list(candidate)}",
        f"verilog_design1_top: '{top}'",
        f"verilog_design2_top: '{candidate_top or top}'",
        f"liberty_files: {quoted_list(libs)}",
        f"clock: {quoted_list(clock)}",
    ]
    if hints:
        lines.append("hints: ['in/hints']")
    return lines + list(settings)


def run_eqcheck(folder, args):
    for library in args.libs:
        if not Path(library).is_file():
            raise FileNotFoundError(f"{library} is missing")
    lines = claim_lines(args.top, args.candidate_top, args.libs, args.clock, args.boxes,
                        args.hints, args.set)
    lines += [
        f"threads: {args.threads}",
        f"budget_wall_s: {args.wall}",
        f"budget_rss_gb: {args.rss}",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
    ]
    (folder / "job.yaml").write_text("\n".join(lines) + "\n")

    with open(folder / "run.log", "w") as log:
        try:
            process = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=folder,
                                     stdout=log, stderr=subprocess.STDOUT,
                                     timeout=args.wall + GRACE_S)
        except subprocess.TimeoutExpired:
            return "undecided", f"stopped after {args.wall + GRACE_S} s"
    report_path = folder / "report.json"
    if not report_path.is_file():
        return "failed", f"exit {process.returncode} and no report"
    report = json.loads(report_path.read_text())
    verdict = report.get("verdict")
    claim = report.get("claim") or report.get("why") or ""
    if args.hints:
        claim += f"; hints: {report.get('hints') or 'no word on them'}"
    if process.returncode == 0 and verdict == "EQUIVALENT" and report.get("exit_code") == 0:
        return "equal", claim
    if process.returncode == 1:
        points = [str(difference.get("golden", "?"))
                  for difference in report.get("comparison", {}).get("differences", [])]
        return "different", f"{verdict} at {', '.join(points[:4])}: {claim}"
    if process.returncode == 2:
        return "undecided", f"{verdict}: {claim}{open_points(report)}"
    return "failed", f"exit {process.returncode}, {verdict}: {claim}"


def open_points(report):
    """Compare points that a search left open, as counts and the first names."""
    words = []
    for design in report.get("designs", [])[:1]:
        points = design.get("compare_points", {})
        if points.get("open"):
            words.append(f"{points['open']} of {points.get('collected', '?')} compare points open")
    comparison = report.get("comparison", {})
    for key, value in comparison.items():
        if "open" in key and isinstance(value, list) and value:
            names = [str(item.get("golden", item)) if isinstance(item, dict) else str(item)
                     for item in value]
            words.append(f"open: {', '.join(names[:8])}" + (" .." if len(names) > 8 else ""))
    if not words and "compare_points_compared" in comparison:
        words.append(f"{comparison['compare_points_compared']} of "
                     f"{comparison.get('compare_points_comparable', '?')} compare points decided")
    return "; " + "; ".join(words) if words else ""


def run_dsec(folder, args):
    """Both netlists to AIGER, then dsec with inputs and outputs paired by name."""
    environment = dict(os.environ, TMPDIR="/tmp",
                       GATE_AIG_TOP=args.top,
                       GATE_AIG_CELL_LIBS=" ".join(args.cell_libs),
                       GATE_AIG_MACRO_LIBS=" ".join(args.macro_libs))
    for library in args.cell_libs + args.macro_libs:
        if not Path(library).is_file():
            raise FileNotFoundError(f"{library} is missing")
    start = time.monotonic()
    converters = []
    for side in ("golden", "candidate"):
        side_environment = dict(environment, GATE_AIG_NETLIST=f"in/{side}.v",
                                GATE_AIG_OUT=f"{side}.aig")
        converters.append(subprocess.Popen(
            ["yosys", "-q", "-l", f"{side}_aig.log", "-c", str(TOOLS_DIR / "gate_aig.tcl")],
            cwd=folder, env=side_environment,
            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT))
    for converter in converters:
        remaining = max(1, args.wall - (time.monotonic() - start))
        try:
            converter.wait(timeout=remaining)
        except subprocess.TimeoutExpired:
            for other in converters:
                other.kill()
            return "undecided", "the AIGER files were not written in time"
    if any(converter.returncode != 0 for converter in converters):
        return "failed", "Yosys could not write the AIGER files (see *_aig.log)"

    remaining = max(60, int(args.wall - (time.monotonic() - start)))
    with open(folder / "dsec.log", "w") as log:
        try:
            subprocess.run(["yosys-abc", "-c", f"dsec -v -T {remaining} golden.aig candidate.aig"],
                           cwd=folder, env=environment, stdout=log, stderr=subprocess.STDOUT,
                           timeout=remaining + GRACE_S)
        except subprocess.TimeoutExpired:
            return "undecided", f"stopped after {remaining + GRACE_S} s"
    text = (folder / "dsec.log").read_text()
    if re.search(r"^Networks are equivalent", text, re.MULTILINE):
        registers = re.findall(r"Latches =\s*(\d+)", text)
        return "equal", f"sequentially equivalent from the all-zero state, " \
                        f"{registers[0] if registers else '?'} latches"
    if "NOT EQUIVALENT" in text:
        return "different", "dsec found a difference (dsec.log)"
    if "UNDECIDED" in text:
        return "undecided", "dsec left the networks undecided"
    return "failed", "no verdict in dsec.log"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", required=True, help="step name for the result line")
    parser.add_argument("--dir", required=True, type=Path, help="the step's folder, made anew")
    parser.add_argument("--engine", choices=("eqcheck", "dsec"), default="eqcheck")
    parser.add_argument("--top", required=True)
    parser.add_argument("--candidate-top", help="top of the candidate, if not that of the golden")
    parser.add_argument("--golden", required=True)
    parser.add_argument("--candidate", required=True)
    parser.add_argument("--boxes", help="black-box list of the golden (eqcheck)")
    parser.add_argument("--hints", help="stages folder of synthesis (eqcheck)")
    parser.add_argument("--libs", nargs="*", default=[], help="Liberty files (eqcheck)")
    parser.add_argument("--cell-libs", nargs="*", default=[], help="cell Liberty files (dsec)")
    parser.add_argument("--macro-libs", nargs="*", default=[], help="macro Liberty files (dsec)")
    parser.add_argument("--clock", nargs="+", default=["i_clk"])
    parser.add_argument("--set", action="append", default=[],
                        help="one more line of the eqcheck job, such as 'mode: replace'")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--wall", type=int, default=3600, help="budget in seconds")
    parser.add_argument("--rss", type=float, default=8, help="memory budget in GB")
    args = parser.parse_args()

    folder = args.dir.resolve()
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    start = time.monotonic()
    try:
        copy_inputs(folder, args)
        if args.engine == "eqcheck":
            verdict, detail = run_eqcheck(folder, args)
        else:
            verdict, detail = run_dsec(folder, args)
    except (OSError, ValueError, json.JSONDecodeError) as error:
        verdict, detail = "failed", str(error)
    return write_result(folder, args.name, args.engine, verdict, time.monotonic() - start, detail)


if __name__ == "__main__":
    sys.exit(main())
