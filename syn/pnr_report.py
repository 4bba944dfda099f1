#!/usr/bin/env python3
"""Print the layout results of each block and fail on any missed criterion."""

import argparse
import re
import sys
from pathlib import Path

CORNER_RE = re.compile(r"^corner (\S+)$")
SETUP_RE = re.compile(r"^setup slack (-?[\d.]+)$")
TNS_RE = re.compile(r"^setup tns (-?[\d.]+)$")
HOLD_RE = re.compile(r"^hold slack (-?[\d.]+)$")
UNROUTED_RE = re.compile(r"^unrouted nets (\d+)$")
CELLS_RE = re.compile(r"^cells (\d+)$")
AREA_RE = re.compile(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$")
VIOLATIONS_RE = re.compile(r"Number of violations = (\d+)\.")
CLOCK_RE = re.compile(r"^clock (\S+) period ([\d.]+) sources (\d+)$")
WARNINGS_RE = re.compile(r"^constraint warnings (\d+)$")
CORNERS = ("WC", "BC")
# The clock that the constraints state, and the commands that would take a
# path out of timing or time it otherwise
CONSTRAINTS = Path(__file__).resolve().parent / "ank.sdc"
PERIOD_RE = re.compile(r"^set clock_period (\d+(?:\.\d+)?)\s*$", re.M)
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_disable_timing", "set_clock_groups", "set_case_analysis")
PORTS_RE = re.compile(r"\[get_ports \{([^}]*)\}\]")
# Equivalence steps in the order they run: the RTL against the hierarchical
# netlist unit by unit, the flat netlist against the hierarchical one, and the
# flat netlist against the routed one
EQUIVALENCE_STEPS = ("units", "flat", "gate")
RESULT_RE = re.compile(r"^step=(\S+) tool=(\S+) verdict=(\S+) seconds=(\d+) detail=(.*)$")


class ReportError(Exception):
    pass


def read_layout_report(path):
    """Corner slacks, size and unrouted nets from the final step's report."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    figures = {"corners": {}}
    corner = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        patterns = ((CORNER_RE, "corner"), (SETUP_RE, "setup"), (TNS_RE, "tns"),
                    (HOLD_RE, "hold"), (UNROUTED_RE, "unrouted"),
                    (CELLS_RE, "cells"), (AREA_RE, "area"), (CLOCK_RE, "clock"),
                    (WARNINGS_RE, "warnings"))
        for pattern, key in patterns:
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if key == "corner":
            corner = match.group(1)
            figures["corners"][corner] = {}
        elif key in ("setup", "tns", "hold"):
            if corner is None:
                raise ReportError(f"{path}:{number}: slack before any corner")
            figures["corners"][corner][key] = float(match.group(1))
        elif key == "area":
            figures["area"] = float(match.group(1))
            figures["utilization"] = float(match.group(2))
        elif key == "clock":
            figures.setdefault("clocks", []).append(
                (match.group(1), float(match.group(2)), int(match.group(3))))
        else:
            figures[key] = int(match.group(1))
    for corner in CORNERS:
        found = figures["corners"].get(corner, {})
        for key in ("setup", "tns", "hold"):
            if key not in found:
                raise ReportError(f"{path}: no {key} figure at corner {corner}")
    for key in ("cells", "area", "unrouted", "clocks", "warnings"):
        if key not in figures:
            raise ReportError(f"{path}: no {key} figure")
    return figures


def stated_period():
    """The clock period of the release constraints."""
    found = PERIOD_RE.findall(CONSTRAINTS.read_text()) if CONSTRAINTS.is_file() else []
    if len(found) != 1:
        raise ReportError(f"{CONSTRAINTS}: no single clock period")
    return float(found[0])


def read_constraints(path):
    """Exceptions in force at the final timing, and the ports whose minimum and
    maximum delays are not both given apart, from the constraints it wrote."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text().replace("\\\n", " ")
    exceptions = []
    delays = {}
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in EXCEPTIONS:
            exceptions.append(" ".join(words))
        elif words[0] in ("set_input_delay", "set_output_delay"):
            try:
                value = float(words[1])
            except (IndexError, ValueError):
                raise ReportError(f"{path}: cannot parse '{line.strip()}'") from None
            ports = [port for group in PORTS_RE.findall(line) for port in group.split()]
            if not ports:
                raise ReportError(f"{path}: no port in '{line.strip()}'")
            kinds = [kind for kind in ("min", "max") if f"-{kind}" in words] or ["min", "max"]
            for port in ports:
                for kind in kinds:
                    delays.setdefault(port, {"min": [], "max": []})[kind].append(value)
    together = sorted(port for port, found in delays.items()
                      if not found["min"] or not found["max"]
                      or max(found["min"]) >= min(found["max"]))
    return exceptions, together


def read_drc_count(report, log):
    """Violations left by the detailed router: its report and its last count."""
    if not report.is_file():
        raise ReportError(f"{report} is missing")
    if not log.is_file():
        raise ReportError(f"{log} is missing")
    listed = sum(1 for line in report.read_text().splitlines()
                 if line.startswith("violation type:"))
    counts = VIOLATIONS_RE.findall(log.read_text())
    if not counts:
        raise ReportError(f"{log}: no violation count")
    if int(counts[-1]) != listed:
        raise ReportError(f"{log} counts {counts[-1]} violations, {report} lists {listed}")
    return listed


def read_equivalence(eq_dir):
    """Verdict and run time of each equivalence step, from its result line."""
    steps = {}
    for step in EQUIVALENCE_STEPS:
        path = eq_dir / step / "result.txt"
        if not path.is_file():
            raise ReportError(f"{path} is missing")
        lines = path.read_text().splitlines()
        match = RESULT_RE.match(lines[0]) if len(lines) == 1 else None
        if not match:
            raise ReportError(f"{path}: cannot parse its result line")
        steps[step] = {"name": match.group(1), "tool": match.group(2),
                       "verdict": match.group(3), "seconds": int(match.group(4)),
                       "detail": match.group(5)}
    return steps


def read_units(path):
    """Rows of the unit-by-unit step: module, cells, verdict and run time."""
    if not path.is_file():
        return []
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("step\t"):
        raise ReportError(f"{path}: no header")
    rows = []
    for line in lines[1:]:
        fields = line.split("\t")
        if len(fields) != 8:
            raise ReportError(f"{path}: cannot parse '{line}'")
        rows.append(dict(zip(("step", "module", "parameters", "cells", "units", "verdict",
                              "seconds", "detail"), fields)))
    return rows


def read_block(flow_dir):
    """Every figure that can be read, and the reasons for those that cannot."""
    block = flow_dir.parent.name
    reports = flow_dir / "reports" / "asap7" / block / "base"
    logs = flow_dir / "logs" / "asap7" / block / "base"
    figures = {"block": block}
    errors = []
    try:
        figures.update(read_layout_report(reports / "6_layout.rpt"))
    except ReportError as error:
        errors.append(str(error))
    try:
        figures["drc"] = read_drc_count(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    except ReportError as error:
        errors.append(str(error))
    try:
        figures["exceptions"], figures["together"] = read_constraints(reports / "6_layout.sdc")
    except ReportError as error:
        errors.append(str(error))
    try:
        figures["steps"] = read_equivalence(flow_dir.parent / "eq")
    except ReportError as error:
        errors.append(str(error))
    try:
        figures["units"] = read_units(flow_dir.parent / "eq" / "units" / "units.txt")
    except ReportError as error:
        errors.append(str(error))
    steps = figures.get("steps", {})
    figures["equal"] = (len(steps) == len(EQUIVALENCE_STEPS)
                        and all(step["verdict"] == "equal" for step in steps.values()))
    return figures, errors


def misses(figures, period):
    found = []
    clocks = figures.get("clocks", [])
    if "clocks" in figures and len(clocks) != 1:
        found.append(f"{len(clocks)} clocks timed, not one")
    for name, clock_period, sources in clocks:
        if clock_period != period:
            found.append(f"clock {name} timed at {clock_period:g} ps, not the stated {period:g} ps")
        if sources == 0:
            found.append(f"clock {name} reaches no port")
    if figures.get("warnings"):
        found.append(f"{figures['warnings']} kinds of constraint warning (6_constraint_check.rpt)")
    for exception in figures.get("exceptions", []):
        found.append(f"timing exception in force: {exception}")
    together = figures.get("together", [])
    if together:
        found.append(f"{len(together)} ports without separate minimum and maximum delays, "
                     f"such as {', '.join(together[:4])}")
    for corner, slack in figures.get("corners", {}).items():
        if slack["setup"] < 0:
            found.append(f"setup slack {slack['setup']} ps at {corner}")
        if slack["hold"] < 0:
            found.append(f"hold slack {slack['hold']} ps at {corner}")
    if figures.get("drc"):
        found.append(f"{figures['drc']} router DRC violations")
    if figures.get("unrouted"):
        found.append(f"{figures['unrouted']} unrouted nets")
    for step in figures.get("steps", {}).values():
        if step["verdict"] != "equal":
            found.append(f"equivalence step {step['name']} ({step['tool']}): {step['verdict']} "
                         f"after {step['seconds']} s, {step['detail']}")
    if not figures["equal"]:
        found.append("the routed netlist is not proved equal to the RTL")
    return found


def step_cell(figures, step):
    found = figures.get("steps", {}).get(step)
    if not found:
        return "-"
    word = "yes" if found["verdict"] == "equal" else found["verdict"]
    return f"{word} {found['seconds']} s"


def cell(figures, *keys, form="{}"):
    value = figures
    for key in keys:
        if not isinstance(value, dict) or key not in value:
            return "-"
        value = value[key]
    return form.format(value)


def print_table(header, rows):
    widths = [max(len(row[index]) for row in [header] + rows) for index in range(len(header))]
    for row in [header, ["-" * width for width in widths]] + rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("flow_dirs", nargs="+", type=Path,
                        help="the flow's work folder of each block")
    args = parser.parse_args()
    try:
        period = stated_period()
    except ReportError as error:
        print(f"FAIL {error}")
        return 1

    header = ["block", "cells", "area um2", "util %", "clock ps"]
    for corner in CORNERS:
        header += [f"{corner} WNS", f"{corner} TNS", f"{corner} hold"]
    header += ["DRC", "unrouted", "RTL=units", "flat=hier", "flat=routed", "equal"]
    rows = []
    failed = []
    blocks = []
    for flow_dir in args.flow_dirs:
        figures, errors = read_block(flow_dir)
        blocks.append(figures)
        row = [figures["block"], cell(figures, "cells"), cell(figures, "area", form="{:.0f}"),
               cell(figures, "utilization", form="{:.0f}"),
               " ".join(f"{clock[1]:g}" for clock in figures.get("clocks", [])) or "-"]
        for corner in CORNERS:
            for key in ("setup", "tns", "hold"):
                row.append(cell(figures, "corners", corner, key, form="{:.1f}"))
        row += [cell(figures, "drc"), cell(figures, "unrouted"),
                step_cell(figures, "units"), step_cell(figures, "flat"), step_cell(figures, "gate"),
                "yes" if figures["equal"] else "no"]
        rows.append(row)
        failed += [f"{figures['block']}: {error}" for error in errors]
        failed += [f"{figures['block']}: {miss}" for miss in misses(figures, period)]

    print("Slacks in ps. WNS and hold are the worst setup and hold slacks, TNS the sum of "
          "negative setup slacks. The equivalence columns give each step's verdict and run time.")
    print_table(header, rows)
    for figures in blocks:
        if figures.get("units"):
            print()
            print(f"{figures['block']}: the RTL against the netlist, one kept module at a time")
            print_table(["module", "RTL module", "parameters", "cells", "units", "verdict", "s"],
                        [[unit["step"], unit["module"], unit["parameters"], unit["cells"],
                          unit["units"], unit["verdict"], unit["seconds"]]
                         for unit in figures["units"]])
    if failed:
        print()
        for line in failed:
            print(f"FAIL {line}")
        return 1
    print()
    print(f"PASS {len(rows)} blocks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
