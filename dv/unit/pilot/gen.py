#!/usr/bin/env python3
"""Writes tap records of random tracked symbols and the model's update of each for the pilot bench."""

import argparse
import cmath
import math
import random
import sys
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from ankmodel import pilot  # noqa: E402

PACKETS = 40
TAP_MAX = (1 << 23) + (1 << 21)
SYMBOL = 0
RESET = 1


def pairs_of(n_ant):
    return [(a, b) for a in range(n_ant) for b in range(a + 1, n_ant)]


def tap_value(rng, mode, residual):
    """t of one record: a turned pilot of random size, a random point, or a small one."""
    if mode == "small":
        return rng.randint(-40, 40), rng.randint(-40, 40)
    if mode == "random":
        return rng.randint(-TAP_MAX, TAP_MAX), rng.randint(-TAP_MAX, TAP_MAX)
    size = (1 << rng.randint(0, 23)) * rng.uniform(0.5, 1.0)
    t = size * cmath.exp(1j * (residual + rng.gauss(0.0, 0.2)))
    return (max(-TAP_MAX, min(TAP_MAX, round(t.real))), max(-TAP_MAX, min(TAP_MAX, round(t.imag))))


def symbol_records(rng, n_ant, nstreams, residuals, large):
    """Vectors of one symbol: spacing and one (valid, stream, t_re, t_im) per pair, with the accumulators."""
    acc = {}
    if large:
        count, pilot_share, mode = 1024, 1.0, "large"
    else:
        count = rng.choice((1, 2, 3, 5, 8, 16, 24, 40))
        pilot_share = rng.choice((0.0, 0.25, 0.5, 1.0))
        mode = rng.choice(("turned", "turned", "random", "small"))
    # One detection order on every tone fills each accumulator of the large symbol to 2^33
    fixed = list(range(nstreams))
    rng.shuffle(fixed)
    vectors = []
    for _ in range(count):
        spacing = 1 if rng.random() < 0.7 else rng.randint(2, 6)
        records = [(0, 0, 0, 0)] * n_ant
        if rng.random() < pilot_share:
            perm = list(fixed)
            if not large:
                rng.shuffle(perm)
            for m, k in enumerate(perm):
                p = nstreams - m
                if large:
                    t_re = TAP_MAX - rng.randint(0, 1000)
                    t_im = -TAP_MAX + rng.randint(0, 1000)
                elif rng.random() < 0.1:
                    t_re, t_im = 0, 0
                else:
                    t_re, t_im = tap_value(rng, mode, residuals[k])
                if rng.random() < 0.05:
                    continue
                records[p - 1] = (1, k, t_re, t_im)
                acc_re, acc_im = acc.get((p, k), (0, 0))
                acc[(p, k)] = (acc_re + t_re, acc_im + t_im)
        vectors.append((spacing, records))
    return vectors, acc


def packet_lines(rng, n_ant, state, large):
    nstreams = n_ant if rng.random() < 0.6 else rng.randint(1, n_ant)
    symbols = rng.choice((1, 2, 3, 4, 6, 8)) if not large else 3
    gain = rng.randint(0, pilot.GAIN_MAX)
    settings = SimpleNamespace(pilot_gain=gain, pilot_amp=0)
    track = pilot.PacketTrack(settings, state)
    true = [rng.uniform(-math.pi, math.pi) for _ in range(n_ant)]
    drift = [rng.uniform(-0.3, 0.3) for _ in range(n_ant)]
    lines = []
    for s in range(symbols):
        track.begin_symbol(s)
        applied = [pilot.applied_angle(phi) * 2 * math.pi / pilot.ANG_TURN for phi in track.loop.phase(s)]
        residuals = [true[k] + drift[k] * s - applied[k] for k in range(n_ant)]
        vectors, acc = symbol_records(rng, n_ant, nstreams, residuals, large and s == 1)
        track.acc = acc
        estimates = track.end_symbol()
        ahead = s + 2 < symbols
        phases = track.loop.phase(s + 2) if ahead else [0] * n_ant
        streams, pairs = pilot.entry_phasors(phases, n_ant)

        words = [SYMBOL, gain, int(ahead), rng.choice((0, 0, 1, 7, 40, 120, 250)), len(vectors)]
        for spacing, records in vectors:
            words.append(spacing)
            for record in records:
                words += list(record)
        writes = [(k, theta & (pilot.ANG_TURN - 1)) for k, theta in enumerate(estimates) if theta is not None]
        words.append(len(writes))
        for k, theta in writes:
            words += [k, theta]
        for re, im in streams:
            words += [re, im]
        for pair in pairs_of(n_ant):
            words += list(pairs[pair])
        lines.append(" ".join(str(w) for w in words))
    return lines


def items(n_ant, seed):
    rng = random.Random(seed)
    state = pilot.State(n_ant)
    lines = []
    for n in range(PACKETS):
        lines += packet_lines(rng, n_ant, state, large=(n == PACKETS // 2))
        # Block or soft reset now and then, at any point of the last update
        if rng.random() < 0.12:
            lines.append(f"{RESET} {rng.randint(0, 260)} {rng.randint(1, 4)}")
            state.count = 0
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--antennas", type=int, default=4, choices=(2, 4, 8))
    args = parser.parse_args(argv)

    args.out.mkdir(parents=True, exist_ok=True)
    lines = items(args.antennas, args.seed)
    (args.out / f"pilot_items_{args.antennas}.txt").write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
