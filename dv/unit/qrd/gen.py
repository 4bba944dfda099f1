#!/usr/bin/env python3
"""Writes the QRD bench's input matrices and the model's expected store writes."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from ankmodel.ingest import derive, ingest_tone  # noqa: E402
from ankmodel.qrd import qrd_tone  # noqa: E402

PORT_STD = 3000.0
E_T_ZERO = 30

# One seed per case, so a new case leaves the others' channels as they were
SEEDS = {
    "rayleigh": 1101,
    "directed": 1102,
    "refused": 1103,
    "reset": 1104,
    "speed": 1105,
    "pacing": 1106,
}


class Packet:
    def __init__(self, name, nstreams, qam, n0reg, rank_thresh, bank):
        self.name = name
        self.nstreams = nstreams
        self.qam = qam
        self.n0reg = n0reg
        self.rank_thresh = rank_thresh
        self.bank = bank
        self.tones = []
        self.release = 20
        self.refusal = 0
        self.speed = 0
        self.gap_max = 3
        self.reset_after = 0
        self.reset_wait = 0


def rayleigh(rng, nstreams):
    """Port-level H of one tone, i.i.d. complex Gaussian, absent columns zero."""
    h = (rng.standard_normal((4, 4)) + 1j * rng.standard_normal((4, 4))) * PORT_STD / np.sqrt(2)
    h[:, nstreams:] = 0
    h_re = np.clip(np.round(h.real), -32768, 32767).astype(np.int64)
    h_im = np.clip(np.round(h.imag), -32768, 32767).astype(np.int64)
    return h_re, h_im


def from_ports(pkt, h_re, h_im):
    sqrt_n0 = derive(pkt.n0reg)[0]
    a_re, a_im, x, e_t = ingest_tone(h_re, h_im, pkt.qam, pkt.nstreams, sqrt_n0)
    return a_re, a_im, x, e_t


def noise_for_snr(snr_db):
    """N0 register value (4 fractional bits) for a per-stream SNR at the ports."""
    n0 = (PORT_STD ** 2) / (10 ** (snr_db / 10))
    return int(round(n0 * 16))


def add_random(pkt, rng, count):
    for _ in range(count):
        h_re, h_im = rayleigh(rng, pkt.nstreams)
        pkt.tones.append(from_ports(pkt, h_re, h_im))


def directed(rng):
    tones = []

    # Pivot order 2, 3, 0, 1: orthogonal columns of rising norm in that order
    h_re = np.zeros((4, 4), dtype=np.int64)
    h_im = np.zeros((4, 4), dtype=np.int64)
    size = {2: 1000, 3: 1700, 0: 2600, 1: 3500}
    for c, rows in ((0, (1, 2)), (1, (0, 3)), (2, (3, 1)), (3, (2, 0))):
        h_re[rows[0]][c] = size[c]
        h_im[rows[1]][c] = size[c] // 2
    tones.append(("order_2301", h_re, h_im, None))

    # Orthogonal full-scale channel: (1 + j) times a Hadamard matrix at 2^13
    had = np.array([[1, 1, 1, 1], [1, -1, 1, -1], [1, 1, -1, -1], [1, -1, -1, 1]], dtype=np.int64)
    tones.append(("orthogonal_full_scale", None, None,
                  (had * 8192, had * 8192, np.zeros(4, dtype=np.int64), 3)))

    # Singular channel: columns 1 and 3 repeat columns 0 and 2
    h_re, h_im = rayleigh(rng, 4)
    h_re[:, 1] = h_re[:, 0]
    h_im[:, 1] = h_im[:, 0]
    h_re[:, 3] = h_re[:, 2]
    h_im[:, 3] = h_im[:, 2]
    tones.append(("singular", h_re, h_im, None))

    # Columns 1 and 3 tie for the least norm, so the lower index goes first
    h_re = np.zeros((4, 4), dtype=np.int64)
    h_im = np.zeros((4, 4), dtype=np.int64)
    for c, (row, size) in enumerate(((0, 3000), (1, 1200), (2, 2500), (3, 1200))):
        h_re[row][c] = size
    tones.append(("norm_tie", h_re, h_im, None))

    # All-zero tone
    zero = np.zeros((4, 4), dtype=np.int64)
    tones.append(("all_zero", None, None, (zero, zero, np.zeros(4, dtype=np.int64), E_T_ZERO)))
    return tones


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    packets = []
    rng = np.random.default_rng(SEEDS["rayleigh"])

    # Random channels, every stream count, mixed constellations
    bank = 0
    for nstreams, count, qam in ((4, 48, [2, 2, 2, 2]), (1, 12, [3, 0, 0, 0]),
                                 (2, 16, [0, 3, 0, 0]), (3, 16, [1, 2, 3, 0]),
                                 (4, 24, [0, 1, 2, 3])):
        snr = rng.uniform(5.0, 30.0)
        pkt = Packet(f"rayleigh_n{nstreams}", nstreams, qam, noise_for_snr(snr),
                     int(rng.integers(0, 600)), bank)
        add_random(pkt, rng, count)
        packets.append(pkt)
        bank ^= 1

    # A threshold high enough to flag a good share of random tones
    pkt = Packet("rank_thresh", 4, [2, 2, 2, 2], noise_for_snr(20.0), 3600, bank)
    add_random(pkt, rng, 16)
    packets.append(pkt)
    bank ^= 1

    # Zero forcing, no extension rows
    pkt = Packet("rayleigh_zf", 4, [2, 2, 2, 2], 0, 100, bank)
    add_random(pkt, rng, 16)
    packets.append(pkt)
    bank ^= 1

    # Directed tones
    rng = np.random.default_rng(SEEDS["directed"])
    pkt = Packet("directed", 4, [1, 1, 1, 1], 0, 64, bank)
    for _, h_re, h_im, raw in directed(rng):
        if raw is None:
            pkt.tones.append(from_ports(pkt, h_re, h_im))
        else:
            pkt.tones.append(raw)
    packets.append(pkt)
    bank ^= 1

    # This bank stays READY long after its packet, so the packet after the
    # next one finds it taken and must wait for it
    packets[-1].release = 400
    rng = np.random.default_rng(SEEDS["refused"])
    pkt = Packet("short", 2, [2, 2, 0, 0], noise_for_snr(12.0), 0, bank)
    add_random(pkt, rng, 1)
    packets.append(pkt)
    bank ^= 1
    pkt = Packet("refused", 4, [3, 3, 3, 3], noise_for_snr(25.0), 200, bank)
    pkt.refusal = 1
    add_random(pkt, rng, 8)
    packets.append(pkt)
    bank ^= 1

    # Reset in mid-packet with tones in every part of the array. The rest of
    # this packet is never sent, and the next one starts on bank 0 in the
    # first clock after the reset.
    rng = np.random.default_rng(SEEDS["reset"])
    pkt = Packet("reset", 3, [2, 1, 0, 0], noise_for_snr(18.0), 0, bank)
    pkt.reset_after = 40
    pkt.reset_wait = 3
    pkt.gap_max = 0
    add_random(pkt, rng, 64)
    packets.append(pkt)
    bank = 0

    # Speed: 1,024 tones at full rate
    rng = np.random.default_rng(SEEDS["speed"])
    pkt = Packet("speed", 4, [3, 3, 3, 3], noise_for_snr(30.0), 0, bank)
    pkt.speed = 1
    pkt.gap_max = 0
    pkt.release = 10
    add_random(pkt, rng, 1024)
    packets.append(pkt)

    not_identity = 0
    rank_flags = 0
    rng = np.random.default_rng(SEEDS["pacing"])
    with open(args.out / "packets.txt", "w") as pf, \
            open(args.out / "matrices.txt", "w") as mf, \
            open(args.out / "expected.txt", "w") as ef:
        first_index = 0
        for pkt in packets:
            sqrt_n0, inv_mant, inv_exp, n0_zero = derive(pkt.n0reg)
            qam_word = sum(q << (2 * j) for j, q in enumerate(pkt.qam))
            pf.write(f"{first_index} {len(pkt.tones)} {pkt.bank} {pkt.release} {pkt.refusal} "
                     f"{pkt.speed} {pkt.nstreams} {qam_word} {pkt.n0reg} {sqrt_n0} {inv_mant} "
                     f"{inv_exp} {int(n0_zero)} {pkt.rank_thresh} {len(pkt.tones) - 1} "
                     f"{pkt.reset_after} {pkt.reset_wait}\n")
            for t, (a_re, a_im, x, e_t) in enumerate(pkt.tones):
                res = qrd_tone(a_re, a_im, x, pkt.nstreams, pkt.rank_thresh)
                if res.overflow:
                    raise SystemExit(f"{pkt.name} tone {t}: working values leave 22 bits")
                if list(res.perm[:pkt.nstreams]) != list(range(pkt.nstreams)):
                    not_identity += 1
                rank_flags += int(res.rank_def)
                gap = int(rng.integers(0, pkt.gap_max + 1)) if pkt.gap_max else 0
                values = [gap, t, e_t]
                for r in range(4):
                    for c in range(4):
                        values += [int(a_re[r][c]), int(a_im[r][c])]
                values += [int(v) for v in x]
                mf.write(" ".join(str(v) for v in values) + "\n")

                values = []
                for i in range(4):
                    for r in range(4):
                        values += [int(res.QH_re[i][r]), int(res.QH_im[i][r])]
                for rmm, off_re, off_im in res.slices:
                    values.append(int(rmm))
                    for k in range(3):
                        values += [int(off_re[k]), int(off_im[k])]
                values += [int(p) for p in res.perm]
                values.append(int(res.rank_def))
                ef.write(" ".join(str(v) for v in values) + "\n")
            first_index += len(pkt.tones)

    # The directed tones must be what they claim to be
    directed_pkt = next(p for p in packets if p.name == "directed")
    checks = [qrd_tone(*t[:3], directed_pkt.nstreams, directed_pkt.rank_thresh)
              for t in directed_pkt.tones]
    if list(checks[0].perm) != [2, 3, 0, 1]:
        raise SystemExit(f"order tone picks {checks[0].perm}, not [2, 3, 0, 1]")
    if not checks[2].rank_def or not checks[4].rank_def:
        raise SystemExit("singular or zero tone does not set the rank flag")
    if list(checks[3].perm[:2]) != [1, 3]:
        raise SystemExit(f"tie tone picks {checks[3].perm}, not 1 before 3")
    if not_identity < 100:
        raise SystemExit(f"only {not_identity} tones with a pivot order other than the identity")

    total = sum(len(p.tones) for p in packets)
    print(f"{len(packets)} packets, {total} tones, {not_identity} with a non-identity order, "
          f"{rank_flags} rank-deficient")


if __name__ == "__main__":
    main()
