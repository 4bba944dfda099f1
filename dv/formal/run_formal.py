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
    work = build / job.parent.name / job.stem
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    log = work / "sby.log"
    cmd = ["sby", "-f", "--prefix", str(work / job.stem), str(job)]
    try:
        with open(log, "w") as handle:
            code = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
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
    parser.add_argument("--only", default="",
                        help="comma-separated proof files, as sorter/sorter01.sby")
    args = parser.parse_args()
    build = (ROOT / args.build).resolve()
    jobs = sorted(HERE.glob("*/*.sby"))
    if args.only:
        wanted = {name for name in args.only.split(",") if name}
        unknown = wanted - {str(job.relative_to(HERE)) for job in jobs}
        if unknown:
            print(f"no such proof: {', '.join(sorted(unknown))}")
            return 1
        jobs = [job for job in jobs if str(job.relative_to(HERE)) in wanted]
    known = {}
    listing = HERE / "known_issues.txt"
    if listing.exists():
        for line in listing.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    if not jobs:
        print("no proofs found")
        return 1
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(jobs)) as pool:
        futures = [pool.submit(prove, j, build, args.timeout) for j in jobs]
        for future in concurrent.futures.as_completed(futures):
            job, verdict, note = future.result()
            name = str(job.relative_to(HERE))
            print(f"{verdict:5} {job.relative_to(ROOT)}  {note}", flush=True)
            results.append((name, verdict))
    passed = sum(1 for _, v in results if v == "PASS")
    listed = [(n, v) for n, v in results if v != "PASS" and n in known]
    failed = [(n, v) for n, v in results if v != "PASS" and n not in known]
    for name, _ in listed:
        print(f"known issue, failing as listed: {name}: {known[name]}")
    print(f"{len(listed)} known issues failing, not counted below")
    print(f"formal: {passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
