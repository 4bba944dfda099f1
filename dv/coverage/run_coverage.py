#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the unit benches and top-level tests, in Verilator."""

import argparse
import concurrent.futures
import re
import subprocess
import sys
import threading
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402

# Keep the default C++ flags, because gcc 12 miscompiles under -march=native on some hosts
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "--coverage-line", "--x-initial",
             "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
RANDOM_START = ["+verilator+rand+reset+2"]
TOP_LISTS = ["dv/tb/tests.txt", "dv/tbj/tests.txt"]

# Verilator parameters of each build other than the full one
PARAMETERS = {
    "small": [f"-G{name.upper()}={value}" for name, value in run_tests.SMALL_BUILD.items()],
}


class Cores:
    """Shares a fixed number of cores between builds and runs, first come first served."""

    def __init__(self, count):
        self.free = count
        self.limit = count
        self.queue = []
        self.lock = threading.Condition()

    def enqueue(self):
        """A place in the queue, taken in the order the work was planned."""
        ticket = object()
        with self.lock:
            self.queue.append(ticket)
        return ticket

    def take(self, count, ticket=None):
        count = min(count, self.limit)
        ticket = ticket or self.enqueue()
        with self.lock:
            self.lock.wait_for(lambda: self.queue[0] is ticket and self.free >= count)
            self.queue.pop(0)
            self.free -= count
            self.lock.notify_all()
        return count

    def drop(self, ticket):
        with self.lock:
            self.queue.remove(ticket)
            self.lock.notify_all()

    def give(self, count):
        with self.lock:
            self.free += count
            self.lock.notify_all()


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


def build(top, listing, params, out, threads, cores, ticket, log):
    binary = out / "obj" / "Vtb"
    try:
        inputs = file_inputs(listing)
    except OSError as error:
        cores.drop(ticket)
        log.write_text(f"unreadable file list: {error}\n")
        return None
    if binary.exists() and all(p.stat().st_mtime < binary.stat().st_mtime for p in inputs):
        cores.drop(ticket)
        return binary
    binary.unlink(missing_ok=True)
    cmd = VERILATOR + ["-j", str(threads), "--top-module", top, "-f", str(listing),
                       "--Mdir", str(out / "obj"), "-o", "Vtb"] + list(params)
    taken = cores.take(threads, ticket)
    try:
        code = run_tests.run(cmd, log, None)
    finally:
        cores.give(taken)
    if code != 0 or not binary.exists():
        return None
    return binary


def bench_key(test):
    """Bench and parameter set of a test, one Verilator build each."""
    build = test.get("build", "full")
    if build != "full" and build not in PARAMETERS:
        return None
    params = () if build == "full" else tuple(PARAMETERS[build])
    return test["top"], str(test["files"]), params


def bench_folder(key):
    top, _, params = key
    for build, options in PARAMETERS.items():
        if params == tuple(options):
            return f"{top}_{build}"
    return top if not params else f"{top}_" + "_".join(p.lstrip("-G") for p in params)


def simulate(test, binary, out, seed, timeout):
    log = out / "run.log"
    dat = out / "coverage.dat"
    dat.unlink(missing_ok=True)
    if test.get("gen") is not None and test["gen"].exists():
        if run_tests.run([sys.executable, str(test["gen"]), "--out", str(out)], log, timeout):
            return "vector generation failed"
    if test.get("case") is not None:
        if not test["case"].exists():
            return f"missing case file {test['case'].name}"
        generator = test["generator"]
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
    """Exclusions, each checked against the text of its first and last line."""
    excluded = []
    problems = []
    if not path.exists():
        raise SystemExit(f"missing exclusion list {path}")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.match(r"(\S+):(\d+)(?:-(\d+))? `([^`]+)`(?: `([^`]+)`)? (.+)$", line)
        if not match:
            problems.append(f"line {number}: not FILE:FIRST[-LAST] `FIRST TEXT` [`LAST TEXT`] "
                            f"REASON: {line}")
            continue
        name, first, last, first_text, last_text, reason = match.groups()
        first, last = int(first), int(last or first)
        source = ROOT / name
        if not source.exists():
            problems.append(f"line {number}: {name} is gone")
            continue
        text = source.read_text(errors="replace").splitlines()
        if not 1 <= first <= last <= len(text):
            problems.append(f"line {number}: {name} has no lines {first}-{last}")
            continue
        if first_text not in text[first - 1]:
            problems.append(f"line {number}: {name}:{first} no longer reads `{first_text}`")
        if last_text is not None and last_text not in text[last - 1]:
            problems.append(f"line {number}: {name}:{last} no longer reads `{last_text}`")
        if not reason.strip():
            problems.append(f"line {number}: exclusion without a reason")
        excluded.append((name, first, last))
    if problems:
        raise SystemExit("exclusions out of date:\n  " + "\n  ".join(problems))
    return excluded


def span_lines(text):
    """Line numbers of a point's span, as Verilator writes it ("242-243,250")."""
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def is_excluded(point, excluded):
    """A point is excluded when its own line is listed, or when the body it spans below
    its own line is, as for the taken side of an if whose body can never run."""
    name, line, _, _, _, span = point
    body = span_lines(span) - {line}
    for file, first, last in excluded:
        if name != file:
            continue
        if first <= line <= last or (body and all(first <= n <= last for n in body)):
            return True
    return False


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


def cover_counts(tests, out):
    """COVER counts of the top-level runs summed per bench, and the points some test requires."""
    counts = defaultdict(lambda: defaultdict(int))
    required = defaultdict(set)
    for test in tests:
        if test.get("case") is None:
            continue
        bench = bench_folder(bench_key(test)) if bench_key(test) else test["top"]
        for arg in test["args"]:
            if arg.startswith("+cover_require="):
                required[bench] |= {item.split(":")[0] for item in arg.split("=", 1)[1].split(",")}
        log = out / test["name"] / "run.log"
        text = log.read_text(errors="replace") if log.exists() else ""
        for name, count in re.findall(r"^COVER (\S+) (\d+)\s*$", text, re.M):
            counts[bench][name] += int(count)
    return counts, required


def ends_in_return(point, sources):
    """Whether a branch or case item ends in a return. Verilator places the counter of such a
    branch after the jump that the return becomes, so the count reads 0 even when taken."""
    name, line, _, _, comment, span = point
    if comment not in ("if", "elsif", "case"):
        return False
    if name not in sources:
        sources[name] = (ROOT / name).read_text(errors="replace").splitlines()
    text = sources[name]
    body = [text[n - 1].strip() for n in sorted(span_lines(span) or {line}) if n <= len(text)]
    body = [t for t in body if t and t not in ("begin", "end")]
    return bool(body) and re.search(r"\breturn\b", body[-1]) is not None


def report(points, excluded, failures, out, covers):
    table = defaultdict(lambda: [0, 0, 0, 0])
    missed = defaultdict(list)
    uncounted = defaultdict(list)
    sources = {}
    skipped = 0
    for point, count in points.items():
        name, line = point[0], point[1]
        if not name.startswith("rtl/") or name.startswith("rtl/macros/"):
            continue
        if is_excluded(point, excluded):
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
            (uncounted if ends_in_return(point, sources) else missed)[name].append(line)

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
    counts, required = covers
    for bench in sorted(counts):
        rows.append("")
        rows.append(f"Cover points summed over the {bench} runs")
        for name, count in sorted(counts[bench].items()):
            need = name in required[bench]
            mark = "  required, never reached" if need and not count else ""
            rows.append(f"  {name:24} {count:8}{'  required' if need and count else mark}")
        for name in sorted(required[bench] - set(counts[bench])):
            rows.append(f"  {name:24} {'none':>8}  required, never reported")
    for title, lines in (("Points never reached (file: line ranges)", missed),
                         ("Points at 0 that end in a return, which Verilator never counts, "
                          "so they may have been reached (file: line ranges)", uncounted)):
        rows.append("")
        rows.append(title)
        for name in sorted(lines):
            text = ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans(lines[name]))
            rows.append(f"{name}: {text}")
    (out / "summary.txt").write_text("\n".join(rows) + "\n")
    print("\n".join(rows[:len(table) + 2]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=4, help="cores for builds and runs together")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--only", default="", help="comma-separated test names")
    parser.add_argument("--merge-only", action="store_true",
                        help="sum up the data files of an earlier run")
    args = parser.parse_args()

    out = (ROOT / args.build).resolve()
    out.mkdir(parents=True, exist_ok=True)
    excluded = read_exclusions(ROOT / "dv" / "coverage" / "exclusions.txt")
    tests = run_tests.unit_tests()
    for listing in TOP_LISTS:
        tests += run_tests.top_tests(ROOT / listing)
    only = {name for name in args.only.split(",") if name}
    if only:
        tests = [t for t in tests if t["name"] in only]
        missing = only - {t["name"] for t in tests}
        if missing:
            raise SystemExit(f"no such test: {', '.join(sorted(missing))}")

    failures = []
    if not args.merge_only:
        failures = build_and_run(tests, out, args)

    # Merge, annotate and sum up per RTL file
    names = {t["name"] for t in tests}
    data = sorted(str(p) for p in out.glob("*/coverage.dat") if p.parent.name in names)
    if not data:
        print("no coverage data")
        return 1
    if len(data) < len(tests):
        have = {Path(d).parent.name for d in data}
        for name in sorted(names - have):
            if not any(f[0] == name for f in failures):
                failures.append((name, "no coverage data"))
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + data, cwd=ROOT, check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)],
                   cwd=ROOT, stdout=subprocess.DEVNULL, check=True)
    report(read_points(merged), excluded, failures, out, cover_counts(tests, out))
    print(f"summary in {out / 'summary.txt'}")
    return 1 if failures else 0


def build_and_run(tests, out, args):
    """Builds every bench once per parameter set, and runs each test as soon as its bench is built."""
    cores = Cores(max(1, args.jobs))
    benches = sorted({bench_key(t) for t in tests if bench_key(t) is not None},
                     key=lambda k: (not k[0].startswith("tb_top"), k))
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=len(benches) + len(tests))
    built = {}
    for key in benches:
        folder = out / "build" / bench_folder(key)
        folder.mkdir(parents=True, exist_ok=True)
        log = folder / "build.log"
        log.write_text("")
        top, listing, params = key
        threads = 2 if top.startswith("tb_top") else 1
        built[key] = pool.submit(build, top, listing, params, folder, threads, cores,
                                 cores.enqueue(), log)

    def build_then_run(test):
        folder = out / test["name"]
        folder.mkdir(parents=True, exist_ok=True)
        (folder / "run.log").write_text("")
        (folder / "coverage.dat").unlink(missing_ok=True)
        if bench_key(test) is None:
            return f"no Verilator parameters for build {test['build']}"
        binary = built[bench_key(test)].result()
        if binary is None:
            return "build failed, see " + str(out / "build" / bench_folder(bench_key(test)))
        taken = cores.take(1)
        try:
            return simulate(test, binary, folder, args.seed, args.timeout)
        finally:
            cores.give(taken)

    runs = {pool.submit(build_then_run, test): test["name"] for test in tests}
    for key, future in built.items():
        future.add_done_callback(lambda f, key=key: print(
            f"{'built' if f.result() else 'FAILED':6} {bench_folder(key)}", flush=True))
    failures = []
    for future in concurrent.futures.as_completed(runs):
        name = runs[future]
        note = future.result()
        print(f"{'FAIL' if note else 'PASS':5} {name} {note}", flush=True)
        if note:
            failures.append((name, note))
    pool.shutdown()
    return sorted(failures)


if __name__ == "__main__":
    sys.exit(main())
