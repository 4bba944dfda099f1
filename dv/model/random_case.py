"""Constrained-random top-level case: packet settings and the testbench's schedule from one seed."""

import numpy as np

from ankmodel.consts import COL_SCALE

QAM_NAMES = ("qpsk", "16qam", "64qam", "256qam")
STANDARDS = ("802.11", "38.211")
K_CODE = {4: 0, 8: 1, 16: 2}

# Packets every seed carries once, at a random place
SPECIALS = ("singular", "near_singular", "zero_tone", "mixed", "fullscale", "y_sat", "zero_forcing",
            "lattice", "very_noisy", "long", "k16")

# Packets at the end of a segment that a reset cuts carry no stream fault, so that the
# protocol error count of a cut packet never depends on where the cut fell
CLEAN_TAIL = 4

# Vectors of a case unless it names its own budget
BUDGET = 4000

# Priors are drawn after the rest of the case with a generator of their own, so a case
# that asks for none is the case it always was
PRIOR_KINDS = ("zero", "gauss", "strong_correct", "strong_wrong", "random")
PRIOR_SEED_TAG = 0xA9

# Pilot tracking is drawn last as well, from a generator of its own
PILOT_VALUE_KINDS = ("qpsk", "qpsk", "bpsk", "ternary", "codes")
PILOT_SEED_TAG = 0xAA

# So is per-tone K
AUTO_SEED_TAG = 0xAB


def _pick(rng, values):
    return values[int(rng.integers(0, len(values)))]


def _size(rng):
    draw = rng.random()
    if draw < 0.6:
        return int(rng.integers(1, 9)), int(rng.integers(1, 9))
    if draw < 0.85:
        return int(rng.integers(9, 65)), int(rng.integers(1, 9))
    if draw < 0.97:
        return int(rng.integers(65, 257)), int(rng.integers(1, 4))
    return int(rng.integers(257, 1025)), int(rng.integers(1, 3))


def _packet(rng, kind, limits, room):
    antennas, qam_max, k_max = limits
    ks = [k for k in (4, 8, 16) if k <= k_max]
    streams = int(rng.integers(1, antennas + 1))
    if kind in ("singular", "near_singular", "mixed") and antennas > 1:
        streams = int(rng.integers(2, antennas + 1))
    if rng.random() < 0.5 and kind != "mixed":
        qam = QAM_NAMES[int(rng.integers(0, qam_max + 1))]
    else:
        qam = [QAM_NAMES[int(rng.integers(0, qam_max + 1))] for _ in range(streams)]
        if kind == "mixed" and len(set(qam)) == 1:
            qam[0] = QAM_NAMES[(QAM_NAMES.index(qam[0]) + 1) % (qam_max + 1)]
    tones, symbols = _size(rng)
    if kind not in ("plain", "long"):
        tones = min(tones, 64)
    spec = {
        "tones": tones,
        "symbols": symbols,
        "streams": streams,
        "qam": qam,
        "k": 16 if kind == "k16" and k_max >= 16 else _pick(rng, ks),
        "std": _pick(rng, STANDARDS),
        "clip": 127 if rng.random() < 0.5 else int(rng.integers(1, 128)),
        "snr_db": float(np.round(rng.uniform(0.0, 40.0), 1)),
    }
    if rng.random() < 0.3:
        spec["h_scale"] = float(np.round(2.0 ** rng.uniform(8.0, 13.5)))
    if rng.random() < 0.25:
        spec["rank_thresh"] = int(rng.integers(1, 6000))

    # Channels
    if kind in ("singular", "near_singular"):
        first, second = (int(c) for c in rng.choice(streams, 2, replace=False))
        spec["channel"] = kind
        spec["singular_cols"] = [first, second]
        if kind == "near_singular":
            spec["singular_eps"] = float(10.0 ** rng.uniform(-4.0, -1.5))
        spec["rank_thresh"] = int(rng.integers(200, 3000))
    elif kind == "zero_tone":
        spec["channel"] = "zero_tone"
        spec["tones"] = max(spec["tones"], 2)
        spec["zero_tone"] = int(rng.integers(0, spec["tones"]))
        spec["rank_thresh"] = int(rng.integers(1, 100))
        if rng.random() < 0.5:
            spec["n0reg"] = 0
            spec["noise"] = False
    elif kind == "fullscale":
        spec["channel"] = "orthogonal_fullscale"
        spec["h_scale"] = 32767.0
        spec["snr_db"] = float(np.round(rng.uniform(25.0, 40.0), 1))
        spec["noise"] = bool(rng.random() < 0.5)

    # Noise and input level
    # A weak channel is scaled up by the tone exponent, so a received vector near
    # full scale saturates z. The smallest constellation sets the exponent, and
    # H entries of a few times h_scale keep it at 6 or more.
    if kind == "y_sat":
        codes = [QAM_NAMES.index(q) for q in (qam if isinstance(qam, list) else [qam])]
        top = 2.0 ** 24 / (12 * COL_SCALE[min(codes)])
        spec["h_scale"] = float(np.round(top * rng.uniform(0.5, 1.0), 1))
        spec["y_gain"] = float(np.round(30000.0 / spec["h_scale"] * rng.uniform(1.5, 3.0), 1))
        spec["snr_db"] = float(np.round(rng.uniform(20.0, 40.0), 1))
    elif kind == "zero_forcing":
        spec["n0reg"] = 0
        spec["noise"] = False
    elif kind == "lattice":
        spec["noise"] = False
    elif kind == "very_noisy":
        spec["snr_db"] = float(np.round(rng.uniform(-10.0, 0.0), 1))
        if rng.random() < 0.3:
            spec["n0reg"] = int(rng.integers(1 << 30, 1 << 32))

    # CFG_N0 is 32 bits
    scale = spec.get("h_scale", 2048.0)
    if "n0reg" not in spec and 16 * streams * scale * scale / 10 ** (spec["snr_db"] / 10) >= 2 ** 32:
        spec["n0reg"] = (1 << 32) - 1

    # Size
    if kind == "long":
        spec["tones"] = int(rng.integers(513, 1025))
        spec["symbols"] = 1
    while spec["tones"] * spec["symbols"] > room and spec["symbols"] > 1:
        spec["symbols"] -= 1
    if kind != "long":
        spec["tones"] = max(1, min(spec["tones"], room // spec["symbols"]))
    if spec.get("channel") == "zero_tone":
        spec["zero_tone"] = min(spec["zero_tone"], spec["tones"] - 1)
    return spec


def _h_beats(antennas):
    """H beats per tone: two columns a beat on a port of at least four antennas."""
    return max(antennas, 4) // 2


def _fault(rng, spec, antennas):
    stream = _pick(rng, ("h", "y"))
    count = _h_beats(antennas) * spec["tones"] if stream == "h" else spec["tones"] * spec["symbols"]
    kinds = ["missing_tlast", "surplus"]
    if count > 1:
        kinds += ["wrong_index", "early_tlast"]
    kind = _pick(rng, kinds)

    # A surplus H beat of a 1,024-tone packet would carry tone index 0 and start a packet
    if kind == "surplus" and stream == "h" and spec["tones"] == 1024:
        kind = "missing_tlast"
    fault = {"stream": stream, "kind": kind}
    if kind == "wrong_index":
        fault["beat"] = int(rng.integers(1, count))
        if rng.random() < 0.3:
            fault["count"] = int(rng.integers(1, count - fault["beat"] + 1))
    elif kind == "early_tlast":
        fault["beat"] = int(rng.integers(0, count - 1))
    return fault


def _prior_fault(rng, spec):
    count = spec["tones"] * spec["symbols"]
    kinds = ["missing_tlast", "surplus"] + (["wrong_index", "early_tlast"] if count > 1 else [])
    fault = {"stream": "prior", "kind": _pick(rng, kinds)}
    if fault["kind"] == "wrong_index":
        fault["beat"] = int(rng.integers(1, count))
    elif fault["kind"] == "early_tlast":
        fault["beat"] = int(rng.integers(0, count - 1))
    return fault


def _priors(seed, packets, schedule, apriori_pct):
    """Makes about apriori_pct percent of the packets APRIORI, with a random kind of prior and,
    away from a reset's cut, now and then a fault on the prior stream."""
    rng = np.random.default_rng([int(seed), PRIOR_SEED_TAG])
    first = 0
    for segment in schedule:
        last = first + segment["packets"] - 1
        clean_from = last + 1 - CLEAN_TAIL if segment["end"] != "drain" else last + 1
        for n in range(first, last + 1):
            if rng.random() * 100 >= apriori_pct:
                continue
            spec = packets[n]
            spec["apriori"] = True
            spec["prior"] = {"kind": _pick(rng, PRIOR_KINDS), "fill_unused": bool(rng.random() < 0.5)}
            if spec["prior"]["kind"] == "gauss":
                spec["prior"]["sigma"] = float(np.round(rng.uniform(0.5, 5.0), 2))
            elif spec["prior"]["kind"] in ("strong_correct", "strong_wrong"):
                spec["prior"]["magnitude"] = float(np.round(rng.uniform(4.0, 40.0), 1))
            if n < clean_from and rng.random() < 0.1:
                spec.setdefault("faults", []).append(_prior_fault(rng, spec))
        first = last + 1


def _pilots(seed, packets, pilot_pct):
    """Makes about pilot_pct percent of the packets PILOT packets, with pilot marks, random
    amplitude and gain, and drift on the channel seen by y. Other packets may carry marks that
    they must ignore."""
    rng = np.random.default_rng([int(seed), PILOT_SEED_TAG])
    for spec in packets:
        tracked = rng.random() * 100 < pilot_pct
        if not tracked and rng.random() >= 0.2:
            continue
        if tracked:
            spec["pilot"] = True
            spec["pilot_amp"] = int(rng.integers(0, 2))
            spec["pilot_gain"] = int(rng.integers(0, 4))
        if rng.random() < 0.9:
            marks = {"values": _pick(rng, PILOT_VALUE_KINDS), "absent_codes": bool(rng.random() < 0.5)}
            if rng.random() < 0.7:
                marks["every"] = int(rng.integers(1, 6))
                marks["first"] = int(rng.integers(0, marks["every"]))
            else:
                marks["tones"] = sorted({int(t) for t in rng.integers(0, spec["tones"], int(rng.integers(1, 4)))})
            if spec["symbols"] > 1 and rng.random() < 0.2:
                marks["full_symbols"] = [int(rng.integers(0, spec["symbols"]))]
            if spec["streams"] > 1 and rng.random() < 0.2:
                marks["silent"] = [int(rng.integers(0, spec["streams"]))]
            spec["pilots"] = marks
        if rng.random() < 0.7:
            drift = {"offset": [float(np.round(v, 1)) for v in rng.uniform(-180.0, 180.0, spec["streams"])]}
            if rng.random() < 0.5:
                drift["ramp"] = [float(np.round(v, 2)) for v in rng.uniform(-4.0, 4.0, spec["streams"])]
            if spec["symbols"] > 2 and rng.random() < 0.3:
                drift["step_symbol"] = int(rng.integers(1, spec["symbols"]))
                drift["step"] = [float(np.round(v, 1)) for v in rng.uniform(-60.0, 60.0, spec["streams"])]
            spec["drift"] = drift


def _ksel_field(rng, low, high):
    draw = rng.random()
    if draw < 0.1:
        return 0
    if draw < 0.2:
        return 64
    return int(rng.integers(low, high + 1))


def _auto(seed, packets, schedule, auto_pct):
    """Makes about auto_pct percent of the packets AUTO with random T16, T4 and SHARE16, the
    ends 0 and 64 included. Now and then an illegal commit of a packet, AUTO or not, becomes
    an AUTO commit with a CFG_KSEL field above 64."""
    rng = np.random.default_rng([int(seed), AUTO_SEED_TAG])
    for spec in packets:
        if rng.random() * 100 >= auto_pct:
            continue
        spec["k"] = "auto"
        spec["t16"] = _ksel_field(rng, 8, 40)
        spec["t4"] = _ksel_field(rng, 20, 56)
        spec["share16"] = _ksel_field(rng, 0, 64)
    first = 0
    for segment in schedule:
        for n, commit in enumerate(segment["commits"]):
            if commit[0] == "illegal" and rng.random() < 0.5:
                spec = packets[first + n]
                mode = spec["streams"] | (3 << 4) | (STANDARDS.index(spec["std"]) << 8) | (spec["clip"] << 16)
                fields = [int(rng.integers(0, 65)) for _ in range(3)]
                fields[int(rng.integers(0, 3))] = int(rng.integers(65, 128))
                commit[1:] = [mode, fields[0] | (fields[1] << 8) | (fields[2] << 16)]
        first += segment["packets"]


def _illegal_mode(rng, spec, limits):
    antennas, _, k_max = limits

    # The stream count has a fourth bit at eight antennas only
    streams = 0xF if antennas > 4 else 0x7
    k_code = K_CODE[spec["k"]]
    mode = spec["streams"] | (k_code << 4) | (STANDARDS.index(spec["std"]) << 8) | (spec["clip"] << 16)
    choices = [mode & ~streams, (mode & ~0x30) | 0x30, mode & ~(0x7F << 16)]
    if antennas < 7:
        choices.append((mode & ~0x7) | int(rng.integers(antennas + 1, 8)))
    elif antennas < streams:
        choices.append((mode & ~streams) | int(rng.integers(antennas + 1, streams + 1)))
    if k_max < 16:
        choices.append((mode & ~0x30) | (2 << 4))
    return int(_pick(rng, choices))


def _segment_knobs(rng, vectors):
    knobs = {
        "h_gap": _pick(rng, (0, 0, 5, 15, 40)),
        "y_gap": _pick(rng, (0, 0, 5, 15, 40)),
        "ready": _pick(rng, (100, 95, 80, 50, 25)),
        "poll": _pick(rng, (0, 5, 20)),
        "stall_at": -1,
        "stall_len": 0,
        "stall_every": 0,
        "release": 0,
    }
    if rng.random() < 0.6:
        knobs["stall_at"] = int(rng.integers(0, max(vectors, 1)))
        knobs["stall_len"] = int(rng.integers(20, 900))
        if rng.random() < 0.5:
            knobs["stall_every"] = int(rng.integers(150, 800))
        knobs["release"] = int(rng.integers(0, 65))
    return knobs


def draw(seed, budget=BUDGET, build="full", limits=(4, 3, 16), apriori_pct=None, pilot_pct=None,
         auto_pct=None):
    """A case for gen_top from one seed: packets within a budget of vectors, and the schedule.

    With apriori_pct, about that percentage of the packets take priors, with pilot_pct
    about that percentage track pilots, and with auto_pct about that percentage run AUTO.
    """
    rng = np.random.default_rng(seed)
    kinds = list(SPECIALS)
    specials = []
    plain = []
    used = 0
    while used < budget or kinds:
        kind = kinds.pop() if kinds else "plain"
        spec = _packet(rng, kind, limits, max(budget - used, 1))
        (plain if kind == "plain" else specials).append(spec)
        used += spec["tones"] * spec["symbols"]
    total = len(specials) + len(plain)

    # Segments: a few end with a soft reset or i_rst_n, and the last drains.
    # The last holds the special packets, so that no reset cuts them short.
    ends = ["soft"] * int(rng.integers(1, 3)) + ["hard"] * int(rng.integers(1, 3))
    ends += ["drain"] * int(rng.integers(0, 2))
    ends = [ends[i] for i in rng.permutation(len(ends))] + ["drain"]
    head = total - max(len(specials) + 2, total // 2)
    while len(ends) > 1 and head < 2 * (len(ends) - 1):
        ends.pop(0)
    cuts = sorted(int(c) for c in rng.choice(np.arange(1, head), len(ends) - 2, replace=False)) \
        if len(ends) > 2 else []
    bounds = [0] + cuts + ([head] if len(ends) > 1 else []) + [total]

    order = [plain[i] for i in rng.permutation(len(plain))]
    packets = order[:bounds[-2]] if len(ends) > 1 else []
    tail = order[len(packets):] + specials
    packets += [tail[i] for i in rng.permutation(len(tail))]

    schedule = []
    for s, end in enumerate(ends):
        first, last = bounds[s], bounds[s + 1] - 1
        count = last - first + 1
        vectors = sum(p["tones"] * p["symbols"] for p in packets[first:last + 1])
        segment = {"packets": count, "end": end}
        segment.update(_segment_knobs(rng, vectors))

        # The last segment always holds the output now and then, so that some
        # hold meets the next packet's QRD
        if s == len(ends) - 1:
            segment["stall_at"] = int(rng.integers(0, 64))
            segment["stall_len"] = int(rng.integers(40, 600))
            segment["stall_every"] = int(rng.integers(100, 400))
        commits = []
        for n in range(first, last + 1):
            draw_mode = rng.random()
            if draw_mode < 0.4:
                commits.append(["normal", 0])
            elif draw_mode < 0.65:
                commits.append(["race", 0])
            elif draw_mode < 0.9:
                commits.append(["burst", 0])
            else:
                commits.append(["illegal", _illegal_mode(rng, packets[n], limits)])
        segment["commits"] = commits

        # Where the reset cuts, counted within the trigger packet's own beats
        if end != "drain":
            offset = int(rng.integers(max(0, count - 2), count))
            spec = packets[first + offset]
            at = _pick(rng, ("out", "out", "h", "y", "commit"))
            beats = {"out": spec["tones"] * spec["symbols"], "h": _h_beats(limits[0]) * spec["tones"],
                     "y": spec["tones"] * spec["symbols"], "commit": 1}[at]
            segment.update({"at": at, "packet": offset, "beat": int(rng.integers(0, beats))})
        schedule.append(segment)

        # Stream faults away from the cut
        clean_from = last + 1 - CLEAN_TAIL if end != "drain" else last + 1
        for n in range(first, min(clean_from, last + 1)):
            if rng.random() < 0.1:
                packets[n]["faults"] = [_fault(rng, packets[n], limits[0])]

    if apriori_pct:
        _priors(seed, packets, schedule, apriori_pct)
    if pilot_pct:
        _pilots(seed, packets, pilot_pct)
    if auto_pct:
        _auto(seed, packets, schedule, auto_pct)
    return {"name": f"top_random_{seed}", "seed": int(seed), "build": build, "packets": packets,
            "schedule": schedule}
