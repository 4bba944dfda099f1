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
        lines += half_way(antennas, rng)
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


def half_way(antennas, rng):
    """Sums at e_t = -3, the largest right shift (17), that lie on the rounding
    point k 2^17 + 2^16 of every output or one below it, with both signs, small
    and up to 2^33. Antennas 2 and up give a random part and antennas 0 and 1
    (2^14 and 1 on the real or the imaginary part of y) bring each sum to its
    target."""
    e_t = -3
    shift = 14 - e_t
    lines = []
    for n in range(12):
        on_imag = n % 2 == 1
        below = (n // 2) % 2 == 1
        large = n >= 4
        y = [0] * antennas
        y[0] = 1 << 14
        y[1] = 1
        for r in range(2, antennas):
            y[r] = rng.choice([-32768, 32767]) if large else 0
        qh_re = [[0] * antennas for _ in range(antennas)]
        qh_im = [[0] * antennas for _ in range(antennas)]
        for i in range(antennas):
            for r in range(2, antennas):
                qh_re[i][r] = value(rng)
                qh_im[i][r] = value(rng)
            # real and imaginary sums of row i as c_re x + d_re and c_im x + d_im in the
            # entries x of antennas 0 and 1 that set them
            rest_re = sum(qh_re[i][r] * y[r] for r in range(2, antennas))
            rest_im = sum(qh_im[i][r] * y[r] for r in range(2, antennas))
            if on_imag:
                rest_re, rest_im = -rest_im, rest_re
            targets = []
            for rest in (rest_re, rest_im):
                k = (rest >> shift) + rng.randint(-3, 3) if large else rng.randint(-4, 3)
                targets.append(k * (1 << shift) + (1 << (shift - 1)) - int(below) - rest)
            high_re, low_re = divmod(targets[0], 1 << 14)
            high_im, low_im = divmod(targets[1], 1 << 14)
            if on_imag:
                # acc_re = -sum Im QH Im y and acc_im = sum Re QH Im y
                qh_im[i][0], qh_im[i][1] = -high_re, -low_re
                qh_re[i][0], qh_re[i][1] = high_im, low_im
            else:
                qh_re[i][0], qh_re[i][1] = high_re, low_re
                qh_im[i][0], qh_im[i][1] = high_im, low_im
        y_re = [0] * antennas if on_imag else y
        y_im = y if on_imag else [0] * antennas
        for i in range(antennas):
            acc_re = sum(qh_re[i][r] * y_re[r] - qh_im[i][r] * y_im[r] for r in range(antennas))
            acc_im = sum(qh_re[i][r] * y_im[r] + qh_im[i][r] * y_re[r] for r in range(antennas))
            for acc in (acc_re, acc_im):
                assert acc % (1 << shift) == (1 << (shift - 1)) - int(below), "sum off its point"
            assert all(-32768 <= v <= 32767 for v in qh_re[i] + qh_im[i]), "entry out of range"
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
