#!/usr/bin/env python3
"""Writes the QRD bench's vectors for the two-antenna build."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "qrd"))

import gen  # noqa: E402

if __name__ == "__main__":
    gen.main(sys.argv[1:] + ["--n-ant", "2"])
