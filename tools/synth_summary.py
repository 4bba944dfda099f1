#!/usr/bin/env python3
"""Collect the per-unit synthesis results into one table."""

import argparse
import re
import sys
from pathlib import Path

RESULT_RE = re.compile(
    r"FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of (\d+) ps is (met with|missed by) (\d+) ps")
PATH_RE = re.compile(r"^Path from (\S+) to (\S+?): .*slack (-?[\d.]+)")
CELL_TAG_RE = re.compile(r"\$_\w+?_(?=/)")
IDEAL_RE = re.compile(r"^worst slack (\S+)")

COLUMNS = ("unit", "cells", "registers", "area um2", "slack ps",
           "ideal ps", "worst path")


def read_unit(folder):
    log = (folder / "synth.log").read_text()
    match = RESULT_RE.search(log)
    if not match:
        raise ValueError(f"{folder}: no result line in synth.log")
    cells, registers, area, period, verdict, margin = match.groups()
    slack = int(margin) if verdict == "met with" else -int(margin)

    # Worst path of the layout estimate
    worst = None
    for line in (folder / "estimate.txt").read_text().splitlines():
        path = PATH_RE.match(line)
        if path and (worst is None or float(path.group(3)) < worst[2]):
            worst = (path.group(1), path.group(2), float(path.group(3)))

    ideal = "-"
    for line in (folder / "results.txt").read_text().splitlines():
        found = IDEAL_RE.match(line)
        if found:
            ideal = f"{float(found.group(1)):.0f}"

    # Register names lose the tag of their cell kind, as in r[3]$_DFF_P_/D
    start, end = (worst[0], worst[1]) if worst else ("-", "-")
    start = CELL_TAG_RE.sub("", start)
    end = CELL_TAG_RE.sub("", end)
    return {
        "unit": folder.name,
        "cells": cells,
        "registers": registers,
        "area um2": f"{float(area):.0f}",
        "slack ps": str(slack),
        "ideal ps": ideal,
        "worst path": f"{start} -> {end}",
        "period": period,
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("folders", nargs="+", type=Path)
    args = parser.parse_args()

    rows = [read_unit(folder) for folder in args.folders]
    widths = {column: max(len(column), *(len(row[column]) for row in rows))
              for column in COLUMNS}

    lines = [
        f"Slow corner (SS, RVT), clock period {rows[0]['period']} ps.",
        "slack: layout estimate of the synthesis run (wires, clock tree, "
        "port buffers).",
        "ideal: ideal clock and fan-out wires before buffering.",
        "",
        "  ".join(column.ljust(widths[column]) for column in COLUMNS).rstrip(),
        "  ".join("-" * widths[column] for column in COLUMNS),
    ]
    for row in rows:
        lines.append("  ".join(row[column].ljust(widths[column])
                               for column in COLUMNS).rstrip())
    missed = [row["unit"] for row in rows if int(row["slack ps"]) < 0]
    lines.append("")
    lines.append("missed: " + (" ".join(missed) if missed else "none"))

    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
