#!/usr/bin/env python3
"""Plant one fault in a copy of a gate netlist, for make eq-selftest.

--invert MODULE makes the first INVx1 of the first module whose name begins
with MODULE a buffer. --swap MODULE gives the first two instances of other
modules of the netlist inside MODULE each other's module. Exits 1 if the
netlist offers no place for the fault.
"""

import argparse
import re
import sys
from pathlib import Path

MODULE_RE = re.compile(r"^module\s+(\S+)\s*\(.*?^endmodule", re.M | re.S)
INSTANCE_RE = re.compile(r"^(\s*)(\S+)(\s+)(\\\S+|\w+)(\s*\()", re.M)


def invert(text, prefix):
    for match in MODULE_RE.finditer(text):
        if match.group(1).startswith(prefix):
            body = match.group(0)
            changed = body.replace("INVx1_ASAP7_75t_R", "BUFx2_ASAP7_75t_R", 1)
            if changed != body:
                return text[:match.start()] + changed + text[match.end():]
    return None


def swap(text, parent):
    modules = {match.group(1): match for match in MODULE_RE.finditer(text)}
    if parent not in modules:
        return None
    match = modules[parent]
    body = match.group(0)
    units = [found for found in INSTANCE_RE.finditer(body) if found.group(2) in modules]
    if len(units) < 2 or units[0].group(2) == units[1].group(2):
        return None
    first, second = units[0], units[1]
    changed = (body[:first.start(2)] + second.group(2) + body[first.end(2):second.start(2)]
               + first.group(2) + body[second.end(2):])
    return text[:match.start()] + changed + text[match.end():]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("output", type=Path)
    fault = parser.add_mutually_exclusive_group(required=True)
    fault.add_argument("--invert", metavar="MODULE")
    fault.add_argument("--swap", metavar="MODULE")
    args = parser.parse_args()

    text = args.netlist.read_text()
    changed = invert(text, args.invert) if args.invert else swap(text, args.swap)
    if changed is None:
        print(f"eq_fault: no place for the fault in {args.netlist}")
        return 1
    args.output.write_text(changed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
