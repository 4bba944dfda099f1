#!/usr/bin/env python3
"""Vectors and expected LLRs for the LLR unit testbench at eight antennas."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "llr"))
import gen  # noqa: E402

if __name__ == "__main__":
    gen.main(["--n-ant", "8"] + sys.argv[1:])
