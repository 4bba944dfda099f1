#!/usr/bin/env python3
"""Prove a hierarchical netlist equal to the RTL, one kept module at a time.

Synthesis keeps the units of a block as modules with the ports of the text
(synth.tcl with SYNTH_KEEP_MODULES). Each module of the netlist, the top
included, is proved against a reference of its own RTL in which the units
below it are boxes, so a proof covers only the logic between its unit ports.
The references come from unit_ref.tcl, which names each box by its module
and parameters; the netlist's instances of units are renamed to those box
names by instance name, and each unit module of the netlist is then proved
against the RTL module and parameters of the box it stands for. Every step
runs through eq_step.py, and the block passes only if every step is proved.

A leaf (--leaves) is a kept module that holds one operator on few input bits,
such as a squarer, whose netlist eqcheck does not meet structurally. Its step
runs eq_leaf.py instead, which simulates the netlist module against its RTL
for every input value. The modules above a leaf are proved with it as a box,
as for any other unit.

The folder gets refs/ (references), one folder per step with eq_step.py's
result.txt, units.txt with a row per step, and result.txt with one line for
the whole block that syn/pnr_report.py reads. With --reuse, a step whose
reference, candidate, boxes and job lines are byte for byte those of a step
that passed in the given earlier folder, under the same eqcheck, takes that
proof over instead of running again. The hints line and the hints themselves
are left out of that match, with or without hints on either side.

With --only, the whole plan is written but only the named steps run, each
named by its netlist module or by its RTL module with parameters after @
(ank_qrd_stage@STAGE=0), so one module can be tried again on its own.
With --own-stages each step that runs takes as hints the stages of its RTL
module synthesized alone, with the same boxes (unit_stages.tcl), and with
--own-stages-for only the steps of the RTL modules named. That synthesis
runs within the step's wall budget. eqcheck believes nothing in hints, so the
claim stays that of the step.

Under make -j the steps share the cores with the other recipes of that make:
a step runs on the slot that make gave this recipe or on a token of make's
jobserver, taken before it starts and given back when it ends, and the steps
start in their order as slots come free.
"""

import argparse
import json
import os
import re
import select
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TOOLS_DIR = Path(__file__).resolve().parent
sys.path.insert(0, str(TOOLS_DIR))
import eq_step  # noqa: E402

MODULE_RE = re.compile(r"^module\s+(\S+)\s*\((.*?)\);(.*?)^endmodule", re.M | re.S)
INSTANCE_RE = re.compile(r"^(\s*)(\S+)(\s+)(\\\S+|\w+)(\s*\()", re.M)
BOX_COMMENT_RE = re.compile(r"^// (\S+): (\S+) #\((.*)\)$", re.M)
PARAMETER_RE = re.compile(r"\.(\w+)\((\d+)'([bhd])([0-9a-fA-F_xz]+)\)")
RESULT_RE = re.compile(r"^step=(\S+) tool=(\S+) verdict=(\S+) seconds=(\d+) detail=(.*)$")
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "reg", "supply0", "supply1"}


class PlanError(Exception):
    pass


def read_modules(path):
    """Modules of a netlist: name to (text, instances as (type, name))."""
    modules = {}
    for match in MODULE_RE.finditer(Path(path).read_text()):
        instances = [(found.group(2), found.group(4))
                     for found in INSTANCE_RE.finditer(match.group(3))
                     if found.group(2) not in KEYWORDS]
        modules[match.group(1)] = (match.group(0), instances)
    return modules


def parameter_value(width, base, digits):
    digits = digits.replace("_", "")
    if re.search(r"[xz]", digits):
        raise PlanError(f"parameter value {width}'{base}{digits} is not a number")
    return str(int(digits, {"b": 2, "h": 16, "d": 10}[base]))


def read_boxes(boxes_path):
    """Box name to (module, parameters), from the comments of a .boxes file for
    a box with parameters, and from its name for one without."""
    text = Path(boxes_path).read_text()
    boxes = {name: (name, []) for name in re.findall(r"^module\s+(\w+)\s*\(", text, re.M)}
    for match in BOX_COMMENT_RE.finditer(text):
        parameters = [f"{name}={parameter_value(width, base, digits)}"
                      for name, width, base, digits in PARAMETER_RE.findall(match.group(3))]
        boxes[match.group(1)] = (match.group(2), parameters)
    return boxes


def module_ports(text):
    header = re.match(r"module\s+\S+\s*\((.*?)\);", text, re.S)
    return {word.strip().lstrip("\\") for word in header.group(1).split(",")}


class Planner:
    """Writes the references and candidates of every step of one block."""

    def __init__(self, args):
        self.args = args
        self.netlist = read_modules(args.netlist)
        self.refs = args.dir / "refs"
        self.refs.mkdir(parents=True)
        self.written = {}
        self.steps = {}

    def reference(self, module, parameters):
        """Reference of a module with the units as boxes, written once per parameter set."""
        key = (module, tuple(parameters))
        if key in self.written:
            return self.written[key]
        name = module + ("__" + "_".join(p.replace("=", "") for p in parameters) if parameters else "")
        path = self.refs / f"{name}.v"
        command = ["gatesyn", str(TOOLS_DIR / "unit_ref.tcl"), module, str(path),
                   " ".join(self.args.units)] + list(parameters)
        with open(self.refs / f"{name}.log", "w") as log:
            done = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
        if done.returncode != 0 or not path.is_file():
            raise PlanError(f"no reference of {module} {' '.join(parameters)} ({path.name}.log)")
        boxes_path = Path(f"{path}.boxes")
        if not boxes_path.is_file():
            boxes_path.write_text("")
        self.written[key] = (path, boxes_path)
        return self.written[key]

    def plan(self, netlist_module, module, parameters):
        """One step for a netlist module, then the steps of the units below it."""
        if netlist_module in self.steps:
            known = self.steps[netlist_module]
            if (known["module"], known["parameters"]) != (module, parameters):
                raise PlanError(f"{netlist_module} stands for {known['module']} and for {module}")
            return
        if netlist_module not in self.netlist:
            raise PlanError(f"the netlist has no module {netlist_module}")
        reference, boxes_path = self.reference(module, parameters)
        reference_text = reference.read_text()
        boxes = read_boxes(boxes_path)
        instance_box = {name: kind for kind, name in
                        (match.group(2, 4) for match in INSTANCE_RE.finditer(reference_text))
                        if kind in boxes}

        text, instances = self.netlist[netlist_module]
        leaf = module in self.args.leaves
        if leaf and parameters:
            raise PlanError(f"{netlist_module}: the leaf {module} has parameters")
        children = []
        for kind, name in instances:
            if kind not in self.netlist:
                continue
            if name not in instance_box:
                raise PlanError(f"{netlist_module}: the reference has no box for instance {name}")
            children.append((kind, name, instance_box[name]))
        if leaf and children:
            raise PlanError(f"{netlist_module}: the leaf {module} holds units")
        missing = set(instance_box) - {name for _, name, _ in children}
        if missing:
            raise PlanError(f"{netlist_module}: no unit instance for the boxes of "
                            f"{', '.join(sorted(missing)[:4])}")

        # The candidate is the module alone, its unit instances renamed to the boxes
        renamed = {name: box for _, name, box in children}

        def rename(match):
            if match.group(4) in renamed and match.group(2) in self.netlist:
                return (match.group(1) + renamed[match.group(4)] + match.group(3)
                        + match.group(4) + match.group(5))
            return match.group(0)

        step_dir = self.refs / netlist_module.replace("$", "_")
        step_dir.mkdir()
        candidate = step_dir / "candidate.v"
        candidate.write_text(INSTANCE_RE.sub(rename, text) + "\n")
        cells = sum(1 for kind, _ in instances if kind not in self.netlist)
        self.steps[netlist_module] = {
            "name": netlist_module, "module": module, "parameters": parameters,
            "golden": reference, "boxes": boxes_path, "candidate": candidate,
            "ports": module_ports(text), "cells": cells, "units": len(children), "leaf": leaf}

        for kind, _, box in children:
            self.plan(kind, *boxes[box])


def settings_for(step, settings, clock):
    """The job's lines and clocks, without a reset or clock that the module lacks."""
    reset_ports = [match.group(1) for match in
                   (re.match(r"reset:\s*\{\s*(\w+)\s*:", line) for line in settings) if match]
    has_reset = all(port in step["ports"] for port in reset_ports)
    lines = [line for line in settings
             if has_reset or not (line.startswith("reset:") or line.startswith("reset_cycles:"))]
    clocks = [name for name in clock if name in step["ports"]]
    return lines, clocks


def same_bytes(first, second):
    return Path(first).is_file() and Path(second).is_file() \
        and Path(first).read_bytes() == Path(second).read_bytes()


def reused(step, args, folder, settings, clocks):
    """The previous run's proof of a step whose inputs and claim are unchanged. Hints
    only guide the search, so their line and folder are left out of the match."""
    if not args.reuse:
        return None
    previous = args.reuse / folder.name
    result = previous / "result.txt"
    match = RESULT_RE.match(result.read_text().strip()) if result.is_file() else None
    if not match or match.group(3) != "equal":
        return None
    inputs = previous / "in"
    if not (same_bytes(inputs / "golden.v", step["golden"])
            and same_bytes(inputs / "candidate.v", step["candidate"])
            and same_bytes(inputs / "golden.v.boxes", step["boxes"])):
        return None
    expected = eq_step.claim_lines(step["module"], step["name"], args.libs, clocks, True, None,
                                   settings)
    kept = [line for line in (previous / "job.yaml").read_text().splitlines()
            if not line.startswith(("threads:", "budget_", "report_json:", "log_file:", "hints:"))]
    if kept != expected:
        return None
    try:
        version = json.loads((previous / "report.json").read_text())["tool"]["version"]
    except (OSError, ValueError, KeyError):
        return None
    if version != args.eqcheck_version:
        return None
    shutil.copytree(previous, folder)
    return dict(step, verdict="equal", seconds=int(match.group(4)),
                detail="the proof of the previous run, whose inputs and job were the same: "
                       + match.group(5))


class Slots:
    """Slots for steps: the recipe's own, then tokens of make's jobserver."""

    def __init__(self):
        self.lock = threading.Lock()
        self.own_free = True
        self.read_fd = self.write_fd = None
        flags = os.environ.get("MAKEFLAGS", "")
        fifo = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        pipe = re.search(r"--jobserver-auth=(\d+),(\d+)", flags)
        try:
            if fifo:
                self.read_fd = self.write_fd = os.open(fifo.group(1), os.O_RDWR | os.O_NONBLOCK)
            elif pipe:
                for descriptor in pipe.groups():
                    os.fstat(int(descriptor))
                self.read_fd, self.write_fd = int(pipe.group(1)), int(pipe.group(2))
                os.set_blocking(self.read_fd, False)
        except OSError:
            self.read_fd = self.write_fd = None

    def take(self):
        """The own slot if it is free, else the first token that make hands out."""
        while True:
            with self.lock:
                if self.own_free or self.read_fd is None:
                    self.own_free = False
                    return b""
            readable, _, _ = select.select([self.read_fd], [], [], 1.0)
            if readable:
                try:
                    token = os.read(self.read_fd, 1)
                except BlockingIOError:
                    continue
                if token:
                    return token

    def give(self, token):
        if token:
            os.write(self.write_fd, token)
        else:
            with self.lock:
                self.own_free = True


def own_stages(step, args, threads):
    """Stages of the step's RTL module synthesized alone, or None if synthesis fails.
    The synthesis runs within the step's wall budget."""
    folder = args.dir / "stages" / step["name"].replace("$", "_")
    folder.mkdir(parents=True)
    command = ["gatesyn", str(TOOLS_DIR / "unit_stages.tcl"), step["module"], str(folder),
               " ".join(args.units)] + list(step["parameters"])
    with open(folder / "synth.log", "w") as log:
        try:
            done = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                  env=dict(os.environ, SYNTH_THREADS=str(threads)),
                                  timeout=args.wall)
        except subprocess.TimeoutExpired:
            log.write(f"\nstopped at the step's wall budget of {args.wall} s\n")
            return None
    stages = folder / "stages"
    if done.returncode != 0 or not (stages / "hints.lec").is_file():
        return None
    return stages


def takes_own_stages(step, args):
    return args.own_stages or step["module"] in args.own_stages_for


def run_leaf(step, args, folder):
    """Every input value of a leaf's netlist module against its RTL, in simulation."""
    command = [sys.executable, str(TOOLS_DIR / "eq_leaf.py"), "--name", step["name"],
               "--dir", str(folder), "--module", step["module"],
               "--candidate", str(step["candidate"]), "--wall", str(args.wall),
               "--cell-models", *args.cell_models]
    with open(args.dir / f"{step['name'].replace('$', '_')}.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    result = folder / "result.txt"
    match = RESULT_RE.match(result.read_text().strip()) if result.is_file() else None
    if not match:
        return dict(step, verdict="failed", seconds=0, detail="no result line")
    return dict(step, verdict=match.group(3), seconds=int(match.group(4)), detail=match.group(5))


def run_step(step, args, threads, rss):
    folder = args.dir / step["name"].replace("$", "_")
    if step["leaf"]:
        return run_leaf(step, args, folder)
    settings, clocks = settings_for(step, args.set, args.clock)
    earlier = reused(step, args, folder, settings, clocks)
    if earlier:
        return earlier
    hints = stages = None
    start = time.monotonic()
    if args.hints and step["units"] == 0 and step["name"] == args.top:
        hints = args.hints
    elif takes_own_stages(step, args):
        hints = stages = own_stages(step, args, threads)
        if stages is None:
            return dict(step, verdict="failed", seconds=round(time.monotonic() - start),
                        detail=f"no stages of {step['module']} alone (stages/*/synth.log)")
    synthesis = time.monotonic() - start
    command = [sys.executable, str(TOOLS_DIR / "eq_step.py"),
               "--name", step["name"], "--dir", str(folder),
               "--top", step["module"], "--candidate-top", step["name"],
               "--golden", str(step["golden"]), "--boxes", str(step["boxes"]),
               "--candidate", str(step["candidate"]),
               "--libs", *args.libs, "--threads", str(threads),
               "--wall", str(max(1, int(args.wall - synthesis))), "--rss", str(rss)]
    if clocks:
        command += ["--clock", *clocks]
    if hints:
        command += ["--hints", str(hints)]
    for line in settings:
        command += ["--set", line]
    with open(args.dir / f"{step['name'].replace('$', '_')}.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)

    # The step's folder keeps its own copy of the stages
    if stages:
        shutil.rmtree(stages, ignore_errors=True)
    result = folder / "result.txt"
    match = RESULT_RE.match(result.read_text().strip()) if result.is_file() else None
    if not match:
        return dict(step, verdict="failed", seconds=round(time.monotonic() - start),
                    detail="no result line")
    return dict(step, verdict=match.group(3), seconds=round(synthesis) + int(match.group(4)),
                detail=match.group(5))


def selected(step, name):
    """A step named by its netlist module, or by its RTL module and some parameters."""
    if name == step["name"]:
        return True
    module, *parameters = name.split("@")
    return module == step["module"] and set(parameters) <= set(step["parameters"])


def write_table(path, results):
    header = ["step", "module", "parameters", "cells", "units", "verdict", "seconds", "detail"]
    rows = [[r["name"], r["module"], " ".join(r["parameters"]) or "-", str(r["cells"]),
             str(r["units"]), r["verdict"], str(r["seconds"]), r["detail"]] for r in results]
    with open(path, "w") as table:
        table.write("\t".join(header) + "\n")
        for row in rows:
            table.write("\t".join(row) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="netlist with the units kept")
    parser.add_argument("--top", required=True)
    parser.add_argument("--params", nargs="*", default=[], help="NAME=VALUE of the top")
    parser.add_argument("--units", nargs="*", default=[], help="modules kept by synthesis")
    parser.add_argument("--dir", required=True, type=Path, help="the folder, made anew")
    parser.add_argument("--libs", nargs="+", required=True)
    parser.add_argument("--clock", nargs="+", default=["i_clk"])
    parser.add_argument("--hints", help="stages of synthesis, for a block without units")
    parser.add_argument("--set", action="append", default=[], help="a line of every job")
    parser.add_argument("--leaves", nargs="*", default=[],
                        help="units proved by simulating every input value (eq_leaf.py)")
    parser.add_argument("--cell-models", nargs="*", default=[],
                        help="simulation models of the cells, for the leaves")
    parser.add_argument("--threads", type=int, default=2, help="threads in all")
    parser.add_argument("--jobs", type=int, default=1, help="steps side by side")
    parser.add_argument("--wall", type=int, default=3600, help="budget of each step in seconds")
    parser.add_argument("--rss", type=float, default=8, help="memory in GB in all")
    parser.add_argument("--only", nargs="+", default=[], metavar="STEP",
                        help="run these steps alone: a netlist module or MODULE@NAME=VALUE..")
    parser.add_argument("--own-stages", action="store_true",
                        help="hints for each step from its module synthesized alone")
    parser.add_argument("--own-stages-for", nargs="*", default=[], metavar="MODULE",
                        help="the same for the steps of these RTL modules alone")
    parser.add_argument("--reuse", type=Path,
                        help="the previous run's folder, whose proofs of unchanged steps stand")
    args = parser.parse_args()
    if args.leaves and not args.cell_models:
        parser.error("--leaves needs --cell-models")
    if args.reuse:
        args.reuse = args.reuse.resolve()
        version = subprocess.run(["eqcheck", "--version"], capture_output=True, text=True)
        args.eqcheck_version = version.stdout.strip()

    args.dir = args.dir.resolve()
    if args.dir.exists():
        shutil.rmtree(args.dir)
    args.dir.mkdir(parents=True)
    start = time.monotonic()

    try:
        planner = Planner(args)
        planner.plan(args.top, args.top, args.params)
    except (OSError, PlanError) as error:
        line = (f"step=units tool=eqcheck verdict=failed seconds={time.monotonic() - start:.0f} "
                f"detail={' '.join(str(error).split())}\n")
        (args.dir / "result.txt").write_text(line)
        print(line, end="")
        return 1
    plan_seconds = time.monotonic() - start

    # Largest steps first, so the long ones overlap the many short ones
    steps = sorted(planner.steps.values(), key=lambda step: -step["cells"])
    unmatched = [name for name in args.only if not any(selected(step, name) for step in steps)]
    if unmatched:
        line = (f"step=units tool=eqcheck verdict=failed seconds={time.monotonic() - start:.0f} "
                f"detail=no module of the plan is {', '.join(unmatched)}\n")
        (args.dir / "result.txt").write_text(line)
        print(line, end="")
        return 1
    if args.only:
        steps = [step for step in steps if any(selected(step, name) for name in args.only)]
    jobs = max(1, min(args.jobs, len(steps)))
    threads = max(1, args.threads // jobs)
    rss = max(1.0, round(args.rss / jobs, 1))
    # Each step starts, in order, once one of the jobs and a slot are free
    slots = Slots()
    free_jobs = threading.Semaphore(jobs)

    def run_in_slot(step, token):
        try:
            return run_step(step, args, threads, rss)
        finally:
            slots.give(token)
            free_jobs.release()

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = []
        for step in steps:
            free_jobs.acquire()
            futures.append(pool.submit(run_in_slot, step, slots.take()))
        results = [future.result() for future in futures]

    write_table(args.dir / "units.txt", results)
    proved = [r for r in results if r["verdict"] == "equal"]
    failed = [r for r in results if r["verdict"] != "equal"]
    slowest = max(results, key=lambda r: r["seconds"])
    verdict = "equal" if not failed else next(
        (v for v in ("different", "failed", "undecided") if any(r["verdict"] == v for r in failed)))
    taken = sum(1 for r in results if r["detail"].startswith("the proof of the previous run"))
    simulated = sum(1 for r in proved if r["leaf"])
    detail = ("only the named steps: " if args.only else "")
    detail += (f"{len(proved)} of {len(results)} modules proved ({taken} taken from the previous "
              f"run, {simulated} leaves on every input value), references in {plan_seconds:.0f} s, "
              f"slowest {slowest['name']} {slowest['seconds']} s")
    for r in failed:
        detail += f"; {r['name']} ({r['module']}) {r['verdict']}: {r['detail']}"
    tools = "eqcheck,poppy" if any(r["leaf"] for r in results) else "eqcheck"
    line = (f"step=units tool={tools} verdict={verdict} seconds={time.monotonic() - start:.0f} "
            f"detail={' '.join(detail.split())}\n")
    (args.dir / "result.txt").write_text(line)
    print(line, end="")
    return 0 if not failed else 1


if __name__ == "__main__":
    sys.exit(main())
