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


def vectors(antennas, seed):
    """Lines of e_t, Q^H, y, z and the saturation flag."""
    rng = random.Random(seed)
    lines = []
    for n in range(VECTORS):
        # Every exponent is covered before the rest are drawn at random
        e_t = E_T_MIN + n if n <= E_T_MAX - E_T_MIN else rng.randint(E_T_MIN, E_T_MAX)
        qh_re = [[value(rng) for _ in range(antennas)] for _ in range(antennas)]
        qh_im = [[value(rng) for _ in range(antennas)] for _ in range(antennas)]
        y_re = [value(rng) for _ in range(antennas)]
        y_im = [value(rng) for _ in range(antennas)]
        z_re, z_im, zsat = rotate(qh_re, qh_im, y_re, y_im, e_t, n_ant=antennas)
        words = [e_t]
        for i in range(antennas):
            for r in range(antennas):
                words += [qh_re[i][r], qh_im[i][r]]
        for r in range(antennas):
            words += [y_re[r], y_im[r]]
        for i in range(antennas):
            words += [z_re[i], z_im[i]]
        words.append(int(zsat))
        lines.append(" ".join(str(w) for w in words))
    if antennas > 4:
        lines += full_scale(antennas)
    return lines


def line_of(antennas, e_t, q_re, q_im, y_re, y_im):
    """One line for Q^H and y with every entry of a kind alike."""
    qh_re = [[q_re] * antennas for _ in range(antennas)]
    qh_im = [[q_im] * antennas for _ in range(antennas)]
    z_re, z_im, zsat = rotate(qh_re, qh_im, [y_re] * antennas, [y_im] * antennas, e_t,
                              n_ant=antennas)
    words = [e_t] + [q_re, q_im] * (antennas * antennas) + [y_re, y_im] * antennas
    for i in range(antennas):
        words += [z_re[i], z_im[i]]
    words.append(int(zsat))
    return " ".join(str(w) for w in words)


def full_scale(antennas):
    """Sums of eight full-scale products, up to 2^34, which only a 36-bit sum holds."""
    lines = []
    for e_t in (-4, -3, 0, 14):
        lines.append(line_of(antennas, e_t, -32768, -32768, -32768, -32768))
        lines.append(line_of(antennas, e_t, -32768, -32768, -32768, 32767))
        lines.append(line_of(antennas, e_t, -32768, 32767, 32767, -32768))
        lines.append(line_of(antennas, e_t, 32767, -32768, -32768, 32767))
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--antennas", type=int, default=4, choices=(4, 8))
    args = parser.parse_args(argv)

    args.out.mkdir(parents=True, exist_ok=True)
    lines = vectors(args.antennas, args.seed)
    (args.out / f"rotate_vectors_{args.antennas}.txt").write_text(
        f"{len(lines)}\n" + "\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
