#!/usr/bin/env python3
"""Runs the model tests, the unit benches and the top-level tests, and sums up.

A top-level test named CASE@VARIANT runs CASE again with the plusargs of its
own line, and CASE@random also starts it from a random register state.
Each test list belongs to the bench in its folder (dv/tb for build S, dv/tbj
for build J). A case whose build is small or eight runs on its bench built
with that build's parameters. A case marked accuracy is scored after its
simulation by dv/model/accuracy.py on the LLR beats the bench saw.
"""

import argparse
import fcntl
import hashlib
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

from jobserver import JobSlots, job_environment

ROOT = Path(__file__).resolve().parent.parent
RESULT_RE = re.compile(r"^RESULT: (\d+) passed, (\d+) failed\s*$", re.M)
ACCURACY_RE = re.compile(r"^(RTL BER over float BER [0-9.]+|RTL sign agreement [0-9.]+)", re.M)
ACCURACY_DUMP = "llr_seen.hex"
UNITTEST_RE = re.compile(r"^Ran (\d+) tests? in .*\n\n(OK.*|FAILED.*)$", re.M)
# What the vector generators read: a change to any of these starts the vector cache afresh
GENERATOR_INPUTS = ("dv/model/**/*.py", "dv/unit/**/*.py", "dv/tests/cases/*.json")


def known_issues():
    """Tests listed as known failures, with their reasons."""
    return read_listing(ROOT / "dv" / "known_issues.txt")


def read_listing(path):
    """Test names of a listing file, each with the reason after it."""
    listed = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                listed[name] = reason.strip()
    return listed


def unit_tests():
    tests = []
    for files in sorted((ROOT / "dv" / "unit").glob("*/files.f")):
        unit = files.parent.name
        tests.append({
            "name": f"unit_{unit}",
            "gen": files.parent / "gen.py",
            "files": files.relative_to(ROOT),
            "top": f"tb_{unit}",
            "args": [],
        })
    return tests


# Bench of each list folder: top module, vector generator and the variable
# holding the simulator options for a random start of its DUT
BENCHES = {
    "dv/tb": ("tb_top", "gen_top.py", "SIM_RANDOM"),
    "dv/tbj": ("tb_top_j", "gen_topj.py", "SIM_RANDOM_J"),
}


# Variable holding the simulator options of each build other than the full one
BUILD_OPTIONS = {"small": "SIM_SMALL", "eight": "SIM_EIGHT"}
SMALL_BUILD = {"n_ant": 2, "qam_max": 1, "kmax": 4}
EIGHT_BUILD = {"n_ant": 8, "qam_max": 3, "kmax": 16}


def case_keys(case):
    """The case's keys. A missing or unreadable case fails later."""
    try:
        keys = json.loads(case.read_text())
    except (OSError, ValueError):
        return {}
    return keys if isinstance(keys, dict) else {}


def case_build(case):
    """The build a case asks for, by name."""
    build = case_keys(case).get("build", "full")
    if build == SMALL_BUILD:
        return "small"
    if build == EIGHT_BUILD:
        return "eight"
    return build if isinstance(build, str) else "unnamed"


def top_tests(listing):
    tests = []
    if not listing.exists():
        return tests
    folder = listing.resolve().parent.relative_to(ROOT).as_posix()
    top, generator, random_start = BENCHES[folder]
    for line in listing.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = shlex.split(line)
        name = words[0]
        case, _, variant = name.partition("@")
        start = shlex.split(os.environ.get(random_start, "")) if variant == "random" else []
        if variant == "random" and not start:
            start = ["--missing-random-start-option"]
        case_file = ROOT / "dv" / "tests" / "cases" / f"{case}.json"
        build = case_build(case_file)
        params = []
        if build != "full":
            params = shlex.split(os.environ.get(BUILD_OPTIONS.get(build, ""), ""))
            if not params:
                params = [f"--missing-options-of-build-{build}"]
        tests.append({
            "name": name,
            "case": case_file,
            "generator": ROOT / "dv" / "model" / generator,
            "files": Path(folder) / "files.f",
            "top": top,
            "build": build,
            "args": params + start + [f"+test={case}"] + words[1:],
            "accuracy": bool(case_keys(case_file).get("accuracy")),
        })
    return tests


def case_vectors(keys):
    """Vectors of a case's packets or jobs."""
    items = keys.get("packets", []) + keys.get("jobs", [])
    return sum(item.get("tones", 0) * item.get("symbols", 0) * item.get("repeat", 1)
               for item in items if isinstance(item, dict))


def expected_length(test):
    """Sort key that puts the longest simulations first: accuracy, random and long cases,
    eight-antenna ones first, then the other eight-antenna cases, the other top-level cases
    by their vectors, and the unit benches, eight-antenna ones first."""
    case = test.get("case")
    if case is None:
        return (3 if test["name"].endswith("_eight") else 4, 0, 0, test["name"])
    keys = case_keys(case)
    vectors = case_vectors(keys)
    eight = test.get("build") == "eight"
    if keys.get("accuracy") or keys.get("random") or vectors >= 1000:
        return (0, not eight, -vectors, test["name"])
    return (1 if eight else 2, 0, -vectors, test["name"])


def bench_key(test):
    """What a test's build depends on: its files, top and options other than plusargs."""
    options = tuple(arg for arg in test["args"] if not arg.startswith("+"))
    return str(test["files"]), test["top"], options


def wait_for_first(tests):
    """For every test but the first of its bench and build, the first one's position."""
    first = {}
    after = {}
    for index, test in enumerate(tests):
        key = bench_key(test)
        if key in first:
            after[index] = first[key]
        else:
            first[key] = index
    return after


def run(cmd, log, timeout, usage=None):
    """Exit code of one command, its output added to the log; a time-out gives -1.

    The command's CPU seconds are added to usage["cpu"] where usage is given."""
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(str(c) for c in cmd) + "\n")
        handle.flush()
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                env=job_environment())
        start = time.monotonic()
        while True:
            pid, status, rusage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if timeout is not None and time.monotonic() - start > timeout:
                proc.kill()
                pid, status, rusage = os.wait4(proc.pid, 0)
                handle.write(f"\ntime-out after {timeout} s\n")
                status = None
                break
            time.sleep(0.1)
        # Popen must not wait for the process again
        proc.returncode = -1 if status is None else os.waitstatus_to_exitcode(status)
        if usage is not None:
            usage["cpu"] = usage.get("cpu", 0.0) + rusage.ru_utime + rusage.ru_stime
        return proc.returncode


def generator_digest():
    """Digest of every file the vector generators read, taken once per process."""
    if not hasattr(generator_digest, "value"):
        digest = hashlib.sha256()
        for path in sorted({path for pattern in GENERATOR_INPUTS for path in ROOT.glob(pattern)}):
            digest.update(path.relative_to(ROOT).as_posix().encode() + b"\0")
            digest.update(path.read_bytes())
        generator_digest.value = digest.hexdigest()
    return generator_digest.value


def generate(command, out, log, timeout, usage=None, cache=None):
    """Runs a vector generator, command followed by --out OUT, and gives its exit code.

    With a cache folder, each command's vectors are made once for every stage and test
    that asks for them: the first caller generates them into the cache under a lock,
    and every caller copies them into its own folder."""
    if cache is None:
        return run(command + ["--out", str(out)], log, timeout, usage)
    words = [Path(word).resolve().relative_to(ROOT).as_posix()
             if Path(word).is_absolute() and Path(word).resolve().is_relative_to(ROOT) else word
             for word in map(str, command[1:])]
    key = hashlib.sha256("\0".join([generator_digest()] + words).encode()).hexdigest()[:20]
    cache.mkdir(parents=True, exist_ok=True)
    vectors = cache / key
    generator_log = cache / f"{key}.log"
    with open(cache / f"{key}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        reused = generator_log.exists()
        if not reused:
            shutil.rmtree(vectors, ignore_errors=True)
            vectors.mkdir()
            partial = cache / f"{key}.part"
            partial.write_text("")
            code = run(command + ["--out", str(vectors)], partial, timeout, usage)
            if code != 0:
                with open(log, "a") as handle:
                    handle.write(partial.read_text(errors="replace"))
                shutil.rmtree(vectors, ignore_errors=True)
                return code
            partial.rename(generator_log)
    with open(log, "a") as handle:
        handle.write(generator_log.read_text(errors="replace"))
        if reused:
            handle.write(f"(vectors reused from {vectors})\n")
    out.mkdir(parents=True, exist_ok=True)
    shutil.copytree(vectors, out, dirs_exist_ok=True)
    return 0


def run_sim_test(test, sim, build, seed, timeout, gen_jobs=1, cache=None):
    """Name, verdict, note, wall seconds and CPU seconds of one simulation test."""
    start = time.time()
    usage = {"cpu": 0.0}
    verdict, note = simulate(test, sim, build, seed, timeout, gen_jobs, usage, cache)
    return test["name"], verdict, note, time.time() - start, usage["cpu"]


def simulate(test, sim, build, seed, timeout, gen_jobs, usage, cache):
    out = build / test["name"]
    out.mkdir(parents=True, exist_ok=True)
    log = out / "run.log"
    log.write_text("")
    gen = test.get("gen")
    if gen is not None and gen.exists():
        if generate([sys.executable, str(gen)], out, log, timeout, usage, cache) != 0:
            return "FAIL", "vector generation failed"
    case = test.get("case")
    if case is not None:
        if not case.exists():
            return "FAIL", f"missing case file {case.name}"
        generator = test["generator"]
        jobs = ["--jobs", str(gen_jobs)] if gen_jobs > 1 and generator.name == "gen_top.py" else []
        if generate([sys.executable, str(generator), "--case", str(case)] + jobs, out, log,
                    timeout, usage, cache) != 0:
            return "FAIL", "model generation failed"
    cmd = shlex.split(sim) + ["-f", str(test["files"]), "--top", test["top"],
                              "--seed", str(seed), f"+vecdir={out}"] + test["args"]
    # The benches draw their schedule from +seed, so it must not depend on how they elaborate
    if not any(arg.startswith("+seed=") for arg in test["args"]):
        cmd.append(f"+seed={seed}")
    if test.get("accuracy"):
        (out / ACCURACY_DUMP).unlink(missing_ok=True)
    code = run(cmd, log, timeout, usage)
    text = log.read_text(errors="replace")
    results = RESULT_RE.findall(text)

    # Accuracy figures from the LLRs the bench saw, scored even when a beat mismatched
    figures = ""
    accuracy_failed = False
    if test.get("accuracy"):
        score = run([sys.executable, str(ROOT / "dv" / "model" / "accuracy.py"), "--score", str(out)],
                    log, timeout, usage)
        found = ACCURACY_RE.findall(log.read_text(errors="replace"))
        figures = ", " + "; ".join(found) if found else ", no accuracy figures"
        accuracy_failed = score != 0 or len(found) != 2
    if code != 0:
        return "FAIL", f"exit code {code}{figures}"
    if not results:
        return "FAIL", f"no RESULT line{figures}"
    passed, failed = (int(v) for v in results[-1])
    if failed or passed == 0:
        return "FAIL", f"{passed} passed, {failed} failed{figures}"
    if accuracy_failed:
        return "FAIL", f"{passed} checks, accuracy missed{figures}"
    return "PASS", f"{passed} checks{figures}"


def run_model_tests(build, timeout):
    out = build / "model"
    out.mkdir(parents=True, exist_ok=True)
    log = out / "run.log"
    log.write_text("")
    start = time.time()
    usage = {"cpu": 0.0}
    if not (ROOT / "dv" / "model" / "tests").is_dir():
        return "model", "FAIL", "no model tests", 0.0, 0.0
    code = run([sys.executable, "-m", "unittest", "discover", "-s", "dv/model/tests",
                "-t", "dv/model"], log, timeout, usage)
    text = log.read_text(errors="replace")
    match = UNITTEST_RE.search(text)
    elapsed = time.time() - start
    if code != 0 or match is None or not match.group(2).startswith("OK"):
        return "model", "FAIL", f"exit code {code}", elapsed, usage["cpu"]
    if int(match.group(1)) == 0:
        return "model", "FAIL", "no test ran", elapsed, usage["cpu"]
    return "model", "PASS", f"{match.group(1)} tests", elapsed, usage["cpu"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--only", default="", help="comma-separated test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--gen-jobs", type=int, default=1,
                        help="processes of the model for each build S case")
    parser.add_argument("--list", default="dv/tb/tests.txt,dv/tbj/tests.txt",
                        help="comma-separated top-level test lists")
    parser.add_argument("--no-units", action="store_true", help="only the listed top-level tests")
    parser.add_argument("--no-known-issues", action="store_true",
                        help="count every failure, listed as a known issue or not")
    parser.add_argument("--files", default="",
                        help="file list in place of each bench's files.f, such as a netlist's")
    parser.add_argument("--vectors", default="",
                        help="folder where the generated vectors are kept for every test and "
                             "stage that asks for the same")
    args = parser.parse_args()

    sim = os.environ.get("SIM")
    if not sim:
        print("SIM is not set; run through make test")
        return 2
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    cache = (ROOT / args.vectors).resolve() if args.vectors else None

    tests = [] if args.no_units else unit_tests()
    for listing in args.list.split(","):
        tests += top_tests(ROOT / listing)
    if args.files:
        for test in tests:
            if "case" in test:
                test["files"] = Path(args.files)
    only = {name for name in args.only.split(",") if name}
    run_model = not args.no_units and (not only or "model" in only)
    if only:
        unknown = sorted(only - {t["name"] for t in tests} - {"model"})
        if unknown:
            print(f"no such test: {', '.join(unknown)}", file=sys.stderr)
            return 2
        tests = [t for t in tests if t["name"] in only]

    # Longest first, so that none of them starts last
    tests.sort(key=expected_length)
    results = []
    cpu_total = 0.0
    start = time.time()
    slots = JobSlots(args.jobs)
    jobs = [(run_sim_test, t, sim, build, args.seed, args.timeout, args.gen_jobs, cache)
            for t in tests]
    if run_model:
        jobs.append((run_model_tests, build, args.timeout))
    # The first test of each bench runs before its siblings, which then find its
    # compiled build in the simulator's cache rather than each compiling it at once
    for name, status, note, elapsed, cpu in slots.run_all(jobs, wait_for_first(tests)):
        print(f"{status:5} {name:24} {elapsed:7.1f} s {cpu:7.1f} s CPU  {note}", flush=True)
        results.append((name, status, note))
        cpu_total += cpu

    listed = {} if args.no_known_issues else known_issues()
    passed = [r for r in results if r[1] == "PASS"]
    known = [r for r in results if r[1] == "FAIL" and r[0] in listed]
    failed = [r for r in results if r[1] == "FAIL" and r[0] not in listed]
    now_passing = [r for r in passed if r[0] in listed]

    print()
    for name, _, note in sorted(known):
        print(f"known issue, failing as listed: {name} ({note}): {listed[name]}")
    for name, _, _ in sorted(now_passing):
        print(f"listed as a known issue but now passing: {name}")
    for name, _, note in sorted(failed):
        print(f"failed: {name} ({note}), log in {build / name / 'run.log'}")
    print(f"{len(known)} known issues failing, not counted below")
    sharing = " in make's job slots" if slots.shared else ""
    print(f"test: {len(passed)} passed, {len(failed)} failed, {time.time() - start:.0f} s wall, "
          f"{cpu_total / 60:.1f} CPU-minutes, at most {args.jobs} at a time{sharing}")
    if not results:
        print("no test ran")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
