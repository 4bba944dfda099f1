#!/usr/bin/env python3
"""Build and run the Murphi models of build J."""

import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent

# Each run is a model file and the constants it overrides. The limit is five
# minutes a run; a model that needs longer must be cut down, not given more.
# Error responses are checked one channel at a time to keep each run small.
RUNS = [
    ("ring", "ring.m", {}),
    ("ring_desc_errors", "ring.m", {"DESC_ERRORS": "true"}),
    ("ring_h_errors", "ring.m", {"H_ERRORS": "true"}),
    ("ring_y_errors", "ring.m", {"Y_ERRORS": "true"}),
    ("ring_prior_errors", "ring.m", {"P_ERRORS": "true"}),
    ("ring_list_errors", "ring.m", {"L_ERRORS": "true"}),
    ("ring_b_errors", "ring.m", {"B_ERRORS": "true"}),
    ("ring_no_reset", "ring.m", {"SOFT_RESET_ON": "false"}),
    ("retire", "retire.m", {}),
    ("retire_no_reset", "retire.m", {"SOFT_RESET_ON": "false"}),
]

# Planted faults, each of which the checker must report with the given text.
# They show that the properties above can fail.
FAULTS = [
    ("fault_early_retire", "ring.m", {"FAULT": "1"}, "status write out of ring order"),
    ("fault_drain_drops_status", "ring.m", {"FAULT": "2"},
     "status written for a job that is cancelled"),
    ("fault_drain_skips_reads", "ring.m", {"FAULT": "3"}, "software owns"),
    ("fault_early_burst", "ring.m", {"FAULT": "4"}, "deadlock"),
    ("fault_status_before_b", "retire.m", {"FAULT": "1"},
     "status write before every LLR B of the job"),
    ("fault_prior_pointer_left", "ring.m", {"FAULT": "5"}, "unit pointers stay between"),
    ("fault_list_pointer_left", "ring.m", {"FAULT": "6"}, "unit pointers stay between"),
]


def override(text, name, value):
    pattern = re.compile(r"^(\s*" + re.escape(name) + r"\s*:\s*)([^;]+);", re.MULTILINE)
    text, count = pattern.subn(lambda m: m.group(1) + value + ";", text, count=1)
    if count != 1:
        raise SystemExit(f"constant {name} not found")
    return text


def run_one(name, source, constants, build, timeout, threads):
    text = (HERE / source).read_text()
    for key, value in constants.items():
        text = override(text, key, value)
    work = build / name
    work.mkdir(parents=True, exist_ok=True)
    model = work / f"{name}.m"
    model.write_text(text)
    c_file = work / f"{name}.c"
    binary = work / name
    log = work / f"{name}.log"

    try:
        subprocess.run(
            ["rumur", "--threads", str(threads), "--counterexample-trace", "diff",
             "--output", str(c_file), str(model)],
            check=True)
        subprocess.run(
            ["cc", "-std=gnu11", "-O2", "-mcx16", "-o", str(binary), str(c_file), "-lpthread"],
            check=True)
    except subprocess.CalledProcessError as error:
        return False, f"could not build ({error.cmd[0]} exit code {error.returncode})"

    start = time.monotonic()
    try:
        with open(log, "w") as handle:
            result = subprocess.run([str(binary)], stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, f"timed out after {timeout} s (cut the model down)"
    seconds = time.monotonic() - start

    output = log.read_text()
    states = re.search(r"(\d+) states, (\d+) rules fired", output)
    if "No error found." in output and result.returncode == 0 and states:
        return True, f"{states.group(1)} states, {states.group(2)} rules in {seconds:.0f} s"
    reason = (re.search(r"(liveness property \"[^\"]*\" violated)", output)
              or re.search(r"error trace for the error:\s*\n\s*(.+)", output))
    reason = reason.group(1).strip() if reason else f"exit code {result.returncode}"
    return False, f"{reason} (trace in {log})"


def main_runs(runs, faults, build, timeout, threads):
    passed = 0
    for name, source, constants in runs:
        ok, text = run_one(name, source, constants, build, timeout, threads)
        print(f"{name}: {'pass' if ok else 'FAIL'}, {text}")
        passed += ok
    for name, source, constants, expected in faults:
        ok, text = run_one(name, source, constants, build, timeout, threads)
        caught = not ok and expected in text
        print(f"{name}: {'pass' if caught else 'FAIL'}, "
              f"{'caught: ' if caught else 'not caught as expected: '}{text}")
        passed += caught
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/model", type=Path)
    parser.add_argument("--only", help="run only the named configuration")
    parser.add_argument("--timeout", type=int, default=300, help="seconds per run")
    parser.add_argument("--threads", type=int, default=0, help="checker threads, 0 for all")
    args = parser.parse_args()

    for tool in ("rumur", "cc"):
        if shutil.which(tool) is None:
            print(f"FAIL: {tool} is not installed")
            return 1

    runs = [run for run in RUNS if args.only in (None, run[0])]
    faults = [run for run in FAULTS if args.only in (None, run[0])]
    if not runs and not faults:
        print(f"FAIL: no configuration named {args.only}")
        return 1

    args.build.mkdir(parents=True, exist_ok=True)
    passed = main_runs(runs, faults, args.build.resolve(), args.timeout, args.threads)
    failed = len(runs) + len(faults) - passed
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
