#!/usr/bin/env python3
"""Writes R slices, phasor table entries and pilot vectors with the model's rotated slices and taps."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from ankmodel import pilot  # noqa: E402
from ankmodel.fixed import rnd  # noqa: E402

VECTORS = 400
Z_LIMIT = (1 << 21) - 1

# Saturation sections. Stream k of entry 0 and entry 1 has the phasor angle k
# times the step (12-bit units), so neighbouring streams of entry 0 differ by
# about a quarter turn and those of entry 1 by about an eighth.
SAT_STEPS = ((1023, 513), (1024, 512), (1025, 511))
SAT_VECTORS = 64
SAT_VALUES = (-32768, -32767, -32700, 32700, 32766, 32767)
SAT_KINDS = ("re+", "re-", "im+", "im-", "conj")
R_MAX = (1 << (pilot.R_W - 1)) - 1
R_MIN = -(1 << (pilot.R_W - 1))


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

    settings = [nstreams, parity, int(tracked), int(pilot_mark), amp]
    line = words_of(settings, perm, row_qam, codes, z_re, z_im, slices, turned, taps)
    return line, saturations(slices, turned, perm, pairs, nstreams)


def words_of(settings, perm, row_qam, codes, z_re, z_im, slices, turned, taps):
    antennas = len(perm)
    words = settings + perm + row_qam + codes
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


def stepped_entry(antennas, step):
    """Table entry with the phasor angle k step on stream k."""
    phis = [pilot.wrap(k * step << (pilot.ANG_W - pilot.PH_ANG_W)) for k in range(antennas)]
    return pilot.entry_phasors(phis, antennas)


def saturating_vector(rng, antennas, entries):
    """Tracked vector without pilot whose off-diagonal entries sit at and near the 16-bit limits."""
    nstreams = antennas if rng.random() < 0.75 else rng.randint(2, antennas)
    perm = list(range(nstreams))
    rng.shuffle(perm)
    perm += list(range(nstreams, antennas))
    qam = [rng.randint(0, 3) for _ in range(antennas)]
    row_qam = [qam[p] for p in perm]
    parity = rng.randint(0, 1)
    codes = [rng.randrange(16) for _ in range(antennas)]

    slices = []
    for _ in range(antennas):
        rmm = rng.randint(0, R_MAX)
        off_re = [rng.choice(SAT_VALUES) for _ in range(antennas - 1)]
        off_im = [rng.choice(SAT_VALUES) for _ in range(antennas - 1)]
        slices.append((rmm, off_re, off_im))
    z_re = [rng.randint(-Z_LIMIT, Z_LIMIT) for _ in range(antennas)]
    z_im = [rng.randint(-Z_LIMIT, Z_LIMIT) for _ in range(antennas)]

    turned = pilot.rotate_slices(slices, perm, entries[parity][1], nstreams)
    settings = [nstreams, parity, 1, 0, rng.randint(0, 1)]
    line = words_of(settings, perm, row_qam, codes, z_re, z_im, slices, turned, {})
    return line, saturations(slices, turned, perm, entries[parity][1], nstreams)


def saturations(slices, turned, perm, pairs, nstreams):
    """Turned parts beyond 16 bits by part and sign, each checked against the model's limit.

    conj counts those turned by the conjugate of a table phasor."""
    counts = {key: 0 for key in SAT_KINDS}
    for p in range(2, nstreams + 1):
        m = nstreams - p
        _, off_re, off_im = slices[p - 1]
        _, out_re, out_im = turned[p - 1]
        for k in range(1, p):
            q_re, q_im = pilot.pair_phasor(pairs, perm[m], perm[m + k])
            wide = {
                "re": rnd(off_re[k - 1] * q_re - off_im[k - 1] * q_im, pilot.PH_FRAC),
                "im": rnd(off_re[k - 1] * q_im + off_im[k - 1] * q_re, pilot.PH_FRAC),
            }
            model = {"re": out_re[k - 1], "im": out_im[k - 1]}
            for part, value in wide.items():
                if value > R_MAX:
                    limit, key = R_MAX, part + "+"
                elif value < R_MIN:
                    limit, key = R_MIN, part + "-"
                else:
                    continue
                if model[part] != limit:
                    raise ValueError(f"model gives {model[part]} for {value}, not {limit}")
                counts[key] += 1
                counts["conj"] += int(perm[m] > perm[m + k])
    return counts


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
    drawn = [vector(rng, antennas, entries, n % 16 == 15) for n in range(VECTORS)]
    sections = [(f"random, {VECTORS} vectors", entries, drawn)]

    # Saturation sections, each with its own table
    for quarter, eighth in SAT_STEPS:
        entries = [stepped_entry(antennas, quarter), stepped_entry(antennas, eighth)]
        drawn = [saturating_vector(rng, antennas, entries) for _ in range(SAT_VECTORS)]
        sections.append((f"steps {quarter} and {eighth}, {SAT_VECTORS} vectors", entries, drawn))

    # Saturated parts of the expected slices
    totals = {key: 0 for key in SAT_KINDS}
    for number, (title, _, drawn) in enumerate(sections):
        counts = {key: sum(c[key] for _, c in drawn) for key in SAT_KINDS}
        print(f"{antennas} antennas, section {number} ({title}): saturated parts " +
              ", ".join(f"{key} {count}" for key, count in counts.items()))
        if number > 0:
            for key in SAT_KINDS:
                totals[key] += counts[key]
    missing = [key for key, count in totals.items() if count == 0]
    if missing:
        print(f"error: the saturation sections reach no {', '.join(missing)}", file=sys.stderr)
        return 1

    text = f"{len(sections)}\n"
    for _, entries, drawn in sections:
        text += f"{len(drawn)}\n{table_line(antennas, entries)}\n"
        text += "\n".join(line for line, _ in drawn) + "\n"
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / f"layer_tap_vectors_{antennas}.txt").write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
