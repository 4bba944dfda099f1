#!/usr/bin/env python3
"""Writes the eight-antenna ingest bench's tones and the model's scaled matrices."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from ankmodel.ingest import derive, ingest_tone  # noqa: E402

N_ANT = 8
SEED = 8801

# Packets: stream count, constellations, N0 register, tones and channel style
PACKETS = (
    (8, [3] * 8, 0x0003_1415, 16, "full"),
    (5, [0, 1, 2, 3, 1, 0, 0, 0], 0, 12, "small"),
    (1, [2, 0, 0, 0, 0, 0, 0, 0], 0x40, 6, "extreme"),
    (8, [0, 1, 2, 3, 3, 2, 1, 0], 0xFFFF_FFFF, 8, "full"),
    (7, [1, 1, 2, 2, 3, 3, 0, 0], 0, 4, "zero"),
    (6, [3, 2, 1, 0, 3, 2, 0, 0], 0x0000_0400, 4, "zero"),
    (3, [2, 3, 1, 0, 0, 0, 0, 0], 0x0123_4567, 16, "octaves"),
    (8, [2] * 8, 0x10, 24, "mixed"),
)


def channel(rng, style, tone):
    """One tone's 8x8 complex channel as port integers."""
    shape = (N_ANT, N_ANT)
    if style == "full":
        return rng.integers(-32768, 32768, shape), rng.integers(-32768, 32768, shape)
    if style == "small":
        return rng.integers(-8, 8, shape), rng.integers(-8, 8, shape)
    if style == "extreme":
        pick = rng.integers(0, 2, (2,) + shape)
        return np.where(pick[0] == 1, -32768, 32767), np.where(pick[1] == 1, -32768, 32767)
    if style == "zero":
        return np.zeros(shape, dtype=np.int64), np.zeros(shape, dtype=np.int64)
    if style == "octaves":
        top = 1 << (tone % 16)
        return rng.integers(-top, top, shape), rng.integers(-top, top, shape)
    return channel(rng, ("full", "small", "extreme", "zero", "octaves")[tone % 5], tone)


def signed32(value):
    return value - (1 << 32) if value >= (1 << 31) else value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(SEED)

    lines = [str(len(PACKETS))]
    for nstreams, qam, n0reg, tones, style in PACKETS:
        sqrt_n0 = derive(n0reg)[0]
        lines.append(" ".join(str(v) for v in [tones, nstreams] + qam + [signed32(n0reg)]))
        for tone in range(tones):
            h_re, h_im = channel(rng, style, tone)
            a_re, a_im, x, e_t = ingest_tone(h_re, h_im, qam, nstreams, sqrt_n0, n_ant=N_ANT)
            values = []
            for r in range(N_ANT):
                for c in range(N_ANT):
                    values += [int(h_re[r][c]), int(h_im[r][c])]
            lines.append(" ".join(str(v) for v in values))
            values = []
            for r in range(N_ANT):
                for c in range(N_ANT):
                    values += [int(a_re[r][c]), int(a_im[r][c])]
            lines.append(" ".join(str(v) for v in values))
            lines.append(" ".join(str(int(v)) for v in list(x[:N_ANT]) + [e_t]))

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "ingest_model.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
