#!/usr/bin/env python3
"""Writes the input beats and expected LLR beats of one top-level case."""

import argparse
import concurrent.futures
import json
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import random_case  # noqa: E402
from ankmodel import drift, framing, ingest, kbest, ksel, llr, out, pilot, prior, qrd, top  # noqa: E402
from ankmodel.consts import COL_SCALE, K_AUTO, bits_per_dim, pam_levels  # noqa: E402

QAM_CODES = {"qpsk": 0, "16qam": 1, "64qam": 2, "256qam": 3}
STANDARDS = {"802.11": 0, "38.211": 1}
BUILDS = {"full": (4, 3, 16), "small": (2, 1, 4), "eight": (8, 3, 16)}
BUILD_KEYS = ("n_ant", "qam_max", "kmax")
FULL_SCALE = 32767
FULL_SIGMA = 30000.0
H_TUSER_MASK = (1 << 10) - 1
Y_TUSER_MASK = (1 << 22) - 1

CASE_KEYS = {
    "name", "seed", "build", "comment", "packets", "schedule", "random", "budget", "accuracy", "notes",
    "apriori_pct", "pilot_pct", "auto_pct",
}
PILOT_PACKET_KEYS = {"pilot", "pilot_amp", "pilot_gain", "pilots", "drift", "decide_from", "scenario"}
PACKET_KEYS = {
    "streams", "qam", "k", "std", "clip", "rank_thresh", "tones", "symbols", "snr_db", "n0reg",
    "noise", "h_scale", "y_gain", "channel", "zero_tone", "full_tones", "full_sigma", "singular_cols",
    "singular_eps", "perm", "faults", "comment", "spare_rows", "rows", "rank_tones", "apriori", "prior", "repeat_of",
} | PILOT_PACKET_KEYS | {"t16", "t4", "share16", "expect"}
EXPECT_KEYS = {"codes", "cut", "limit", "k", "e_t"}
CASE_NOTES = {"u_boundary"}
FAULT_KEYS = {"stream", "kind", "beat", "count", "tuser", "tdata"}
FAULT_STREAMS = ("h", "y", "prior")
PRIOR_KEYS = {"kind", "sigma", "magnitude", "fill_unused"}
PRIOR_KINDS = random_case.PRIOR_KINDS
PILOTS_KEYS = {"tones", "every", "first", "symbols", "full_symbols", "values", "silent", "absent_codes"}
PILOT_VALUES = ("qpsk", "bpsk", "ternary", "codes")
DRIFT_KEYS = {"offset", "ramp", "step", "step_symbol"}

# A packet drawn whole by the drift scenario of the pilot target (ankmodel.drift), from the
# scenario's own seed, so that the float figures can be taken on the very vectors sent
SCENARIO_KEYS = {"seed", "pilots"}
SCENARIO_EXCLUDES = {"snr_db", "noise", "h_scale", "y_gain", "channel", "zero_tone", "full_tones", "full_sigma",
                     "singular_cols", "singular_eps", "perm", "faults", "spare_rows", "rows", "rank_tones", "apriori",
                     "prior", "repeat_of", "pilots", "drift"}

# Keys a repeated packet does not take from the packet it repeats
NOT_REPEATED = {"faults", "apriori", "prior", "comment", "repeat_of", "pilot", "pilot_amp", "pilot_gain",
                "decide_from", "expect"}

# A repeat sends the y beats of its original, pilot marks and drift included
REPEAT_FIXED = ("pilots", "drift")

# Shape of a packet, which a repeat must keep
SHAPE_KEYS = ("streams", "qam", "tones", "symbols")

# The priors of packet n are drawn from a generator of their own, seeded with the case's
# seed, this tag and n, so that they never move the channels and symbols of the case
PRIOR_SEED_TAG = 0x9A

# The pilot codes of packet n come from a generator of their own in the same way
PILOT_SEED_TAG = 0x9B
SEGMENT_KEYS = {
    "packets", "end", "at", "packet", "beat", "h_gap", "y_gap", "ready", "poll", "stall_at",
    "stall_len", "stall_every", "release", "commits",
}
SEGMENT_ENDS = ("drain", "soft", "hard")
SEGMENT_TRIGGERS = ("out", "h", "y", "commit")
COMMIT_MODES = ("normal", "race", "burst", "illegal")

# Bits of notes.txt, one line per expected LLR beat
NOTE_PED_TIE = 0
NOTE_PED_SAT_STAGE = 1
NOTE_SINGULAR = 2
NOTE_NEAR_SINGULAR = 3
NOTE_U_BOUNDARY = 4


def ant_w(n_ant):
    """Antennas that the stream ports carry: four up to four antennas, else the build's."""
    return max(n_ant, 4)


def h_beats_per_tone(n_ant):
    return ant_w(n_ant) // 2


def h_index_of(n_ant):
    beats = h_beats_per_tone(n_ant)
    return lambda tones, n: n // beats


def h_words(h_re, h_im, width):
    """H beats of one tone: beat b holds columns 2b and 2b+1, entry (r, c) at bit 32 ((c mod 2) width + r)."""
    words = [0] * (width // 2)
    for c in range(width):
        for r in range(width):
            entry = (int(h_re[r][c]) & 0xFFFF) | ((int(h_im[r][c]) & 0xFFFF) << 16)
            words[c // 2] |= entry << (32 * ((c % 2) * width + r))
    return words


def y_word(y_re, y_im):
    word = 0
    for r, (re, im) in enumerate(zip(y_re, y_im)):
        word |= ((int(re) & 0xFFFF) | ((int(im) & 0xFFFF) << 16)) << (32 * r)
    return word


def check_keys(case):
    # Unknown keys are refused so that a misspelt setting cannot pass silently
    unknown = set(case) - CASE_KEYS
    unknown |= set(case.get("notes", [])) - CASE_NOTES
    for spec in case.get("packets", []):
        unknown |= set(spec) - PACKET_KEYS
        unknown |= set(spec.get("prior", {})) - PRIOR_KEYS
        for fault in spec.get("faults", []):
            unknown |= set(fault) - FAULT_KEYS
            if fault.get("stream") not in FAULT_STREAMS:
                raise ValueError(f"unknown fault stream {fault.get('stream')}")
        if spec.get("prior", {}).get("kind", "zero") not in PRIOR_KINDS:
            raise ValueError(f"unknown prior kind {spec['prior']['kind']}")
        unknown |= set(spec.get("expect", {})) - EXPECT_KEYS
        unknown |= set(spec.get("pilots", {})) - PILOTS_KEYS
        unknown |= set(spec.get("drift", {})) - DRIFT_KEYS
        unknown |= set(spec.get("scenario", {})) - SCENARIO_KEYS
        if "scenario" in spec and set(spec) & SCENARIO_EXCLUDES:
            raise ValueError(f"a scenario packet draws its own channels, symbols and pilots, so it takes none of "
                             f"{sorted(set(spec) & SCENARIO_EXCLUDES)}")
        if spec.get("pilots", {}).get("values", "qpsk") not in PILOT_VALUES:
            raise ValueError(f"unknown pilot values {spec['pilots']['values']}")
    for segment in case.get("schedule", []):
        unknown |= set(segment) - SEGMENT_KEYS
    if unknown:
        raise ValueError(f"unknown case keys {sorted(unknown)}")


def build_of(case):
    """Antennas, largest QAM code and largest K of the case's build, named or given in full."""
    build = case.get("build", "full")
    if isinstance(build, dict):
        if set(build) != set(BUILD_KEYS):
            raise ValueError(f"a build needs exactly the keys {BUILD_KEYS}")
        return tuple(int(build[key]) for key in BUILD_KEYS)
    return BUILDS[build]


def seed_of(value):
    if isinstance(value, int):
        return value
    return zlib.crc32(str(value).encode())


def qam_code(value):
    if isinstance(value, int):
        return value
    return QAM_CODES[value.lower().replace("-", "")]


def k_of(value):
    """K of a packet key: 4, 8, 16, or AUTO as \"auto\" or its code 3."""
    return K_AUTO if value in (K_AUTO, 3) else value


def settings_of(spec, width=4):
    streams = spec.get("streams", 4)
    qam = spec.get("qam", "64qam")
    if not isinstance(qam, list):
        qam = [qam] * streams
    codes = [qam_code(q) for q in qam] + [0] * (width - len(qam))
    return top.Settings(
        nstreams=streams,
        qam=codes[:width],
        k=k_of(spec.get("k", 8)),
        std=STANDARDS[spec.get("std", "802.11")],
        clip=spec.get("clip", 127),
        n0reg=0,
        tones=spec.get("tones", 8),
        symbols=spec.get("symbols", 1),
        rank_thresh=spec.get("rank_thresh", 0),
        apriori=bool(spec.get("apriori", False)),
        pilot=bool(spec.get("pilot", False)),
        pilot_amp=int(spec.get("pilot_amp", 0)),
        pilot_gain=int(spec.get("pilot_gain", 0)),
        t16=int(spec.get("t16", ksel.T16_RESET)),
        t4=int(spec.get("t4", ksel.T4_RESET)),
        share16=int(spec.get("share16", ksel.SHARE16_RESET)),
    )


def repeated(specs):
    """Packet specs with every repeat_of resolved: a repeat takes the keys of the packet it
    repeats, except NOT_REPEATED, unless it gives its own."""
    out = []
    for n, spec in enumerate(specs):
        if "repeat_of" in spec:
            first = spec["repeat_of"]
            if not isinstance(first, int) or not 0 <= first < n or "repeat_of" in specs[first]:
                raise ValueError(f"packet {n} repeats packet {first}, which is not an earlier original")
            merged = {key: value for key, value in specs[first].items() if key not in NOT_REPEATED}
            merged.update(spec)
            if any(merged.get(key) != specs[first].get(key) for key in SHAPE_KEYS + REPEAT_FIXED):
                raise ValueError(f"packet {n} changes the shape, pilots or drift of packet {first}, which it "
                                 f"repeats")
            spec = merged
        if spec.get("prior") and not spec.get("apriori"):
            raise ValueError(f"packet {n} has priors but no APRIORI")
        if any(f["stream"] == "prior" for f in spec.get("faults", [])) and not spec.get("apriori"):
            raise ValueError(f"packet {n} has faults on a prior stream it does not take")
        out.append(spec)
    return out


def quantize(values):
    """LLRs in LLR units to prior bytes: times 4, rounded, saturated to 8 bits."""
    return np.clip(np.floor(4 * np.asarray(values, dtype=float) + 0.5), -128, 127).astype(np.int64)


def prior_values(rng, spec, bits):
    """Prior bytes [stream][dim][bit] of one vector from the bits sent, by the spec's kind."""
    kind = spec.get("kind", "zero")
    values = []
    for per_dim in bits:
        values.append([])
        for labels in per_dim:
            sign = 1 - 2 * np.asarray(labels, dtype=float)
            if kind == "zero":
                chosen = np.zeros(len(labels), dtype=np.int64)
            elif kind == "gauss":
                sigma = spec.get("sigma", 2.0)
                chosen = quantize(sign * sigma * sigma / 2 + sigma * rng.standard_normal(len(labels)))
            elif kind in ("strong_correct", "strong_wrong"):
                magnitude = spec.get("magnitude", 24.0)
                chosen = quantize(sign * magnitude * (1 if kind == "strong_correct" else -1))
            else:
                chosen = rng.integers(-128, 128, len(labels))
            values[-1].append([int(v) for v in chosen])
    return values


def prior_beat(values_rng, fill_rng, spec, settings, indices, width):
    """tdata of the prior beat of one vector from the level indices sent (I and Q per stream)."""
    bits = [[llr.label_bits(indices[2 * j + d], settings.qam[j], settings.std) for d in (0, 1)]
            for j in range(settings.nstreams)]
    values = prior_values(values_rng, spec, bits)
    prior_i = [v[0] + [0] * (4 - len(v[0])) for v in values]
    prior_q = [v[1] + [0] * (4 - len(v[1])) for v in values]
    tdata = prior.encode(prior_i, prior_q, settings.qam, settings.nstreams, settings.std)
    if spec.get("fill_unused"):
        kept = prior.kept_bytes(settings.qam, settings.nstreams, width)
        for byte in range(8 * width):
            if not (kept >> byte) & 1:
                tdata |= int(fill_rng.integers(0, 256)) << (8 * byte)
    return tdata


def rayleigh(rng, scale, shape):
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * scale / np.sqrt(2)


def hadamard_fullscale(width=4):
    had = np.array([[1]])
    while len(had) < width:
        had = np.kron(np.array([[1, 1], [1, -1]]), had)
    return had * (1 + 1j) * FULL_SCALE


def directed(rng, scale, order, n_ant=4, width=4):
    # Orthogonal columns with norms rising along the wanted pivot order
    q, _ = np.linalg.qr(rayleigh(rng, 1.0, (n_ant, n_ant)))
    h = np.zeros((width, width), dtype=complex)
    for rank, column in enumerate(order):
        h[:n_ant, column] = q[:, rank] * scale * (0.6 + 0.4 * rank)
    return h


def drawn_channel(spec, rng, scale, settings, width):
    """Rayleigh entries on the port's rows and columns, or on rows 0 .. rows-1 and the active
    columns alone, which draws the same channel on every build."""
    if "rows" not in spec:
        return rayleigh(rng, scale, (width, width))
    h = np.zeros((width, width), dtype=complex)
    h[:spec["rows"], :settings.nstreams] = rayleigh(rng, scale, (spec["rows"], settings.nstreams))
    return h


def channels(spec, rng, settings, n_ant=4):
    scale = spec.get("h_scale", 2048.0)
    kind = spec.get("channel", "rayleigh")
    width = ant_w(n_ant)
    rows = spec.get("rows", width)
    if "rows" in spec and not 1 <= rows <= n_ant:
        raise ValueError(f"{rows} rows on {n_ant} antennas")
    hs = []
    fixed = None
    for t in range(settings.tones):
        if kind == "orthogonal_fullscale":
            h = hadamard_fullscale(width)
        elif kind == "directed_perm":
            h = directed(rng, scale * 2, spec["perm"], n_ant, width)
        elif kind == "fixed":
            # One channel for every tone, so every tone detects its streams in one order
            if fixed is None:
                fixed = drawn_channel(spec, rng, scale, settings, width)
            h = fixed.copy()
        elif kind == "full_tone":
            # Entries of a full-scale tone clamp at 16 bits, so a QPSK stream reaches b = 32
            full = t in spec.get("full_tones", [0])
            h = drawn_channel(spec, rng, spec.get("full_sigma", FULL_SIGMA) * np.sqrt(2) if full else scale,
                              settings, width)
        else:
            h = drawn_channel(spec, rng, scale, settings, width)
            if kind == "singular":
                first, second = spec.get("singular_cols", [0, 1])
                h[:, second] = h[:, first]
            elif kind == "near_singular":
                first, second = spec.get("singular_cols", [0, 1])
                h[:rows, second] = h[:rows, first] + rayleigh(rng, scale * spec.get("singular_eps", 1e-3),
                                                              rows)
            elif kind == "zero_tone" and t == spec.get("zero_tone", 0):
                h[:] = 0
            elif kind != "rayleigh" and kind != "zero_tone":
                raise ValueError(f"unknown channel {kind}")
        h[:, settings.nstreams:] = 0

        # Rows past the build's antennas are zero, or noise that the build must not read
        h[n_ant:, :] = rayleigh(rng, scale, (width - n_ant, width)) if spec.get("spare_rows") else 0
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


def apply_faults(beats, faults, count, index, tones, mask):
    for fault in faults:
        kind = fault["kind"]
        if "beat" in fault and not 0 <= fault["beat"] < len(beats):
            raise ValueError(f"fault beat {fault['beat']} is outside the packet's {len(beats)} beats")
        if kind == "wrong_index":
            run = fault.get("count", 1)
            if run < 1 or fault["beat"] + run > len(beats):
                raise ValueError(f"fault count {run} runs past the packet's {len(beats)} beats")
            for beat in beats[fault["beat"]:fault["beat"] + run]:
                if "tuser" in fault:
                    beat.tuser = (beat.tuser & ~mask) | (fault["tuser"] & mask)
                else:
                    beat.tuser ^= 1
        elif kind == "early_tlast":
            del beats[fault["beat"] + 1:]
            beats[-1].tlast = 1
        elif kind == "missing_tlast":
            beats[-1].tlast = 0
        elif kind == "surplus":
            beats[-1].tlast = 0
            # The port is only as wide as its index, so the place after a 1,024-tone H
            # packet reads as tone 0
            extra = fault.get("tuser", index(tones, count)) & mask
            beats.append(framing.Beat(fault.get("tdata", beats[-1].tdata), extra, 1))
        else:
            raise ValueError(f"unknown fault {kind}")
    return beats


def build_packet(spec, rng, antennas_qam_k):
    """Settings, H and y beats of one packet without priors, its tone marks and the level indices sent."""
    return draw_packet(spec, rng, antennas_qam_k)[:5]


def draw_packet(spec, rng, antennas_qam_k, prior_rngs=None, original=None, pilot_rng=None):
    """Settings, H and y beats of one packet, its tone marks, the level indices sent, its prior
    beats and what a packet that repeats it takes.

    The last value holds the packet's H matrices, clean y beats, indices and pilot flags. A
    repeat (original set) takes them from there and draws nothing from rng. prior_rngs are the
    generators of the packet's prior values and of its unused bytes, and pilot_rng that of its
    pilot codes.
    """
    n_ant = antennas_qam_k[0]
    width = ant_w(n_ant)
    beats = h_beats_per_tone(n_ant)
    settings = settings_of(spec, width)
    n0, settings.n0reg = noise_power(spec, settings)
    settings.check(*antennas_qam_k)
    if settings.pilot_amp not in (0, 1) or not 0 <= settings.pilot_gain <= pilot.GAIN_MAX:
        raise ValueError(f"PILOT_AMP {settings.pilot_amp} or PILOT_GAIN {settings.pilot_gain} is illegal")
    scenario = scenario_packet(spec, settings, n0, n_ant) if "scenario" in spec else None
    if scenario:
        hs = scenario[0]
    else:
        hs = original["hs"] if original else channels(spec, rng, settings, n_ant)
    faults = spec.get("faults", [])

    # Directed pivot order must come out of the QRD as asked
    if spec.get("channel") == "directed_perm" and not original:
        sqrt_n0 = ingest.derive(settings.n0reg)[0]
        for h in hs:
            a_re, a_im, x, _ = ingest.ingest_tone(h.real.astype(np.int64), h.imag.astype(np.int64),
                                                  settings.qam, settings.nstreams, sqrt_n0, n_ant)
            got = qrd.qrd_tone(a_re, a_im, x, settings.nstreams, 0, n_ant).perm[:n_ant]
            if got != list(spec["perm"]):
                raise ValueError(f"directed channel gave pivot order {got}, not {spec['perm']}")

    # H beats
    h_beats = []
    for t, h in enumerate(hs):
        for word in h_words(h.real.astype(np.int64), h.imag.astype(np.int64), width):
            h_beats.append(framing.Beat(word, t, 0))
    h_beats[-1].tlast = 1
    h_faults = [f for f in faults if f["stream"] == "h"]
    h_beats = apply_faults(h_beats, h_faults, beats * settings.tones, h_index_of(n_ant), settings.tones,
                           H_TUSER_MASK)

    # y beats, all tones of a symbol together
    if scenario:
        y_beats, sent, pilots = scenario[1:]
    elif original:
        y_beats = [framing.Beat(b.tdata, b.tuser, b.tlast) for b in original["y"]]
        sent = original["sent"]
        pilots = original["pilots"]
    else:
        y_beats, sent, pilots = draw_y(spec, rng, settings, hs, n0, n_ant, pilot_rng)
    drawn = {"hs": hs, "y": [framing.Beat(b.tdata, b.tuser, b.tlast) for b in y_beats], "sent": sent,
             "pilots": pilots}
    y_faults = [f for f in faults if f["stream"] == "y"]
    y_beats = apply_faults(y_beats, y_faults, settings.tones * settings.symbols, framing.y_index,
                           settings.tones, Y_TUSER_MASK)

    # Prior beats in y's order, for an APRIORI packet only
    prior_beats = []
    if settings.apriori and prior_rngs is None:
        raise ValueError("an APRIORI packet needs the generators of its priors")
    if settings.apriori:
        values_rng, fill_rng = prior_rngs
        for n, indices in enumerate(sent):
            tdata = prior_beat(values_rng, fill_rng, spec.get("prior", {}), settings, indices, width)
            prior_beats.append(framing.Beat(tdata, framing.y_index(settings.tones, n), 0))
        prior_beats[-1].tlast = 1
        prior_faults = [f for f in faults if f["stream"] == "prior"]
        prior_beats = apply_faults(prior_beats, prior_faults, settings.tones * settings.symbols,
                                   framing.y_index, settings.tones, Y_TUSER_MASK)

    # What the testbench counts as reached for every tone
    marks = [0] * settings.tones
    kind = spec.get("channel", "rayleigh")
    for t in range(settings.tones):
        if kind == "singular" or (kind == "zero_tone" and t == spec.get("zero_tone", 0)):
            marks[t] |= 1 << NOTE_SINGULAR
        elif kind == "near_singular":
            marks[t] |= 1 << NOTE_NEAR_SINGULAR
    return settings, h_beats, y_beats, marks, sent, prior_beats, drawn


def pilot_places(spec, settings):
    """(symbol, tone) of every vector that the packet marks as a pilot."""
    marks = spec.get("pilots")
    if not marks:
        return set()
    if "tones" in marks:
        tones = [t for t in marks["tones"] if 0 <= t < settings.tones]
    else:
        tones = range(marks.get("first", 0), settings.tones, marks.get("every", 1))
    symbols = marks.get("symbols", range(settings.symbols))
    places = {(s, t) for s in symbols for t in tones if s < settings.symbols}
    for s in marks.get("full_symbols", []):
        places |= {(s, t) for t in range(settings.tones)}
    return places


def pilot_codes(rng, marks, nstreams, width):
    """4-bit codes of one pilot vector. Absent streams get random codes with absent_codes,
    which the detector must ignore, and silent streams send nothing (code 0)."""
    kind = marks.get("values", "qpsk")
    codes = []
    for j in range(width):
        if kind == "codes":
            code = int(rng.integers(0, 16))
        elif kind == "ternary":
            code = pilot.encode_code(*(int(v) for v in rng.integers(-1, 2, 2)))
        elif kind == "bpsk":
            code = pilot.encode_code(int(rng.choice((-1, 1))), 0)
        else:
            code = pilot.encode_code(*(int(v) for v in rng.choice((-1, 1), 2)))
        if j >= nstreams:
            code = int(rng.integers(0, 16)) if marks.get("absent_codes") else 0
        elif j in marks.get("silent", []):
            code = 0
        codes.append(code)
    return codes


def drift_of(spec, settings, symbol):
    """Phase of every active stream in a symbol in radians: offset, ramp per symbol and a step."""
    drift = spec.get("drift")
    if not drift:
        return None

    def per_stream(key):
        value = drift.get(key, 0.0)
        values = value if isinstance(value, list) else [value] * settings.nstreams
        if len(values) != settings.nstreams:
            raise ValueError(f"drift {key} needs one value per stream")
        return values

    offset, ramp, step = per_stream("offset"), per_stream("ramp"), per_stream("step")
    stepped = symbol >= drift.get("step_symbol", settings.symbols)
    return [np.radians(offset[k] + ramp[k] * symbol + (step[k] if stepped else 0.0))
            for k in range(settings.nstreams)]


def draw_y(spec, rng, settings, hs, n0, n_ant, pilot_rng=None):
    """Clean y beats of a packet, the level indices sent, I then Q of every stream, and which
    vectors are pilots.

    Data levels are drawn for a pilot vector too, so that marking pilots leaves the rest of the
    packet as it was. The channel seen by y turns stream k by its drift, and the H beats do not.
    """
    width = ant_w(n_ant)
    y_beats = []
    sent = []
    pilots = []
    gain = spec.get("y_gain", 1.0)
    noisy = spec.get("noise", True)
    places = pilot_places(spec, settings)
    if places and pilot_rng is None:
        raise ValueError("a packet with pilots needs the generator of its codes")
    amp = np.sqrt(0.5) if settings.pilot_amp else 1.0
    for symbol in range(settings.symbols):
        turn = drift_of(spec, settings, symbol)
        for t, h in enumerate(hs):
            x = np.zeros(width, dtype=complex)
            indices = [0] * (2 * width)
            for j in range(settings.nstreams):
                levels = pam_levels(settings.qam[j])
                s = 2 * rng.integers(0, levels, 2) - (levels - 1)
                indices[2 * j:2 * j + 2] = [int(v + levels - 1) // 2 for v in s]
                x[j] = (s[0] + 1j * s[1]) * COL_SCALE[settings.qam[j]] / 65536.0
            codes = None
            if (symbol, t) in places:
                codes = pilot_codes(pilot_rng, spec["pilots"], settings.nstreams, width)
                for j in range(settings.nstreams):
                    a, b = pilot.decode_code(codes[j])
                    x[j] = amp * (a + 1j * b)
            if turn is not None:
                x[:settings.nstreams] *= np.exp(1j * np.array(turn))
            y = h @ x * gain
            if noisy and "rows" in spec:
                y[:spec["rows"]] += rayleigh(rng, np.sqrt(n0), spec["rows"])
            elif noisy:
                y = y + rayleigh(rng, np.sqrt(n0), width)
            if not spec.get("spare_rows"):
                y[n_ant:] = 0
            y_re = np.clip(np.round(y.real), -32768, 32767).astype(np.int64)
            y_im = np.clip(np.round(y.imag), -32768, 32767).astype(np.int64)
            tuser = pilot.tuser_of(t, symbol, codes)
            y_beats.append(framing.Beat(y_word(y_re, y_im), tuser, 0))
            sent.append(indices)
            pilots.append(codes is not None)
    y_beats[-1].tlast = 1
    return y_beats, sent, pilots


def scenario_packet(spec, settings, n0, n_ant):
    """H matrices, y beats, level indices sent and pilot flags of a packet of the drift scenario."""
    width = ant_w(n_ant)
    nstreams = settings.nstreams
    if len(set(settings.qam[:nstreams])) != 1:
        raise ValueError("a scenario packet has one QAM for every stream")
    drawn = drift.scenario(spec["scenario"]["seed"], n0, nstreams, settings.qam[0], settings.symbols, settings.tones,
                           spec["scenario"].get("pilots", drift.PILOTS))
    if drawn.h.shape[1] > n_ant:
        raise ValueError(f"a scenario of {drawn.h.shape[1]} antennas does not fit a build of {n_ant}")
    hs = []
    for h_tone in drawn.h:
        h = np.zeros((width, width), dtype=complex)
        h[:h_tone.shape[0], :nstreams] = h_tone
        hs.append(h)

    received = drawn.received()
    y_beats = []
    sent = []
    pilots = []
    for symbol in range(settings.symbols):
        for t in range(settings.tones):
            y = np.zeros(width, dtype=complex)
            y[:received.shape[2]] = received[symbol, t]
            codes = None
            if drawn.pilot[symbol, t]:
                codes = [pilot.encode_code(int(round(drawn.values[symbol, t, j].real)),
                                           int(round(drawn.values[symbol, t, j].imag))) for j in range(nstreams)]
                codes += [0] * (width - nstreams)
            indices = [0] * (2 * width)
            indices[:2 * nstreams] = drawn.idx[symbol, t].reshape(-1).tolist()
            y_beats.append(framing.Beat(y_word(y.real.astype(np.int64), y.imag.astype(np.int64)),
                                        pilot.tuser_of(t, symbol, codes), 0))
            sent.append(indices)
            pilots.append(codes is not None)
    y_beats[-1].tlast = 1
    return hs, y_beats, sent, pilots


def prior_rngs(seed, number):
    """Generators of packet number's prior values and of its unused bytes."""
    base = [int(seed) % (1 << 64), PRIOR_SEED_TAG, number]
    return np.random.default_rng(base + [0]), np.random.default_rng(base + [1])


def pilot_rng_of(seed, number):
    """Generator of packet number's pilot codes."""
    return np.random.default_rng([int(seed) % (1 << 64), PILOT_SEED_TAG, number])


def u_boundary(vector, result, n_ant):
    """Whether some path of a real stage of the vector's search had |u| = k|R| with R not zero,
    the threshold between two regions of the order table."""
    settings = result.settings
    tone = result.tones[vector.tone].qrd
    z_re, z_im = vector.z
    row_qam = [settings.qam[p] for p in tone.perm]
    _, stages = kbest.detect(z_re, z_im, tone.slices, tone.perm, row_qam, settings.nstreams, settings.k,
                             n_ant, vector.penalties)
    parents = [kbest.Path(ped=0)]
    for stage in range(1, 2 * settings.nstreams + 1):
        pair = (stage + 1) // 2
        levels = pam_levels(row_qam[settings.nstreams - pair])
        r = abs(int(tone.slices[pair - 1][0]))
        for parent in parents:
            if stage % 2:
                u = kbest.row_u(parent, z_re, z_im, tone.slices, row_qam, settings.nstreams, pair)[0]
            else:
                u = parent.u_pend
            if r and abs(u) % r == 0 and 1 <= abs(u) // r <= levels - 2:
                return True
        parents = stages[stage - 1]
    return False


def error_beats(beats, counts, tones, index, mask=None):
    """Places in the stream of the beats that raise a protocol error, by the framing rules.
    mask selects the tuser bits that hold the indices, all of them when None."""
    def indices(beat):
        return beat.tuser if mask is None else beat.tuser & mask

    places = []
    pos = 0
    for count, tone_count in zip(counts, tones):
        n = 0
        while n < count and pos < len(beats):
            beat = beats[pos]
            wrong = indices(beat) != index(tone_count, n)
            n += 1
            pos += 1
            if beat.tlast:
                if wrong or n < count:
                    places.append(pos - 1)
                break
            if n == count:
                places.append(pos - 1)
                while pos < len(beats) and indices(beats[pos]) != 0:
                    pos += 1
                    if beats[pos - 1].tlast:
                        break
            elif wrong:
                places.append(pos - 1)
    return places


def check_schedule(case):
    schedule = case["schedule"]
    if sum(s["packets"] for s in schedule) != len(case["packets"]):
        raise ValueError("the schedule's segments do not add up to the packets")
    first = 0
    for segment in schedule:
        if segment["end"] not in SEGMENT_ENDS:
            raise ValueError(f"unknown segment end {segment['end']}")
        if len(segment["commits"]) != segment["packets"]:
            raise ValueError("a segment needs one commit mode per packet")
        # An illegal commit may carry the CFG_KSEL word it commits as a third entry
        if any(commit[0] not in COMMIT_MODES or len(commit) not in ((2, 3) if commit[0] == "illegal" else (2,))
               for commit in segment["commits"]):
            raise ValueError(f"unknown commit mode in {segment['commits']}")
        if segment["end"] != "drain":
            if segment["at"] not in SEGMENT_TRIGGERS:
                raise ValueError(f"unknown reset trigger {segment['at']}")
            if not 0 <= segment["packet"] < segment["packets"]:
                raise ValueError("the reset trigger lies outside its segment")
        first += segment["packets"]
    if schedule[-1]["end"] != "drain":
        raise ValueError("the last segment must drain")


def write_schedule(path, case):
    first = 0
    with open(path, "w") as f:
        for segment in case["schedule"]:
            last = first + segment["packets"] - 1
            at = segment.get("at", "out")
            f.write(f"segment {first} {last} {segment['end']} {at} "
                    f"{first + segment.get('packet', 0)} {segment.get('beat', 0)} "
                    f"{segment.get('h_gap', 10)} {segment.get('y_gap', 10)} "
                    f"{segment.get('ready', 80)} {segment.get('poll', 0)} "
                    f"{segment.get('stall_at', -1)} {segment.get('stall_len', 0)} "
                    f"{segment.get('stall_every', 0)} {segment.get('release', 0)}\n")
            # An illegal commit may name the CFG_KSEL word it commits with its CFG_MODE
            for n, (mode, value, *word) in enumerate(segment["commits"]):
                f.write(f"commit {first + n} {mode} {value:08x}" + "".join(f" {w:08x}" for w in word) + "\n")
            first = last + 1


def run_packets(part, h_part, y_part, prior_part, sent, keep_debug, n_ant, jobs, kmax=16):
    """The model's results of a run of packets. Packets without stream faults frame alone, so
    with several jobs each is run in a process of its own, with the same results."""
    if jobs <= 1 or len(part) == 1:
        return top.run(part, h_part, y_part, keep_debug=keep_debug, n_ant=n_ant, prior_stream=prior_part,
                       kmax=kmax)
    pieces = []
    h_pos = 0
    y_pos = 0
    prior_pos = 0
    for settings, (h_count, y_count, prior_count) in zip(part, sent):
        pieces.append(([settings], h_part[h_pos:h_pos + h_count], y_part[y_pos:y_pos + y_count],
                       prior_part[prior_pos:prior_pos + prior_count]))
        h_pos += h_count
        y_pos += y_count
        prior_pos += prior_count
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(top.run, *piece[:3], keep_debug=keep_debug, n_ant=n_ant, prior_stream=piece[3],
                               kmax=kmax)
                   for piece in pieces]
        return [future.result()[0] for future in futures]


def run_tracked(part, h_part, y_part, prior_part, keep_debug, n_ant, state, jobs=1, kmax=16):
    """The model's results of a run of packets with PILOT packets among them, as top.run gives
    them, with the tracked-symbol count and PILOT_PHASE carried in state from the run before."""
    h = framing.frame(h_part, [h_beats_per_tone(n_ant) * p.tones for p in part], [p.tones for p in part],
                      h_index_of(n_ant))
    y = framing.frame(y_part, [p.tones * p.symbols for p in part], [p.tones for p in part], framing.y_index,
                      pilot.INDEX_MASK)
    priors = framing.frame_prior(prior_part, part)
    if jobs <= 1 or len(part) == 1:
        return [top.run_packet(s, hf, yf, keep_debug, n_ant, pf, state, kmax)
                for s, hf, yf, pf in zip(part, h, y, priors)]

    # A packet's detection depends on the state before it only through the tracked-symbol
    # count, one per symbol of a PILOT packet. Each packet starts from its own count, and
    # PILOT_PHASE is replayed in packet order afterwards from the updates.
    starts = []
    for settings in part:
        starts.append(state.count)
        state.count += settings.symbols if settings.pilot else 0
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_from, s, hf, yf, keep_debug, n_ant, pf, count, kmax)
                   for s, hf, yf, pf, count in zip(part, h, y, priors, starts)]
        results = [future.result() for future in futures]
    for result in results:
        for update in result.pilot or []:
            for k, theta in enumerate(update["estimate"]):
                if theta is not None:
                    state.phase_regs[k] = theta & (pilot.ANG_TURN - 1)
        if result.pilot is not None:
            result.phase_regs = list(state.phase_regs)
    return results


def run_from(settings, h_framed, y_framed, keep_debug, n_ant, prior_framed, count, kmax=16):
    """One packet from a tracked-symbol count of count."""
    state = pilot.State(n_ant)
    state.count = count
    return top.run_packet(settings, h_framed, y_framed, keep_debug, n_ant, prior_framed, state, kmax)


def check_expected(n, expect, res):
    """Refuses a case whose packet does not give the codes, cut, LIMIT, K or tone exponents it
    states, so a directed case keeps testing what it was written for."""
    got = {"codes": res.codes, "cut": res.cut, "limit": res.limit,
           "k": [v.k for v in res.vectors[:res.settings.tones]], "e_t": [t.e_t for t in res.tones]}
    for key, value in expect.items():
        if got[key] != value:
            raise ValueError(f"packet {n}: {key} is {got[key]}, the case expects {value}")


def tone_k(res, tone, kmax):
    """K code of a tone: its selection in an AUTO packet, the packet's K in others."""
    settings = res.settings
    k = ksel.select(tone.code, res.cut, settings.t4, kmax) if settings.auto else settings.k
    return ksel.K_CODE_OF[k]


def write_kauto_files(out_dir, results, kmax):
    """Per packet its derived terms, cut and cumulative counts, and per tone its code and K."""
    with open(os.path.join(out_dir, "cuts.txt"), "w") as f:
        for n, res in enumerate(results):
            counts = " ".join(f"{c:03x}" for c in res.cumulative[1:])
            f.write(f"{n} {int(res.settings.auto)} {res.l_n0:02x} {res.limit:03x} {res.cut:02x} {counts}\n")
    with open(os.path.join(out_dir, "codes.txt"), "w") as f:
        for n, res in enumerate(results):
            for t, tone in enumerate(res.tones):
                flags = int(tone.zero_h) | (int(tone.rank_def) << 1)
                f.write(f"{n} {t:03x} {tone.code:02x} {tone_k(res, tone, kmax)} {flags}\n")


def decisions(result, indices, pilots, first_symbol, width):
    """Bytes of each beat whose hard decision the bench checks, those whose bit was sent as 1,
    and the model's own wrong decisions among them. Data vectors from first_symbol on are
    checked, and a pilot vector never is."""
    settings = result.settings
    masks = []
    wrong = 0
    for v, sent_levels, is_pilot in zip(result.vectors, indices, pilots):
        checked = 0
        ones = 0
        if first_symbol is not None and v.symbol >= first_symbol and not is_pilot:
            for j in range(settings.nstreams):
                q = bits_per_dim(settings.qam[j])
                for dim in (0, 1):
                    bits = llr.label_bits(sent_levels[2 * j + dim], settings.qam[j], settings.std)
                    for n, bit in enumerate(bits):
                        byte = out.byte_of(j, dim, n, q, settings.std)
                        checked |= 1 << byte
                        ones |= bit << byte
                        value = (v.tdata >> (8 * byte)) & 0xFF
                        value = value - 256 if value > 127 else value
                        wrong += int(value <= 0 if bit == 0 else value >= 0)
        masks.append((checked, ones))
    return masks, wrong


def write_pilot_files(out_dir, specs, results, drawn, indices, width):
    """PILOT_PHASE after every packet, every estimate, and the hard decisions that the bench checks."""
    with open(os.path.join(out_dir, "phases.txt"), "w") as f:
        for n, res in enumerate(results):
            touched = 0
            for update in res.pilot or []:
                for k, theta in enumerate(update["estimate"]):
                    if theta is not None:
                        touched |= 1 << k
            regs = res.phase_regs or [0] * 8
            f.write(f"{n} {touched:02x} " + " ".join(f"{v:04x}" for v in regs) + "\n")
    with open(os.path.join(out_dir, "estimates.txt"), "w") as f:
        for n, res in enumerate(results):
            for update in res.pilot or []:
                for k, theta in enumerate(update["estimate"]):
                    if theta is not None:
                        f.write(f"{n} {update['symbol']} {k} {theta & 0xFFFF:04x}\n")

    # Decision masks in the format of tkeep, one line per expected beat
    first = 0
    with open(os.path.join(out_dir, "decide.txt"), "w") as f:
        for n, (spec, res) in enumerate(zip(specs, results)):
            count = len(res.vectors)
            masks, wrong = decisions(res, indices[first:first + count], drawn[n]["pilots"],
                                     spec.get("decide_from"), width)
            first += count
            if "decide_from" in spec:
                print(f"packet {n}: {sum(bin(c).count('1') for c, _ in masks)} decisions checked from symbol "
                      f"{spec['decide_from']}, {wrong} wrong in the model")
            for checked, ones in masks:
                f.write(f"{checked:0{2 * width}x} {ones:0{2 * width}x}\n")


def generate(case, out_dir, jobs=1):
    check_keys(case)
    limits = build_of(case)
    os.makedirs(out_dir, exist_ok=True)

    # A random case is drawn from its seed and kept beside the vectors, so that it can be
    # cut down and replayed as a case file of its own
    if "random" in case:
        case = random_case.draw(case["random"], case.get("budget", random_case.BUDGET), case.get("build", "full"),
                                limits, case.get("apriori_pct"), case.get("pilot_pct"), case.get("auto_pct"))
        check_keys(case)
        with open(os.path.join(out_dir, "case.json"), "w") as f:
            json.dump(case, f, indent=1)
            f.write("\n")

    seed = seed_of(case.get("seed", case.get("name", 1)))
    rng = np.random.default_rng(seed)
    specs = repeated(case["packets"])
    packets = []
    sent = []
    h_beats = []
    y_beats = []
    prior_beats = []
    tone_marks = []
    symbols = []
    drawn = []
    for n, spec in enumerate(specs):
        original = drawn[case["packets"][n]["repeat_of"]] if "repeat_of" in case["packets"][n] else None
        settings, h, y, marks, indices, p, data = draw_packet(spec, rng, limits, prior_rngs(seed, n), original,
                                                              pilot_rng_of(seed, n))
        packets.append(settings)
        sent.append((len(h), len(y), len(p)))
        h_beats += h
        y_beats += y
        prior_beats += p
        tone_marks.append(marks)
        symbols += indices
        drawn.append(data)
    if case.get("accuracy") and any(spec.get("faults") for spec in specs):
        raise ValueError("an accuracy case sends every y beat as drawn, so it takes no faults")

    # A reset between segments restarts the framing of every stream
    segments = [len(packets)]
    if "schedule" in case:
        check_schedule(case)
        segments = [s["packets"] for s in case["schedule"]]
    results = []
    h_errors = []
    y_errors = []
    prior_errors = []
    first = 0
    h_pos = 0
    y_pos = 0
    prior_pos = 0
    n_ant = limits[0]
    boundary = "u_boundary" in case.get("notes", [])

    # The tracked-symbol count and the phase registers pass from packet to packet, and a soft
    # reset keeps the registers
    tracked = any(p.pilot for p in packets)
    state = pilot.State(n_ant)
    ends = [s["end"] for s in case["schedule"]] if "schedule" in case else ["drain"]
    for count, end in zip(segments, ends):
        part = packets[first:first + count]
        taking = [p for p in part if p.apriori]
        h_count, y_count, prior_count = (sum(sent[n][s] for n in range(first, first + count)) for s in range(3))
        h_part = h_beats[h_pos:h_pos + h_count]
        y_part = y_beats[y_pos:y_pos + y_count]
        prior_part = prior_beats[prior_pos:prior_pos + prior_count]
        clean = not any(spec.get("faults") for spec in specs[first:first + count])
        if tracked:
            part_results = run_tracked(part, h_part, y_part, prior_part, boundary, n_ant, state,
                                       jobs if clean else 1, limits[2])
            if end == "hard":
                state = pilot.State(n_ant)
            elif end == "soft":
                state.reset()
        else:
            part_results = run_packets(part, h_part, y_part, prior_part, sent[first:first + count], boundary,
                                       n_ant, jobs if clean else 1, limits[2])
        h_places = error_beats(h_part, [h_beats_per_tone(n_ant) * p.tones for p in part],
                               [p.tones for p in part], h_index_of(n_ant))
        y_places = error_beats(y_part, [p.tones * p.symbols for p in part], [p.tones for p in part],
                               framing.y_index, Y_TUSER_MASK)
        prior_places = error_beats(prior_part, [p.tones * p.symbols for p in taking], [p.tones for p in taking],
                                   framing.y_index, Y_TUSER_MASK)
        if len(h_places) != sum(r.h_errors for r in part_results) or \
                len(y_places) != sum(r.y_errors for r in part_results) or \
                len(prior_places) != sum(r.prior_errors for r in part_results):
            raise ValueError("faulty beats do not add up to the model's protocol errors")
        results += part_results
        h_errors += [h_pos + p for p in h_places]
        y_errors += [y_pos + p for p in y_places]
        prior_errors += [prior_pos + p for p in prior_places]
        first += count
        h_pos += h_count
        y_pos += y_count
        prior_pos += prior_count

    # Rank flags that a case expects, such as the same channel on two builds
    for n, (spec, res) in enumerate(zip(specs, results)):
        if "rank_tones" in spec:
            flagged = [t for t, tone in enumerate(res.tones) if tone.rank_def]
            if flagged != spec["rank_tones"]:
                raise ValueError(f"packet {n}: rank-deficient tones {flagged}, the case expects "
                                 f"{spec['rank_tones']}")

    # Codes, cut and K that a case expects, such as ties at the cut
    for n, (spec, res) in enumerate(zip(specs, results)):
        check_expected(n, spec.get("expect", {}), res)

    width = ant_w(n_ant)
    priors = any(p.apriori for p in packets)
    kauto = any(p.auto for p in packets)
    with open(os.path.join(out_dir, "build.txt"), "w") as f:
        f.write(" ".join(str(v) for v in limits) + "\n")

    # CFG_KSEL is a sixth word only in a case with AUTO packets, so other cases keep their files
    with open(os.path.join(out_dir, "packets.txt"), "w") as f:
        for p in packets:
            words = list(p.registers()) + ([p.ksel()] if kauto else [])
            f.write(" ".join(f"{v:08x}" for v in words) + "\n")
    with open(os.path.join(out_dir, "h.hex"), "w") as f:
        for b in h_beats:
            f.write(f"{b.tdata:0{16 * width}x} {b.tuser:03x} {b.tlast:x}\n")
    # y tuser grows to 32 + 4 ANT_W bits in a case with pilot marks, and keeps 6 digits otherwise
    y_digits = (32 + 4 * width) // 4 if any(b.tuser >> 22 for b in y_beats) else 6
    with open(os.path.join(out_dir, "y.hex"), "w") as f:
        for b in y_beats:
            f.write(f"{b.tdata:0{8 * width}x} {b.tuser:0{y_digits}x} {b.tlast:x}\n")
    with open(os.path.join(out_dir, "prior.hex"), "w") as f:
        for b in prior_beats:
            f.write(f"{b.tdata:0{16 * width}x} {b.tuser:06x} {b.tlast:x}\n")
    with open(os.path.join(out_dir, "llr.hex"), "w") as f:
        for res in results:
            for v in res.vectors:
                f.write(f"{v.tdata:0{16 * width}x} {v.tkeep:0{2 * width}x} {v.tuser:08x} {v.tlast:x}\n")

    # Bytes of bits that no path has at 1, then at 0, for the agreement check of DR19
    with open(os.path.join(out_dir, "agree.txt"), "w") as f:
        for res in results:
            for v in res.vectors:
                f.write(f"{v.agree[0]:0{2 * width}x} {v.agree[1]:0{2 * width}x}\n")

    # The prior stream's columns appear only in a case that has priors, so the summaries of
    # other cases keep their layout
    with open(os.path.join(out_dir, "summary.txt"), "w") as f:
        names = list(results[0].counts(priors, kauto)) if results else []
        beats = ["h_beats", "y_beats"] + (["prior_beats"] if priors else [])
        f.write("packet " + " ".join(beats + names) + "\n")
        for n, res in enumerate(results):
            counts = res.counts(priors, kauto)
            row = [str(v) for v in sent[n][:len(beats)]] + [str(counts[k]) for k in names]
            f.write(f"{n} " + " ".join(row) + "\n")
    with open(os.path.join(out_dir, "notes.txt"), "w") as f:
        for n, res in enumerate(results):
            for v in res.vectors:
                mask = tone_marks[n][v.tone]
                mask |= int(v.notes["ped_tie"]) << NOTE_PED_TIE
                mask |= int(v.notes["ped_sat_stage"]) << NOTE_PED_SAT_STAGE
                if boundary:
                    mask |= int(u_boundary(v, res, n_ant)) << NOTE_U_BOUNDARY
                f.write(f"{mask:x}\n")
    with open(os.path.join(out_dir, "errors.txt"), "w") as f:
        for place in h_errors:
            f.write(f"h {place}\n")
        for place in y_errors:
            f.write(f"y {place}\n")
        for place in prior_errors:
            f.write(f"prior {place}\n")
    if kauto:
        write_kauto_files(out_dir, results, limits[2])
    if tracked:
        write_pilot_files(out_dir, specs, results, drawn, symbols, width)
    if "schedule" in case:
        write_schedule(os.path.join(out_dir, "schedule.txt"), case)
    if case.get("accuracy"):
        with open(os.path.join(out_dir, "sent.txt"), "w") as f:
            for indices in symbols:
                f.write(" ".join(str(v) for v in indices) + "\n")
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    source = parser.add_mutually_exclusive_group(required=True)
    source.add_argument("--case", help="case file (JSON)")
    source.add_argument("--random", type=int, metavar="SEED", help="constrained-random case")
    parser.add_argument("--budget", type=int, default=random_case.BUDGET,
                        help="vectors of a random case")
    parser.add_argument("--auto-pct", type=int, help="with --random, the percentage of AUTO packets")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--jobs", type=int, default=1,
                        help="processes for the model, each taking whole packets of a case without faults")
    args = parser.parse_args()
    if args.case:
        with open(args.case) as f:
            case = json.load(f)
    else:
        case = {"random": args.random, "budget": args.budget}
        if args.auto_pct:
            case["auto_pct"] = args.auto_pct
    results = generate(case, args.out, args.jobs)
    vectors = sum(len(r.vectors) for r in results)
    print(f"{args.case or f'random seed {args.random}'}: {len(results)} packets, {vectors} vectors "
          f"written to {args.out}")


if __name__ == "__main__":
    main()
