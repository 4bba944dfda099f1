#!/usr/bin/env python3
"""Collect the per-unit synthesis results into one table, and fail if a unit
misses the clock or was not timed as its constraints say."""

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
RESET_PORT = "i_rst_n"
RESET_SECTION_RE = re.compile(r"^== (.+)$")
ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)$")
STARTPOINT_RE = re.compile(r"^Startpoint (\S+),")
NO_PATH = "no path is found"
SDC_WARNING_RE = re.compile(r"^Warning: \[(SDC-\d+)\].*$", re.M)

COLUMNS = ("unit", "cells", "registers", "area um2", "slack ps",
           "ideal ps", "reset ps", "reset out ps", "worst path")


def reset_slack(folder, sections, title, may_be_empty):
    """Slack of the worst path of one section of reset.txt."""
    lines = [line for line in sections.get(title, []) if line.strip()]
    if not lines:
        raise ValueError(f"{folder}: no section '{title}' in reset.txt")
    if lines == [NO_PATH] and may_be_empty:
        return "none"
    endpoint = ENDPOINT_RE.match(lines[0])
    start = STARTPOINT_RE.match(lines[1]) if len(lines) > 1 else None
    if not endpoint or not start or start.group(1) != RESET_PORT:
        raise ValueError(f"{folder}: reset.txt, section '{title}' does not "
                         f"begin with a timed path from {RESET_PORT}: "
                         f"{lines[0]!r}")
    return f"{float(endpoint.group(2)):.0f}"


def read_reset(folder):
    """Worst slacks from the reset port, into registers and to outputs."""
    sections = {}
    current = None
    for line in (folder / "reset.txt").read_text().splitlines():
        heading = RESET_SECTION_RE.match(line)
        if heading:
            current = sections.setdefault(heading.group(1), [])
        elif current is None:
            raise ValueError(f"{folder}: reset.txt begins without a section")
        else:
            current.append(line)
    return (reset_slack(folder, sections, f"from {RESET_PORT}", False),
            reset_slack(folder, sections, f"from {RESET_PORT} to outputs",
                        True))


def read_unit(folder):
    log = (folder / "synth.log").read_text()
    match = RESULT_RE.search(log)
    if not match:
        raise ValueError(f"{folder}: no result line in synth.log")

    # A constraint that synthesis could not apply is only a warning there
    skipped = SDC_WARNING_RE.findall(log)
    if skipped:
        raise ValueError(f"{folder}: synth.log has {len(skipped)} constraint warnings "
                         f"({', '.join(sorted(set(skipped)))}), so the run was not timed as written")
    cells, registers, area, period, verdict, margin = match.groups()
    slack = int(margin) if verdict == "met with" else -int(margin)

    # Worst path of the layout estimate, and those of its paths that start
    # at the reset
    worst = None
    reset_paths = []
    for line in (folder / "estimate.txt").read_text().splitlines():
        path = PATH_RE.match(line)
        if not path:
            continue
        if worst is None or float(path.group(3)) < worst[2]:
            worst = (path.group(1), path.group(2), float(path.group(3)))
        if path.group(1) == RESET_PORT:
            reset_paths.append(f"{RESET_PORT} -> "
                               f"{CELL_TAG_RE.sub('', path.group(2))} "
                               f"{float(path.group(3)):.0f}")

    ideal = "-"
    for line in (folder / "results.txt").read_text().splitlines():
        found = IDEAL_RE.match(line)
        if found:
            ideal = f"{float(found.group(1)):.0f}"

    reset, reset_out = read_reset(folder)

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
        "reset ps": reset,
        "reset out ps": reset_out,
        "worst path": f"{start} -> {end}",
        "period": period,
        "reset paths": reset_paths,
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("folders", nargs="+", type=Path)
    args = parser.parse_args()
    args.out.unlink(missing_ok=True)

    rows = []
    failed = []
    for folder in args.folders:
        try:
            rows.append(read_unit(folder))
        except (OSError, ValueError) as error:
            failed.append(str(error))
    if not failed and len({row["period"] for row in rows}) != 1:
        failed.append("the units were timed at unlike periods: "
                      + " ".join(f"{row['unit']}={row['period']}" for row in rows))
    if failed:
        print("\n".join(failed), file=sys.stderr)
        return 1

    widths = {column: max(len(column), *(len(row[column]) for row in rows))
              for column in COLUMNS}

    lines = [
        f"Slow corner (SS, RVT), clock period {rows[0]['period']} ps.",
        "slack: layout estimate of the synthesis run (wires, clock tree, "
        "port buffers).",
        "ideal: ideal clock and fan-out wires before buffering.",
        f"Both time the reset {RESET_PORT} like any data input.",
        f"reset: worst path from {RESET_PORT}, ideal clock as above.",
        f"reset out: the same, ending at an output (none if no output "
        f"depends on {RESET_PORT} without a register).",
        "",
        "  ".join(column.ljust(widths[column]) for column in COLUMNS).rstrip(),
        "  ".join("-" * widths[column] for column in COLUMNS),
    ]
    for row in rows:
        lines.append("  ".join(row[column].ljust(widths[column])
                               for column in COLUMNS).rstrip())
    lines.append("")
    lines.append(f"Paths from {RESET_PORT} among the latest of each kind in "
                 "the estimate, slack in ps:")
    for row in rows:
        for path in row["reset paths"] or ["none"]:
            lines.append(f"  {row['unit']}  {path}")
    missed = [row["unit"] for row in rows if int(row["slack ps"]) < 0]
    lines.append("")
    lines.append("missed: " + (" ".join(missed) if missed else "none"))

    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
