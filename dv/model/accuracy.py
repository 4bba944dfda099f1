#!/usr/bin/env python3
"""BER and LLR sign agreement of the bit-true model against the floating-point model."""

import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ankmodel import floating, ingest, kbest, llr, qrd, rotate  # noqa: E402
from ankmodel.consts import bits_per_dim, pam_levels  # noqa: E402

H_SCALE = 2048.0
BER_TARGET = 1e-2
BER_RATIO = 1.1
AGREEMENT = 0.995
CONFIDENT = 2.0


def port(values):
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


def tx_bits(idx, qam, nstreams, std):
    return [[llr.label_bits(int(idx[j][d]), qam[j], std) for d in (0, 1)] for j in range(nstreams)]


def errors(values, bits):
    # LLR > 0 decides bit 0, zero and below decide 1
    count = 0
    total = 0
    for j, per_dim in enumerate(bits):
        for d, labels in enumerate(per_dim):
            for b, bit in enumerate(labels):
                count += (0 if values[j][d][b] > 0 else 1) != bit
                total += 1
    return count, total


def run(vectors, snr_db, qam, nstreams, k, std=0, symbols=8, seed=1, bit_true=True, reference="kbest"):
    rng = np.random.default_rng(seed)
    n0 = nstreams * H_SCALE ** 2 / 10 ** (snr_db / 10)
    n0reg = max(1, int(round(16 * n0)))
    n0 = n0reg / 16
    derived = ingest.derive(n0reg)
    stats = dict(vectors=0, bits=0, float_errors=0, model_errors=0, confident=0, agree=0,
                 zsat=0, ped_sat=0, llr_clip=0, rank_def=0)

    while stats["vectors"] < vectors:
        h = (rng.standard_normal((4, 4)) + 1j * rng.standard_normal((4, 4))) * H_SCALE / np.sqrt(2)
        h[:, nstreams:] = 0
        h_re, h_im = port(h.real), port(h.imag)
        h_port = h_re + 1j * h_im

        # One QRD per tone for both models
        qh_f, r_f, perm_f = floating.sqrd(h_port, qam, nstreams, n0)
        if bit_true:
            a_re, a_im, x, e_t = ingest.ingest_tone(h_re, h_im, qam, nstreams, derived[0])
            tone = qrd.qrd_tone(a_re, a_im, x, nstreams, 0)
            stats["rank_def"] += tone.rank_def

        for _ in range(min(symbols, vectors - stats["vectors"])):
            idx = np.zeros((4, 2), dtype=int)
            s = np.zeros(nstreams, dtype=complex)
            for j in range(nstreams):
                levels = pam_levels(qam[j])
                idx[j] = rng.integers(0, levels, 2)
                s[j] = complex(*(2 * idx[j] - (levels - 1)))
            noise = (rng.standard_normal(4) + 1j * rng.standard_normal(4)) * np.sqrt(n0 / 2)
            y = h_port[:, :nstreams] @ (s * floating.column_scale(qam)[:nstreams]) + noise
            y_re, y_im = port(y.real), port(y.imag)
            y_port = y_re + 1j * y_im
            bits = tx_bits(idx, qam, nstreams, std)

            # Floating-point model
            z = qh_f[:nstreams] @ y_port
            paths = floating.kbest(z, r_f, [qam[p] for p in perm_f], nstreams, k)
            candidates = []
            for _, row_symbols, _ in paths:
                cand = [0j] * nstreams
                for m in range(nstreams):
                    cand[perm_f[m]] = row_symbols[m]
                candidates.append(cand)
            metrics = [floating.metric(y_port, h_port, qam, nstreams, c) for c in candidates]
            float_llr = floating.maxlog(candidates, metrics, qam, nstreams, n0, std)
            if reference == "exact":
                ref_llr = floating.exact(y_port, h_port, qam, nstreams, n0, std)
            else:
                ref_llr = float_llr
            count, total = errors(float_llr, bits)
            stats["float_errors"] += count
            stats["bits"] += total
            stats["vectors"] += 1
            if not bit_true:
                continue

            # Bit-true model
            z_re, z_im, zsat = rotate.rotate(tone.QH_re, tone.QH_im, y_re, y_im, e_t)
            final, _ = kbest.detect(z_re, z_im, tone.slices, tone.perm, [qam[p] for p in tone.perm],
                                    nstreams, k)
            out = llr.llr_vector(final, tone.perm, qam, nstreams, e_t, n0reg, *derived[1:], 127, std)
            model_llr = [[[v / 4 for v in out.llr_i[j][:bits_per_dim(qam[j])]],
                          [v / 4 for v in out.llr_q[j][:bits_per_dim(qam[j])]]] for j in range(nstreams)]
            count, _ = errors(model_llr, bits)
            stats["model_errors"] += count
            stats["zsat"] += zsat
            stats["ped_sat"] += out.ped_sat
            stats["llr_clip"] += out.llr_clip
            for j in range(nstreams):
                for d in (0, 1):
                    for b in range(bits_per_dim(qam[j])):
                        if abs(ref_llr[j][d][b]) > CONFIDENT:
                            stats["confident"] += 1
                            stats["agree"] += (ref_llr[j][d][b] > 0) == (model_llr[j][d][b] > 0)
    return stats


def find_snr(vectors, qam, nstreams, k, seed):
    low, high = 5.0, 45.0
    for _ in range(7):
        mid = (low + high) / 2
        stats = run(vectors, mid, qam, nstreams, k, seed=seed, bit_true=False)
        ber = stats["float_errors"] / stats["bits"]
        print(f"  {mid:6.2f} dB: float BER {ber:.4g}", flush=True)
        if ber > BER_TARGET:
            low = mid
        else:
            high = mid
    return (low + high) / 2


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--vectors", type=int, default=200000)
    parser.add_argument("--snr", type=float, help="SNR in dB, received power per antenna over N0")
    parser.add_argument("--search-vectors", type=int, default=20000)
    parser.add_argument("--qam", type=int, default=2, help="QAM code of every stream")
    parser.add_argument("--streams", type=int, default=4)
    parser.add_argument("--k", type=int, default=8)
    parser.add_argument("--std", type=int, default=0)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--reference", choices=("kbest", "exact"), default="kbest")
    args = parser.parse_args()
    qam = [args.qam] * 4

    start = time.time()
    snr = args.snr
    if snr is None:
        print(f"Searching the SNR of float BER {BER_TARGET} over {args.search_vectors} vectors")
        snr = find_snr(args.search_vectors, qam, args.streams, args.k, args.seed)
    stats = run(args.vectors, snr, qam, args.streams, args.k, args.std, seed=args.seed + 1,
                reference=args.reference)

    float_ber = stats["float_errors"] / stats["bits"]
    model_ber = stats["model_errors"] / stats["bits"]
    ratio = model_ber / float_ber if float_ber else float("inf")
    agreement = stats["agree"] / stats["confident"] if stats["confident"] else 1.0
    print(f"SNR {snr:.2f} dB, {stats['vectors']} vectors, {stats['bits']} bits, {time.time() - start:.0f} s")
    print(f"float BER {float_ber:.4g}, bit-true BER {model_ber:.4g}, ratio {ratio:.3f} (target {BER_RATIO})")
    print(f"sign agreement {agreement:.5f} on {stats['confident']} bits over |LLR| {CONFIDENT} "
          f"(target {AGREEMENT})")
    print(f"vectors with zsat {stats['zsat']}, PED saturation {stats['ped_sat']}, "
          f"clipped LLR {stats['llr_clip']}; rank-deficient tones {stats['rank_def']}")
    return 0 if ratio <= BER_RATIO and agreement >= AGREEMENT else 1


if __name__ == "__main__":
    sys.exit(main())
