#!/usr/bin/env python3
"""Writes rotator inputs and the model's z for the rotator bench."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from ankmodel.rotate import rotate  # noqa: E402

VECTORS = 200
E_T_MIN = -4
E_T_MAX = 30


def value(rng):
    """A 16-bit value of random magnitude, with the full-scale ends now and then."""
    if rng.random() < 0.1:
        return rng.choice([-32768, -32767, 32767])
    bits = rng.randint(1, 16)
    return rng.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    lines = []
    for n in range(VECTORS):
        # Every exponent is covered before the rest are drawn at random
        e_t = E_T_MIN + n if n <= E_T_MAX - E_T_MIN else rng.randint(E_T_MIN, E_T_MAX)
        qh_re = [[value(rng) for _ in range(4)] for _ in range(4)]
        qh_im = [[value(rng) for _ in range(4)] for _ in range(4)]
        y_re = [value(rng) for _ in range(4)]
        y_im = [value(rng) for _ in range(4)]
        z_re, z_im, zsat = rotate(qh_re, qh_im, y_re, y_im, e_t)
        words = [e_t]
        for i in range(4):
            for r in range(4):
                words += [qh_re[i][r], qh_im[i][r]]
        for r in range(4):
            words += [y_re[r], y_im[r]]
        for i in range(4):
            words += [z_re[i], z_im[i]]
        words.append(int(zsat))
        lines.append(" ".join(str(w) for w in words))

    (args.out / "rotate_vectors.txt").write_text(
        f"{len(lines)}\n" + "\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
