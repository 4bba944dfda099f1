#!/usr/bin/env python3
"""Writes R slices, phasor table entries and pilot vectors with the model's rotated slices and taps."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from ankmodel import pilot  # noqa: E402

VECTORS = 400
Z_LIMIT = (1 << 21) - 1


def entry(rng, antennas):
    """Phasors of one table entry from random loop phases, with angle 0 now and then."""
    if rng.random() < 0.1:
        phis = [0] * antennas
    else:
        phis = [rng.randrange(-(1 << 15), 1 << 15) for _ in range(antennas)]
    return pilot.entry_phasors(phis, antennas)


def r_value(rng, limit):
    return rng.randint(-limit, limit)


def vector(rng, antennas, entries, edge):
    """One line: the vector's settings, table entries, slices and z, then the expected results."""
    nstreams = rng.randint(1, antennas)
    perm = list(range(nstreams))
    rng.shuffle(perm)
    perm += list(range(nstreams, antennas))
    qam = [rng.randint(0, 3) for _ in range(antennas)]
    row_qam = [qam[p] for p in perm]
    parity = rng.randint(0, 1)
    tracked = rng.random() < 0.85
    amp = rng.randint(0, 1)
    codes = [rng.randrange(16) for _ in range(antennas)]
    if rng.random() < 0.1:
        codes = [0] * antennas
    pilot_mark = rng.random() < 0.8

    # Entries of R up to the bound of the normalized matrix, full scale at the edges
    limit = 16888 if antennas > 4 else 3 << 13
    slices = []
    for p in range(1, antennas + 1):
        rmm = rng.randint(0, limit)
        if edge:
            off_re = [rng.choice([-32768, 32767, -32767]) for _ in range(antennas - 1)]
            off_im = [rng.choice([-32768, 32767, -32767]) for _ in range(antennas - 1)]
        else:
            off_re = [r_value(rng, limit) for _ in range(antennas - 1)]
            off_im = [r_value(rng, limit) for _ in range(antennas - 1)]
        slices.append((rmm, off_re, off_im))
    z_re = [rng.randint(-Z_LIMIT, Z_LIMIT) for _ in range(antennas)]
    z_im = [rng.randint(-Z_LIMIT, Z_LIMIT) for _ in range(antennas)]

    # The store's slice words keep their unused entries, so the model sees the same
    pairs = entries[parity][1] if tracked else pilot.entry_phasors([0] * antennas, antennas)[1]
    turned = pilot.rotate_slices(slices, perm, pairs, nstreams)

    # Edge slices can break the tap's bounds, so they carry no pilot
    taps = {}
    values = pilot.values_of(codes, nstreams)
    pilot_mark = pilot_mark and not edge
    if tracked and pilot_mark:
        try:
            for p, stream, t_re, t_im in pilot.tap(z_re, z_im, turned, perm, row_qam, values, amp,
                                                   nstreams):
                taps[p] = (stream, t_re, t_im)
        except OverflowError:
            # Drawn entries beyond the bound of a row of R, so no pilot
            pilot_mark = False
            taps = {}

    words = [nstreams, parity, int(tracked), int(pilot_mark), amp]
    words += perm + row_qam + codes
    for n in range(antennas):
        words += [z_re[n], z_im[n]]
    for rmm, off_re, off_im in slices:
        words.append(rmm)
        for k in range(antennas - 1):
            words += [off_re[k], off_im[k]]
    for rmm, off_re, off_im in turned:
        words.append(rmm)
        for k in range(antennas - 1):
            words += [off_re[k], off_im[k]]
    for p in range(1, antennas + 1):
        stream, t_re, t_im = taps.get(p, (0, 0, 0))
        words += [int(p in taps), stream, t_re, t_im]
    return " ".join(str(w) for w in words)


def table_line(antennas, entries):
    """Both entries: the stream phasors, then the pair phasors in (a, b) order with a < b."""
    words = []
    for streams, pairs in entries:
        for re, im in streams:
            words += [re, im]
        for a in range(antennas):
            for b in range(a + 1, antennas):
                words += list(pairs[(a, b)])
    return " ".join(str(w) for w in words)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--antennas", type=int, default=4, choices=(4, 8))
    args = parser.parse_args(argv)

    rng = random.Random(args.seed)
    antennas = args.antennas
    entries = [entry(rng, antennas), entry(rng, antennas)]
    lines = [vector(rng, antennas, entries, n % 16 == 15) for n in range(VECTORS)]
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / f"layer_tap_vectors_{antennas}.txt").write_text(
        f"{len(lines)}\n{table_line(antennas, entries)}\n" + "\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
