#!/usr/bin/env python3
"""Draws the planted-fault lines once and writes the mutant table."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = Path(__file__).resolve().parent / "mutants.tsv"

# Each unit's files and the test expected to catch a fault in them
UNITS = {
    "regs": (["ank_regs*.sv"], "unit_regs"),
    "ingest": (["ank_ingest*.sv", "ank_ctx_queue.sv", "ank_noise_derive.sv", "ank_frame*.sv"],
               "unit_ingest"),
    "qrd": (["ank_qrd*.sv", "ank_cordic*.sv"], "unit_qrd"),
    "rstore": (["ank_rstore*.sv"], "unit_rstore"),
    "rotate": (["ank_rotate*.sv", "ank_cmac*.sv"], "unit_rotate"),
    "mcu": (["ank_mcu*.sv"], "unit_mcu"),
    "sorter": (["ank_sorter*.sv", "ank_merge*.sv", "ank_sort_*.sv"], "unit_sorter"),
    "paths": (["ank_paths*.sv", "ank_layer.sv"], "top_basic"),
    "llr": (["ank_llr*.sv"], "unit_llr"),
    "out": (["ank_out*.sv"], "unit_out"),
    "jobdma": (["ank_jobdma.sv", "ank_job_*.sv"], "unit_jobdma"),
    "sortnet": (["ank_sortnet*.sv"], "unit_sortnet"),
    "prior_line": (["ank_prior_line*.sv"], "unit_prior_line"),
    "pilot": (["ank_pilot.sv", "ank_pilot_acc.sv", "ank_pilot_cordic.sv", "ank_pilot_table.sv",
               "ank_pilot_cos.sv"], "unit_pilot"),
    "pilot_tap": (["ank_layer_rrot*.sv", "ank_pilot_tap*.sv"], "unit_layer_tap"),
}

# The fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=[\w\)\]] )\+(?= )", "-"),
    (r"(?<=[\w\)\]] )-(?= )", "+"),
    (r">>>", ">>"),
    (r"(?<![<>=!])!(?!=)", ""),
    (r"~(?=[\w(])", ""),
    (r"\+ 1\b", "+ 2"),
]

CONTROL = re.compile(r"(\bif\b|\bcase\b|(?<![A-Za-z])(valid|ready|state|last|first|credit|bank|"
                     r"count|full|empty|take|claim|release|done|half|kmode|level|busy|pop|push|"
                     r"illegal|hold|admit|start|phase)(?![a-z]))", re.I)
SKIP = re.compile(r"^\s*(//|\*|/\*|`|import|module|endmodule|input|output|parameter|localparam|"
                  r"typedef|logic|function|endfunction|end|begin|assert|assume|cover|property|"
                  r"endproperty|\$|else\s*$|default)")


def line_ranges(listing):
    """Line ranges of a list file, FILE:FIRST[-LAST] and a reason on each line."""
    ranges = {}
    for line in Path(listing).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        place = line.split()[0]
        name, _, span = place.partition(":")
        first, _, last = span.partition("-")
        ranges.setdefault(name, []).append((int(first), int(last or first)))
    return ranges


def candidates(unit, patterns, ranges=None):
    lines = []
    for pattern in patterns:
        for path in sorted((ROOT / "rtl").glob(pattern)):
            name = str(path.relative_to(ROOT))
            if ranges is not None and name not in ranges:
                continue
            in_assert = False
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if "ifndef SYNTHESIS" in text:
                    in_assert = True
                if in_assert:
                    if "endif" in text:
                        in_assert = False
                    continue
                if ranges is not None and not any(a <= number <= b for a, b in ranges[name]):
                    continue
                code = text.split("//")[0]
                if not code.strip() or SKIP.match(code):
                    continue
                for old, new in OPERATORS:
                    if re.search(old, code):
                        kind = "control" if CONTROL.search(code) else "data"
                        lines.append(f"{unit}\t{path.relative_to(ROOT)}\t{number}\t{kind}")
                        break
    return lines


def shuffle(lines, seed):
    proc = subprocess.run(["shuf", f"--random-source={seed}"], input="\n".join(lines) + "\n",
                          capture_output=True, text=True, check=True)
    return [line for line in proc.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed-file", default=str(Path(__file__).resolve().parent / "seed.bin"))
    parser.add_argument("--units", nargs="+", choices=sorted(UNITS), default=sorted(UNITS),
                        help="draw only from these units")
    parser.add_argument("--lines", help="draw only from the line ranges of this list")
    parser.add_argument("--bench-suffix", default="",
                        help="appended to each unit's test, such as _eight for its bench at "
                             "eight antennas")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST",
                        help="name this test for the unit's rows instead of its usual one, "
                             "such as a bench that drives the lines of the draw")
    args = parser.parse_args()
    ranges = line_ranges(args.lines) if args.lines else None
    tests = {unit: test + args.bench_suffix for unit, (_, test) in UNITS.items()}
    for pair in args.test:
        unit, _, test = pair.partition("=")
        if unit not in UNITS or not test:
            parser.error(f"--test takes UNIT=TEST with a known unit, not {pair}")
        tests[unit] = test

    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    taken = {tuple(row.split("\t")[1:3]) for row in existing[1:] if row and not row.startswith("#")}

    pool = []
    for unit, (patterns, _) in UNITS.items():
        if unit not in args.units:
            continue
        pool += [c for c in candidates(unit, patterns, ranges)
                 if tuple(c.split("\t")[1:3]) not in taken]
    drawn = shuffle(pool, args.seed_file)
    control = [d for d in drawn if d.endswith("control")][: args.count // 2]
    data = [d for d in drawn if d.endswith("data")][: args.count - len(control)]

    rows = existing[:] if existing else [
        "# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product",
        "id\tunit\tfile\tline\tkind\told\tnew\ttest"]
    next_id = max((int(row.split("\t")[0]) for row in rows if row and row[0].isdigit()), default=0) + 1
    for entry in control + data:
        unit, file, number, kind = entry.split("\t")
        text = (ROOT / file).read_text().splitlines()[int(number) - 1]
        code = text.split("//")[0]
        for old, new in OPERATORS:
            match = re.search(old, code)
            if match:
                mutated = code[: match.start()] + new + code[match.end():]
                break
        rows.append("\t".join([str(next_id), unit, file, number, kind, code.strip(),
                               mutated.strip(), tests[unit]]))
        next_id += 1
    TABLE.write_text("\n".join(rows) + "\n")
    print(f"{len(control) + len(data)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
