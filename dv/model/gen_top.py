#!/usr/bin/env python3
"""Writes the input beats and expected LLR beats of one top-level case."""

import argparse
import json
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ankmodel import framing, ingest, out, qrd, top  # noqa: E402
from ankmodel.consts import COL_SCALE, pam_levels  # noqa: E402

QAM_CODES = {"qpsk": 0, "16qam": 1, "64qam": 2, "256qam": 3}
STANDARDS = {"802.11": 0, "38.211": 1}
BUILDS = {"full": (4, 3, 16), "small": (2, 1, 4)}
FULL_SCALE = 32767

CASE_KEYS = {"name", "seed", "build", "comment", "packets"}
PACKET_KEYS = {
    "streams", "qam", "k", "std", "clip", "rank_thresh", "tones", "symbols", "snr_db", "n0reg",
    "noise", "h_scale", "y_gain", "channel", "zero_tone", "singular_cols", "perm", "faults", "comment",
}
FAULT_KEYS = {"stream", "kind", "beat", "tuser", "tdata"}


def check_keys(case):
    # Unknown keys are refused so that a misspelt setting cannot pass silently
    unknown = set(case) - CASE_KEYS
    for spec in case["packets"]:
        unknown |= set(spec) - PACKET_KEYS
        for fault in spec.get("faults", []):
            unknown |= set(fault) - FAULT_KEYS
    if unknown:
        raise ValueError(f"unknown case keys {sorted(unknown)}")


def seed_of(value):
    if isinstance(value, int):
        return value
    return zlib.crc32(str(value).encode())


def qam_code(value):
    if isinstance(value, int):
        return value
    return QAM_CODES[value.lower().replace("-", "")]


def settings_of(spec):
    streams = spec.get("streams", 4)
    qam = spec.get("qam", "64qam")
    if not isinstance(qam, list):
        qam = [qam] * streams
    codes = [qam_code(q) for q in qam] + [0] * (4 - len(qam))
    return top.Settings(
        nstreams=streams,
        qam=codes[:4],
        k=spec.get("k", 8),
        std=STANDARDS[spec.get("std", "802.11")],
        clip=spec.get("clip", 127),
        n0reg=0,
        tones=spec.get("tones", 8),
        symbols=spec.get("symbols", 1),
        rank_thresh=spec.get("rank_thresh", 0),
    )


def rayleigh(rng, scale, shape):
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * scale / np.sqrt(2)


def hadamard_fullscale():
    had = np.array([[1, 1, 1, 1], [1, -1, 1, -1], [1, 1, -1, -1], [1, -1, -1, 1]])
    return had * (1 + 1j) * FULL_SCALE


def directed(rng, scale, order):
    # Orthogonal columns with norms rising along the wanted pivot order
    q, _ = np.linalg.qr(rayleigh(rng, 1.0, (4, 4)))
    h = np.zeros((4, 4), dtype=complex)
    for rank, column in enumerate(order):
        h[:, column] = q[:, rank] * scale * (0.6 + 0.4 * rank)
    return h


def channels(spec, rng, settings):
    scale = spec.get("h_scale", 2048.0)
    kind = spec.get("channel", "rayleigh")
    hs = []
    for t in range(settings.tones):
        if kind == "orthogonal_fullscale":
            h = hadamard_fullscale()
        elif kind == "directed_perm":
            h = directed(rng, scale * 2, spec["perm"])
        else:
            h = rayleigh(rng, scale, (4, 4))
            if kind == "singular":
                first, second = spec.get("singular_cols", [0, 1])
                h[:, second] = h[:, first]
            elif kind == "zero_tone" and t == spec.get("zero_tone", 0):
                h[:] = 0
            elif kind != "rayleigh" and kind != "zero_tone":
                raise ValueError(f"unknown channel {kind}")
        h[:, settings.nstreams:] = 0
        hs.append(np.clip(np.round(h.real), -32768, 32767).astype(np.int64)
                  + 1j * np.clip(np.round(h.imag), -32768, 32767).astype(np.int64))
    return hs


def noise_power(spec, settings):
    if "n0reg" in spec:
        return spec["n0reg"] / 16.0, int(spec["n0reg"])
    snr = spec.get("snr_db", 30.0)
    scale = spec.get("h_scale", 2048.0)
    n0 = settings.nstreams * scale * scale / 10 ** (snr / 10)
    return n0, int(round(16 * n0))


def apply_faults(beats, faults, count, index, tones):
    for fault in faults:
        kind = fault["kind"]
        if "beat" in fault and not 0 <= fault["beat"] < len(beats):
            raise ValueError(f"fault beat {fault['beat']} is outside the packet's {len(beats)} beats")
        if kind == "wrong_index":
            beat = beats[fault["beat"]]
            beat.tuser = fault.get("tuser", beat.tuser ^ 1)
        elif kind == "early_tlast":
            del beats[fault["beat"] + 1:]
            beats[-1].tlast = 1
        elif kind == "missing_tlast":
            beats[-1].tlast = 0
        elif kind == "surplus":
            beats[-1].tlast = 0
            extra = fault.get("tuser", index(tones, count))
            beats.append(framing.Beat(fault.get("tdata", beats[-1].tdata), extra, 1))
        else:
            raise ValueError(f"unknown fault {kind}")
    return beats


def build_packet(spec, rng, antennas_qam_k):
    settings = settings_of(spec)
    n0, settings.n0reg = noise_power(spec, settings)
    settings.check(*antennas_qam_k)
    hs = channels(spec, rng, settings)
    faults = spec.get("faults", [])

    # Directed pivot order must come out of the QRD as asked
    if spec.get("channel") == "directed_perm":
        sqrt_n0 = ingest.derive(settings.n0reg)[0]
        for h in hs:
            a_re, a_im, x, _ = ingest.ingest_tone(h.real.astype(np.int64), h.imag.astype(np.int64),
                                                  settings.qam, settings.nstreams, sqrt_n0)
            got = qrd.qrd_tone(a_re, a_im, x, settings.nstreams, 0).perm
            if got != list(spec["perm"]):
                raise ValueError(f"directed channel gave pivot order {got}, not {spec['perm']}")

    # H beats
    h_beats = []
    for t, h in enumerate(hs):
        words = framing.h_beats_of(h.real.astype(np.int64), h.imag.astype(np.int64))
        h_beats.append(framing.Beat(words[0], t, 0))
        h_beats.append(framing.Beat(words[1], t, 0))
    h_beats[-1].tlast = 1
    h_faults = [f for f in faults if f["stream"] == "h"]
    h_beats = apply_faults(h_beats, h_faults, 2 * settings.tones, framing.h_index, settings.tones)

    # y beats, all tones of a symbol together
    y_beats = []
    gain = spec.get("y_gain", 1.0)
    noisy = spec.get("noise", True)
    for symbol in range(settings.symbols):
        for t, h in enumerate(hs):
            x = np.zeros(4, dtype=complex)
            for j in range(settings.nstreams):
                levels = pam_levels(settings.qam[j])
                s = 2 * rng.integers(0, levels, 2) - (levels - 1)
                x[j] = (s[0] + 1j * s[1]) * COL_SCALE[settings.qam[j]] / 65536.0
            y = h @ x * gain
            if noisy:
                y = y + rayleigh(rng, np.sqrt(n0), 4)
            y_re = np.clip(np.round(y.real), -32768, 32767).astype(np.int64)
            y_im = np.clip(np.round(y.imag), -32768, 32767).astype(np.int64)
            tuser = (symbol << 10) | t
            y_beats.append(framing.Beat(framing.y_beat_of(y_re, y_im), tuser, 0))
    y_beats[-1].tlast = 1
    y_faults = [f for f in faults if f["stream"] == "y"]
    y_beats = apply_faults(y_beats, y_faults, settings.tones * settings.symbols, framing.y_index,
                           settings.tones)
    return settings, h_beats, y_beats


def generate(case, out_dir):
    check_keys(case)
    rng = np.random.default_rng(seed_of(case.get("seed", case.get("name", 1))))
    limits = BUILDS[case.get("build", "full")]
    packets = []
    sent = []
    h_beats = []
    y_beats = []
    for spec in case["packets"]:
        settings, h, y = build_packet(spec, rng, limits)
        packets.append(settings)
        sent.append((len(h), len(y)))
        h_beats += h
        y_beats += y

    results = top.run(packets, h_beats, y_beats)

    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "packets.txt"), "w") as f:
        for p in packets:
            f.write(" ".join(f"{v:08x}" for v in p.registers()) + "\n")
    with open(os.path.join(out_dir, "h.hex"), "w") as f:
        for b in h_beats:
            f.write(f"{b.tdata:064x} {b.tuser:03x} {b.tlast:x}\n")
    with open(os.path.join(out_dir, "y.hex"), "w") as f:
        for b in y_beats:
            f.write(f"{b.tdata:032x} {b.tuser:06x} {b.tlast:x}\n")
    with open(os.path.join(out_dir, "llr.hex"), "w") as f:
        for res in results:
            for v in res.vectors:
                f.write(out.format_beat(v.tdata, v.tkeep, v.tuser, v.tlast) + "\n")
    with open(os.path.join(out_dir, "summary.txt"), "w") as f:
        names = list(results[0].counts()) if results else []
        f.write("packet h_beats y_beats " + " ".join(names) + "\n")
        for n, res in enumerate(results):
            counts = res.counts()
            f.write(f"{n} {sent[n][0]} {sent[n][1]} " + " ".join(str(counts[k]) for k in names) + "\n")
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, help="case file (JSON)")
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args()
    with open(args.case) as f:
        case = json.load(f)
    results = generate(case, args.out)
    vectors = sum(len(r.vectors) for r in results)
    print(f"{args.case}: {len(results)} packets, {vectors} vectors written to {args.out}")


if __name__ == "__main__":
    main()
