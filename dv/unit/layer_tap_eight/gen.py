#!/usr/bin/env python3
"""Writes the eight-antenna vectors of the R rotation and pilot tap bench with its own generator."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "layer_tap"))

import gen  # noqa: E402

if __name__ == "__main__":
    sys.exit(gen.main(["--antennas", "8"] + sys.argv[1:]))
