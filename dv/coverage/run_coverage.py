#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the unit benches and top-level tests, in Verilator."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402

# Keep the default C++ flags, because gcc 12 miscompiles under -march=native on some hosts
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "--coverage-line", "--x-initial",
             "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
RANDOM_START = ["+verilator+rand+reset+2"]


def file_inputs(listing):
    paths = []
    for word in (ROOT / listing).read_text().split():
        if word.startswith("+incdir+"):
            paths += sorted((ROOT / word[len("+incdir+"):]).glob("*.svh"))
        elif word.endswith((".sv", ".v")):
            paths.append(ROOT / word)
    for nested in re.findall(r"^-f\s+(\S+)", (ROOT / listing).read_text(), re.M):
        paths += file_inputs(nested)
    return paths


def build(top, listing, out, threads, log):
    binary = out / "obj" / "Vtb"
    inputs = file_inputs(listing)
    if binary.exists() and all(p.stat().st_mtime < binary.stat().st_mtime for p in inputs):
        return binary
    cmd = VERILATOR + ["-j", str(threads), "--top-module", top, "-f", str(listing),
                       "--Mdir", str(out / "obj"), "-o", "Vtb"]
    if run_tests.run(cmd, log, None) != 0:
        return None
    return binary


def simulate(test, binary, out, seed, timeout):
    log = out / "run.log"
    dat = out / "coverage.dat"
    dat.unlink(missing_ok=True)
    if test.get("gen") is not None and test["gen"].exists():
        if run_tests.run([sys.executable, str(test["gen"]), "--out", str(out)], log, timeout):
            return "vector generation failed"
    if test.get("case") is not None:
        generator = ROOT / "dv" / "model" / "gen_top.py"
        if run_tests.run([sys.executable, str(generator), "--case", str(test["case"]),
                          "--out", str(out)], log, timeout):
            return "model generation failed"

    # Replace the simulator's random-start option by Verilator's random reset
    args = [a for a in test["args"] if a.startswith("+")]
    if test["name"].endswith("@random"):
        args = RANDOM_START + args
    cmd = [str(binary), f"+verilator+seed+{seed}", f"+verilator+coverage+file+{dat}",
           f"+vecdir={out}"] + args
    code = run_tests.run(cmd, log, timeout)
    results = run_tests.RESULT_RE.findall(log.read_text(errors="replace"))
    if code != 0:
        return f"exit code {code}"
    if not results:
        return "no RESULT line"
    passed, failed = (int(v) for v in results[-1])
    if failed or not passed:
        return f"{passed} passed, {failed} failed"
    return ""


def read_points(path):
    """Coverage points of Verilator's data file, summed over instances."""
    points = defaultdict(int)
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"],
               fields.get("o", ""), fields.get("S", fields["l"]))
        points[key] += int(match.group(2))
    return points


def read_exclusions(path):
    excluded = []
    if not path.exists():
        return excluded
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        where, _, reason = line.partition(" ")
        if not reason.strip():
            raise SystemExit(f"exclusion without a reason: {line}")
        name, _, span = where.partition(":")
        first, _, last = span.partition("-")
        excluded.append((name, int(first), int(last or first)))
    return excluded


def is_excluded(name, line, excluded):
    return any(name == e[0] and e[1] <= line <= e[2] for e in excluded)


def kinds(point):
    """Counts a point as a line, a branch or both."""
    _, _, _, kind, comment, _ = point
    return {"line": kind == "line", "branch": kind == "branch" or comment == "case"}


def spans(lines):
    """Folds sorted line numbers into ranges."""
    ranges = []
    for number in sorted(set(lines)):
        if ranges and number <= ranges[-1][1] + 3:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ranges


def report(points, excluded, failures, out):
    table = defaultdict(lambda: [0, 0, 0, 0])
    missed = defaultdict(list)
    skipped = 0
    for point, count in points.items():
        name, line = point[0], point[1]
        if not name.startswith("rtl/") or name.startswith("rtl/macros/"):
            continue
        if is_excluded(name, line, excluded):
            skipped += 1
            continue
        kind = kinds(point)
        row = table[name]
        if kind["line"]:
            row[0] += 1
            row[1] += count > 0
        if kind["branch"]:
            row[2] += 1
            row[3] += count > 0
        if count == 0:
            missed[name].append(line)

    def percent(hit, total):
        return f"{100.0 * hit / total:6.1f}" if total else "   n/a"

    rows = [f"{'file':32} {'lines':>11} {'line %':>6} {'branches':>11} {'branch %':>8}"]
    total = [0, 0, 0, 0]
    for name in sorted(table):
        lines, lines_hit, branches, branches_hit = table[name]
        total = [a + b for a, b in zip(total, table[name])]
        mark = "" if all(h >= 0.9 * t for h, t in ((lines_hit, lines), (branches_hit, branches))
                         if t) else "  below 90%"
        rows.append(f"{name:32} {lines_hit:5}/{lines:<5} {percent(lines_hit, lines)} "
                    f"{branches_hit:5}/{branches:<5} {percent(branches_hit, branches):>8}{mark}")
    rows.append(f"{'total':32} {total[1]:5}/{total[0]:<5} {percent(total[1], total[0])} "
                f"{total[3]:5}/{total[2]:<5} {percent(total[3], total[2]):>8}")
    rows.append("")
    rows.append(f"{skipped} points excluded, as listed in dv/coverage/exclusions.txt")
    for name, note in failures:
        rows.append(f"run failed, its coverage still counted: {name} ({note})")
    rows.append("")
    rows.append("Points never reached (file: line ranges)")
    for name in sorted(missed):
        text = ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans(missed[name]))
        rows.append(f"{name}: {text}")
    (out / "summary.txt").write_text("\n".join(rows) + "\n")
    print("\n".join(rows[:len(table) + 2]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=4, help="parallel builds and runs")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", default="", help="comma-separated test names")
    args = parser.parse_args()

    out = (ROOT / args.build).resolve()
    out.mkdir(parents=True, exist_ok=True)
    tests = run_tests.unit_tests() + run_tests.top_tests(ROOT / "dv" / "tb" / "tests.txt")
    only = {name for name in args.only.split(",") if name}
    if only:
        tests = [t for t in tests if t["name"] in only]

    # Builds, one per bench, the top-level one shared by every top test
    benches = {(t["top"], t["files"]) for t in tests}
    binaries = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        futures = {}
        for top, listing in sorted(benches):
            folder = out / "build" / top
            folder.mkdir(parents=True, exist_ok=True)
            log = folder / "build.log"
            log.write_text("")
            threads = args.jobs if top == "tb_top" else 2
            futures[top] = pool.submit(build, top, listing, folder, threads, log)
        for top, future in futures.items():
            binaries[top] = future.result()
            print(f"{'built' if binaries[top] else 'FAILED':6} {top}", flush=True)

    # Runs, each writing its own data file
    failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for test in tests:
            folder = out / test["name"]
            folder.mkdir(parents=True, exist_ok=True)
            (folder / "run.log").write_text("")
            binary = binaries[test["top"]]
            if binary is None:
                failures.append((test["name"], "build failed"))
                continue
            futures[test["name"]] = pool.submit(simulate, test, binary, folder, args.seed,
                                                args.timeout)
        for name, future in futures.items():
            note = future.result()
            print(f"{'FAIL' if note else 'PASS':5} {name} {note}", flush=True)
            if note:
                failures.append((name, note))

    # Merge, annotate and sum up per RTL file
    data = sorted(str(p) for p in out.glob("*/coverage.dat"))
    if not data:
        print("no coverage data")
        return 1
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + data, cwd=ROOT, check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)],
                   cwd=ROOT, stdout=subprocess.DEVNULL, check=True)
    excluded = read_exclusions(ROOT / "dv" / "coverage" / "exclusions.txt")
    report(read_points(merged), excluded, failures, out)
    print(f"summary in {out / 'summary.txt'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
