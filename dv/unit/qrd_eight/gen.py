#!/usr/bin/env python3
"""Writes the eight-antenna QRD bench's matrices, the model's expected store writes and the expected tone codes and cuts."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "qrd"))

import kref  # noqa: E402

from ankmodel.consts import rank_scale  # noqa: E402
from ankmodel.ingest import derive, ingest_tone  # noqa: E402
from ankmodel.qrd import qrd_tone  # noqa: E402

N_ANT = 8
WIDTH = 8
QAM_MAX = 3
PORT_STD = 3000.0
E_T_ZERO = 29
SPEED_TONES = 1024
# The speed packet cycles through this many channels, so the model runs once per channel
SPEED_CHANNELS = 128

SEEDS = {
    "rayleigh": 2101,
    "directed": 2102,
    "refused": 2103,
    "reset": 2104,
    "speed": 2105,
    "pacing": 2106,
    "rank_edge": 2107,
    "kcut": 2108,
}

# Random packets: stream count, tones and constellations
RANDOM_PACKETS = (
    (8, 24, [2, 2, 2, 2, 2, 2, 2, 2]),
    (1, 6, [3]),
    (2, 6, [0, 3]),
    (3, 6, [1, 2, 3]),
    (4, 6, [0, 1, 2, 3]),
    (5, 8, [3, 0, 1, 2, 3]),
    (6, 8, [2, 3, 0, 1, 1, 0]),
    (7, 8, [1, 1, 3, 3, 0, 2, 2]),
    (8, 16, [0, 1, 2, 3, 3, 2, 1, 0]),
)


class Packet:
    def __init__(self, name, nstreams, qam, n0reg, rank_thresh, bank):
        self.name = name
        self.nstreams = nstreams
        self.qam = (list(qam) + [0] * WIDTH)[:WIDTH]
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
        self.t16 = 64
        self.t4 = 40
        self.share16 = 16


def pad(values, shape):
    """Values widened with zeros to the bench's eight-antenna shape."""
    values = np.asarray(values, dtype=np.int64)
    out = np.zeros(shape, dtype=np.int64)
    out[tuple(slice(0, n) for n in values.shape)] = values
    return out


def rayleigh(rng, nstreams):
    """Port-level H of one tone, i.i.d. complex Gaussian, absent columns zero."""
    size = (N_ANT, N_ANT)
    h = (rng.standard_normal(size) + 1j * rng.standard_normal(size)) * PORT_STD / np.sqrt(2)
    h[:, nstreams:] = 0
    h_re = np.clip(np.round(h.real), -32768, 32767).astype(np.int64)
    h_im = np.clip(np.round(h.imag), -32768, 32767).astype(np.int64)
    return h_re, h_im


def from_ports(pkt, h_re, h_im):
    sqrt_n0 = derive(pkt.n0reg)[0]
    return ingest_tone(h_re, h_im, pkt.qam, pkt.nstreams, sqrt_n0, n_ant=N_ANT)


def decompose(tone, nstreams, rank_thresh):
    """The model's QRD of one ingested tone."""
    a_re, a_im, x = tone[:3]
    return qrd_tone(a_re, a_im, x, nstreams, rank_thresh, n_ant=N_ANT)


def noise_for_snr(snr_db):
    """N0 register value (4 fractional bits) for a per-stream SNR at the ports."""
    n0 = (PORT_STD ** 2) / (10 ** (snr_db / 10))
    return int(round(n0 * 16))


def add_random(pkt, rng, count):
    for _ in range(count):
        h_re, h_im = rayleigh(rng, pkt.nstreams)
        pkt.tones.append(from_ports(pkt, h_re, h_im))


def directed(rng):
    """Directed tones: name, port H or a ready matrix, the pick order and rank flag they must give."""
    tones = []
    zero = np.zeros((N_ANT, N_ANT), dtype=np.int64)

    # Orthogonal columns of rising norm in the order to be picked, each on a
    # row of its own. The first picks come from the high word.
    order = [5, 2, 7, 0, 3, 6, 1, 4]
    rows = [3, 6, 0, 5, 1, 7, 2, 4]
    h_re = zero.copy()
    h_im = zero.copy()
    for rank, c in enumerate(order):
        size = 800 + 350 * rank
        h_re[rows[c]][c] = size
        h_im[rows[c]][c] = size // 2
    tones.append(("order_" + "".join(str(c) for c in order), h_re, h_im, None, order, None))

    # Orthogonal full-scale channel: (1 + j) times a Hadamard matrix at 2^12
    had = np.array([[1]])
    while had.shape[0] < N_ANT:
        had = np.block([[had, had], [had, -had]])
    had = had * 4096
    tones.append(("orthogonal_full_scale", None, None,
                  (had, had, np.zeros(N_ANT, dtype=np.int64), 2), None, None))

    # Singular channel: every odd column repeats the column before it
    h_re, h_im = rayleigh(rng, N_ANT)
    for c in range(1, N_ANT, 2):
        h_re[:, c] = h_re[:, c - 1]
        h_im[:, c] = h_im[:, c - 1]
    tones.append(("singular", h_re, h_im, None, None, True))

    # Columns 1, 3 and 5 tie for the least norm, so they go in index order
    h_re = zero.copy()
    sizes = (3000, 1200, 2500, 1200, 2800, 1200, 2900, 2600)
    for c, value in enumerate(sizes):
        h_re[c][c] = value
    tones.append(("norm_tie", h_re, zero.copy(), None, [1, 3, 5], None))

    # All-zero tone
    tones.append(("all_zero", None, None,
                  (zero, zero, np.zeros(N_ANT, dtype=np.int64), E_T_ZERO), None, True))
    return tones


def tone_code(pkt, tone, res):
    """Reference code of one tone from the model's R diagonal as written."""
    l_n0 = kref.lg4(derive(pkt.n0reg)[0])
    a_re, a_im = np.asarray(tone[0]), np.asarray(tone[1])
    zero_h = not (np.any(a_re[:, :pkt.nstreams]) or np.any(a_im[:, :pkt.nstreams]))
    rmm = [int(res.slices[p][0]) for p in range(pkt.nstreams)]
    return kref.tone_code(rmm, int(tone[3]), l_n0, zero_h, res.rank_def), zero_h


def kcut_packets(bank):
    """Packets for the codes and the cut, on banks alternating from bank."""
    rng = np.random.default_rng(SEEDS["kcut"])
    packets = []

    def new(name, nstreams, n0reg, rank_thresh=0):
        nonlocal bank
        pkt = Packet(name, nstreams, [2] * nstreams, n0reg, rank_thresh, bank)
        bank ^= 1
        packets.append(pkt)
        return pkt

    # Tones zero in their active columns among random ones, at full and at
    # fewer streams
    zero = np.zeros((N_ANT, N_ANT), dtype=np.int64)
    for nstreams in (N_ANT, 3):
        pkt = new(f"zero_h_n{nstreams}", nstreams, noise_for_snr(15.0))
        for t in range(5):
            if t in (1, 3):
                pkt.tones.append(from_ports(pkt, zero, zero))
            else:
                add_random(pkt, rng, 1)

    # Weak singular channels without noise or rank threshold, whose codes fall
    # below 0 before the clamp
    pkt = new("code_floor", N_ANT, 0)
    for _ in range(3):
        h_re, h_im = rayleigh(rng, N_ANT)
        h_re[:, 1] = h_re[:, 0]
        h_im[:, 1] = h_im[:, 0]
        pkt.tones.append(from_ports(pkt, h_re // 600, h_im // 600))

    # Ties at the cut: one channel four times among others. With LIMIT one
    # short of the tied codes the whole code stays out, with LIMIT equal to
    # them it comes in.
    base = Packet("tie", N_ANT, [2] * N_ANT, noise_for_snr(12.0), 0, 0)
    add_random(base, rng, 8)
    codes = [tone_code(base, tone, decompose(tone, N_ANT, 0))[0] for tone in base.tones]
    middle = sorted(range(8), key=lambda t: codes[t])[3]
    tones = base.tones + [base.tones[middle]] * 3
    tied = codes[middle]
    below = sum(c < tied for c in codes)
    group = sum(c == tied for c in codes) + 3
    for name, target in (("tie_split", below + group - 1), ("tie_whole", below + group)):
        pkt = new(name, N_ANT, base.n0reg)
        pkt.tones = list(tones)
        pkt.share16 = -(-target * 64 // len(tones))
        if kref.limit(len(tones), pkt.share16) != target:
            raise SystemExit(f"{name}: no SHARE16 gives LIMIT {target}")

    # SHARE16 and T16 at 0 and at 64, and above 64 as a fixed-K packet may
    # carry them
    for name, share16, t16 in (("share_0", 0, 64), ("share_64", 64, 64), ("t16_0", 64, 0),
                               ("t16_mid", 64, 20), ("share_over", 100, 64),
                               ("t16_over", 64, 100)):
        pkt = new(name, N_ANT, noise_for_snr(rng.uniform(5.0, 30.0)))
        pkt.share16 = share16
        pkt.t16 = t16
        add_random(pkt, rng, 6)

    # Two packets in the QRD at once: a one-tone packet frees its bank while
    # the long packet after it is in the array, and the third packet, right
    # behind the long one, claims that bank
    pkt = new("dr29_one", N_ANT, noise_for_snr(20.0))
    pkt.release = 4
    add_random(pkt, rng, 1)
    for name, count in (("dr29_long", 100), ("dr29_next", 12)):
        pkt = new(name, N_ANT, noise_for_snr(20.0))
        pkt.gap_max = 0
        pkt.share16 = 24
        add_random(pkt, rng, count)
    return packets


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args(argv)
    args.out.mkdir(parents=True, exist_ok=True)

    packets = []
    rng = np.random.default_rng(SEEDS["rayleigh"])

    # Random channels, every stream count, mixed constellations
    bank = 0
    for nstreams, count, qam in RANDOM_PACKETS:
        snr = rng.uniform(5.0, 30.0)
        pkt = Packet(f"rayleigh_n{nstreams}", nstreams, qam, noise_for_snr(snr),
                     int(rng.integers(0, 600)), bank)
        add_random(pkt, rng, count)
        packets.append(pkt)
        bank ^= 1

    # A threshold high enough to flag a good share of random tones
    pkt = Packet("rank_thresh", N_ANT, [2] * N_ANT, noise_for_snr(20.0), 3000, bank)
    add_random(pkt, rng, 12)
    packets.append(pkt)
    bank ^= 1

    # Zero forcing, no extension rows
    pkt = Packet("rayleigh_zf", N_ANT, [3] * N_ANT, 0, 100, bank)
    add_random(pkt, rng, 12)
    packets.append(pkt)
    bank ^= 1

    # Rank threshold one above 2 R_mm of the tone's least row, which flags it,
    # then exactly 2 R_mm, which does not
    rng = np.random.default_rng(SEEDS["rank_edge"])
    h_re, h_im = rayleigh(rng, N_ANT)
    for above, flagged in ((1, True), (0, False)):
        pkt = Packet(f"rank_edge_{above}", N_ANT, [2] * N_ANT, noise_for_snr(20.0), 0, bank)
        pkt.tones.append(from_ports(pkt, h_re, h_im))
        res = decompose(pkt.tones[0], N_ANT, 0)
        least = min(int(res.R_re[m][res.perm[m]]) for m in range(N_ANT))
        pkt.rank_thresh = rank_scale(N_ANT) * least + above
        if not 0 < pkt.rank_thresh < (1 << 16):
            raise SystemExit(f"{pkt.name}: threshold {pkt.rank_thresh} outside RANK_THRESH")
        if decompose(pkt.tones[0], N_ANT, pkt.rank_thresh).rank_def != flagged:
            raise SystemExit(f"{pkt.name}: rank flag not {flagged} at {pkt.rank_thresh}")
        packets.append(pkt)
        bank ^= 1

    # Directed tones
    rng = np.random.default_rng(SEEDS["directed"])
    pkt = Packet("directed", N_ANT, [1] * N_ANT, 0, 64, bank)
    directed_tones = directed(rng)
    for _, h_re, h_im, raw, _, _ in directed_tones:
        if raw is None:
            pkt.tones.append(from_ports(pkt, h_re, h_im))
        else:
            pkt.tones.append(raw)
    packets.append(pkt)
    bank ^= 1

    # This bank stays READY long after its packet, so the packet after the
    # next one finds it taken and must wait for it
    packets[-1].release = 800
    rng = np.random.default_rng(SEEDS["refused"])
    pkt = Packet("short", 2, [2, 2], noise_for_snr(12.0), 0, bank)
    add_random(pkt, rng, 1)
    packets.append(pkt)
    bank ^= 1
    pkt = Packet("refused", N_ANT, [3] * N_ANT, noise_for_snr(25.0), 200, bank)
    pkt.refusal = 1
    add_random(pkt, rng, 6)
    packets.append(pkt)
    bank ^= 1

    extra = kcut_packets(bank)
    packets += extra
    bank ^= len(extra) % 2

    # Reset in mid-packet with a matrix in every stage of the array. The rest
    # of this packet is never sent, and the next one starts on bank 0 in the
    # first clock after the reset.
    rng = np.random.default_rng(SEEDS["reset"])
    pkt = Packet("reset", 5, [2, 1, 3, 0, 2], noise_for_snr(18.0), 0, bank)
    pkt.reset_after = 92
    pkt.reset_wait = 3
    pkt.gap_max = 0
    add_random(pkt, rng, 94)
    packets.append(pkt)
    bank = 0

    # Speed: 1,024 tones at full rate
    rng = np.random.default_rng(SEEDS["speed"])
    pkt = Packet("speed", N_ANT, [3] * N_ANT, noise_for_snr(30.0), 0, bank)
    pkt.speed = 1
    pkt.gap_max = 0
    pkt.release = 10
    add_random(pkt, rng, SPEED_CHANNELS)
    pkt.tones = [pkt.tones[t % SPEED_CHANNELS] for t in range(SPEED_TONES)]
    packets.append(pkt)

    not_identity = 0
    cross_word = 0
    rank_flags = 0
    counts = set()
    code_cases = {"floor": 0, "top": 0, "zero_h": 0, "zero_h_rank": 0, "rank": 0, "cut_64": 0,
                  "cut_0": 0}
    cache = {}
    rng = np.random.default_rng(SEEDS["pacing"])
    with open(args.out / "packets.txt", "w") as pf, \
            open(args.out / "matrices.txt", "w") as mf, \
            open(args.out / "expected.txt", "w") as ef:
        first_index = 0
        for pkt in packets:
            sqrt_n0, inv_mant, inv_exp, n0_zero = derive(pkt.n0reg)
            qam_word = sum(q << (2 * j) for j, q in enumerate(pkt.qam))
            counts.add(pkt.nstreams)
            results = []
            for tone in pkt.tones:
                key = (id(tone), pkt.nstreams, pkt.rank_thresh)
                if key not in cache:
                    cache[key] = decompose(tone, pkt.nstreams, pkt.rank_thresh)
                results.append(cache[key])
            coded = [tone_code(pkt, tone, res) for tone, res in zip(pkt.tones, results)]
            limit = kref.limit(len(pkt.tones), pkt.share16)
            cut = kref.cut([code for code, _ in coded], limit, pkt.t16)
            code_cases["cut_64"] += cut == 64
            code_cases["cut_0"] += cut == 0
            pf.write(f"{first_index} {len(pkt.tones)} {pkt.bank} {pkt.release} {pkt.refusal} "
                     f"{pkt.speed} {pkt.nstreams} {qam_word} {pkt.n0reg} {sqrt_n0} {inv_mant} "
                     f"{inv_exp} {int(n0_zero)} {pkt.rank_thresh} {len(pkt.tones) - 1} "
                     f"{pkt.reset_after} {pkt.reset_wait} {pkt.t16} {pkt.t4} {pkt.share16} "
                     f"{kref.lg4(sqrt_n0)} {limit} {cut}\n")
            for t, tone in enumerate(pkt.tones):
                res = results[t]
                if res.overflow or res.saturated:
                    raise SystemExit(f"{pkt.name} tone {t}: working values leave 22 bits "
                                     "or an R or Q^H entry saturates")
                perm = [int(p) for p in res.perm[:N_ANT]]
                if perm[:pkt.nstreams] != list(range(pkt.nstreams)):
                    not_identity += 1
                if any(i < 4 <= p for i, p in enumerate(perm)):
                    cross_word += 1
                rank_flags += int(res.rank_def)

                a_re = pad(tone[0], (WIDTH, WIDTH))
                a_im = pad(tone[1], (WIDTH, WIDTH))
                x = pad(tone[2], (WIDTH,))
                gap = int(rng.integers(0, pkt.gap_max + 1)) if pkt.gap_max else 0
                values = [gap, t, tone[3]]
                for r in range(WIDTH):
                    for c in range(WIDTH):
                        values += [int(a_re[r][c]), int(a_im[r][c])]
                values += [int(v) for v in x]
                mf.write(" ".join(str(v) for v in values) + "\n")

                qh_re = pad(res.QH_re, (WIDTH, WIDTH))
                qh_im = pad(res.QH_im, (WIDTH, WIDTH))
                values = []
                for i in range(WIDTH):
                    for r in range(WIDTH):
                        values += [int(qh_re[i][r]), int(qh_im[i][r])]
                slices = list(res.slices) + [(0, [], [])] * (WIDTH - len(res.slices))
                for rmm, off_re, off_im in slices:
                    off_re = pad(off_re, (WIDTH - 1,))
                    off_im = pad(off_im, (WIDTH - 1,))
                    values.append(int(rmm))
                    for k in range(WIDTH - 1):
                        values += [int(off_re[k]), int(off_im[k])]
                values += [int(p) for p in pad(res.perm[:N_ANT], (WIDTH,))]
                values.append(int(res.rank_def))
                code, zero_h = coded[t]
                values.append(code)
                ef.write(" ".join(str(v) for v in values) + "\n")
                code_cases["floor"] += code == 0 and not res.rank_def
                code_cases["top"] += code == 63 and not zero_h
                code_cases["zero_h"] += zero_h and not res.rank_def
                code_cases["zero_h_rank"] += zero_h and res.rank_def
                code_cases["rank"] += bool(res.rank_def) and not zero_h
            first_index += len(pkt.tones)

    # The directed tones must be what they claim to be
    directed_pkt = next(p for p in packets if p.name == "directed")
    for tone, (name, _, _, _, order, rank_def) in zip(directed_pkt.tones, directed_tones):
        res = decompose(tone, directed_pkt.nstreams, directed_pkt.rank_thresh)
        if order is not None and list(res.perm[:len(order)]) != order:
            raise SystemExit(f"{name} tone picks {list(res.perm)}, not {order} first")
        if rank_def is not None and bool(res.rank_def) != rank_def:
            raise SystemExit(f"{name} tone: rank flag {res.rank_def}, not {rank_def}")
    if not_identity < 100 or cross_word < 100:
        raise SystemExit(f"only {not_identity} tones with a pivot order other than the identity "
                         f"and {cross_word} with a pick across words")
    if counts != set(range(1, N_ANT + 1)):
        raise SystemExit(f"stream counts {sorted(counts)} do not cover 1 to {N_ANT}")
    if rank_flags < 3:
        raise SystemExit(f"only {rank_flags} rank-deficient tones")

    missing = [name for name, count in code_cases.items() if count == 0]
    if missing:
        raise SystemExit(f"no tone or packet for the code cases {missing}")

    total = sum(len(p.tones) for p in packets)
    print(f"{N_ANT} antennas: {len(packets)} packets, {total} tones, {not_identity} with a "
          f"non-identity order, {cross_word} with a pick across words, {rank_flags} "
          f"rank-deficient, code cases {code_cases}")


if __name__ == "__main__":
    main()
