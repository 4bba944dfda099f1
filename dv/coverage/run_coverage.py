#!/usr/bin/env python3
"""Make rules, single runs and the pass check of make coverage."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402

EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
# Tests whose coverage run fails for a listed reason; they do not fail the target
KNOWN_ISSUES = ROOT / "dv" / "coverage" / "known_issues.txt"
PARAMETERS = {
    "full": "",
    "small": " ".join(f"-G{name.upper()}={value}" for name, value in run_tests.SMALL_BUILD.items()),
    "eight": " ".join(f"-G{name.upper()}={value}" for name, value in run_tests.EIGHT_BUILD.items()),
}


def all_tests():
    tests = run_tests.unit_tests()
    for listing in ("dv/tb/tests.txt", "dv/tbj/tests.txt"):
        tests += run_tests.top_tests(ROOT / listing)
    return tests


def bench(test):
    build = test.get("build", "full")
    return test["top"] if build == "full" else f"{test['top']}_{build}"


def rules(out):
    """Make rules: the simulator runtime once, one Verilator build per bench and parameter
    set, one run per test."""
    tests = all_tests()
    benches = {}
    for test in tests:
        if test.get("build", "full") not in PARAMETERS:
            raise SystemExit(f"{test['name']}: no Verilator parameters for build {test['build']}")
        benches[bench(test)] = (test["top"], test["files"], PARAMETERS[test.get("build", "full")])

    # Top-level benches first, because they take longest, and of those the eight-antenna
    # bench, whose build is the largest; the longest runs of each bench first
    order = sorted(benches, key=lambda name: (not name.startswith("tb_top"),
                                              not name.endswith("_eight"), name))
    tests.sort(key=lambda test: (order.index(bench(test)), run_tests.expected_length(test)))
    lines = [f"COV_TESTS := {' '.join(test['name'] for test in tests)}", ""]

    # The runtime is compiled with the last bench, a small unit bench
    top, files, _ = benches[order[-1]]
    lines += [f"{out}/runtime/done: $(COV_SOURCES)", f"\t$(call cov_runtime,{top},{files})", ""]
    for name in order:
        top, files, params = benches[name]
        lines += [f"{out}/build/{name}/Vtb.mk: $(COV_SOURCES)",
                  f"\t$(call cov_verilate,{top},{files},{params})", "",
                  f"{out}/build/{name}/Vtb: {out}/build/{name}/Vtb.mk {out}/runtime/done",
                  "\t$(call cov_compile)", ""]
    for test in tests:
        lines += [f"{out}/{test['name']}/result: {out}/build/{bench(test)}/Vtb $(COV_RUN_INPUTS)",
                  f"\t$(call cov_run,{test['name']})", ""]
    return "\n".join(lines)


def run(name, binary, out, seed, cache=None):
    """Runs one test on its Verilator build and writes its result line."""
    tests = [t for t in all_tests() if t["name"] == name]
    if not tests:
        raise SystemExit(f"no such test: {name}")
    test = tests[0]
    out.mkdir(parents=True, exist_ok=True)
    log = out / "run.log"
    log.write_text("")
    (out / "coverage.dat").unlink(missing_ok=True)
    note = ""
    if test.get("gen") is not None and test["gen"].exists():
        if run_tests.generate([sys.executable, str(test["gen"])], out, log, None, cache=cache):
            note = "vector generation failed"
    if not note and test.get("case") is not None:
        if run_tests.generate([sys.executable, str(test["generator"]), "--case", str(test["case"])],
                              out, log, None, cache=cache):
            note = "model generation failed"
    if not note:
        # Verilator's random reset stands in for the simulator's random-start option
        args = [a for a in test["args"] if a.startswith("+")]
        if name.endswith("@random"):
            args.insert(0, "+verilator+rand+reset+2")
        code = run_tests.run([str(binary), f"+verilator+seed+{seed}",
                              f"+verilator+coverage+file+{out / 'coverage.dat'}",
                              f"+vecdir={out}"] + args, log, None)
        results = run_tests.RESULT_RE.findall(log.read_text(errors="replace"))
        if code:
            note = f"exit code {code}"
        elif not results:
            note = "no RESULT line"
        elif int(results[-1][1]) or not int(results[-1][0]):
            note = f"{results[-1][0]} passed, {results[-1][1]} failed"
    (out / "result").write_text(f"FAIL {note}\n" if note else "PASS\n")
    print(f"{'FAIL' if note else 'PASS':5} {name} {note}", flush=True)
    # A listed test's failure is judged by the check step, which reports it
    return 1 if note and name not in run_tests.read_listing(KNOWN_ISSUES) else 0


def exclusions(vlt):
    """Checks that every excluded line still reads as quoted and writes Verilator's
    coverage_off directives."""
    directives = ["`verilator_config"]
    problems = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.match(r"(\S+):(\d+)(?:-(\d+))? `([^`]+)`(?: `([^`]+)`)? (\S.*)$", line)
        if not match:
            problems.append(f"line {number} is not FILE:FIRST[-LAST] `TEXT` [`TEXT`] REASON")
            continue
        name, first, last, first_text, last_text, _ = match.groups()
        first, last = int(first), int(last or first)
        source = ROOT / name
        text = source.read_text(errors="replace").splitlines() if source.is_file() else []
        if not 1 <= first <= last <= len(text):
            problems.append(f"line {number}: {name} has no lines {first}-{last}")
            continue
        if first_text not in text[first - 1]:
            problems.append(f"line {number}: {name}:{first} no longer reads `{first_text}`")
        if last_text is not None and last_text not in text[last - 1]:
            problems.append(f"line {number}: {name}:{last} no longer reads `{last_text}`")
        directives.append(f'coverage_off -file "*{name}" -lines {first}-{last}')
    if problems:
        raise SystemExit("stale exclusions:\n  " + "\n  ".join(problems))
    # Rewritten only on a change, because every build depends on it
    text = "\n".join(directives) + "\n"
    if not vlt.exists() or vlt.read_text() != text:
        vlt.parent.mkdir(parents=True, exist_ok=True)
        vlt.write_text(text)
    return 0


def regroup(folder):
    """Moves the testbench classes (modules and packages named tb_*) out of Verilator's
    fast groups into a group of their own, Vtb_vm_classes_bench, and lists it in
    Vtb_classes.mk."""
    classes = folder / "Vtb_classes.mk"
    text = classes.read_text()
    block = re.search(r"^VM_CLASSES_FAST \+= \\\n((?:[ \t]+\S+ \\\n)*)", text, re.M)
    if block is None:
        raise SystemExit(f"{classes}: no VM_CLASSES_FAST list")
    kept, bench = [], []
    for name in block.group(1).split():
        if name == "\\":
            continue
        if name.startswith("Vtb_tb_"):
            bench.append(name)
            continue
        group = folder / f"{name}.cpp"
        if re.fullmatch(r"Vtb_vm_classes_\d+", name):
            lines = group.read_text().splitlines()
            members = [line for line in lines if line.startswith('#include "Vtb_tb_')]
            bench += [line.split('"')[1][:-len(".cpp")] for line in members]
            rest = [line for line in lines if line not in members]
            group.write_text("\n".join(rest) + "\n")
            if not any(line.startswith("#include") for line in rest):
                continue
        kept.append(name)
    if not bench:
        raise SystemExit(f"{folder}: no testbench class among the fast classes")
    (folder / "Vtb_vm_classes_bench.cpp").write_text(
        "".join(f'#include "{name}.cpp"\n' for name in bench))
    listing = "".join(f"  {name} \\\n" for name in kept + ["Vtb_vm_classes_bench"])
    classes.write_text(text[:block.start(1)] + listing + text[block.end(1):])
    return 0


def cover_points(tests, out):
    """COVER counts of the top-level runs summed per bench, against the least counts required."""
    counts = defaultdict(lambda: defaultdict(int))
    required = defaultdict(dict)
    for test in tests:
        if test.get("case") is None:
            continue
        for arg in test["args"]:
            if arg.startswith("+cover_require="):
                for item in arg.split("=", 1)[1].split(","):
                    point, _, least = item.partition(":")
                    required[bench(test)][point] = max(int(least or 1),
                                                       required[bench(test)].get(point, 0))
        log = out / test["name"] / "run.log"
        text = log.read_text(errors="replace") if log.exists() else ""
        for point, count in re.findall(r"^COVER (\S+) (\d+)\s*$", text, re.M):
            counts[bench(test)][point] += int(count)
    rows, problems = [], []
    for name in sorted(counts.keys() | required.keys()):
        rows.append(f"Cover points summed over the {name} runs")
        for point in sorted(counts[name].keys() | required[name].keys()):
            count, least = counts[name].get(point, 0), required[name].get(point, 0)
            mark = f"  required {least}" if least else ""
            rows.append(f"  {point:24} {count:8}{mark}")
            if count < least:
                problems.append(f"cover point {point} of {name} reached {count} times, "
                                f"{least} required")
        rows.append("")
    return rows, problems


def check(out):
    """Merges, annotates and sums up, then fails on any test, data file, figure or cover point
    that falls short."""
    tests = all_tests()
    listed = run_tests.read_listing(KNOWN_ISSUES)
    problems = []
    known = []
    data = []
    for test in tests:
        folder = out / test["name"]
        result = (folder / "result").read_text().strip() if (folder / "result").exists() else ""
        dat = folder / "coverage.dat"
        if test["name"] in listed:
            known.append(f"known issue, as listed: test {test['name']}: {result or 'did not run'}: "
                         f"{listed[test['name']]}")
        elif result != "PASS":
            problems.append(f"test {test['name']}: {result or 'did not run'}")
        if not dat.exists() or dat.stat().st_size == 0:
            if test["name"] not in listed:
                problems.append(f"test {test['name']}: missing or empty coverage file")
        else:
            data.append(str(dat))
    if not data:
        raise SystemExit("no coverage data")

    # Verilator merges and annotates, lcov sums up over rtl/ without the macro models
    tool = ["verilator_coverage"]
    subprocess.run(tool + ["--write", str(out / "merged.dat")] + data, cwd=ROOT, check=True)
    subprocess.run(tool + ["--write-info", str(out / "all.info"), str(out / "merged.dat")],
                   cwd=ROOT, check=True)
    subprocess.run(tool + ["--annotate", str(out / "annotated"), str(out / "merged.dat")],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    lcov = ["lcov", "--quiet", "--branch-coverage"]
    subprocess.run(lcov + ["--extract", str(out / "all.info"), "rtl/*", "--output-file",
                           str(out / "extracted.info")], cwd=ROOT, check=True)
    subprocess.run(lcov + ["--remove", str(out / "extracted.info"), "rtl/macros/*",
                           "--output-file", str(out / "rtl.info")], cwd=ROOT, check=True)
    listing = subprocess.run(lcov[:1] + lcov[2:] + ["--list", str(out / "rtl.info")], cwd=ROOT,
                             capture_output=True, text=True)
    summary = subprocess.run(lcov[:1] + lcov[2:] + ["--summary", str(out / "rtl.info"),
                                                    "--fail-under-lines", "90",
                                                    "--fail-under-branches", "90"],
                             cwd=ROOT, capture_output=True, text=True)
    if listing.returncode:
        problems.append(f"lcov --list failed: {listing.stderr.strip()}")
    if summary.returncode:
        problems.append("lines or branches of rtl/ below 90%, or lcov failed: "
                        + summary.stderr.strip())

    below = []
    for record in (out / "rtl.info").read_text().split("end_of_record"):
        figures = dict(re.findall(r"^(SF|LF|LH|BRF|BRH):(.*)$", record, re.M))
        if "SF" in figures and any(int(figures.get(hit, 0)) < 0.9 * int(figures.get(found, 0))
                                   for found, hit in (("LF", "LH"), ("BRF", "BRH"))):
            below.append(Path(figures["SF"]).name)

    rows, cover_problems = cover_points(tests, out)
    problems += cover_problems
    report = [listing.stdout, summary.stdout,
              f"Files below 90% of lines or branches: {', '.join(below) or 'none'}", ""] + rows + [f"{len(tests)} tests, "
              f"{sum(1 for line in EXCLUSIONS.read_text().splitlines() if line[:1] not in ('', '#'))}"
              " exclusions in dv/coverage/exclusions.txt"] + known + problems
    (out / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"summary in {out / 'summary.txt'}, annotated sources in {out / 'annotated'}")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=("rules", "exclusions", "regroup", "run", "check"))
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--test", help="test of the run step")
    parser.add_argument("--binary", type=Path, help="Verilator build of the run step")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--vectors", type=Path, help="vector cache of the run step, as make test's")
    args = parser.parse_args()
    if args.step == "rules":
        print(rules(args.out))
        return 0
    if args.step == "exclusions":
        return exclusions(args.out)
    if args.step == "regroup":
        return regroup(args.out)
    if args.step == "run":
        return run(args.test, args.binary, args.out, args.seed, args.vectors)
    return check(args.out)


if __name__ == "__main__":
    sys.exit(main())
