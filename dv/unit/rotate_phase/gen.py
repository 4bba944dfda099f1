#!/usr/bin/env python3
"""Writes inputs of the phase multiply and the model's turned z for its bench."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from ankmodel import pilot  # noqa: E402

VECTORS = 400
Z_MAX = (1 << 21) - 1
Z_MIN = -(1 << 21)
ANTENNAS = (2, 4, 8)


def z_value(rng):
    """A 22-bit value of random magnitude, with the full-scale ends now and then."""
    if rng.random() < 0.15:
        return rng.choice([Z_MIN, Z_MIN + 1, Z_MAX, 0, 1, -1])
    bits = rng.randint(1, 22)
    return rng.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def entry(rng, antennas, kind):
    """Stream phasors of one table entry: from loop phases as ank_pilot forms them,
    at angle 0, or any 16-bit values, which also reach half-way sums and the widest products."""
    if kind == 0:
        phis = [rng.randrange(pilot.ANG_TURN) for _ in range(antennas)]
        return pilot.entry_phasors(phis, antennas)[0]
    if kind == 1:
        return [(pilot.PH_ONE, 0)] * antennas
    if kind == 2:
        return [(rng.choice([8192, -8192, 4096]), rng.choice([0, 8192, -8192])) for _ in range(antennas)]
    return [(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) for _ in range(antennas)]


def line(rng, antennas, n):
    """tracked, parity, zsat in, perm, both entries, z, then the turned z and the flag."""
    tracked = int(n % 4 != 3)
    parity = rng.randint(0, 1)
    zsat_in = int(rng.random() < 0.1)
    perm = list(range(antennas))
    rng.shuffle(perm)
    table = [entry(rng, antennas, rng.choice([0, 0, 1, 2, 3])) for _ in range(2)]
    z_re = [z_value(rng) for _ in range(antennas)]
    z_im = [z_value(rng) for _ in range(antennas)]
    if tracked:
        out_re, out_im, turned = pilot.rotate_z(z_re, z_im, perm, table[parity], antennas)
    else:
        out_re, out_im, turned = z_re, z_im, False
    words = [tracked, parity, zsat_in] + perm
    for streams in table:
        for re, im in streams:
            words += [re, im]
    for m in range(antennas):
        words += [z_re[m], z_im[m]]
    for m in range(antennas):
        words += [out_re[m], out_im[m]]
    words.append(int(zsat_in or turned))
    return " ".join(str(w) for w in words)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    args.out.mkdir(parents=True, exist_ok=True)
    for antennas in ANTENNAS:
        rng = random.Random(args.seed * 10 + antennas)
        lines = [line(rng, antennas, n) for n in range(VECTORS)]
        (args.out / f"phase_vectors_{antennas}.txt").write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
