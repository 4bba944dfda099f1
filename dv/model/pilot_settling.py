#!/usr/bin/env python3
"""Settling of the phase loop under constant per-stream offsets on noiseless channels."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from tests.test_pilot import decision_errors, right_from, run_case, settings_of  # noqa: E402


def offsets_of(pattern, rng, degrees, nstreams):
    if pattern == "uniform":
        return rng.uniform(-180, 180, nstreams)
    if pattern == "same":
        return [degrees] * nstreams
    if pattern == "alternate":
        return [degrees if k % 2 == 0 else -degrees for k in range(nstreams)]
    return [degrees * f for f in (1, 1 / 3, -1 / 2, -1, 1 / 2, -1 / 3, 1 / 4, -1 / 4)[:nstreams]]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--n-ant", type=int, default=4)
    parser.add_argument("--qam", type=int, nargs="+", default=[0, 1, 2, 3])
    parser.add_argument("--gain", type=int, default=0)
    parser.add_argument("--symbols", type=int, default=16)
    parser.add_argument("--tones", type=int, default=24)
    parser.add_argument("--pilot-every", type=int, default=3)
    parser.add_argument("--seeds", type=int, default=10)
    parser.add_argument("--pattern", default="uniform", choices=("uniform", "same", "alternate", "spread"))
    parser.add_argument("--degrees", type=float, nargs="+", default=[0.0],
                        help="offset magnitudes of the fixed patterns")
    args = parser.parse_args()

    for qam in args.qam:
        for degrees in args.degrees:
            firsts = []
            for seed in range(args.seeds):
                rng = np.random.default_rng(1000 + seed)
                offsets = [math.radians(d) for d in offsets_of(args.pattern, rng, degrees, args.n_ant)]
                settings = settings_of(qam, args.n_ant, tones=args.tones, symbols=args.symbols, gain=args.gain)
                result, sent = run_case(settings, 2000 + seed, lambda s: offsets,
                                        range(0, args.tones, args.pilot_every), args.n_ant)
                firsts.append(right_from(decision_errors(result, sent, settings)))
            print(f"n_ant {args.n_ant} qam {qam} g {args.gain} {args.pattern} {degrees:g} right from {firsts}",
                  flush=True)


if __name__ == "__main__":
    main()
