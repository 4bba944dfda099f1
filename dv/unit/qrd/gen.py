#!/usr/bin/env python3
"""Writes the QRD bench's input matrices, the model's expected store writes and the expected tone codes and cuts."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import kref  # noqa: E402

from ankmodel.ingest import derive, ingest_tone  # noqa: E402
from ankmodel.qrd import qrd_tone  # noqa: E402

ANT_MAX = 4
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
    "kcut": 1107,
}

# Random packets per antenna count: stream count, tones and constellations.
# The two-antenna build carries constellations up to 16-QAM (code 1).
RANDOM_PACKETS = {
    4: ((4, 48, [2, 2, 2, 2]), (1, 12, [3]), (2, 16, [0, 3]), (3, 16, [1, 2, 3]),
        (4, 24, [0, 1, 2, 3])),
    2: ((2, 48, [1, 1]), (1, 12, [1]), (2, 16, [0, 1]), (1, 16, [0]), (2, 24, [1, 0])),
}
QAM_MAX = {4: 3, 2: 1}


class Packet:
    def __init__(self, name, nstreams, qam, n0reg, rank_thresh, bank):
        self.name = name
        self.nstreams = nstreams
        self.qam = (list(qam) + [0] * ANT_MAX)[:ANT_MAX]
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
    """Values widened with zeros, or cut, to the bench's four-antenna shape."""
    values = np.asarray(values, dtype=np.int64)
    cut = tuple(slice(0, min(n, m)) for n, m in zip(values.shape, shape))
    beyond = values.copy()
    beyond[cut] = 0
    if np.any(beyond):
        raise ValueError("nonzero values beyond the bench's shape")
    out = np.zeros(shape, dtype=np.int64)
    out[cut] = values[cut]
    return out


def rayleigh(rng, nstreams, n_ant):
    """Port-level H of one tone, i.i.d. complex Gaussian, absent columns zero."""
    size = (n_ant, n_ant)
    h = (rng.standard_normal(size) + 1j * rng.standard_normal(size)) * PORT_STD / np.sqrt(2)
    h[:, nstreams:] = 0
    h_re = np.clip(np.round(h.real), -32768, 32767).astype(np.int64)
    h_im = np.clip(np.round(h.imag), -32768, 32767).astype(np.int64)
    return pad(h_re, (ANT_MAX, ANT_MAX)), pad(h_im, (ANT_MAX, ANT_MAX))


def from_ports(pkt, h_re, h_im, n_ant):
    sqrt_n0 = derive(pkt.n0reg)[0]
    return ingest_tone(h_re, h_im, pkt.qam, pkt.nstreams, sqrt_n0, n_ant=n_ant)


def decompose(tone, nstreams, rank_thresh, n_ant):
    """The model's QRD of one ingested tone."""
    a_re, a_im, x = tone[:3]
    return qrd_tone(a_re, a_im, x, nstreams, rank_thresh, n_ant=n_ant)


def noise_for_snr(snr_db):
    """N0 register value (4 fractional bits) for a per-stream SNR at the ports."""
    n0 = (PORT_STD ** 2) / (10 ** (snr_db / 10))
    return int(round(n0 * 16))


def add_random(pkt, rng, count, n_ant):
    for _ in range(count):
        h_re, h_im = rayleigh(rng, pkt.nstreams, n_ant)
        pkt.tones.append(from_ports(pkt, h_re, h_im, n_ant))


def directed(rng, n_ant):
    """Directed tones: name, port H or a ready matrix, the pick order and rank flag they must give."""
    tones = []
    zero = np.zeros((ANT_MAX, ANT_MAX), dtype=np.int64)

    # Orthogonal columns of rising norm in the order to be picked
    h_re = zero.copy()
    h_im = zero.copy()
    if n_ant == 4:
        order = [2, 3, 0, 1]
        size = {2: 1000, 3: 1700, 0: 2600, 1: 3500}
        rows = ((1, 2), (0, 3), (3, 1), (2, 0))
    else:
        order = [1, 0]
        size = {1: 1000, 0: 2600}
        rows = ((0, 1), (1, 0))
    for c, (re_row, im_row) in enumerate(rows):
        h_re[re_row][c] = size[c]
        h_im[im_row][c] = size[c] // 2
    tones.append(("order_" + "".join(str(c) for c in order), h_re, h_im, None, order, None))

    # Orthogonal full-scale channel: (1 + j) times a Hadamard matrix at 2^13
    had = np.array([[1]])
    while had.shape[0] < n_ant:
        had = np.block([[had, had], [had, -had]])
    had = pad(had[:n_ant, :n_ant] * 8192, (ANT_MAX, ANT_MAX))
    tones.append(("orthogonal_full_scale", None, None,
                  (had, had, np.zeros(ANT_MAX, dtype=np.int64), 3), None, None))

    # Singular channel: every odd column repeats the column before it
    h_re, h_im = rayleigh(rng, n_ant, n_ant)
    for c in range(1, n_ant, 2):
        h_re[:, c] = h_re[:, c - 1]
        h_im[:, c] = h_im[:, c - 1]
    tones.append(("singular", h_re, h_im, None, None, True))

    # The two last columns tie for the least norm, so the lower index goes first
    h_re = zero.copy()
    sizes = ((0, 3000), (1, 1200), (2, 2500), (3, 1200)) if n_ant == 4 else ((0, 1200), (1, 1200))
    for c, (row, value) in enumerate(sizes):
        h_re[row][c] = value
    tie = [1, 3] if n_ant == 4 else [0, 1]
    tones.append(("norm_tie", h_re, zero.copy(), None, tie, None))

    # All-zero tone
    tones.append(("all_zero", None, None,
                  (zero, zero, np.zeros(ANT_MAX, dtype=np.int64), E_T_ZERO), None, True))
    return tones


def packet_codes(pkt, n_ant):
    """Reference codes of a packet's tones."""
    l_n0 = kref.lg4(derive(pkt.n0reg)[0])
    codes = []
    for tone in pkt.tones:
        res = decompose(tone, pkt.nstreams, pkt.rank_thresh, n_ant)
        a_re, a_im = np.asarray(tone[0]), np.asarray(tone[1])
        zero_h = not (np.any(a_re[:, :pkt.nstreams]) or np.any(a_im[:, :pkt.nstreams]))
        rmm = [int(res.slices[p][0]) for p in range(pkt.nstreams)]
        codes.append(kref.tone_code(rmm, int(tone[3]), l_n0, zero_h, res.rank_def))
    return codes


def kcut_packets(n_ant, qam_list, bank):
    """Packets for the codes and the cut, on banks alternating from bank."""
    rng = np.random.default_rng(SEEDS["kcut"])
    packets = []

    def new(name, nstreams, n0reg, rank_thresh=0):
        nonlocal bank
        pkt = Packet(name, nstreams, qam_list([2] * nstreams), n0reg, rank_thresh, bank)
        bank ^= 1
        packets.append(pkt)
        return pkt

    # Tones zero in their active columns among random ones, at full and at
    # fewer streams
    for nstreams in (n_ant, 1):
        pkt = new(f"zero_h_n{nstreams}", nstreams, noise_for_snr(15.0))
        zero = np.zeros((ANT_MAX, ANT_MAX), dtype=np.int64)
        for t in range(6):
            if t in (1, 4):
                pkt.tones.append(from_ports(pkt, zero, zero, n_ant))
            else:
                add_random(pkt, rng, 1, n_ant)

    # Weak singular channels without noise or rank threshold, whose codes fall
    # below 0 before the clamp
    pkt = new("code_floor", n_ant, 0)
    for _ in range(4):
        h_re, h_im = rayleigh(rng, n_ant, n_ant)
        h_re[:, 1] = h_re[:, 0]
        h_im[:, 1] = h_im[:, 0]
        pkt.tones.append(from_ports(pkt, h_re // 600, h_im // 600, n_ant))

    # Ties at the cut: one channel four times among others. With LIMIT one
    # short of the tied codes the whole code stays out, with LIMIT equal to
    # them it comes in.
    base = Packet("tie", n_ant, qam_list([2] * n_ant), noise_for_snr(12.0), 0, 0)
    add_random(base, rng, 8, n_ant)
    codes = packet_codes(base, n_ant)
    middle = sorted(range(8), key=lambda t: codes[t])[3]
    tones = base.tones + [base.tones[middle]] * 3
    tied = codes[middle]
    below = sum(c < tied for c in codes)
    group = sum(c == tied for c in codes) + 3
    for name, target in (("tie_split", below + group - 1), ("tie_whole", below + group)):
        pkt = new(name, n_ant, base.n0reg)
        pkt.tones = list(tones)
        pkt.share16 = -(-target * 64 // len(tones))
        if kref.limit(len(tones), pkt.share16) != target:
            raise SystemExit(f"{name}: no SHARE16 gives LIMIT {target}")

    # SHARE16 and T16 at 0 and at 64, and above 64 as a fixed-K packet may
    # carry them
    for name, share16, t16 in (("share_0", 0, 64), ("share_64", 64, 64), ("t16_0", 64, 0),
                               ("t16_mid", 64, 20), ("share_over", 100, 64),
                               ("t16_over", 64, 100)):
        pkt = new(name, n_ant, noise_for_snr(rng.uniform(5.0, 30.0)))
        pkt.share16 = share16
        pkt.t16 = t16
        add_random(pkt, rng, 10, n_ant)

    # Two packets in the QRD at once: a one-tone packet frees its bank while
    # the long packet after it is in the array, and the third packet, right
    # behind the long one, claims that bank
    pkt = new("dr29_one", n_ant, noise_for_snr(20.0))
    pkt.release = 4
    add_random(pkt, rng, 1, n_ant)
    for name, count in (("dr29_long", 100), ("dr29_next", 24)):
        pkt = new(name, n_ant, noise_for_snr(20.0))
        pkt.gap_max = 0
        pkt.share16 = 24
        add_random(pkt, rng, count, n_ant)
    return packets


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--n-ant", type=int, default=ANT_MAX, choices=sorted(RANDOM_PACKETS))
    args = parser.parse_args(argv)
    args.out.mkdir(parents=True, exist_ok=True)
    n_ant = args.n_ant
    qam_max = QAM_MAX[n_ant]

    def qam_list(qam):
        return [min(q, qam_max) for q in qam]

    packets = []
    rng = np.random.default_rng(SEEDS["rayleigh"])

    # Random channels, every stream count, mixed constellations
    bank = 0
    for nstreams, count, qam in RANDOM_PACKETS[n_ant]:
        snr = rng.uniform(5.0, 30.0)
        pkt = Packet(f"rayleigh_n{nstreams}", nstreams, qam, noise_for_snr(snr),
                     int(rng.integers(0, 600)), bank)
        add_random(pkt, rng, count, n_ant)
        packets.append(pkt)
        bank ^= 1

    # A threshold high enough to flag a good share of random tones
    pkt = Packet("rank_thresh", n_ant, qam_list([2] * n_ant), noise_for_snr(20.0), 3600, bank)
    add_random(pkt, rng, 16, n_ant)
    packets.append(pkt)
    bank ^= 1

    # Zero forcing, no extension rows
    pkt = Packet("rayleigh_zf", n_ant, qam_list([2] * n_ant), 0, 100, bank)
    add_random(pkt, rng, 16, n_ant)
    packets.append(pkt)
    bank ^= 1

    # Directed tones
    rng = np.random.default_rng(SEEDS["directed"])
    pkt = Packet("directed", n_ant, [1] * n_ant, 0, 64, bank)
    directed_tones = directed(rng, n_ant)
    for _, h_re, h_im, raw, _, _ in directed_tones:
        if raw is None:
            pkt.tones.append(from_ports(pkt, h_re, h_im, n_ant))
        else:
            pkt.tones.append(raw)
    packets.append(pkt)
    bank ^= 1

    # This bank stays READY long after its packet, so the packet after the
    # next one finds it taken and must wait for it
    packets[-1].release = 400
    rng = np.random.default_rng(SEEDS["refused"])
    pkt = Packet("short", 2, qam_list([2, 2]), noise_for_snr(12.0), 0, bank)
    add_random(pkt, rng, 1, n_ant)
    packets.append(pkt)
    bank ^= 1
    pkt = Packet("refused", n_ant, qam_list([3] * n_ant), noise_for_snr(25.0), 200, bank)
    pkt.refusal = 1
    add_random(pkt, rng, 8, n_ant)
    packets.append(pkt)
    bank ^= 1

    extra = kcut_packets(n_ant, qam_list, bank)
    packets += extra
    bank ^= len(extra) % 2

    # Reset in mid-packet with tones in every part of the array. The rest of
    # this packet is never sent, and the next one starts on bank 0 in the
    # first clock after the reset.
    rng = np.random.default_rng(SEEDS["reset"])
    pkt = Packet("reset", min(3, n_ant), qam_list([2, 1]), noise_for_snr(18.0), 0, bank)
    pkt.reset_after = 40
    pkt.reset_wait = 3
    pkt.gap_max = 0
    add_random(pkt, rng, 64, n_ant)
    packets.append(pkt)
    bank = 0

    # Speed: 1,024 tones at full rate
    rng = np.random.default_rng(SEEDS["speed"])
    pkt = Packet("speed", n_ant, qam_list([3] * n_ant), noise_for_snr(30.0), 0, bank)
    pkt.speed = 1
    pkt.gap_max = 0
    pkt.release = 10
    add_random(pkt, rng, 1024, n_ant)
    packets.append(pkt)

    not_identity = 0
    rank_flags = 0
    code_cases = {"floor": 0, "top": 0, "zero_h": 0, "zero_h_rank": 0, "rank": 0, "cut_64": 0,
                  "cut_0": 0}
    rng = np.random.default_rng(SEEDS["pacing"])
    with open(args.out / "packets.txt", "w") as pf, \
            open(args.out / "matrices.txt", "w") as mf, \
            open(args.out / "expected.txt", "w") as ef:
        first_index = 0
        for pkt in packets:
            sqrt_n0, inv_mant, inv_exp, n0_zero = derive(pkt.n0reg)
            qam_word = sum(q << (2 * j) for j, q in enumerate(pkt.qam))
            codes = packet_codes(pkt, n_ant)
            limit = kref.limit(len(pkt.tones), pkt.share16)
            cut = kref.cut(codes, limit, pkt.t16)
            code_cases["cut_64"] += cut == 64
            code_cases["cut_0"] += cut == 0
            pf.write(f"{first_index} {len(pkt.tones)} {pkt.bank} {pkt.release} {pkt.refusal} "
                     f"{pkt.speed} {pkt.nstreams} {qam_word} {pkt.n0reg} {sqrt_n0} {inv_mant} "
                     f"{inv_exp} {int(n0_zero)} {pkt.rank_thresh} {len(pkt.tones) - 1} "
                     f"{pkt.reset_after} {pkt.reset_wait} {pkt.t16} {pkt.t4} {pkt.share16} "
                     f"{kref.lg4(sqrt_n0)} {limit} {cut}\n")
            for t, tone in enumerate(pkt.tones):
                a_re, a_im, x, e_t = tone
                a_re = pad(a_re, (ANT_MAX, ANT_MAX))
                a_im = pad(a_im, (ANT_MAX, ANT_MAX))
                x = pad(x, (ANT_MAX,))
                res = decompose(tone, pkt.nstreams, pkt.rank_thresh, n_ant)
                if res.overflow:
                    raise SystemExit(f"{pkt.name} tone {t}: working values leave 22 bits")
                if list(res.perm[:pkt.nstreams]) != list(range(pkt.nstreams)):
                    not_identity += 1
                rank_flags += int(res.rank_def)
                gap = int(rng.integers(0, pkt.gap_max + 1)) if pkt.gap_max else 0
                values = [gap, t, e_t]
                for r in range(ANT_MAX):
                    for c in range(ANT_MAX):
                        values += [int(a_re[r][c]), int(a_im[r][c])]
                values += [int(v) for v in x]
                mf.write(" ".join(str(v) for v in values) + "\n")

                qh_re = pad(res.QH_re, (ANT_MAX, ANT_MAX))
                qh_im = pad(res.QH_im, (ANT_MAX, ANT_MAX))
                values = []
                for i in range(ANT_MAX):
                    for r in range(ANT_MAX):
                        values += [int(qh_re[i][r]), int(qh_im[i][r])]
                slices = list(res.slices) + [(0, [], [])] * (ANT_MAX - len(res.slices))
                if any(rmm or np.any(off_re) or np.any(off_im)
                       for rmm, off_re, off_im in slices[ANT_MAX:]):
                    raise SystemExit(f"{pkt.name} tone {t}: R slice beyond the bench's shape")
                slices = slices[:ANT_MAX]
                for rmm, off_re, off_im in slices:
                    off_re = pad(off_re, (ANT_MAX - 1,))
                    off_im = pad(off_im, (ANT_MAX - 1,))
                    values.append(int(rmm))
                    for k in range(ANT_MAX - 1):
                        values += [int(off_re[k]), int(off_im[k])]
                values += [int(p) for p in pad(res.perm, (ANT_MAX,))]
                values.append(int(res.rank_def))
                values.append(codes[t])
                ef.write(" ".join(str(v) for v in values) + "\n")
                zero_h = not (np.any(a_re[:, :pkt.nstreams]) or np.any(a_im[:, :pkt.nstreams]))
                code_cases["floor"] += codes[t] == 0 and not res.rank_def
                code_cases["top"] += codes[t] == 63 and not zero_h
                code_cases["zero_h"] += zero_h and not res.rank_def
                code_cases["zero_h_rank"] += zero_h and res.rank_def
                code_cases["rank"] += bool(res.rank_def) and not zero_h
            first_index += len(pkt.tones)

    # The directed tones must be what they claim to be
    directed_pkt = next(p for p in packets if p.name == "directed")
    for tone, (name, _, _, _, order, rank_def) in zip(directed_pkt.tones, directed_tones):
        res = decompose(tone, directed_pkt.nstreams, directed_pkt.rank_thresh, n_ant)
        if order is not None and list(res.perm[:len(order)]) != order:
            raise SystemExit(f"{name} tone picks {list(res.perm)}, not {order} first")
        if rank_def is not None and bool(res.rank_def) != rank_def:
            raise SystemExit(f"{name} tone: rank flag {res.rank_def}, not {rank_def}")
    if not_identity < 100:
        raise SystemExit(f"only {not_identity} tones with a pivot order other than the identity")

    missing = [name for name, count in code_cases.items() if count == 0]
    if missing:
        raise SystemExit(f"no tone or packet for the code cases {missing}")

    total = sum(len(p.tones) for p in packets)
    print(f"{n_ant} antennas: {len(packets)} packets, {total} tones, {not_identity} with a "
          f"non-identity order, {rank_flags} rank-deficient, code cases {code_cases}")


if __name__ == "__main__":
    main()
