#!/usr/bin/env python3
"""BER and LLR sign agreement of the RTL, or of the bit-true model, against the floating-point model,
without and with a priori LLRs, with pilot phase tracking and with per-tone K."""

import argparse
import concurrent.futures
import json
import os
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_top  # noqa: E402
from ankmodel import drift, floating, framing, ingest, kbest, ksel, llr, out, prior, qrd, rotate  # noqa: E402
from ankmodel.consts import K_AUTO, K_CODES, ant_w, bits_per_dim, h_beats, pam_levels  # noqa: E402
from ankmodel.fixed import to_signed  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent.parent
H_SCALE = 2048.0
BER_TARGET = 1e-2
BER_RATIO = 1.1
AGREEMENT = 0.995
CONFIDENT = 2.0

# The float BER of a run must lie within this factor of BER_TARGET, or the run
# did not measure at the operating point that the targets name
OPERATING_SPAN = 2.0

# The RTL runs: N x N 64-QAM with N streams, K=8, packets of 1,024 tones by 8 symbols, on
# the full build or on the eight-antenna build. options names the variable that holds the
# build's simulator options.
TARGETS = {
    4: dict(limits=(4, 3, 16), build="full", test="top_accuracy", options=None),
    8: dict(limits=(8, 3, 16), build="eight", test="top_eight_accuracy", options="SIM_EIGHT"),
}

# The APRIORI target runs on the full build's accuracy test with consistent Gaussian priors.
# Its packets carry priors of PRIOR_SIGMA at the clip level's reset value.
PRIOR_SIGMA = 2.0
PRIOR_SPEC = {"kind": "gauss", "sigma": PRIOR_SIGMA}

# The float K-best against the exact soft-in soft-out detector, a reported figure: 2x2 16-QAM
# with the same priors, at the SNR where the float K=8 model without priors reaches BER_TARGET
SISO_QAM = 1
SISO_STREAMS = 2
SISO_KS = (4, 16)
# Pilot tracking: 4x4 64-QAM packets of the drift scenario, the float tracker at every
# PILOT_GAIN against no tracking and against the same vectors without drift. The settling
# runs are noiseless, with stream k offset by SETTLE_PATTERN[k] times the offset. They take
# the N0 of 50 dB into the QRD because at 30 dB the MMSE bias alone leaves about one
# noiseless vector in 4,000 wrong, which would hide the settling.
PILOT_GAINS = (0, 1, 2, 3)
PILOT_RATIO = 0.5
SETTLE_SNR = 50.0
SETTLE_OFFSETS = tuple(range(5, 50, 5))
SETTLE_PATTERN = np.array([1.0, -1.0, 1.0, -1.0])
SETTLE_ORDER = (0, 1, 2, 3)

# Per-tone K: AUTO packets at the reset settings through the RTL, scored against the float
# K-best at each tone's K. Gain and cost come from the bit-true model on the same vectors:
# AUTO with T4 = 64 must close at least KAUTO_GAIN of the gap from BER_8 to BER_16, and the
# reset T4 must put KAUTO_K4_SHARE of the tones at K=4 within KAUTO_COST of the BER with T4 = 64.
# The model-only run draws its packets from [seed, KAUTO_SEED_TAG, packet], the RTL run from
# the case seeds accuracy_kauto_SEED_CHUNK, and the threshold study (kauto_study.py) from
# seeds of its own.
KAUTO_GAIN = 0.5
KAUTO_COST = 1.02
KAUTO_K4_SHARE = 0.25
KAUTO_SEED_TAG = 0x4B
KAUTO_COUNTS = ("kauto_bits", "kauto_fixed4", "kauto_fixed8", "kauto_fixed16", "kauto_reset", "kauto_t4_64",
                "kauto_tones", "kauto_k4", "kauto_k8", "kauto_k16", "kauto_t4_64_k16")
TONES = 1024
SYMBOLS = 8
DUMP = "llr_seen.hex"
RESULT_RE = re.compile(r"^RESULT: (\d+) passed, (\d+) failed\s*$", re.M)
PILOT_SIMS = ("set", "clear")
PILOT_COUNTS = ("packets", "vectors", "data_vectors", "pilot_vectors", "bits", "rtl_errors", "model_errors",
                "float_errors", "still_errors", "confident", "agree", "mismatches", "missing", "extra", "misplaced",
                "keep_errors", "flag_errors", "clip", "zsat", "ped_sat")
COUNTS = ("vectors", "bits", "float_errors", "rtl_errors", "model_errors", "confident", "agree",
          "mismatches", "missing", "misplaced", "keep_errors", "clip", "zsat", "ped_sat",
          "apriori_vectors", "float_plain_errors")


def port(values):
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


def n0reg_of(snr_db, nstreams):
    """CFG_N0 of an SNR, received power per antenna over N0."""
    n0 = nstreams * H_SCALE ** 2 / 10 ** (snr_db / 10)
    return max(1, int(round(16 * n0)))


def tx_bits(idx, qam, nstreams, std):
    return [[llr.label_bits(int(idx[j][d]), qam[j], std) for d in (0, 1)] for j in range(nstreams)]


def plus(first, second):
    """Sum of two LLR sets [stream][dim][bit], such as L_E + L_A."""
    return [[[a + b for a, b in zip(x, y)] for x, y in zip(fj, sj)] for fj, sj in zip(first, second)]


def draw_priors(rng, bits):
    """Consistent Gaussian priors of the target in LLR units, quantized as the prior port holds them."""
    return [[[v / 4 for v in dim] for dim in stream] for stream in gen_top.prior_values(rng, PRIOR_SPEC, bits)]


def prior_tdata(priors, qam, nstreams, std):
    """The prior beat of priors [stream][dim][bit] in LLR units."""
    prior_i = [[int(round(4 * v)) for v in stream[0]] + [0] * (4 - len(stream[0])) for stream in priors]
    prior_q = [[int(round(4 * v)) for v in stream[1]] + [0] * (4 - len(stream[1])) for stream in priors]
    return prior.encode(prior_i, prior_q, qam, nstreams, std)


def exact_siso():
    """The exact soft-in soft-out reference, exact_siso.extrinsic, or None where it is missing."""
    try:
        from ankmodel import exact_siso as module
    except ImportError:
        return None
    return getattr(module, "extrinsic", None)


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


def agreement(reference, values, qam, nstreams):
    """Bits whose reference LLR exceeds CONFIDENT, and how many of them agree in sign."""
    confident = 0
    agree = 0
    for j in range(nstreams):
        for d in (0, 1):
            for b in range(bits_per_dim(qam[j])):
                if abs(reference[j][d][b]) > CONFIDENT:
                    confident += 1
                    agree += (reference[j][d][b] > 0) == (values[j][d][b] > 0)
    return confident, agree


def float_llr(h_port, y_port, decomposition, qam, nstreams, n0, k, std):
    """Float K-best LLRs of one received vector, [stream][dim][bit]."""
    return floating.detect_tone(y_port, h_port, decomposition, qam, nstreams, n0, k, std)[0]


# Bit-true model against the float model, without the RTL

def run(vectors, snr_db, qam, nstreams, k, std=0, symbols=8, seed=1, bit_true=True, reference="kbest",
        n_ant=4, apriori=False):
    """Float model, and the bit-true model of an n_ant build, on n_ant x n_ant Rayleigh channels.

    With apriori each vector takes the target's Gaussian priors. The error counts are then of
    the posterior (the sign of L_E + L_A), float_plain_errors counts the float model without
    priors, and the agreement is of the extrinsic LLRs.
    """
    rng = np.random.default_rng(seed)
    prior_rng = np.random.default_rng([*np.atleast_1d(seed).tolist(), 0x9A]) if apriori else None
    n0reg = n0reg_of(snr_db, nstreams)
    n0 = n0reg / 16
    derived = ingest.derive(n0reg)
    width = ant_w(n_ant)
    qam = list(qam) + [0] * (width - len(qam))
    stats = dict(vectors=0, bits=0, float_errors=0, model_errors=0, confident=0, agree=0,
                 zsat=0, ped_sat=0, llr_clip=0, rank_def=0, float_plain_errors=0)
    siso_reference = exact_siso() if apriori and reference == "exact" else None
    if apriori and reference == "exact" and siso_reference is None:
        raise ValueError("the exact soft-in soft-out reference, ankmodel/exact_siso.py, is missing")

    while stats["vectors"] < vectors:
        h = (rng.standard_normal((width, width)) + 1j * rng.standard_normal((width, width))) * H_SCALE / np.sqrt(2)
        h[:, nstreams:] = 0
        h[n_ant:, :] = 0
        h_re, h_im = port(h.real), port(h.imag)
        h_port = h_re + 1j * h_im

        # One QRD per tone for both models
        decomposition = floating.sqrd(h_port[:n_ant], qam, nstreams, n0)
        if bit_true:
            a_re, a_im, x, e_t = ingest.ingest_tone(h_re, h_im, qam, nstreams, derived[0], n_ant)
            tone = qrd.qrd_tone(a_re, a_im, x, nstreams, 0, n_ant)
            stats["rank_def"] += tone.rank_def

        for _ in range(min(symbols, vectors - stats["vectors"])):
            idx = np.zeros((width, 2), dtype=int)
            s = np.zeros(nstreams, dtype=complex)
            for j in range(nstreams):
                levels = pam_levels(qam[j])
                idx[j] = rng.integers(0, levels, 2)
                s[j] = complex(*(2 * idx[j] - (levels - 1)))
            noise = (rng.standard_normal(width) + 1j * rng.standard_normal(width)) * np.sqrt(n0 / 2)
            noise[n_ant:] = 0
            y = h_port[:, :nstreams] @ (s * floating.column_scale(qam)[:nstreams]) + noise
            y_re, y_im = port(y.real), port(y.imag)
            y_port = y_re + 1j * y_im
            bits = tx_bits(idx, qam, nstreams, std)

            # Floating-point model
            plain = float_llr(h_port[:n_ant], y_port[:n_ant], decomposition, qam, nstreams, n0, k, std)
            if apriori:
                priors = draw_priors(prior_rng, bits)
                reference_llr = floating.siso(y_port[:n_ant], h_port[:n_ant], qam, nstreams, n0, k, std, priors,
                                              decomposition=decomposition)
                count, total = errors(plus(reference_llr, priors), bits)
                stats["float_plain_errors"] += errors(plain, bits)[0]
                if siso_reference is not None:
                    reference_llr = siso_reference(y_port[:n_ant], h_port[:n_ant], qam, nstreams, n0, std, priors,
                                                   floating.CLIP_FLOAT)
            else:
                reference_llr = plain
                count, total = errors(plain, bits)
                stats["float_plain_errors"] += count
                if reference == "exact":
                    reference_llr = floating.exact(y_port[:n_ant], h_port[:n_ant], qam, nstreams, n0, std)
            stats["float_errors"] += count
            stats["bits"] += total
            stats["vectors"] += 1
            if not bit_true:
                continue

            # Bit-true model
            z_re, z_im, zsat = rotate.rotate(tone.QH_re, tone.QH_im, y_re, y_im, e_t, n_ant)
            vector_priors, tables = None, None
            if apriori:
                vector_priors, tables = prior.vector_tables(prior_tdata(priors, qam, nstreams, std), qam, nstreams,
                                                            std, tone.perm, n0reg, derived[2], e_t, n_ant)
            final, _ = kbest.detect(z_re, z_im, tone.slices, tone.perm, [qam[p] for p in tone.perm],
                                    nstreams, k, n_ant, tables)
            result = llr.llr_vector(final, tone.perm, qam, nstreams, e_t, n0reg, *derived[1:], 127, std,
                                    n_ant, vector_priors)
            model_llr = [[[v / 4 for v in result.llr_i[j][:bits_per_dim(qam[j])]],
                          [v / 4 for v in result.llr_q[j][:bits_per_dim(qam[j])]]] for j in range(nstreams)]
            decided = plus(model_llr, priors) if apriori else model_llr
            count, _ = errors(decided, bits)
            stats["model_errors"] += count
            stats["zsat"] += zsat
            stats["ped_sat"] += result.ped_sat
            stats["llr_clip"] += result.llr_clip
            confident, agree = agreement(reference_llr, model_llr, qam, nstreams)
            stats["confident"] += confident
            stats["agree"] += agree
    return stats


def siso_figures(vectors, snr_db, seed=1, ks=SISO_KS, std=0):
    """The float K-best with priors against the exact soft-in soft-out detector on 2x2 16-QAM.

    Returns per K the extrinsic sign agreement where the exact extrinsic exceeds CONFIDENT,
    and the bit errors of both extrinsics (the sign of L_E alone) and of both posteriors.
    """
    reference = exact_siso()
    if reference is None:
        raise ValueError("the exact soft-in soft-out reference, ankmodel/exact_siso.py, is missing")
    rng = np.random.default_rng(seed)
    prior_rng = np.random.default_rng([*np.atleast_1d(seed).tolist(), 0x9A])
    nstreams = SISO_STREAMS
    qam = [SISO_QAM] * nstreams
    n0 = n0reg_of(snr_db, nstreams) / 16
    figures_of = {k: dict(confident=0, agree=0, errors=0, posterior_errors=0) for k in ks}
    stats = dict(vectors=0, bits=0, exact_errors=0, exact_posterior_errors=0, per_k=figures_of)
    while stats["vectors"] < vectors:
        h = (rng.standard_normal((nstreams, nstreams)) + 1j * rng.standard_normal((nstreams, nstreams))) \
            * H_SCALE / np.sqrt(2)
        h_port = port(h.real) + 1j * port(h.imag)
        decomposition = floating.sqrd(h_port, qam, nstreams, n0)
        for _ in range(min(8, vectors - stats["vectors"])):
            idx = rng.integers(0, pam_levels(SISO_QAM), (nstreams, 2))
            s = np.array([complex(*(2 * idx[j] - (pam_levels(SISO_QAM) - 1))) for j in range(nstreams)])
            noise = (rng.standard_normal(nstreams) + 1j * rng.standard_normal(nstreams)) * np.sqrt(n0 / 2)
            y = h_port @ (s * floating.column_scale(qam)) + noise
            y_port = port(y.real) + 1j * port(y.imag)
            bits = tx_bits(idx, qam, nstreams, std)
            priors = draw_priors(prior_rng, bits)
            exact = reference(y_port, h_port, qam, nstreams, n0, std, priors, floating.CLIP_FLOAT)
            count, total = errors(exact, bits)
            stats["exact_errors"] += count
            stats["exact_posterior_errors"] += errors(plus(exact, priors), bits)[0]
            stats["bits"] += total
            stats["vectors"] += 1
            for k in ks:
                listed = floating.siso(y_port, h_port, qam, nstreams, n0, k, std, priors,
                                       decomposition=decomposition)
                confident, agree = agreement(exact, listed, qam, nstreams)
                figures_of[k]["confident"] += confident
                figures_of[k]["agree"] += agree
                figures_of[k]["errors"] += errors(listed, bits)[0]
                figures_of[k]["posterior_errors"] += errors(plus(listed, priors), bits)[0]
    return stats


def float_ber(snr_db, vectors, qam, nstreams, k, seed, jobs, n_ant=4):
    """Float BER at one SNR, the vectors split over jobs processes with seeds of their own."""
    parts = [vectors // jobs + (1 if p < vectors % jobs else 0) for p in range(jobs)]
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run, count, snr_db, qam, nstreams, k, seed=[seed, p], bit_true=False,
                               n_ant=n_ant)
                   for p, count in enumerate(parts) if count]
        results = [f.result() for f in futures]
    return sum(r["float_errors"] for r in results) / sum(r["bits"] for r in results)


def find_snr(vectors, qam, nstreams, k, seed, jobs=1, n_ant=4):
    """Bisection on the float BER, then log-linear interpolation between the closest points
    measured on either side of the target."""
    low, high = 5.0, 45.0
    above = None
    below = None
    for _ in range(7):
        mid = (low + high) / 2
        ber = float_ber(mid, vectors, qam, nstreams, k, seed, jobs, n_ant)
        print(f"  {mid:6.2f} dB: float BER {ber:.4g}", flush=True)
        if ber > BER_TARGET:
            low = mid
            above = (mid, ber)
        else:
            high = mid
            below = (mid, ber)
    if above is None or below is None or below[1] <= 0:
        return (low + high) / 2
    slope = (np.log(below[1]) - np.log(above[1])) / (below[0] - above[0])
    return above[0] + (np.log(BER_TARGET) - np.log(above[1])) / slope


# Pilot tracking in floating point

def data_errors(llrs, packet, std=0):
    """Bit errors and bits over the data vectors of a packet, and the vectors with an error by symbol."""
    count = 0
    total = 0
    wrong = np.zeros(packet.symbols, dtype=int)
    for s in range(packet.symbols):
        for t in np.flatnonzero(packet.data()[s]):
            errors_t, bits_t = errors(llrs[s][t], tx_bits(packet.idx[s, t], packet.qam, packet.nstreams, std))
            count += errors_t
            total += bits_t
            wrong[s] += errors_t > 0
    return count, total, wrong


def pilot_figures(indices, snr_db, seed, gains=PILOT_GAINS, k=8, std=0, tones=drift.TONES):
    """Float bit errors of the drift scenario's packets: without drift, drifting without tracking,
    and drifting with the tracker at each gain, with the tracker's phase error on symbols 2 on.
    The tracker at gain 0 also runs with its taps summed in the physical scale ("0 physical")."""
    n0 = n0reg_of(snr_db, 4) / 16
    trackers = [(str(g), g, True) for g in gains] + ([("0 physical", 0, False)] if 0 in gains else [])
    stats = dict(packets=0, data_vectors=0, pilot_vectors=0, bits=0, still_errors=0, untracked_errors=0,
                 untracked_square=0.0, phase_count=0,
                 tracked={name: dict(errors=0, square=0.0) for name, _, _ in trackers})
    for index in indices:
        packet = drift.scenario([seed, index], n0, tones=tones)
        decompositions = [floating.sqrd(h, packet.qam, 4, n0) for h in packet.h]
        drifting = packet.received()
        still = packet.received(np.zeros_like(packet.phase))
        runs = [("still", still, None, True), ("untracked", drifting, None, True)]
        runs += [(name, drifting, gain, weighted) for name, gain, weighted in trackers]
        for name, y, gain, weighted in runs:
            llrs, force, _ = floating.detect_packet(packet.h, y, packet.pilot, packet.values, packet.qam, 4, n0, k,
                                                    std, gain, packet.amp, decompositions, weighted)
            count, total, _ = data_errors(llrs, packet, std)
            square = float(np.sum(floating.wrap(force[2:] - packet.phase[2:]) ** 2))
            if gain is None:
                stats[f"{name}_errors"] += count
                if name == "untracked":
                    stats["untracked_square"] += square
            else:
                stats["tracked"][name]["errors"] += count
                stats["tracked"][name]["square"] += square
        stats["packets"] += 1
        stats["data_vectors"] += int(packet.data().sum())
        stats["pilot_vectors"] += int(packet.pilot.sum())
        stats["bits"] += total
        stats["phase_count"] += packet.phase[2:].size
    return stats


def decisions(llrs, packet):
    """Hard decisions of the data vectors, by [symbol] a list of bit tuples."""
    return [[tuple(int(v <= 0) for stream in llrs[s][t] for dim in stream for v in dim)
             for t in np.flatnonzero(packet.data()[s])] for s in range(packet.symbols)]


def settling(offset_deg, fixed, gain, seed, k=8, std=0, tones=drift.TONES):
    """Vectors decided otherwise than without offsets, by symbol, on a noiseless packet whose streams
    keep constant offsets, and the first symbol from which none is (None if the last symbol has one).

    The reference is the same packet detected without offsets and without tracking, because the
    MMSE bias leaves a few vectors wrong on a noiseless channel too; wrong counts those against
    the symbols sent."""
    n0 = n0reg_of(SETTLE_SNR, 4) / 16
    rng = np.random.default_rng([seed, int(fixed)])
    offsets = np.deg2rad(offset_deg) * SETTLE_PATTERN
    packet = drift.packet(rng, drift.constant(offsets), n0, tones=tones, order=SETTLE_ORDER if fixed else None,
                          noise=False)
    decompositions = [floating.sqrd(h, packet.qam, 4, n0) for h in packet.h]
    still, _, _ = floating.detect_packet(packet.h, packet.received(np.zeros_like(packet.phase)), packet.pilot,
                                         packet.values, packet.qam, 4, n0, k, std, None, packet.amp, decompositions)
    llrs, force, _ = floating.detect_packet(packet.h, packet.received(), packet.pilot, packet.values, packet.qam,
                                            4, n0, k, std, gain, packet.amp, decompositions)
    reference = decisions(still, packet)
    tracked = decisions(llrs, packet)
    moved = np.array([sum(a != b for a, b in zip(reference[s], tracked[s])) for s in range(packet.symbols)])
    tail = [s for s in range(packet.symbols) if not moved[s:].any()]
    error = np.rad2deg(np.abs(floating.wrap(force - offsets))).max(axis=1)
    return dict(offset=offset_deg, fixed=fixed, gain=gain, moved=moved.tolist(),
                wrong=data_errors(llrs, packet, std)[2].tolist(),
                still_wrong=data_errors(still, packet, std)[2].tolist(),
                settled=int(tail[0]) if tail else None, phase_error=error.round(4).tolist())


def quotient(numerator, denominator):
    return numerator / denominator if denominator else float("inf")


def pilot_run(args):
    """The float figures of the pilot tracking target and the settling on constant offsets."""
    start = time.time()
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    gains = PILOT_GAINS if args.gains is None else tuple(args.gains)
    if args.settling:
        tasks = [(offset, fixed, gain) for fixed in (True, False) for gain in gains for offset in SETTLE_OFFSETS]
        with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            results = list(pool.map(settling, *zip(*tasks), [args.seed] * len(tasks)))
        print(f"noiseless 4x4 64-QAM, {drift.TONES} tones by {drift.SYMBOLS} symbols, {drift.PILOTS} pilot "
              f"tones a symbol, N0 of {SETTLE_SNR} dB in the QRD, offsets times {SETTLE_PATTERN.tolist()}")
        print("first symbol from which every hard decision is that of the packet without offsets "
              "(- where the last symbol still differs)")
        for fixed in (True, False):
            for gain in gains:
                row = [r for r in results if r["fixed"] == fixed and r["gain"] == gain]
                cells = " ".join(f"{'-' if r['settled'] is None else r['settled']:>3}" for r in row)
                name = f"order {SETTLE_ORDER}" if fixed else "varying order"
                print(f"  {name:>21}, g={gain}: offsets {SETTLE_OFFSETS[0]}..{SETTLE_OFFSETS[-1]}: {cells}")
        (build / "settling.json").write_text(json.dumps(results, indent=1) + "\n")
        print(f"{time.time() - start:.0f} s")
        return 0

    snr = args.snr
    if snr is None and args.snr_from and Path(args.snr_from).exists():
        snr = json.loads(Path(args.snr_from).read_text())["snr_db"]
    if snr is None:
        print(f"Searching the SNR of float BER {BER_TARGET} at 4x4 over {args.search_vectors} vectors", flush=True)
        snr = find_snr(args.search_vectors, [2] * 4, 4, 8, args.seed, args.jobs)
    data_per_packet = drift.TONES * drift.SYMBOLS - drift.PILOTS * drift.SYMBOLS
    packets = -(-args.vectors // data_per_packet)
    jobs = max(1, min(args.jobs, packets))
    parts = [list(range(packets))[p::jobs] for p in range(jobs)]
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        stats = summed(pool.map(pilot_figures, parts, [snr] * jobs, [args.seed + 3] * jobs, [gains] * jobs))

    bits = stats["bits"]
    still = stats["still_errors"] / bits
    untracked = stats["untracked_errors"] / bits
    print(f"4x4 64-QAM K=8, SNR {snr:.2f} dB (CFG_N0 {n0reg_of(snr, 4)}), {stats['packets']} packets of "
          f"{drift.TONES} tones by {drift.SYMBOLS} symbols, {stats['data_vectors']} data vectors and "
          f"{stats['pilot_vectors']} pilot vectors, {bits} data bits, {time.time() - start:.0f} s")
    print(f"float BER without drift {still:.4g} ({stats['still_errors']} errors)")
    rms = np.rad2deg(np.sqrt(stats["untracked_square"] / stats["phase_count"]))
    print(f"float BER drifting, no tracking {untracked:.4g} ({stats['untracked_errors']} errors), "
          f"RMS phase error from symbol 2 {rms:.3f} deg")
    for name, tracked in stats["tracked"].items():
        rate = tracked["errors"] / bits
        rms = np.rad2deg(np.sqrt(tracked["square"] / stats["phase_count"]))
        print(f"float BER drifting, tracker g={name} {rate:.4g} ({tracked['errors']} errors), "
              f"over no tracking {quotient(rate, untracked):.3f}, over no drift {quotient(rate, still):.3f}, "
              f"RMS phase error from symbol 2 {rms:.3f} deg")
    (build / "pilot.json").write_text(json.dumps(dict(stats, snr_db=snr), indent=1) + "\n")

    # The RTL's target asks for at most PILOT_RATIO of the untracked BER at g = 0, which the
    # float tracker must leave room for
    failures = []
    if not BER_TARGET / OPERATING_SPAN <= still <= BER_TARGET * OPERATING_SPAN:
        failures.append(f"float BER without drift {still:.4g} is not within a factor {OPERATING_SPAN} "
                        f"of the operating point {BER_TARGET}")
    if "0" in stats["tracked"]:
        ratio = quotient(stats["tracked"]["0"]["errors"], stats["untracked_errors"])
        room = "" if ratio <= PILOT_RATIO else ", so the float model leaves the RTL no room for it"
        print(f"float tracker g=0 over no tracking {ratio:.3f} (the RTL's target against PILOT clear is at most "
              f"{PILOT_RATIO}{room})")
    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


# RTL run: vectors from the generator, LLRs as the testbench saw them at the port

def read_lines(path):
    with open(path) as f:
        return [line.split() for line in f if line.strip()]


def packet_settings(words, n_ant=4):
    """Settings of one packets.txt line, decoded as the interface's registers give them in a
    build of n_ant antennas."""
    mode, qam_word, n0reg, size = (int(w, 16) for w in words[:4])
    width = ant_w(n_ant)
    nstreams = mode & (0xF if width > 4 else 0x7)
    t16, t4, share16 = ksel.fields(int(words[5], 16)) if len(words) > 5 else (0, 0, 0)
    return dict(
        t16=t16,
        t4=t4,
        share16=share16,
        nstreams=nstreams,
        k=K_CODES[(mode >> 4) & 0x3],
        std=(mode >> 8) & 0x1,
        apriori=bool((mode >> 9) & 0x1),
        clip=(mode >> 16) & 0x7F,
        qam=[(qam_word >> (4 * j)) & 0x3 for j in range(width)],
        n0reg=n0reg,
        tones=(size & 0x3FF) + 1,
        symbols=((size >> 16) & 0xFFF) + 1,
    )


def beat_llrs(tdata, qam, nstreams, std):
    """Signed LLRs of one output beat in LLR units, [stream][dim][bit], by the output bit order."""
    values = []
    for j in range(nstreams):
        q = bits_per_dim(qam[j])
        per_dim = [[], []]
        for b in range(q):
            if std == 0:
                places = (8 * j + b, 8 * j + q + b)
            else:
                places = (8 * j + 2 * b, 8 * j + 2 * b + 1)
            for d, byte in enumerate(places):
                per_dim[d].append(to_signed(tdata >> (8 * byte), 8) / 4)
        values.append(per_dim)
    return values


def parse_beat(words):
    """(tdata, tkeep, tuser, tlast) of a beat line, or None where it holds X or Z."""
    try:
        return tuple(int(w, 16) for w in words[:4]) if len(words) >= 4 else None
    except ValueError:
        return None


def score(folder):
    """Counts of one simulated folder: the float model on its inputs against the LLRs seen."""
    folder = Path(folder)
    build = tuple(int(v) for v in read_lines(folder / "build.txt")[0])
    if build not in [target["limits"] for target in TARGETS.values()]:
        raise ValueError(f"{folder} holds vectors of build {build}, which has no accuracy target")
    n_ant = build[0]
    width = ant_w(n_ant)
    beats = h_beats(n_ant)
    packets = [packet_settings(words, n_ant) for words in read_lines(folder / "packets.txt")]
    h_lines = read_lines(folder / "h.hex")
    y_lines = read_lines(folder / "y.hex")
    sent = read_lines(folder / "sent.txt")
    expected = read_lines(folder / "llr.hex")
    seen = read_lines(folder / DUMP)
    prior_lines = read_lines(folder / "prior.hex") if (folder / "prior.hex").exists() else []
    vectors_total = sum(p["tones"] * p["symbols"] for p in packets)
    if len(y_lines) != vectors_total or len(sent) != vectors_total or len(expected) != vectors_total:
        raise ValueError(f"{folder}: y beats, sent symbols and expected beats do not match the packets")
    if len(prior_lines) != sum(p["tones"] * p["symbols"] for p in packets if p["apriori"]):
        raise ValueError(f"{folder}: prior beats do not match the APRIORI packets")

    stats = dict.fromkeys(COUNTS, 0)
    if any(p["k"] == K_AUTO for p in packets):
        stats.update(dict.fromkeys(KAUTO_COUNTS, 0))
    stats["missing"] = max(0, vectors_total - len(seen))
    h_pos = 0
    y_pos = 0
    prior_pos = 0
    for p in packets:
        qam, nstreams, k, std = p["qam"], p["nstreams"], p["k"], p["std"]
        n0 = p["n0reg"] / 16
        first_y = y_pos
        keep = out.keep_of(qam, nstreams)
        decompositions = []
        h_ports = []
        for t in range(p["tones"]):
            h_re, h_im = framing.h_matrix(*(int(line[0], 16) for line in h_lines[h_pos:h_pos + beats]))
            h_pos += beats
            h_port = (h_re + 1j * h_im)[:n_ant]
            h_ports.append(h_port)
            decompositions.append(floating.sqrd(h_port, qam, nstreams, n0))

        for _ in range(p["tones"] * p["symbols"]):
            y_re, y_im = framing.y_vector(int(y_lines[y_pos][0], 16), width)
            tuser_in = int(y_lines[y_pos][1], 16)
            tone = tuser_in & 0x3FF
            y_port = (np.array(y_re) + 1j * np.array(y_im))[:n_ant]
            indices = [int(v) for v in sent[y_pos]]
            bits = tx_bits([indices[2 * j:2 * j + 2] for j in range(nstreams)], qam, nstreams, std)

            # An AUTO vector is detected at the K that the bit-true model chose for its tone
            model = parse_beat(expected[y_pos])
            k_vector = K_CODES[(model[2] >> out.O_TUSER_K) & 3] if k == K_AUTO else k
            plain = float_llr(h_ports[tone], y_port, decompositions[tone], qam, nstreams, n0, k_vector, std)

            # An APRIORI vector is decided on L_E + L_A and agrees on L_E
            priors = None
            if p["apriori"]:
                priors = beat_llrs(int(prior_lines[prior_pos][0], 16), qam, nstreams, std)
                prior_pos += 1
                reference = floating.siso(y_port, h_ports[tone], qam, nstreams, n0, k_vector, std, priors,
                                          decomposition=decompositions[tone])
                count, total = errors(plus(reference, priors), bits)
                stats["float_plain_errors"] += errors(plain, bits)[0]
                stats["apriori_vectors"] += 1
            else:
                reference = plain
                count, total = errors(plain, bits)
                stats["float_plain_errors"] += count
            stats["float_errors"] += count
            stats["bits"] += total
            stats["vectors"] += 1

            def decided(values):
                return plus(values, priors) if priors else values

            stats["model_errors"] += errors(decided(beat_llrs(model[0], qam, nstreams, std)), bits)[0]

            # A missing or unreadable beat counts every bit as an error
            beat = parse_beat(seen[y_pos]) if y_pos < len(seen) else None
            if beat is None:
                stats["rtl_errors"] += total
                stats["mismatches"] += y_pos < len(seen)
                y_pos += 1
                continue
            tdata, tkeep, tuser, _ = beat
            values = beat_llrs(tdata, qam, nstreams, std)
            stats["rtl_errors"] += errors(decided(values), bits)[0]
            confident, agree = agreement(reference, values, qam, nstreams)
            stats["confident"] += confident
            stats["agree"] += agree
            stats["mismatches"] += beat != model
            stats["misplaced"] += (tuser & 0x3FFFFF) != tuser_in
            stats["keep_errors"] += tkeep != keep or (tdata & ~byte_mask(keep)) != 0
            stats["zsat"] += (tuser >> 23) & 1
            stats["ped_sat"] += (tuser >> 24) & 1
            stats["clip"] += (tuser >> 25) & 1
            y_pos += 1
        if k == K_AUTO:
            vectors = [(int(y_lines[n][1], 16) & 0x3FF,
                        complex_port(framing.y_vector(int(y_lines[n][0], 16), width), n_ant),
                        np.array([[int(v) for v in sent[n][2 * j:2 * j + 2]] for j in range(nstreams)]))
                       for n in range(first_y, y_pos)]
            add_counts(stats, kauto_counts(p, h_ports, vectors))
    stats["extra"] = max(0, len(seen) - vectors_total)
    return stats


def complex_port(parts, n_ant):
    return (np.array(parts[0]) + 1j * np.array(parts[1]))[:n_ant]


def add_counts(total, counts):
    for name, value in counts.items():
        total[name] = total.get(name, 0) + value


def kauto_counts(p, h_ports, vectors):
    """Bit-true counts of one AUTO packet for the gain and cost targets: errors at K=4, 8 and 16,
    in AUTO at the packet's settings and with T4 = 64, and its tones at each K."""
    import kauto_study
    if p["nstreams"] != kauto_study.STREAMS or any(q != kauto_study.QAM for q in p["qam"][:p["nstreams"]]):
        raise ValueError("the per-tone K figures are taken on 4x4 64-QAM packets")
    result = kauto_study.figures(p["n0reg"], h_ports, vectors)
    reset, _, tones = kauto_study.evaluate([result], p["t16"], p["t4"], p["share16"])
    wide, _, wide_tones = kauto_study.evaluate([result], p["t16"], ksel.KSEL_MAX, p["share16"])
    return dict(kauto_bits=int(result["bits"].sum()), kauto_fixed4=int(result["errors"][4].sum()),
                kauto_fixed8=int(result["errors"][8].sum()), kauto_fixed16=int(result["errors"][16].sum()),
                kauto_reset=reset, kauto_t4_64=wide, kauto_tones=sum(tones.values()), kauto_k4=tones[4],
                kauto_k8=tones[8], kauto_k16=tones[16], kauto_t4_64_k16=wide_tones[16])


def kauto_verdict(stats):
    """Printed lines and failures of the gain and cost targets, from summed kauto counts."""
    bits = stats["kauto_bits"]
    if not bits or not stats["kauto_tones"]:
        return ["no AUTO vector scored"], ["no AUTO vector scored"]
    ber = {name: stats[f"kauto_{name}"] / bits for name in ("fixed4", "fixed8", "fixed16", "reset", "t4_64")}
    tones = stats["kauto_tones"]
    bound = ber["fixed8"] - KAUTO_GAIN * (ber["fixed8"] - ber["fixed16"])
    cost = ber["reset"] / ber["t4_64"] if ber["t4_64"] else float("inf")
    share4 = stats["kauto_k4"] / tones
    lines = [
        f"bit-true BER at K=4 {ber['fixed4']:.4g}, K=8 {ber['fixed8']:.4g}, K=16 {ber['fixed16']:.4g} on the same "
        f"{bits} bits",
        f"gain: AUTO with T4 = 64 BER {ber['t4_64']:.4g} (K=16 on {stats['kauto_t4_64_k16'] / tones:.2%} of the "
        f"tones), target at most BER_8 - (BER_8 - BER_16)/2 = {bound:.4g}",
        f"cost: AUTO at the reset settings BER {ber['reset']:.4g}, {cost:.4f} times that with T4 = 64 "
        f"(target at most {KAUTO_COST}), K=4 on {share4:.2%} of the tones (target at least {KAUTO_K4_SHARE:.0%})",
        f"tones at K=4 {share4:.2%}, K=8 {stats['kauto_k8'] / tones:.2%}, K=16 {stats['kauto_k16'] / tones:.2%} "
        f"of {tones}",
    ]
    failures = []
    if ber["t4_64"] > bound:
        failures.append(f"gain: AUTO BER with T4 = 64 {ber['t4_64']:.4g} above {bound:.4g}")
    if cost > KAUTO_COST:
        failures.append(f"cost: BER ratio of the reset T4 {cost:.4f} above {KAUTO_COST}")
    if share4 < KAUTO_K4_SHARE:
        failures.append(f"cost: K=4 on {share4:.2%} of the tones, below {KAUTO_K4_SHARE:.0%}")
    return lines, failures


def byte_mask(keep):
    mask = 0
    for byte in range(keep.bit_length()):
        if (keep >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def figures(stats):
    float_rate = stats["float_errors"] / stats["bits"] if stats["bits"] else 0.0
    rtl_rate = stats["rtl_errors"] / stats["bits"] if stats["bits"] else 0.0
    model_rate = stats["model_errors"] / stats["bits"] if stats["bits"] else 0.0
    ratio = rtl_rate / float_rate if float_rate else float("inf")
    agree = stats["agree"] / stats["confident"] if stats["confident"] else 0.0
    return float_rate, rtl_rate, model_rate, ratio, agree


def verdict(stats, sim_failures=0):
    """Printed lines and the failures, from the summed counts of a run.

    The BERs of APRIORI vectors are of the posterior, the sign of L_E + L_A, and their sign
    agreement is of L_E. The operating point is checked on the float model without priors.
    """
    float_rate, rtl_rate, model_rate, ratio, agree = figures(stats)
    plain_rate = stats.get("float_plain_errors", stats["float_errors"]) / stats["bits"] if stats["bits"] else 0.0
    lines = [
        f"{stats['vectors']} vectors, {stats['bits']} bits",
        f"float BER {float_rate:.4g}, RTL BER {rtl_rate:.4g}, bit-true model BER {model_rate:.4g}",
        f"RTL BER over float BER {ratio:.4f} (target at most {BER_RATIO})",
        f"RTL sign agreement {agree:.5f} on {stats['confident']} bits over |LLR| {CONFIDENT} "
        f"(target at least {AGREEMENT})",
        f"beats unlike the bit-true model {stats['mismatches']}, missing {stats['missing']}, "
        f"extra {stats['extra']}, out of place {stats['misplaced']}, wrong tkeep or filler "
        f"{stats['keep_errors']}; flags seen: clip {stats['clip']}, zsat {stats['zsat']}, "
        f"ped_sat {stats['ped_sat']}",
    ]
    if stats.get("apriori_vectors"):
        lines.insert(1, f"{stats['apriori_vectors']} vectors with priors, whose BERs are of sign(L_E + L_A) "
                        f"and whose agreement is of L_E; float BER without priors {plain_rate:.4g}")
    failures = []
    if stats["vectors"] == 0 or stats["confident"] == 0:
        failures.append("no vector scored")
    if ratio > BER_RATIO:
        failures.append(f"BER ratio {ratio:.4f} above {BER_RATIO}")
    if agree < AGREEMENT:
        failures.append(f"sign agreement {agree:.5f} below {AGREEMENT}")
    if not BER_TARGET / OPERATING_SPAN <= plain_rate <= BER_TARGET * OPERATING_SPAN:
        name = "float BER without priors" if stats.get("apriori_vectors") else "float BER"
        failures.append(f"{name} {plain_rate:.4g} is not within a factor {OPERATING_SPAN} "
                        f"of the operating point {BER_TARGET}")
    for name in ("mismatches", "missing", "extra", "misplaced", "keep_errors"):
        if stats[name]:
            failures.append(f"{stats[name]} {name.replace('_', ' ')}")
    if sim_failures:
        failures.append(f"{sim_failures} simulations failed")
    return lines, failures


def test_plusargs(test):
    """Plusargs of the accuracy test in a top-level test list, so both runs share them."""
    for listing in ("tests.txt", "tests_long.txt"):
        for line in (ROOT / "dv" / "tb" / listing).read_text().splitlines():
            words = shlex.split(line)
            if words and words[0] == test:
                return words[1:]
    raise ValueError(f"{test} is in neither dv/tb/tests.txt nor dv/tb/tests_long.txt")


def build_options(target):
    """Simulator options of the target's build, from the variable that make sets."""
    if target["options"] is None:
        return []
    options = shlex.split(os.environ.get(target["options"], ""))
    if not options:
        raise ValueError(f"{target['options']} is not set; run through make accuracy")
    return options


def run_chunk(chunk, folder, packets, n0reg, seed, sim, n_ant=4, apriori=False, kauto=False):
    """Generates, simulates and scores one simulation's packets. Returns (counts, failure notes)."""
    target = TARGETS[n_ant]
    folder.mkdir(parents=True, exist_ok=True)
    for stale in (DUMP, "score.json"):
        (folder / stale).unlink(missing_ok=True)
    spec = {"streams": n_ant, "qam": "64qam", "k": 8, "tones": TONES, "symbols": SYMBOLS, "n0reg": n0reg}
    if apriori:
        spec.update(apriori=True, prior=PRIOR_SPEC)
        case = {"seed": f"accuracy_apriori_{seed}_{chunk}", "accuracy": True, "packets": [spec] * packets}
    elif kauto:
        # AUTO at the reset settings, which the generator takes where a packet names none
        spec.update(k="auto")
        case = {"seed": f"accuracy_kauto_{seed}_{chunk}", "accuracy": True, "packets": [spec] * packets}
    elif target["build"] == "full":
        case = {"seed": f"accuracy_{seed}_{chunk}", "accuracy": True, "packets": [spec] * packets}
    else:
        case = {"seed": f"accuracy_{target['build']}_{seed}_{chunk}", "build": target["build"],
                "accuracy": True, "packets": [spec] * packets}
    return simulate_case(case, folder, seed + chunk, sim, target)


def simulate_case(case, folder, seed, sim, target):
    """Generates, simulates and scores one case in folder. Returns (counts, failure notes)."""
    (folder / "case.json").write_text(json.dumps(case, indent=1) + "\n")
    try:
        plusargs = [f"+test={target['test']}", f"+vecdir={folder}"] + test_plusargs(target["test"])
        options = build_options(target)
    except ValueError as error:
        return None, [str(error)]
    steps = [
        ("generation", [sys.executable, str(ROOT / "dv" / "model" / "gen_top.py"), "--case",
                        str(folder / "case.json"), "--out", str(folder)]),
        ("simulation", shlex.split(sim) + ["-f", "dv/tb/files.f", "--top", "tb_top", "--seed",
                                           str(seed)] + options + plusargs),
        ("scoring", [sys.executable, __file__, "--score", str(folder)]),
    ]
    notes = []
    for name, cmd in steps:
        log = folder / f"{name}.log"
        with open(log, "w") as handle:
            handle.write("$ " + " ".join(cmd) + "\n")
            handle.flush()
            code = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT).returncode
        if name == "generation" and code != 0:
            return None, [f"generation exit code {code}"]
        if name == "simulation":
            results = RESULT_RE.findall(log.read_text(errors="replace"))
            passed, failed = (int(v) for v in results[-1]) if results else (0, 0)
            if code != 0 or not results or failed or not passed:
                outcome = f"{passed} passed, {failed} failed" if results else "no RESULT line"
                notes.append(f"simulation exit code {code}, {outcome}")

    # The scoring's own verdict is per simulation; the run's verdict is on the sums
    counts = folder / "score.json"
    if not counts.exists():
        return None, notes + ["no score"]
    return json.loads(counts.read_text()), notes


def rtl_run(args, qam):
    sim = os.environ.get("SIM")
    if not sim:
        print("SIM is not set; run through make accuracy")
        return 2
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    start = time.time()
    cpu_start = cpu_seconds()

    n_ant = args.n_ant
    snr = args.snr
    if snr is None and args.snr_from and Path(args.snr_from).exists():
        snr = json.loads(Path(args.snr_from).read_text())["snr_db"]
        print(f"SNR {snr:.2f} dB from {args.snr_from}", flush=True)
    if snr is None:
        print(f"Searching the SNR of float BER {BER_TARGET} at {n_ant}x{n_ant} over {args.search_vectors} "
              f"vectors", flush=True)
        snr = find_snr(args.search_vectors, qam, n_ant, 8, args.seed, args.jobs, n_ant)
    n0reg = n0reg_of(snr, n_ant)
    search_time = time.time() - start

    # Whole packets only, so the run may go a little past the vectors asked for
    per_packet = TONES * SYMBOLS
    packets = -(-args.vectors // per_packet)
    count = -(-packets // args.packets_per_sim)
    count = min(packets, -(-count // args.jobs) * args.jobs)
    chunks = [packets // count + (1 if c < packets % count else 0) for c in range(count)]
    kind = f", priors of sigma {PRIOR_SIGMA}" if args.apriori else ""
    kind = ", AUTO at the reset settings" if args.kauto else kind
    print(f"{n_ant}x{n_ant}{kind}, SNR {snr:.2f} dB (CFG_N0 {n0reg}), {packets} packets of {TONES} tones by "
          f"{SYMBOLS} symbols in {len(chunks)} simulations, {args.jobs} at a time", flush=True)

    total = dict.fromkeys(COUNTS + ("extra",) + (KAUTO_COUNTS if args.kauto else ()), 0)
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_chunk, c, build / f"sim_{c:03d}", count, n0reg, args.seed + 1, sim, n_ant,
                               args.apriori, args.kauto): c
                   for c, count in enumerate(chunks)}
        for future in concurrent.futures.as_completed(futures):
            chunk = futures[future]
            counts, notes = future.result()
            if counts is None or notes:
                failed.append(chunk)
            if counts is not None:
                for name in total:
                    total[name] += counts.get(name, 0)
            state = "; ".join(notes) if notes else "passed"
            vectors = counts["vectors"] if counts else 0
            print(f"  simulation {chunk}: {vectors} vectors, {state}, logs in "
                  f"{build / f'sim_{chunk:03d}'}", flush=True)

    lines, failures = verdict(total, len(failed))
    if args.kauto:
        more_lines, more_failures = kauto_verdict(total)
        lines += more_lines
        failures += more_failures
    print(f"SNR {snr:.2f} dB, {len(chunks)} simulations, wall {time.time() - start:.0f} s "
          f"(SNR search {search_time:.0f} s), CPU {cpu_seconds() - cpu_start:.0f} s")
    for line in lines:
        print(line)
    (build / "summary.json").write_text(json.dumps(dict(total, n_ant=n_ant, snr_db=snr, n0reg=n0reg,
                                                        apriori=args.apriori, kauto=args.kauto), indent=1) + "\n")
    for failure in failures:
        print(f"FAIL: {failure}")
    print("accuracy: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


# Pilot tracking through the RTL: packets of the drift scenario with PILOT set and clear

def is_pilot_folder(folder):
    case = Path(folder) / "case.json"
    if not case.exists():
        return False
    return any("scenario" in spec for spec in json.loads(case.read_text()).get("packets", []))


def score_pilot(folder):
    """Counts of one simulated folder of drift scenario packets. The float model runs on the
    scenario's packets, which must be the vectors sent, and the BERs take data vectors only.

    With PILOT set the reference is the float tracker at the packet's gain, and the packet
    without drift is detected too. With PILOT clear the reference is the float model without
    tracking. Every beat, pilots included, is compared with the bit-true model."""
    folder = Path(folder)
    case = json.loads((folder / "case.json").read_text())
    build = tuple(int(v) for v in read_lines(folder / "build.txt")[0])
    if build != TARGETS[4]["limits"]:
        raise ValueError(f"{folder} holds vectors of build {build}, not of the full build")
    n_ant = build[0]
    width = ant_w(n_ant)
    beats = h_beats(n_ant)
    modes = [int(words[0], 16) for words in read_lines(folder / "packets.txt")]
    packets = [packet_settings(words, n_ant) for words in read_lines(folder / "packets.txt")]
    h_lines = read_lines(folder / "h.hex")
    y_lines = read_lines(folder / "y.hex")
    sent = read_lines(folder / "sent.txt")
    expected = read_lines(folder / "llr.hex")
    seen = read_lines(folder / DUMP)
    vectors_total = sum(p["tones"] * p["symbols"] for p in packets)
    if len(packets) != len(case["packets"]):
        raise ValueError(f"{folder}: packets.txt does not match case.json")
    if len(y_lines) != vectors_total or len(sent) != vectors_total or len(expected) != vectors_total:
        raise ValueError(f"{folder}: y beats, sent symbols and expected beats do not match the packets")

    stats = dict.fromkeys(PILOT_COUNTS, 0)
    stats["missing"] = max(0, vectors_total - len(seen))
    stats["extra"] = max(0, len(seen) - vectors_total)
    h_pos = 0
    y_pos = 0
    for spec, p, mode in zip(case["packets"], packets, modes):
        qam, nstreams, k, std = p["qam"], p["nstreams"], p["k"], p["std"]
        tracked = bool((mode >> 10) & 1)
        gain = (mode >> 12) & 3
        n0 = p["n0reg"] / 16
        drawn = drift.scenario(spec["scenario"]["seed"], n0, nstreams, qam[0], p["symbols"], p["tones"],
                               spec["scenario"].get("pilots", drift.PILOTS))
        received = drawn.received()

        # The files must hold exactly the scenario's packet
        for t in range(p["tones"]):
            h_re, h_im = framing.h_matrix(*(int(line[0], 16) for line in h_lines[h_pos:h_pos + beats]))
            h_pos += beats
            if not np.array_equal((h_re + 1j * h_im)[:n_ant, :nstreams], drawn.h[t]):
                raise ValueError(f"{folder}: H of tone {t} is not the scenario's")
        decompositions = [floating.sqrd(h, drawn.qam, nstreams, n0) for h in drawn.h]
        if tracked:
            reference, _, _ = floating.detect_packet(drawn.h, received, drawn.pilot, drawn.values, drawn.qam,
                                                     nstreams, n0, k, std, gain, drawn.amp, decompositions)
            still, _, _ = floating.detect_packet(drawn.h, drawn.received(np.zeros_like(drawn.phase)), drawn.pilot,
                                                 drawn.values, drawn.qam, nstreams, n0, k, std, None, drawn.amp,
                                                 decompositions)
        else:
            reference, _, _ = floating.detect_packet(drawn.h, received, drawn.pilot, drawn.values, drawn.qam,
                                                     nstreams, n0, k, std, None, drawn.amp, decompositions)

        for n in range(p["tones"] * p["symbols"]):
            symbol, t = divmod(n, p["tones"])
            y_re, y_im = framing.y_vector(int(y_lines[y_pos][0], 16), width)
            tuser_in = int(y_lines[y_pos][1], 16)
            is_pilot = bool(drawn.pilot[symbol, t])
            if not np.array_equal((np.array(y_re) + 1j * np.array(y_im))[:n_ant], received[symbol, t]) or \
                    bool((tuser_in >> 22) & 1) != is_pilot or \
                    [int(v) for v in sent[y_pos][:2 * nstreams]] != drawn.idx[symbol, t].reshape(-1).tolist():
                raise ValueError(f"{folder}: vector {n} of a packet is not the scenario's")
            stats["vectors"] += 1

            model = parse_beat(expected[y_pos])
            beat = parse_beat(seen[y_pos]) if y_pos < len(seen) else None
            y_pos += 1
            if beat is not None:
                tdata, tkeep, tuser, _ = beat
                keep = out.keep_of(qam, nstreams)
                stats["mismatches"] += beat != model
                stats["misplaced"] += (tuser & 0x3FFFFF) != (tuser_in & 0x3FFFFF)
                stats["flag_errors"] += bool((tuser >> 28) & 1) != (tracked and is_pilot)
                stats["keep_errors"] += tkeep != keep or (tdata & ~byte_mask(keep)) != 0
                stats["zsat"] += (tuser >> 23) & 1
                stats["ped_sat"] += (tuser >> 24) & 1
                stats["clip"] += (tuser >> 25) & 1
            elif y_pos <= len(seen):
                stats["mismatches"] += 1
            if is_pilot:
                stats["pilot_vectors"] += 1
                continue

            # Data vectors only from here
            bits = tx_bits(drawn.idx[symbol, t], qam, nstreams, std)
            count, total = errors(reference[symbol][t], bits)
            stats["float_errors"] += count
            stats["bits"] += total
            stats["data_vectors"] += 1
            if tracked:
                stats["still_errors"] += errors(still[symbol][t], bits)[0]
            stats["model_errors"] += errors(beat_llrs(model[0], qam, nstreams, std), bits)[0]

            # A missing or unreadable beat counts every bit as an error
            if beat is None:
                stats["rtl_errors"] += total
                continue
            values = beat_llrs(beat[0], qam, nstreams, std)
            stats["rtl_errors"] += errors(values, bits)[0]
            confident, agree = agreement(reference[symbol][t], values, qam, nstreams)
            stats["confident"] += confident
            stats["agree"] += agree
        stats["packets"] += 1
    stats["tracked"] = int(any((mode >> 10) & 1 for mode in modes))
    return stats


def bit_exact_failures(name, stats):
    return [f"PILOT {name}: {stats[key]} {label}" for key, label in (
        ("mismatches", "beats unlike the bit-true model"), ("missing", "missing beats"), ("extra", "extra beats"),
        ("misplaced", "beats out of place"), ("keep_errors", "beats with a wrong tkeep or filler"),
        ("flag_errors", "beats with a wrong pilot flag")) if stats[key]]


def run_lines(name, stats):
    rate = quotient(stats["rtl_errors"], stats["bits"])
    return [
        f"PILOT {name}: {stats['packets']} packets, {stats['vectors']} vectors ({stats['data_vectors']} data, "
        f"{stats['pilot_vectors']} pilot), {stats['bits']} data bits",
        f"PILOT {name}: RTL BER {rate:.4g} ({stats['rtl_errors']} errors), bit-true model BER "
        f"{quotient(stats['model_errors'], stats['bits']):.4g} ({stats['model_errors']} errors)",
        f"PILOT {name}: beats unlike the bit-true model {stats['mismatches']}, missing {stats['missing']}, extra "
        f"{stats['extra']}, out of place {stats['misplaced']}, wrong tkeep or filler {stats['keep_errors']}, "
        f"wrong pilot flag {stats['flag_errors']}; flags seen: clip {stats['clip']}, zsat {stats['zsat']}, "
        f"ped_sat {stats['ped_sat']}",
    ]


def pilot_verdict(runs, wanted, sim_failures=0):
    """Printed lines and failures of the pilot target from the summed counts of both runs."""
    tracked = runs["set"]
    plain = runs["clear"]
    lines = run_lines("set", tracked) + run_lines("clear", plain)
    tracker = quotient(tracked["float_errors"], tracked["bits"])
    still = quotient(tracked["still_errors"], tracked["bits"])
    untracked = quotient(plain["float_errors"], plain["bits"])
    rtl = quotient(tracked["rtl_errors"], tracked["bits"])
    rtl_clear = quotient(plain["rtl_errors"], plain["bits"])
    ratio = quotient(rtl, tracker)
    against_clear = quotient(rtl, rtl_clear)
    agree = tracked["agree"] / tracked["confident"] if tracked["confident"] else 0.0
    lines += [
        f"float BER without drift {still:.4g} ({tracked['still_errors']} errors), drifting without tracking "
        f"{untracked:.4g} ({plain['float_errors']} errors), float tracker {tracker:.4g} "
        f"({tracked['float_errors']} errors)",
        f"float tracker over float without drift {quotient(tracker, still):.4f}, over float without tracking "
        f"{quotient(tracker, untracked):.4f} (reported)",
        f"RTL BER over float tracker BER {ratio:.4f} (target at most {BER_RATIO})",
        f"RTL sign agreement with the float tracker {agree:.5f} on {tracked['confident']} data bits over "
        f"|LLR| {CONFIDENT} (target at least {AGREEMENT})",
        f"RTL BER with PILOT set over PILOT clear {against_clear:.4f} (target at most {PILOT_RATIO})",
        f"RTL with PILOT clear over float without tracking {quotient(rtl_clear, untracked):.4f}, sign agreement "
        f"{quotient(plain['agree'], plain['confident']):.5f} on {plain['confident']} bits (reported)",
    ]
    failures = []
    for name, stats in runs.items():
        if stats["data_vectors"] < wanted or stats["confident"] == 0:
            failures.append(f"PILOT {name}: {stats['data_vectors']} data vectors scored, fewer than {wanted}")
        failures += bit_exact_failures(name, stats)
    if tracked["data_vectors"] != plain["data_vectors"] or tracked["bits"] != plain["bits"]:
        failures.append("the runs with PILOT set and clear did not score the same data vectors")
    if ratio > BER_RATIO:
        failures.append(f"BER ratio {ratio:.4f} above {BER_RATIO}")
    if agree < AGREEMENT:
        failures.append(f"sign agreement {agree:.5f} below {AGREEMENT}")
    if against_clear > PILOT_RATIO:
        failures.append(f"BER with PILOT set over PILOT clear {against_clear:.4f} above {PILOT_RATIO}")
    if not BER_TARGET / OPERATING_SPAN <= still <= BER_TARGET * OPERATING_SPAN:
        failures.append(f"float BER without drift {still:.4g} is not within a factor {OPERATING_SPAN} "
                        f"of the operating point {BER_TARGET}")
    if sim_failures:
        failures.append(f"{sim_failures} simulations failed")
    return lines, failures


def score_pilot_folder(folder):
    """Scores one folder of scenario packets. Only bit-exactness fails here, because the
    targets are on the sums of both runs."""
    try:
        stats = score_pilot(folder)
    except (OSError, ValueError, IndexError, KeyError) as error:
        print(f"scoring failed: {error}")
        return 1
    (Path(folder) / "score.json").write_text(json.dumps(stats, indent=1) + "\n")
    name = "set" if stats["tracked"] else "clear"
    for line in run_lines(name, stats):
        print(line)
    print(f"float BER {quotient(stats['float_errors'], stats['bits']):.4g}")
    failures = bit_exact_failures(name, stats)
    for failure in failures:
        print(f"FAIL: {failure}")
    print("scoring: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


def pilot_rtl_run(args):
    """The pilot tracking target: the scenario's packets through the RTL with PILOT set at
    PILOT_GAIN 0, and the same vectors with PILOT clear."""
    sim = os.environ.get("SIM")
    if not sim:
        print("SIM is not set; run through make accuracy")
        return 2
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    start = time.time()
    cpu_start = cpu_seconds()

    snr = args.snr
    if snr is None and args.snr_from and Path(args.snr_from).exists():
        snr = json.loads(Path(args.snr_from).read_text())["snr_db"]
        print(f"SNR {snr:.2f} dB from {args.snr_from}", flush=True)
    if snr is None:
        print(f"Searching the SNR of float BER {BER_TARGET} at 4x4 over {args.search_vectors} vectors", flush=True)
        snr = find_snr(args.search_vectors, [2] * 4, 4, 8, args.seed, args.jobs)
    n0reg = n0reg_of(snr, 4)
    search_time = time.time() - start

    # Whole packets, the same ones as the float figures of --float-only at this seed
    data_per_packet = drift.TONES * drift.SYMBOLS - drift.PILOTS * drift.SYMBOLS
    packets = -(-args.vectors // data_per_packet)
    count = -(-packets // args.packets_per_sim)
    pairs = max(1, args.jobs // 2)
    count = min(packets, -(-count // pairs) * pairs)
    indices = [list(range(packets))[c::count] for c in range(count)]
    print(f"4x4 64-QAM K=8, SNR {snr:.2f} dB (CFG_N0 {n0reg}), {packets} packets of the drift scenario "
          f"({drift.TONES} tones by {drift.SYMBOLS} symbols, {drift.PILOTS} pilot tones a symbol), PILOT_GAIN 0, "
          f"with PILOT set and clear in {2 * count} simulations, {args.jobs} at a time", flush=True)

    tasks = []
    for c, chunk in enumerate(indices):
        for n, name in enumerate(PILOT_SIMS):
            specs = [{"streams": 4, "qam": "64qam", "k": 8, "tones": drift.TONES, "symbols": drift.SYMBOLS,
                      "n0reg": n0reg, "pilot": name == "set", "pilot_gain": 0,
                      "scenario": {"seed": [args.seed + 3, index]}} for index in chunk]
            case = {"seed": f"accuracy_pilot_{name}_{args.seed}_{c}", "accuracy": True, "packets": specs}
            tasks.append((name, c, case, build / f"{name}_{c:03d}", args.seed + 1 + 2 * c + n))

    totals = {name: dict.fromkeys(PILOT_COUNTS, 0) for name in PILOT_SIMS}
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for name, c, case, folder, seed in tasks:
            folder.mkdir(parents=True, exist_ok=True)
            for stale in (DUMP, "score.json"):
                (folder / stale).unlink(missing_ok=True)
            futures[pool.submit(simulate_case, case, folder, seed, sim, TARGETS[4])] = (name, folder)
        for future in concurrent.futures.as_completed(futures):
            name, folder = futures[future]
            counts, notes = future.result()
            if counts is None or notes:
                failed.append(folder.name)
            if counts is not None:
                for key in PILOT_COUNTS:
                    totals[name][key] += counts.get(key, 0)
            state = "; ".join(notes) if notes else "passed"
            vectors = counts["vectors"] if counts else 0
            print(f"  PILOT {name}: {vectors} vectors, {state}, logs in {folder}", flush=True)

    lines, failures = pilot_verdict(totals, args.vectors, len(failed))
    print(f"SNR {snr:.2f} dB, {len(tasks)} simulations, wall {time.time() - start:.0f} s "
          f"(SNR search {search_time:.0f} s), CPU {cpu_seconds() - cpu_start:.0f} s")
    for line in lines:
        print(line)
    (build / "summary.json").write_text(json.dumps(dict(totals, snr_db=snr, n0reg=n0reg), indent=1) + "\n")
    for failure in failures:
        print(f"FAIL: {failure}")
    print("accuracy: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


def cpu_seconds():
    own = os.times()
    return own.user + own.system + own.children_user + own.children_system


def score_folder(folder):
    if is_pilot_folder(folder):
        return score_pilot_folder(folder)
    try:
        stats = score(folder)
    except (OSError, ValueError, IndexError) as error:
        print(f"scoring failed: {error}")
        return 1
    (Path(folder) / "score.json").write_text(json.dumps(stats, indent=1) + "\n")
    lines, failures = verdict(stats)

    # The gain and cost targets are judged on the run's sums, so a folder only reports them
    if stats.get("kauto_bits"):
        lines += kauto_verdict(stats)[0]
    for line in lines:
        print(line)
    for failure in failures:
        print(f"FAIL: {failure}")
    print("accuracy: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


def split_runs(function, vectors, jobs, seed, *args, **kwargs):
    """function(count, *args, seed=[seed, p], **kwargs) over jobs processes, as a list of results.

    One job runs function(vectors, *args, seed=seed, **kwargs) in this process."""
    if jobs <= 1:
        return [function(vectors, *args, seed=seed, **kwargs)]
    parts = [vectors // jobs + (1 if p < vectors % jobs else 0) for p in range(jobs)]
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(function, count, *args, seed=[seed, p], **kwargs)
                   for p, count in enumerate(parts) if count]
        return [f.result() for f in futures]


def summed(results):
    total = {}
    for result in results:
        for name, value in result.items():
            if isinstance(value, dict):
                total[name] = summed([total.get(name, {}), value])
            else:
                total[name] = total.get(name, 0) + value
    return total


def model_run(args, qam):
    start = time.time()
    streams = args.streams or args.n_ant
    snr = args.snr
    if snr is None:
        print(f"Searching the SNR of float BER {BER_TARGET} at {args.n_ant} antennas over "
              f"{args.search_vectors} vectors", flush=True)
        snr = find_snr(args.search_vectors, qam, streams, args.k, args.seed, args.jobs, args.n_ant)
    stats = summed(split_runs(run, args.vectors, args.jobs, args.seed + 1, snr, qam, streams, args.k, args.std,
                              reference=args.reference, n_ant=args.n_ant, apriori=args.apriori))

    float_rate = stats["float_errors"] / stats["bits"]
    plain_rate = stats["float_plain_errors"] / stats["bits"]
    model_rate = stats["model_errors"] / stats["bits"]
    ratio = model_rate / float_rate if float_rate else float("inf")
    agree = stats["agree"] / stats["confident"] if stats["confident"] else 1.0
    decided = "posterior (sign of L_E + L_A) " if args.apriori else ""
    print(f"SNR {snr:.2f} dB, {stats['vectors']} vectors, {stats['bits']} bits, {time.time() - start:.0f} s")
    if args.apriori:
        print(f"priors of sigma {PRIOR_SIGMA}; float BER without priors {plain_rate:.4g}")
    print(f"float {decided}BER {float_rate:.4g}, bit-true BER {model_rate:.4g}, ratio {ratio:.3f} "
          f"(target {BER_RATIO})")
    print(f"{'extrinsic ' if args.apriori else ''}sign agreement {agree:.5f} on {stats['confident']} bits over "
          f"|LLR| {CONFIDENT} (target {AGREEMENT})")
    print(f"vectors with zsat {stats['zsat']}, PED saturation {stats['ped_sat']}, "
          f"clipped LLR {stats['llr_clip']}; rank-deficient tones {stats['rank_def']}")
    return 0 if ratio <= BER_RATIO and agree >= AGREEMENT else 1


def kauto_packet(packet_seed, snr_db, settings, tones, symbols):
    """Counts of one model-only AUTO packet: the bit-true model standing in for the RTL."""
    import kauto_study
    n0reg, h_ports, vectors = kauto_study.draw(packet_seed, snr_db, tones, symbols)
    result = kauto_study.figures(n0reg, h_ports, vectors, auto=settings)
    t16, t4, share16 = settings
    reset, _, tones_at = kauto_study.evaluate([result], t16, t4, share16)
    wide, _, wide_tones = kauto_study.evaluate([result], t16, ksel.KSEL_MAX, share16)
    bits = int(result["bits"].sum())
    return dict(vectors=len(vectors), bits=bits, float_errors=result["float_errors"],
                rtl_errors=result["auto_errors"], model_errors=result["auto_errors"],
                confident=result["confident"], agree=result["agree"], kauto_bits=bits,
                kauto_fixed4=int(result["errors"][4].sum()), kauto_fixed8=int(result["errors"][8].sum()),
                kauto_fixed16=int(result["errors"][16].sum()), kauto_reset=reset, kauto_t4_64=wide,
                kauto_tones=sum(tones_at.values()), kauto_k4=tones_at[4], kauto_k8=tones_at[8],
                kauto_k16=tones_at[16], kauto_t4_64_k16=wide_tones[16])


def kauto_model_run(args):
    """The per-tone K targets with the bit-true model in place of the RTL, on packets of the
    accuracy seeds: float K-best at each tone's K, gain and cost."""
    start = time.time()
    snr = args.snr
    if snr is None and args.snr_from and Path(args.snr_from).exists():
        snr = json.loads(Path(args.snr_from).read_text())["snr_db"]
    if snr is None:
        print(f"Searching the SNR of float BER {BER_TARGET} over {args.search_vectors} vectors", flush=True)
        snr = find_snr(args.search_vectors, [2] * 4, 4, 8, args.seed, args.jobs)
    settings = (ksel.T16_RESET if args.t16 is None else args.t16, ksel.T4_RESET if args.t4 is None else args.t4,
                ksel.SHARE16_RESET)
    per_packet = TONES * SYMBOLS
    packets = max(1, -(-args.vectors // per_packet))
    seeds = [[args.seed + 1, KAUTO_SEED_TAG, n] for n in range(packets)]
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(kauto_packet, seeds, [snr] * packets, [settings] * packets, [TONES] * packets,
                                [SYMBOLS] * packets))
    stats = summed(results)
    float_rate, auto_rate, _, ratio, agree = figures(stats)
    ber8 = stats["kauto_fixed8"] / stats["bits"]
    print(f"4x4 64-QAM, SNR {snr:.2f} dB, {stats['vectors']} vectors in {packets} packets (seeds [{args.seed + 1}, "
          f"{KAUTO_SEED_TAG}, 0..{packets - 1}]), AUTO at T16 {settings[0]}, T4 {settings[1]}, SHARE16 "
          f"{settings[2]}, {time.time() - start:.0f} s")
    print(f"float BER at each tone's K {float_rate:.4g}, bit-true AUTO BER {auto_rate:.4g}, ratio {ratio:.4f} "
          f"(RTL target at most {BER_RATIO})")
    print(f"bit-true sign agreement {agree:.5f} on {stats['confident']} bits over |LLR| {CONFIDENT} "
          f"(RTL target at least {AGREEMENT})")
    lines, failures = kauto_verdict(stats)
    for line in lines:
        print(line)
    if ratio > BER_RATIO:
        failures.append(f"bit-true AUTO BER over float {ratio:.4f} above {BER_RATIO}")
    if agree < AGREEMENT:
        failures.append(f"sign agreement {agree:.5f} below {AGREEMENT}")
    if not BER_TARGET / OPERATING_SPAN <= ber8 <= BER_TARGET * OPERATING_SPAN:
        failures.append(f"bit-true BER at K=8 {ber8:.4g} is not within a factor {OPERATING_SPAN} of {BER_TARGET}")
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    (build / "kauto_model.json").write_text(json.dumps(dict(stats, snr_db=snr, settings=settings), indent=1) + "\n")
    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


def siso_run(args):
    """Reported figures of the float K-best with priors against the exact soft-in soft-out detector."""
    start = time.time()
    qam = [SISO_QAM] * SISO_STREAMS
    if exact_siso() is None:
        print("FAIL: the exact soft-in soft-out reference, ankmodel/exact_siso.py, is missing")
        return 1
    snr = args.snr
    if snr is None:
        print(f"Searching the SNR of float BER {BER_TARGET} at {SISO_STREAMS}x{SISO_STREAMS} 16-QAM over "
              f"{args.search_vectors} vectors", flush=True)
        snr = find_snr(args.search_vectors, qam, SISO_STREAMS, 8, args.seed, args.jobs, SISO_STREAMS)
    stats = summed(split_runs(siso_figures, args.vectors, args.jobs, args.seed + 1, snr))
    bits = stats["bits"]
    print(f"{SISO_STREAMS}x{SISO_STREAMS} 16-QAM, priors of sigma {PRIOR_SIGMA}, SNR {snr:.2f} dB, "
          f"{stats['vectors']} vectors, {bits} bits, {time.time() - start:.0f} s")
    print(f"exact extrinsic BER {stats['exact_errors'] / bits:.4g}, "
          f"exact posterior BER {stats['exact_posterior_errors'] / bits:.4g}")
    for k, figures_k in sorted(stats["per_k"].items()):
        agree = figures_k["agree"] / figures_k["confident"] if figures_k["confident"] else 0.0
        print(f"float K={k}: extrinsic sign agreement {agree:.5f} on {figures_k['confident']} bits over "
              f"|L_E| {CONFIDENT} of the exact detector, extrinsic BER {figures_k['errors'] / bits:.4g}, "
              f"posterior BER {figures_k['posterior_errors'] / bits:.4g}")
    (Path(args.build) / "siso.json").parent.mkdir(parents=True, exist_ok=True)
    (Path(args.build) / "siso.json").write_text(json.dumps(dict(stats, snr_db=snr), indent=1) + "\n")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--vectors", type=int, default=200000)
    parser.add_argument("--snr", type=float, help="SNR in dB, received power per antenna over N0")
    parser.add_argument("--snr-from", metavar="FILE",
                        help="summary.json of a run whose SNR this one takes, when there is no --snr")
    parser.add_argument("--search-vectors", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--jobs", type=int, default=1, help="simulations or model processes at once")
    parser.add_argument("--build", help="folder of the run, build/accuracy or build/accuracy_pilot by default")
    parser.add_argument("--packets-per-sim", type=int, default=5)
    parser.add_argument("--score", metavar="FOLDER", help="score one simulated folder and stop")
    parser.add_argument("--model-only", action="store_true",
                        help="bit-true model against the float model, without the RTL")
    parser.add_argument("--apriori", action="store_true",
                        help=f"packets with Gaussian priors of sigma {PRIOR_SIGMA} (4x4 target or model only)")
    parser.add_argument("--pilot", action="store_true",
                        help="pilot tracking target on the drift scenario, through the RTL with PILOT set and clear")
    parser.add_argument("--float-only", action="store_true",
                        help="with --pilot, the float tracker's figures without the RTL")
    parser.add_argument("--settling", action="store_true",
                        help="with --pilot --float-only, the settling on noiseless constant offsets")
    parser.add_argument("--gains", type=int, nargs="+", choices=PILOT_GAINS, help="tracker gains of --pilot")
    parser.add_argument("--kauto", action="store_true",
                        help="per-tone K at the reset settings (4x4 target), with --model-only without the RTL")
    parser.add_argument("--t16", type=int, help="with --kauto --model-only, T16 in place of its reset value")
    parser.add_argument("--t4", type=int, help="with --kauto --model-only, T4 in place of its reset value")
    parser.add_argument("--siso", action="store_true",
                        help="float K-best with priors against the exact soft-in soft-out detector, reported")
    parser.add_argument("--n-ant", type=int, choices=sorted(TARGETS), default=4,
                        help="antennas of the target: 4 for the 4x4 target, 8 for the eight-stream one")
    parser.add_argument("--qam", type=int, default=2, help="QAM code of every stream (model only)")
    parser.add_argument("--streams", type=int, help="model only, by default --n-ant")
    parser.add_argument("--k", type=int, default=8, help="model only")
    parser.add_argument("--std", type=int, default=0, help="model only")
    parser.add_argument("--reference", choices=("kbest", "exact"), default="kbest", help="model only")
    args = parser.parse_args()

    if args.build is None:
        args.build = "build/accuracy_pilot" if args.pilot else "build/accuracy"
    if args.score:
        return score_folder(args.score)
    if args.pilot:
        if args.settling and not args.float_only:
            parser.error("--settling goes with --pilot --float-only")
        if args.model_only or args.apriori or args.siso or args.n_ant != 4:
            parser.error("--pilot runs the 4x4 target alone")
        return pilot_run(args) if args.float_only else pilot_rtl_run(args)
    if args.float_only or args.settling or args.gains:
        parser.error("--float-only, --settling and --gains go with --pilot")
    if args.kauto:
        if args.apriori or args.siso or args.n_ant != 4:
            parser.error("--kauto runs the 4x4 target alone")
        if args.model_only:
            return kauto_model_run(args)
        if args.t16 is not None or args.t4 is not None:
            parser.error("the RTL run takes AUTO at the reset settings")
        return rtl_run(args, [2] * ant_w(args.n_ant))
    if args.siso:
        return siso_run(args)
    width = ant_w(args.n_ant)
    if args.model_only:
        return model_run(args, [args.qam] * width)
    if args.apriori and args.n_ant != 4:
        parser.error("the APRIORI target is measured on the 4x4 build")
    return rtl_run(args, [2] * width)


if __name__ == "__main__":
    sys.exit(main())
