#!/usr/bin/env python3
"""Writes the pilot bench's items at the small build with its own generator."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "pilot"))

import gen  # noqa: E402

if __name__ == "__main__":
    sys.exit(gen.main(["--antennas", "2"] + sys.argv[1:]))
