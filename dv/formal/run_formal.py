#!/usr/bin/env python3
"""Runs every proof under dv/formal and sums up; an undecided proof fails."""

import argparse
import concurrent.futures
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent


def prove(job, build, timeout):
    work = build / job.parent.name
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    log = work / "sby.log"
    cmd = ["sby", "-f", "--prefix", str(work / job.stem), str(job)]
    try:
        with open(log, "w") as handle:
            code = subprocess.run(cmd, cwd=job.parent, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return job, "FAIL", f"undecided after {timeout} s"
    verdicts = re.findall(r"DONE \((\w+), rc=", log.read_text(errors="replace"))
    if code == 0 and verdicts and all(v == "PASS" for v in verdicts):
        return job, "PASS", f"{len(verdicts)} tasks proved or covered"
    return job, "FAIL", f"{', '.join(verdicts) or 'no verdict'}, exit code {code}, log in {log}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()
    build = (ROOT / args.build).resolve()
    jobs = sorted(HERE.glob("*/*.sby"))
    if not jobs:
        print("no proofs found")
        return 1
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(jobs)) as pool:
        for job, verdict, note in pool.map(lambda j: prove(j, build, args.timeout), jobs):
            print(f"{verdict:5} {job.relative_to(ROOT)}  {note}", flush=True)
            results.append(verdict)
    passed = results.count("PASS")
    print(f"formal: {passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
