#!/usr/bin/env python3
"""Applies each planted fault of the table to a copy of the RTL and runs its test."""

import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402
from jobserver import JobSlots, children_cpu, job_environment  # noqa: E402

RESULT_RE = re.compile(r"^RESULT: (\d+) passed, (\d+) failed\s*$", re.M)


def read_table():
    rows = []
    lines = (HERE / "mutants.tsv").read_text().splitlines()
    header = None
    for line in lines:
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if header is None:
            header = fields
            continue
        rows.append(dict(zip(header, fields)))
    return rows


def listed(name):
    """Lines of a plain list file, without comments."""
    path = HERE / name
    if not path.exists():
        return {}
    entries = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            key, _, reason = line.partition(" ")
            entries[key] = reason.strip()
    return entries


def top_knobs(name):
    """The plusargs of a top-level test from its list."""
    for line in (ROOT / "dv" / "tb" / "tests.txt").read_text().splitlines():
        words = shlex.split(line)
        if words and words[0] == name:
            return words[1:]
    return []


def mirror(row, build):
    """A copy of the tree with the fault applied to one line of one RTL file."""
    work = build / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    (work / "dv").symlink_to(ROOT / "dv")
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return None
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return work


EQY_TEMPLATE = """[gold]
read_slang -D SYNTHESIS {params} {gold} {blackboxes} --top {top}
prep -top {top}

[gate]
read_slang -D SYNTHESIS {params} {gate} {blackboxes} --top {top}
prep -top {top}
{matching}{collect}
[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
"""

# One partition per matched net rather than per bit, where a module's bits
# would start hundreds of solver runs
JOIN_NETS = """
[collect *]
join *
"""

# Both designs meet only at the top's ports, in one partition
PORTS_ONLY = """
[match *]
nodefault
gold-match i_*
gold-match o_*

[partition *]
merge *
"""

PARAM_RE = re.compile(r"^[A-Z][A-Z0-9_]*=\S+$")


def proof_setup(words):
    """The proof's top and options from a line of equivalent.txt, the reason left out."""
    setup = {"top": words[0], "params": [], "sources": [], "blackboxes": [], "ports": False,
             "join": False}
    for word in words[1:]:
        if PARAM_RE.match(word):
            setup["params"].append(word)
        elif word.endswith((".sv", ".f")):
            setup["sources"].append(word)
        elif word.startswith("blackbox:"):
            setup["blackboxes"].append(word.removeprefix("blackbox:"))
        elif word == "match:ports":
            setup["ports"] = True
        elif word == "collect:join":
            setup["join"] = True
        else:
            break
    return setup


def expand_sources(names):
    """Source files in reading order, with file lists opened."""
    files = []
    for name in names:
        if name.endswith(".f"):
            lines = (ROOT / name).read_text().split()
            files += expand_sources([line for line in lines if line != "-f"])
        elif name not in files:
            files.append(name)
    return files


def prove_equivalent(row, work, setup, timeout):
    """Equivalence of the unit with and without the fault, by the open checker.

    RTL sources come from the tree and from the faulty copy, anything else from
    the tree on both sides."""
    files = expand_sources(["rtl/ank_pkg.sv"] + setup["sources"] + [row["file"]])
    job = work / "equiv.eqy"
    job.write_text(EQY_TEMPLATE.format(
        params=" ".join(f"-G {p}" for p in setup["params"]), top=setup["top"],
        gold=" ".join(str(ROOT / f) for f in files),
        gate=" ".join(str((work if f.startswith("rtl/") else ROOT) / f) for f in files),
        blackboxes=" ".join(f"--blackboxed-module {b}" for b in setup["blackboxes"]),
        matching=PORTS_ONLY if setup["ports"] else "", collect=JOIN_NETS if setup["join"] else ""))
    with open(work / "equiv.log", "w") as handle:
        proc = subprocess.Popen(["eqy", "-f", "-d", str(work / "equiv"), str(job)], cwd=work,
                                stdout=handle, stderr=subprocess.STDOUT, env=job_environment(),
                                start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return False
    return code == 0 and "DONE (PASS" in (work / "equiv.log").read_text(errors="replace")


def run_one(row, sim, build, timeout, cache):
    work = mirror(row, build)
    if work is None:
        return row, "GONE", "line no longer holds the old text"
    equivalent = listed("equivalent.txt")
    if row["id"] in equivalent:
        setup = proof_setup(equivalent[row["id"]].split())
        if prove_equivalent(row, work, setup, timeout):
            place = " ".join([setup["top"]] + setup["params"])
            return row, "EQUIV", f"proved equivalent on {place}"
        return row, "SURVIVED", "listed as equivalent, but the proof did not pass"
    out = work / "out"
    out.mkdir()
    log = work / "run.log"
    log.write_text("")
    env = job_environment()
    if row["test"].startswith("unit_"):
        unit = row["test"].removeprefix("unit_")
        gen = [sys.executable, str(ROOT / "dv" / "unit" / unit / "gen.py")]
        files, top, extra = f"dv/unit/{unit}/files.f", f"tb_{unit}", []
        if not (ROOT / "dv" / "unit" / unit / "gen.py").exists():
            gen = None
    else:
        gen = [sys.executable, str(ROOT / "dv" / "model" / "gen_top.py"), "--case",
               str(ROOT / "dv" / "tests" / "cases" / f"{row['test']}.json")]
        files, top = "dv/tb/files.f", "tb_top"
        extra = [f"+test={row['test']}"] + top_knobs(row["test"])
    # The generators read no RTL, so the tree's vectors serve every faulty copy
    if gen is not None and run_tests.generate(gen, out, log, timeout, cache=cache) != 0:
        return row, "NOVECTORS", "the test's vectors could not be generated"
    with open(log, "a") as handle:
        build_cmd = shlex.split(sim) + ["-f", files, "--top", top, "--lint-only"]
        if subprocess.run(build_cmd, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                          env=env).returncode != 0:
            return row, "NOBUILD", "the mutated copy does not build"
        cmd = shlex.split(sim) + ["-f", files, "--top", top, "--seed", "1",
                                  f"+vecdir={out}"] + extra
        try:
            code = subprocess.run(cmd, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                  env=env, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return row, "TIMEOUT", f"no result within {timeout} s, not a kill"
    text = log.read_text(errors="replace")
    results = RESULT_RE.findall(text)
    if code != 0:
        return row, "KILLED", f"exit code {code}"
    if results and int(results[-1][1]) > 0:
        return row, "KILLED", f"{results[-1][1]} checks failed"
    if not results:
        return row, "KILLED", "test ended without a result"
    return row, "SURVIVED", f"{results[-1][0]} checks passed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--all", action="store_true", help="also units not yet in CI")
    parser.add_argument("--only", default="", help="comma-separated row ids")
    parser.add_argument("--vectors", default="", help="vector cache, as make test's")
    args = parser.parse_args()

    sim = os.environ.get("SIM")
    if not sim:
        print("SIM is not set; run through make mutants")
        return 2
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    cache = (ROOT / args.vectors).resolve() if args.vectors else None
    enabled = listed("ci_units.txt")
    waived = listed("waived.txt")
    rows = [r for r in read_table() if args.all or r["unit"] in enabled]
    only = {name for name in args.only.split(",") if name}
    if only:
        unknown = only - {r["id"] for r in rows}
        if unknown:
            print(f"no such rows among the units in CI: {', '.join(sorted(unknown, key=int))}")
            return 1
        rows = [r for r in rows if r["id"] in only]
    if not rows:
        print("no mutant rows for the units in CI")
        return 1

    # Proofs and the longer benches first, so that none of them starts last
    equivalent = listed("equivalent.txt")
    rows.sort(key=lambda row: (row["id"] not in equivalent, not row["test"].startswith("top_"),
                               not row["test"].endswith("_eight"), int(row["id"])))
    outcome = []
    start = time.monotonic()
    slots = JobSlots(args.jobs)
    for row, status, note in slots.run_all((run_one, r, sim, build, args.timeout, cache)
                                           for r in rows):
        print(f"{status:8} {row['id']:>3} {row['unit']:8} {row['file']}:{row['line']}  "
              f"'{row['old']}' -> '{row['new']}'  ({note})", flush=True)
        outcome.append((row, status))

    killed = sum(1 for _, s in outcome if s in ("KILLED", "EQUIV"))
    failing = ("SURVIVED", "TIMEOUT", "GONE", "NOBUILD", "NOVECTORS")
    bad = [(r, s) for r, s in outcome if s in failing and r["id"] not in waived]
    for row, status in outcome:
        if row["id"] in waived:
            print(f"waived: mutant {row['id']} ({status}): {waived[row['id']]}")
    sharing = " in make's job slots" if slots.shared else ""
    print(f"mutants: {killed} passed, {len(bad)} failed, {time.monotonic() - start:.0f} s wall, "
          f"{children_cpu() / 60:.1f} CPU-minutes, at most {args.jobs} at a time{sharing}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
