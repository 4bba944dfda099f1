#!/usr/bin/env python3
"""Runs the proofs under dv/formal task by task and sums up; an undecided proof fails."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))

from jobserver import JobSlots, job_environment  # noqa: E402


def read_listing(path):
    """Proof names of a listing file, each with the reason after it."""
    entries = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                entries[name] = reason.strip()
    return entries


def sby_query(option, job, task=None):
    """Output of a query of the proof tool on one proof file; a failed query raises."""
    cmd = ["sby", option, str(job.relative_to(ROOT))] + ([task] if task else [])
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"{' '.join(cmd)}: {result.stdout}{result.stderr}".strip())
    return result.stdout


def task_names(job):
    """Tasks of a proof file, or [None] for a file without tasks."""
    return sby_query("--dumptasks", job).split() or [None]


def task_kind(job, task):
    """Mode and depth of one task, as the test plan states them."""
    config = sby_query("--dumpcfg", job, task)
    section = None
    options = {}
    engines = []
    for line in config.splitlines():
        text = line.strip()
        if text.startswith("["):
            section = text
        elif section == "[options]" and text and not text.startswith("#"):
            key, _, value = text.partition(" ")
            options[key] = value.strip()
        elif section == "[engines]" and text and not text.startswith("#"):
            engines.append(text)
    mode = options.get("mode", "unknown mode")
    depth = options.get("depth", "20")
    if mode == "bmc":
        return f"bounded, depth {depth}"
    if mode == "cover":
        return f"cover, depth {depth}"
    if mode == "prove" and engines and all(e.startswith("smtbmc") for e in engines):
        return f"unbounded, k-induction of depth {depth}"
    if mode == "prove":
        return "unbounded"
    return mode


def session_stats(session):
    """Running processes of a session, and the CPU seconds that its processes and the children
    they reaped have used."""
    tick = os.sysconf("SC_CLK_TCK")
    pids = []
    ticks = 0
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            fields = (entry / "stat").read_text().rpartition(")")[2].split()
        except OSError:
            continue
        if int(fields[3]) == session:
            ticks += sum(int(v) for v in fields[11:15])
            if fields[0] != "Z":
                pids.append(int(entry.name))
    return pids, ticks / tick


def kill_session(session):
    """Kills every process of a session. The proof tool starts each solver in a process group
    of its own, so killing the tool's group alone leaves the solvers running."""
    for _ in range(10):
        pids, _ = session_stats(session)
        if not pids:
            return
        for pid in pids:
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        time.sleep(0.1)


def task_name(job, task):
    return str(job.relative_to(HERE)) + (f":{task}" if task else "")


def prove(job, task, build, timeout, cpu_timeout):
    name = task_name(job, task)
    try:
        return run_task(name, job, task, build, timeout, cpu_timeout)
    except (OSError, RuntimeError) as error:
        return name, "no kind", "FAIL", str(error).splitlines()[-1], 0.0, 0.0


def run_task(name, job, task, build, timeout, cpu_timeout):
    kind = task_kind(job, task)
    work = build / job.parent.name / (job.stem + (f"_{task}" if task else ""))
    if work.exists():
        shutil.rmtree(work)
    work.parent.mkdir(parents=True, exist_ok=True)
    log = work.parent / (work.name + ".log")

    # One solver process at a time per task, so the pool alone sets the load
    env = job_environment()
    cmd = ["sby", "-f", "-j", "1", "-d", str(work), str(job)] + ([task] if task else [])

    # The task's CPU time is that of its whole session, read while it runs, because the
    # solvers of a killed task are never reaped by the proof tool
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        limit = None
        cpu = 0.0
        sampled = 0.0
        while True:
            if os.waitid(os.P_PID, process.pid, os.WEXITED | os.WNOHANG | os.WNOWAIT):
                break
            now = time.monotonic()
            if cpu_timeout and now - sampled >= 2.0:
                cpu = max(cpu, session_stats(process.pid)[1])
                sampled = now
            if now - start > timeout:
                limit = f"{timeout} s wall"
            elif cpu_timeout and cpu > cpu_timeout:
                limit = f"{cpu_timeout} CPU-seconds"
            if limit:
                cpu = max(cpu, session_stats(process.pid)[1])
                break
            time.sleep(0.2)

        # The tool is not reaped before its session is cleared, so its number is not reused
        kill_session(process.pid)
        _, status, usage = os.wait4(process.pid, 0)
        cpu = max(cpu, usage.ru_utime + usage.ru_stime)
    process.returncode = os.waitstatus_to_exitcode(status)
    wall = time.monotonic() - start
    if limit:
        return name, kind, "FAIL", f"undecided after {limit}, log {log}", wall, cpu
    verdicts = re.findall(r"DONE \((\w+), rc=", log.read_text(errors="replace"))
    if process.returncode == 0 and verdicts and all(v == "PASS" for v in verdicts):
        return name, kind, "PASS", "proved" if "cover" not in kind else "covered", wall, cpu
    note = f"{', '.join(verdicts) or 'no verdict'}, exit code {process.returncode}, log {log}"
    return name, kind, "FAIL", note, wall, cpu


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--timeout", type=int, default=480, help="wall seconds per task")
    parser.add_argument("--cpu-timeout", type=int, default=0,
                        help="CPU seconds per task, counted over all its processes; none by default")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="tasks at once, by default one per processor")
    parser.add_argument("--long", action="store_true",
                        help="run the proofs of long_proofs.txt instead of the others")
    parser.add_argument("--only", default="",
                        help="comma-separated proof files, as sorter/sorter01.sby")
    args = parser.parse_args()
    build = (ROOT / args.build).resolve()

    # Proof files of this target
    long_proofs = read_listing(HERE / "long_proofs.txt")
    files = sorted(HERE.glob("*/*.sby"))
    names = {str(job.relative_to(HERE)) for job in files}
    stale = set(long_proofs) - names
    if stale:
        print(f"long_proofs.txt names no proof file: {', '.join(sorted(stale))}")
        return 1
    files = [job for job in files if (str(job.relative_to(HERE)) in long_proofs) == args.long]
    if args.only:
        wanted = {name for name in args.only.split(",") if name}
        unknown = wanted - {str(job.relative_to(HERE)) for job in files}
        if unknown:
            print(f"no such proof in this target: {', '.join(sorted(unknown))}")
            return 1
        files = [job for job in files if str(job.relative_to(HERE)) in wanted]
    try:
        jobs = [(job, task) for job in files for task in task_names(job)]
    except (OSError, RuntimeError) as error:
        print(f"cannot read the tasks: {error}")
        return 1
    if not jobs:
        print("no proofs found")
        return 1

    # The longest tasks first, so that none of them starts last; the others in file order
    first = list(read_listing(HERE / "first_tasks.txt"))
    jobs.sort(key=lambda item: first.index(task_name(*item)) if task_name(*item) in first
              else len(first))

    known = read_listing(HERE / "known_issues.txt")
    results = []
    start = time.monotonic()
    slots = JobSlots(args.jobs)
    for name, kind, verdict, note, wall, cpu in slots.run_all(
            (prove, job, task, build, args.timeout, args.cpu_timeout) for job, task in jobs):
        print(f"{verdict:5} {name:36} {kind:34} {wall:6.0f} s wall {cpu:6.0f} s CPU  {note}",
              flush=True)
        results.append((name, verdict, cpu))
    wall_total = time.monotonic() - start
    cpu_total = sum(cpu for _, _, cpu in results)

    # A listing names a proof file or one of its tasks
    def reason(name):
        return known.get(name) or known.get(name.partition(":")[0])

    passed = sum(1 for _, v, _ in results if v == "PASS")
    issues = sorted(n for n, v, _ in results if v != "PASS" and reason(n))
    failed = sorted(n for n, v, _ in results if v != "PASS" and not reason(n))
    print()
    for name in issues:
        print(f"known issue, failing as listed: {name}: {reason(name)}")
    for name in sorted(n for n, v, _ in results if v == "PASS" and reason(n)):
        print(f"listed as a known issue but passed: {name}")
    for name in failed:
        print(f"failed: {name}")
    print(f"{len(issues)} known issues failing, not counted below")
    sharing = " in make's job slots" if slots.shared else ""
    print(f"formal: {passed} passed, {len(failed)} failed, {len(results)} tasks, at most "
          f"{args.jobs} at a time{sharing}, {wall_total:.0f} s wall, "
          f"{cpu_total / 60:.1f} CPU-minutes")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
