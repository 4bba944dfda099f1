#!/usr/bin/env python3
"""Study of the per-tone K thresholds on the bit-true model: BER and K shares over T16 and T4."""

import argparse
import concurrent.futures
import json
import os
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import accuracy  # noqa: E402
from ankmodel import floating, ingest, kbest, ksel, llr, qrd, rotate  # noqa: E402
from ankmodel.consts import bits_per_dim, pam_levels  # noqa: E402

# The study's own seeds, never those of make accuracy (accuracy.py --seed, 2026 by default)
SEED = 2033
SNR_DB = 25.64
QAM = 2
STREAMS = 4
TONES = 1024
SYMBOLS = 8
PACKETS = 30
KS = (4, 8, 16)
SHARE16 = 16

# Targets: AUTO with T4 = 64 closes GAIN_SHARE of the gap from BER_8 to BER_16, and the reset
# T4 puts COST_SHARE of the tones at K=4 within COST_RATIO of the BER with T4 = 64. T4 is
# chosen within half of that allowance, so that other seeds still meet it.
GAIN_SHARE = 0.5
COST_RATIO = 1.02
COST_CHOICE = 1.01
COST_SHARE = 0.25


def draw(seed, snr_db=SNR_DB, tones=TONES, symbols=SYMBOLS):
    """CFG_N0, the port values of H of every tone, and every vector of one 4x4 64-QAM Rayleigh
    packet as (tone, y, level indices), channels first and then the symbols tone by tone."""
    rng = np.random.default_rng(seed)
    qam = [QAM] * STREAMS
    n0reg = accuracy.n0reg_of(snr_db, STREAMS)
    n0 = n0reg / 16
    h_ports = []
    for _ in range(tones):
        h = (rng.standard_normal((4, 4)) + 1j * rng.standard_normal((4, 4))) * accuracy.H_SCALE / np.sqrt(2)
        h_ports.append(accuracy.port(h.real) + 1j * accuracy.port(h.imag))
    vectors = []
    for _ in range(symbols):
        for t, h_port in enumerate(h_ports):
            idx = rng.integers(0, pam_levels(QAM), (STREAMS, 2))
            s = np.array([complex(*(2 * idx[j] - (pam_levels(QAM) - 1))) for j in range(STREAMS)])
            noise = (rng.standard_normal(4) + 1j * rng.standard_normal(4)) * np.sqrt(n0 / 2)
            y = h_port @ (s * floating.column_scale(qam)[:STREAMS]) + noise
            vectors.append((t, accuracy.port(y.real) + 1j * accuracy.port(y.imag), idx))
    return n0reg, h_ports, vectors


def figures(n0reg, h_ports, vectors, ks=KS, auto=None):
    """Every tone's code and bit errors at every K of ks on the bit-true model, summed over the
    tone's vectors, and the bits of each tone.

    auto, (T16, T4, SHARE16), adds the float K-best at each tone's K as the bit-true model
    chooses it: its errors, and the bits where its LLR exceeds CONFIDENT with those on which
    the bit-true AUTO LLR has the same sign."""
    qam = [QAM] * STREAMS
    n0 = n0reg / 16
    tones = len(h_ports)
    derived = ingest.derive(n0reg)
    l_n0, _ = ksel.derive(derived[0], tones, SHARE16)
    codes = []
    decompositions = []
    for h_port in h_ports:
        h_re, h_im = np.real(h_port).astype(np.int64), np.imag(h_port).astype(np.int64)
        a_re, a_im, x, e_t = ingest.ingest_tone(h_re, h_im, qam, STREAMS, derived[0])
        tone = qrd.qrd_tone(a_re, a_im, x, STREAMS, 0)
        zero_h = not (a_re.any() or a_im.any())
        codes.append(ksel.code_of(ksel.r_min(tone.diag, STREAMS), e_t, l_n0, zero_h, tone.rank_def))
        decompositions.append((tone, e_t, floating.sqrd(h_port, qam, STREAMS, n0) if auto else None))
    auto_k = auto_ks(codes, *auto) if auto else None
    run_ks = sorted(set(ks) | (set(auto_k) if auto else set()))
    errors = {k: np.zeros(tones, dtype=np.int64) for k in run_ks}
    bits = np.zeros(tones, dtype=np.int64)
    result = dict(codes=codes, errors=errors, bits=bits, float_errors=0, auto_errors=0, confident=0, agree=0,
                  auto_k=auto_k)
    for t, y_port, idx in vectors:
        tone, e_t, decomposition = decompositions[t]
        sent = accuracy.tx_bits(idx, qam, STREAMS, 0)
        y_re, y_im = np.real(y_port).astype(np.int64), np.imag(y_port).astype(np.int64)
        z_re, z_im, _ = rotate.rotate(tone.QH_re, tone.QH_im, y_re, y_im, e_t)
        by_k = {}
        for k in run_ks:
            final, _ = kbest.detect(z_re, z_im, tone.slices, tone.perm, [qam[p] for p in tone.perm], STREAMS, k)
            values = llr.llr_vector(final, tone.perm, qam, STREAMS, e_t, n0reg, *derived[1:], 127, 0)
            by_k[k] = [[[v / 4 for v in values.llr_i[j][:bits_per_dim(QAM)]],
                        [v / 4 for v in values.llr_q[j][:bits_per_dim(QAM)]]] for j in range(STREAMS)]
            count, total = accuracy.errors(by_k[k], sent)
            errors[k][t] += count
        bits[t] += total
        if auto:
            k = auto_k[t]
            reference = floating.detect_auto([h_ports[t]], [[y_port]], [k], qam, STREAMS, n0, 0, [decomposition])[0][0]
            result["float_errors"] += accuracy.errors(reference, sent)[0]
            result["auto_errors"] += accuracy.errors(by_k[k], sent)[0]
            confident, agree = accuracy.agreement(reference, by_k[k], qam, STREAMS)
            result["confident"] += confident
            result["agree"] += agree
    return result


def packet(seed, snr_db=SNR_DB, tones=TONES, symbols=SYMBOLS, ks=KS, auto=None):
    """figures of one packet drawn from seed."""
    return figures(*draw(seed, snr_db, tones, symbols), ks, auto)


def auto_ks(codes, t16, t4, share16, kmax=16):
    """The K of every tone of a packet in AUTO."""
    _, limit = ksel.derive(0, len(codes), share16)
    cut = ksel.cut_of(codes, limit, t16)
    return [ksel.select(c, cut, t4, kmax) for c in codes]


def evaluate(packets, t16, t4, share16=SHARE16):
    """Bit errors, bits and tones at each K of packets in AUTO."""
    errors = 0
    bits = 0
    tones = {k: 0 for k in KS}
    for p in packets:
        ks = auto_ks(p["codes"], t16, t4, share16)
        for t, k in enumerate(ks):
            errors += int(p["errors"][k][t])
            tones[k] += 1
        bits += int(p["bits"].sum())
    return errors, bits, tones


def fixed(packets, k):
    return sum(int(p["errors"][k].sum()) for p in packets), sum(int(p["bits"].sum()) for p in packets)


def choose(packets):
    """Reset T16 and T4 by the study's rules, with the figures of every candidate.

    T16 stays at 64, so that SHARE16 alone sets the cut, provided its AUTO BER with T4 = 64 is
    at most BER_8 - GAIN_SHARE (BER_8 - BER_16). The BER over every T16 is reported. T4 is the
    smallest value whose BER is at most COST_CHOICE times that of T4 = 64 with at least
    COST_SHARE of the tones at K=4, which takes the most tones to K=4 within those bounds."""
    e8, bits = fixed(packets, 8)
    e16, _ = fixed(packets, 16)
    e4, _ = fixed(packets, 4)
    ber8, ber16, ber4 = e8 / bits, e16 / bits, e4 / bits
    gain_limit = ber8 - GAIN_SHARE * (ber8 - ber16)
    gain = {}
    for t16 in range(0, 65):
        errors, _, tones = evaluate(packets, t16, 64)
        gain[t16] = dict(ber=errors / bits, k16=tones[16] / sum(tones.values()))
    t16 = ksel.KSEL_MAX if gain[ksel.KSEL_MAX]["ber"] <= gain_limit else None
    cost = {}
    chosen_t4 = None
    if t16 is not None:
        reference = gain[t16]["ber"]
        for t4 in range(0, 65):
            errors, _, tones = evaluate(packets, t16, t4)
            total = sum(tones.values())
            cost[t4] = dict(ber=errors / bits, ratio=(errors / bits) / reference if reference else float("inf"),
                            k4=tones[4] / total, k8=tones[8] / total, k16=tones[16] / total)
        chosen_t4 = next((t for t in range(0, 65)
                          if cost[t]["ratio"] <= COST_CHOICE and cost[t]["k4"] >= COST_SHARE), None)
    return dict(bits=bits, ber4=ber4, ber8=ber8, ber16=ber16, gain_limit=gain_limit, t16=t16, t4=chosen_t4,
                gain=gain, cost=cost)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--packets", type=int, default=PACKETS, help="packets of 1,024 tones by 8 symbols")
    parser.add_argument("--snr", type=float, default=SNR_DB)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--out", default="build/kauto_study", help="folder of study.json")
    args = parser.parse_args()
    start = time.time()
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        packets = list(pool.map(packet, [[args.seed, p] for p in range(args.packets)], [args.snr] * args.packets))
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # The codes and errors of every tone, so that other rules can be tried without a new run
    np.savez_compressed(out / "tones.npz", codes=np.array([p["codes"] for p in packets]),
                        bits=np.array([p["bits"] for p in packets]),
                        **{f"errors{k}": np.array([p["errors"][k] for p in packets]) for k in KS})
    figures = choose(packets)
    vectors = args.packets * TONES * SYMBOLS
    print(f"{STREAMS}x{STREAMS} 64-QAM Rayleigh, SNR {args.snr:.2f} dB, {vectors} vectors in {args.packets} packets "
          f"(seeds [{args.seed}, 0..{args.packets - 1}]), {figures['bits']} bits, {time.time() - start:.0f} s")
    print(f"bit-true BER at K=4 {figures['ber4']:.4g}, K=8 {figures['ber8']:.4g}, K=16 {figures['ber16']:.4g}; "
          f"gain bound {figures['gain_limit']:.4g}")
    print("T16  BER(T4=64)  K=16 share")
    for t16, row in figures["gain"].items():
        if t16 % 4 == 0 or 12 <= t16 <= 20:
            print(f"{t16:3d}  {row['ber']:.4g}  {row['k16']:.3f}")
    print(f"chosen T16 {figures['t16']}")
    if figures["cost"]:
        print("T4   BER        ratio   K=4    K=8    K=16")
        for t4, row in figures["cost"].items():
            if t4 % 4 == 0 or 14 <= t4 <= 22:
                print(f"{t4:3d}  {row['ber']:.4g}  {row['ratio']:.4f}  {row['k4']:.3f}  {row['k8']:.3f}  "
                      f"{row['k16']:.3f}")
    print(f"chosen T4 {figures['t4']}")
    (out / "study.json").write_text(json.dumps(dict(figures, snr_db=args.snr, seed=args.seed, packets=args.packets),
                                               indent=1) + "\n")
    return 0 if figures["t16"] is not None and figures["t4"] is not None else 1


if __name__ == "__main__":
    sys.exit(main())
