#!/usr/bin/env python3
"""Writes the memory image, descriptors and expected results of one build J case."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_top  # noqa: E402
from ankmodel import framing, ksel, pilot, top  # noqa: E402
from ankmodel.consts import K_CODES, ant_w  # noqa: E402

BEAT = 64
RECORD = 32
PAGE = 4096
BURST_BEATS = 16
ADDR_LIMIT = 1 << 40

# Descriptor byte offsets
DESC_H_ADDR = 0
DESC_Y_ADDR = 8
DESC_LLR_ADDR = 16
DESC_MODE = 24
DESC_QAM = 28
DESC_N0 = 32
DESC_SIZE = 36
DESC_RANK_THRESH = 40
DESC_PILOT_COUNT = 44
DESC_STATUS = 48
DESC_PRIOR_ADDR = 56

# Job status bits
STATUS_DONE = 1 << 0
STATUS_ILLEGAL = 1 << 1
STATUS_DESC_ERR = 1 << 2
STATUS_H_ERR = 1 << 3
STATUS_Y_ERR = 1 << 4
STATUS_LLR_ERR = 1 << 5
STATUS_PRIOR_ERR = 1 << 6
STATUS_LIST_ERR = 1 << 7
STATUS_EXTR = 1 << 13
STATUS_PILOT = 1 << 14
STATUS_PILOT_ERR = 1 << 15
FLAG_BITS = {"rank_def": 8, "zsat": 9, "ped_sat": 10, "llr_clip": 11, "perr": 12}

# Job kinds for the bench
KIND_DATA = 1 << 0
KIND_DESC_ERR = 1 << 1
KIND_STATUS_ERR = 1 << 2

CASE_KEYS = {"name", "seed", "build", "comment", "ring", "layout", "jobs", "random"}
RING_KEYS = {"base", "slots", "start"}
LAYOUT_KEYS = {"data", "llr", "idle", "spread"}
# Build J takes its pilot marks from the list in memory, not from y's tuser
JOB_KEYS = gen_top.PACKET_KEYS - {"faults", "decide_from"}
JOB_KEYS |= {"descriptor", "errors", "place", "repeat", "pilot_list"}
DESCRIPTOR_KEYS = {"h_addr", "y_addr", "llr_addr", "prior_addr", "mode", "qam", "n0", "size", "rank_thresh",
                   "pilot_count"}
PILOT_LIST_KEYS = {"extra"}
ERROR_KEYS = {"on", "beat", "count"}
ERROR_PLACES = {"desc", "h", "y", "llr", "status", "prior", "pilot"}
RANDOM_KEYS = {"jobs", "tones", "symbols", "illegal_pct", "error_pct", "apriori_pct", "auto_pct"}

# Bus errors that random jobs draw from, without priors
RANDOM_ERROR_PLACES = ("desc", "h", "llr", "status", "y")
APRIORI = 1 << 9
PILOT = 1 << 10

# Pilot list entries, and the generator of a job's list bytes that the job's tags
# keep apart from every other draw of the case
ENTRY = 8
ENTRY_VALUES = 4
LIST_SEED_TAG = 0x9C

# AUTO settings of random jobs come from a generator of their own, so that cases without
# auto_pct keep their jobs
AUTO_SEED_TAG = 0x9D

# Per-tone K settings in the descriptor's QAM (T16, T4) and RANK_THRESH (SHARE16) words
KSEL_T16_SHIFT = 16
KSEL_T4_SHIFT = 24
KSEL_SHARE16_SHIFT = 16
KSEL_FIELD = 0x7F


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


def check_keys(case):
    # Unknown keys are refused so that a misspelt setting cannot pass silently
    unknown = set(case) - CASE_KEYS
    unknown |= set(case.get("ring", {})) - RING_KEYS
    unknown |= set(case.get("layout", {})) - LAYOUT_KEYS
    unknown |= set(case.get("random", {})) - RANDOM_KEYS
    for spec in case.get("jobs", []):
        unknown |= set(spec) - JOB_KEYS
        unknown |= set(spec.get("prior", {})) - gen_top.PRIOR_KEYS
        unknown |= set(spec.get("descriptor", {})) - DESCRIPTOR_KEYS
        unknown |= set(spec.get("pilot_list", {})) - PILOT_LIST_KEYS
        unknown |= set(spec.get("pilots", {})) - gen_top.PILOTS_KEYS
        unknown |= set(spec.get("drift", {})) - gen_top.DRIFT_KEYS
        for error in spec.get("errors", []):
            unknown |= set(error) - ERROR_KEYS
            if error.get("on") not in ERROR_PLACES:
                raise ValueError(f"unknown error place {error.get('on')}")
    if unknown:
        raise ValueError(f"unknown case keys {sorted(unknown)}")


def bursts(addr, beats):
    """(first beat, beat count) of each burst of a buffer, by the interface's length rule."""
    out = []
    beat = 0
    while beat < beats:
        start = addr + BEAT * beat
        count = min(BURST_BEATS, beats - beat, (PAGE - start % PAGE) // BEAT)
        out.append((beat, count))
        beat += count
    return out


def illegal(regs, addrs, limits, pilot_count=0):
    """The interface's legality rule for a descriptor: the commit check, the address rule and,
    for a job with PILOT in its mode, a pilot count no larger than the vector count.

    addrs holds the H, y and LLR addresses and, for a job with APRIORI in its mode, PRIOR_ADDR,
    which is checked only then.
    """
    if not (regs[0] & APRIORI):
        addrs = addrs[:3]
    antennas, qam_max, k_max = limits
    mode, qam = regs[0], regs[1]
    nstreams = mode & 7
    k_code = (mode >> 4) & 3
    clip = (mode >> 16) & 0x7F
    bad = nstreams == 0 or nstreams > antennas
    if k_code == 3:
        bad |= not ksel.legal(*descriptor_ksel(regs))
    else:
        bad |= K_CODES[k_code] > k_max
    bad |= clip == 0
    bad |= any(((qam >> (4 * j)) & 3) > qam_max for j in range(min(nstreams, 4)))
    bad |= any(a % BEAT != 0 or a >= ADDR_LIMIT for a in addrs)
    vectors = ((regs[3] & 0x3FF) + 1) * (((regs[3] >> 16) & 0xFFF) + 1)
    bad |= bool(mode & PILOT) and pilot_count > vectors
    return bad


class Allocator:
    """Buffers one after another with random page gaps and offsets, so bursts cross 4 KB."""

    def __init__(self, base, rng, spread):
        self.next = base
        self.rng = rng
        self.spread = spread

    def take(self, size, offset=None):
        start = (self.next + PAGE - 1) // PAGE * PAGE
        start += PAGE * int(self.rng.integers(0, self.spread + 1))
        start += BEAT * int(self.rng.integers(0, PAGE // BEAT)) if offset is None else offset
        self.next = start + max(size, BEAT)
        if start % BEAT or start + size > ADDR_LIMIT:
            raise ValueError(f"buffer at 0x{start:x} of {size} bytes is not placeable")
        return start


def descriptor_ksel(regs):
    """T16, T4 and SHARE16 of a descriptor's QAM and RANK_THRESH words."""
    qam, rank_thresh = regs[1], regs[4]
    return ((qam >> KSEL_T16_SHIFT) & KSEL_FIELD, (qam >> KSEL_T4_SHIFT) & KSEL_FIELD,
            (rank_thresh >> KSEL_SHARE16_SHIFT) & KSEL_FIELD)


def descriptor_words(settings):
    """MODE, QAM, N0, SIZE and RANK_THRESH of a job, with the per-tone K settings of an AUTO job."""
    regs = list(settings.registers())
    if settings.auto:
        regs[1] |= (settings.t16 << KSEL_T16_SHIFT) | (settings.t4 << KSEL_T4_SHIFT)
        regs[4] |= settings.share16 << KSEL_SHARE16_SHIFT
    return regs


def descriptor_settings(regs, n_ant):
    """Settings as the block reads a legal descriptor: the per-tone K fields only with K code 3."""
    settings = top.Settings.from_registers(*regs, n_ant=n_ant)
    if settings.auto:
        settings.t16, settings.t4, settings.share16 = descriptor_ksel(regs)
    return settings


def random_auto(seed, jobs, auto_pct):
    """Makes about auto_pct percent of the legal jobs AUTO, with random T16, T4 and SHARE16."""
    rng = np.random.default_rng([int(seed) % (1 << 64), AUTO_SEED_TAG])
    for spec in jobs:
        if rng.random() * 100 >= auto_pct or "descriptor" in spec:
            continue
        spec["k"] = "auto"
        spec["t16"], spec["t4"], spec["share16"] = (int(v) for v in random_ksel(rng))


def random_ksel(rng):
    """T16, T4 and SHARE16 of a random AUTO packet, the ends 0 and 64 included."""
    def field(low, high):
        draw = rng.random()
        if draw < 0.1:
            return 0
        if draw < 0.2:
            return 64
        return int(rng.integers(low, high + 1))
    return field(8, 40), field(20, 56), field(0, 64)


def random_jobs(rules, rng, limits):
    """Job specs drawn for a random case: settings, sizes, illegal descriptors and bus errors."""
    antennas, qam_max, k_max = limits
    tones = rules.get("tones", [1, 48])
    symbols = rules.get("symbols", [1, 3])
    jobs = []
    for _ in range(rules["jobs"]):
        streams = int(rng.integers(1, antennas + 1))
        spec = {
            "streams": streams,
            "qam": [int(rng.integers(0, qam_max + 1)) for _ in range(streams)],
            "k": int(rng.choice([k for k in (4, 8, 16) if k <= k_max])),
            "std": str(rng.choice(["802.11", "38.211"])),
            "clip": int(rng.choice([127, int(rng.integers(1, 128))])),
            "tones": int(rng.integers(tones[0], tones[1] + 1)),
            "symbols": int(rng.integers(symbols[0], symbols[1] + 1)),
            "snr_db": float(rng.uniform(8, 32)),
        }
        if rng.integers(0, 100) < rules.get("illegal_pct", 0):
            how = int(rng.integers(0, 5))
            k_code = {4: 0, 8: 1, 16: 2}[spec["k"]]
            base = streams | (k_code << 4) | (spec["clip"] << 16)
            if how == 0:
                spec["descriptor"] = {"mode": base & ~7}
            elif how == 1:
                spec["descriptor"] = {"mode": (base & ~7) | int(rng.integers(antennas + 1, 8))}
            elif how == 2:
                # K code 3 is legal with settings of at most 64, so T16 is put above
                qam_word = sum(code << (4 * j) for j, code in enumerate(spec["qam"]))
                spec["descriptor"] = {"mode": base | (3 << 4), "qam": qam_word | (KSEL_FIELD << KSEL_T16_SHIFT)}
            elif how == 3:
                spec["descriptor"] = {"mode": base & ~(0x7F << 16)}
            else:
                field = str(rng.choice(["h_addr", "y_addr", "llr_addr"]))
                spec["descriptor"] = {field: "misaligned" if rng.integers(0, 2) else "high"}
        elif rng.integers(0, 100) < rules.get("error_pct", 0):
            place = str(rng.choice(RANDOM_ERROR_PLACES))
            spec["errors"] = [{"on": place, "beat": 0}] if place in ("h", "y", "llr") else [{"on": place}]

        # Drawn last and only when asked for, so cases without priors keep their jobs
        if "apriori_pct" in rules and rng.integers(0, 100) < rules["apriori_pct"]:
            spec["apriori"] = True
            spec["prior"] = {"kind": str(rng.choice(gen_top.PRIOR_KINDS)), "fill_unused": True}
            if "errors" not in spec and "descriptor" not in spec and rng.integers(0, 100) < rules.get("error_pct", 0):
                spec["errors"] = [{"on": "prior", "beat": 0}]
        jobs.append(spec)
    return jobs


def expand_jobs(case, rng, limits, seed=0):
    jobs = []
    for spec in case.get("jobs", []):
        for _ in range(spec.get("repeat", 1)):
            jobs.append(spec)
    if "random" in case:
        drawn = random_jobs(case["random"], rng, limits)
        if case["random"].get("auto_pct"):
            random_auto(seed, drawn, case["random"]["auto_pct"])
        jobs += drawn
    if not jobs:
        raise ValueError("the case has no jobs")
    return jobs


def put(desc, offset, value, size):
    desc[offset:offset + size] = int(value % (1 << (8 * size))).to_bytes(size, "little")


def errors_of(spec, place):
    return [e for e in spec.get("errors", []) if e["on"] == place]


def beat_errors(spec, place, beats):
    failed = set()
    for error in errors_of(spec, place):
        first = error.get("beat", 0)
        count = error.get("count", 1)
        if not 0 <= first < beats or first + count > beats:
            raise ValueError(f"{place} error beats {first}+{count} outside the buffer's {beats}")
        failed |= set(range(first, first + count))
    return sorted(failed)


def ranges(addr, beats):
    """[lo, hi) byte ranges of runs of consecutive beat indices."""
    out = []
    for b in beats:
        lo = addr + BEAT * b
        if out and out[-1][1] == lo:
            out[-1][1] = lo + BEAT
        else:
            out.append([lo, lo + BEAT])
    return out


def pilot_entries(spec, settings, y_stream, list_rng):
    """(VECTOR, codes) of every list entry: the pilot places drawn into y in ascending order,
    with the extra entries of pilot_list put in at their positions."""
    entries = []
    for v, beat in enumerate(y_stream):
        codes = pilot.codes_of(beat.tuser, ENTRY_VALUES)
        if codes is not None:
            entries.append((v, codes))
    for position, vector in sorted(spec.get("pilot_list", {}).get("extra", [])):
        if not 0 <= position <= len(entries):
            raise ValueError(f"extra pilot entry at position {position} of a list of {len(entries)}")
        codes = [int(c) for c in list_rng.integers(0, 16, ENTRY_VALUES)]
        entries.insert(position, (number(vector) % (1 << 32), codes))
    return entries


def taken_entries(entries, vectors, first_failed_beat):
    """The entries that the DMA takes by the list's rules, by vector, and whether it skipped one.

    An error response on a list beat ends the list at the first entry of that beat, and no
    entry from there on is looked at."""
    end = len(entries) if first_failed_beat is None else min(len(entries), first_failed_beat * BEAT // ENTRY)
    taken = {}
    skipped = False
    last = None
    for vector, codes in entries[:end]:
        if vector < vectors and (last is None or vector > last):
            taken[vector] = codes
            last = vector
        else:
            skipped = True
    return taken, skipped


def list_memory(addr, entries, beats, list_rng):
    """Beats of a pilot list. Bits 63:48 of each entry and the bytes after the last entry
    are random, because the DMA must ignore them."""
    data = bytearray(list_rng.bytes(BEAT * beats))
    for e, (vector, codes) in enumerate(entries):
        word = vector | (sum(code << (4 * j) for j, code in enumerate(codes)) << 32)
        word |= int(list_rng.integers(0, 1 << 16)) << 48
        data[ENTRY * e:ENTRY * (e + 1)] = word.to_bytes(ENTRY, "little")
    return [(addr + BEAT * b, int.from_bytes(data[BEAT * b:BEAT * (b + 1)], "little")) for b in range(beats)]


def job_of(spec, index, rng, junk, alloc, idle, limits, seed=0, original=None, pilot_state=None):
    """One job: its descriptor, memory image, expected records and status word.

    original holds what draw_packet drew for the job that this one repeats. pilot_state carries
    the tracked-symbol count and PILOT_PHASE from job to job.
    """
    settings = gen_top.settings_of(spec)
    settings.n0reg = gen_top.noise_power(spec, settings)[1]
    regs = descriptor_words(settings)
    tones, symbols = settings.tones, settings.symbols
    vectors = tones * symbols
    h_beats = tones
    y_beats = (vectors + 3) // 4
    llr_beats = (vectors + 1) // 2
    prior_beats = (vectors + 1) // 2

    place = spec.get("place", {})
    desc_err = bool(errors_of(spec, "desc"))
    status_err = bool(errors_of(spec, "status"))
    overrides = spec.get("descriptor", {})

    # The pilot list follows y, so a job with pilots takes room for both
    list_count = 0
    if settings.pilot:
        list_count = len(gen_top.pilot_places(spec, settings)) + len(spec.get("pilot_list", {}).get("extra", []))
    elif "pilots" in spec or "pilot_list" in spec:
        raise ValueError(f"job {index}: pilots on a job without PILOT, which has no list")
    list_beats = (ENTRY * list_count + BEAT - 1) // BEAT

    # Buffers; a job that must not move data points into an area the bench never serves
    data_area = alloc["data"] if not desc_err else idle
    addrs = [
        data_area.take(BEAT * h_beats, place.get("h")),
        data_area.take(BEAT * (y_beats + list_beats), place.get("y")),
        (alloc["llr"] if not desc_err else idle).take(RECORD * vectors, place.get("llr")),
    ]

    # A prior buffer only for a job that names one, so that other jobs keep their layout
    has_prior = settings.apriori or "prior_addr" in overrides
    if has_prior:
        addrs.append(data_area.take(BEAT * prior_beats, place.get("prior")))

    # Descriptor overrides, settings first and then addresses
    names = ["mode", "qam", "n0", "size", "rank_thresh"]
    for n, name in enumerate(names):
        if name in overrides:
            regs[n] = number(overrides[name]) & 0xFFFFFFFF
    for n, name in enumerate(["h_addr", "y_addr", "llr_addr", "prior_addr"][:len(addrs)]):
        if name in overrides:
            value = overrides[name]
            if value == "misaligned":
                addrs[n] += 32
            elif value == "high":
                addrs[n] |= 1 << (40 + int(junk.integers(0, 24)))
            else:
                addrs[n] = number(value)

    # A job without PILOT keeps random bytes at PILOT_COUNT, which it must ignore
    desc = bytearray(junk.bytes(64))
    for offset, value in zip((DESC_H_ADDR, DESC_Y_ADDR, DESC_LLR_ADDR, DESC_PRIOR_ADDR), addrs):
        put(desc, offset, value, 8)
    for offset, value in zip((DESC_MODE, DESC_QAM, DESC_N0, DESC_SIZE, DESC_RANK_THRESH), regs):
        put(desc, offset, value, 4)
    if settings.pilot or "pilot_count" in overrides:
        put(desc, DESC_PILOT_COUNT, number(overrides.get("pilot_count", list_count)), 4)
    pilot_count = int.from_bytes(desc[DESC_PILOT_COUNT:DESC_PILOT_COUNT + 4], "little")
    bad = illegal(regs, addrs, limits, pilot_count)

    job = {
        "index": index, "desc": desc, "kind": 0, "status": STATUS_DONE, "records": [],
        "h": (addrs[0], h_beats), "y": (addrs[1], y_beats), "llr": addrs[2],
        "prior": (0, 0),
        "memory": [], "errors": [], "counts": None, "legal": not bad,
        "tones": tones, "symbols": symbols, "drawn": None, "agree": [],
        "list": (0, 0), "phases": None, "estimates": [], "result": None, "auto": settings.auto,
    }
    if desc_err:
        job["kind"] |= KIND_DESC_ERR
        job["status"] |= STATUS_DESC_ERR
    if status_err:
        job["kind"] |= KIND_STATUS_ERR
    if desc_err:
        return job
    if bad:
        job["status"] |= STATUS_ILLEGAL
        return job
    if descriptor_settings(regs, 4) != settings:
        raise ValueError(f"job {index}: descriptor overrides change the settings of a legal job")

    # Channels, received vectors and priors of a legal job, drawn as build S draws them
    if settings.pilot and pilot_count != list_count:
        raise ValueError(f"job {index}: a legal job's pilot count must be its list's")
    pilot_rng = gen_top.pilot_rng_of(seed, index) if "pilots" in spec else None
    drawn = gen_top.draw_packet(spec, rng, limits, gen_top.prior_rngs(seed, index), original, pilot_rng)
    settings, h_stream, y_stream = drawn[:3]
    job["drawn"] = drawn[6]
    job["kind"] |= KIND_DATA
    if settings.apriori:
        job["prior"] = (addrs[3], prior_beats)

    h_mem = [h_stream[2 * t].tdata | (h_stream[2 * t + 1].tdata << 256) for t in range(tones)]
    y_vec = [b.tdata for b in y_stream]
    y_vec += [int.from_bytes(junk.bytes(16), "little") for _ in range(4 * y_beats - vectors)]
    y_mem = [sum(y_vec[4 * b + i] << (128 * i) for i in range(4)) for b in range(y_beats)]
    job["memory"] = [(addrs[0] + BEAT * t, h_mem[t]) for t in range(tones)]
    job["memory"] += [(addrs[1] + BEAT * b, y_mem[b]) for b in range(y_beats)]

    # Failed read beats reach the core as zeros
    h_failed = beat_errors(spec, "h", h_beats)
    y_failed = beat_errors(spec, "y", y_beats)
    for t in h_failed:
        h_mem[t] = 0
    for b in y_failed:
        y_mem[b] = 0
    for lo, hi in ranges(addrs[0], h_failed) + ranges(addrs[1], y_failed):
        job["errors"].append(("r", lo, hi))
    if h_failed:
        job["status"] |= STATUS_H_ERR
    if y_failed:
        job["status"] |= STATUS_Y_ERR

    # Prior records, two a beat, and the ignored high half of an odd job's last beat
    prior_in = []
    if settings.apriori:
        records = [b.tdata for b in drawn[5]]
        records += [int.from_bytes(junk.bytes(RECORD), "little") for _ in range(2 * prior_beats - vectors)]
        prior_mem = [records[2 * b] | (records[2 * b + 1] << 256) for b in range(prior_beats)]
        job["memory"] += [(addrs[3] + BEAT * b, prior_mem[b]) for b in range(prior_beats)]
        prior_failed = beat_errors(spec, "prior", prior_beats)
        for b in prior_failed:
            prior_mem[b] = 0
        for lo, hi in ranges(addrs[3], prior_failed):
            job["errors"].append(("r", lo, hi))
        if prior_failed:
            job["status"] |= STATUS_PRIOR_ERR
        job["status"] |= STATUS_EXTR
        for v in range(vectors):
            word = (prior_mem[v // 2] >> (256 * (v % 2))) & ((1 << 256) - 1)
            prior_in.append(framing.Beat(word, framing.y_index(tones, v), int(v == vectors - 1)))
    elif errors_of(spec, "prior"):
        raise ValueError(f"job {index}: prior read errors on a job without APRIORI")

    # Pilot list and the marks that the DMA puts on y from it
    marks = {}
    if list_count:
        list_rng = np.random.default_rng([int(seed) % (1 << 64), LIST_SEED_TAG, index])
        entries = pilot_entries(spec, settings, y_stream, list_rng)
        list_addr = addrs[1] + BEAT * y_beats
        job["list"] = (list_addr, list_beats)
        job["memory"] += list_memory(list_addr, entries, list_beats, list_rng)
        list_failed = beat_errors(spec, "pilot", list_beats)
        for lo, hi in ranges(list_addr, list_failed):
            job["errors"].append(("r", lo, hi))
        marks, skipped = taken_entries(entries, vectors, list_failed[0] if list_failed else None)
        if list_failed:
            job["status"] |= STATUS_LIST_ERR
        if skipped:
            job["status"] |= STATUS_PILOT_ERR
    elif errors_of(spec, "pilot"):
        raise ValueError(f"job {index}: pilot list read errors on a job without a list")

    mask256 = (1 << 256) - 1
    mask128 = (1 << 128) - 1
    h_in = []
    for t in range(tones):
        h_in.append(framing.Beat(h_mem[t] & mask256, t, 0))
        h_in.append(framing.Beat(h_mem[t] >> 256, t, int(t == tones - 1)))
    y_in = []
    for v in range(vectors):
        word = (y_mem[v // 4] >> (128 * (v % 4))) & mask128
        codes = marks.get(v)
        if codes is not None:
            codes = codes + [0] * (ant_w(limits[0]) - len(codes))
            tuser = pilot.tuser_of(v % tones, v // tones, codes)
        else:
            tuser = framing.y_index(tones, v)
        y_in.append(framing.Beat(word, tuser, int(v == vectors - 1)))
    if settings.pilot:
        if pilot_state is None:
            raise ValueError("a PILOT job needs the pilot state of the jobs before it")
        result = gen_top.run_tracked([settings], h_in, y_in, prior_in, False, limits[0], pilot_state,
                                     kmax=limits[2])[0]
        job["phases"] = list(pilot_state.phase_regs)
        for update in result.pilot or []:
            for k, theta in enumerate(update["estimate"]):
                if theta is not None:
                    job["estimates"].append((update["symbol"], k, theta & 0xFFFF))
    else:
        result = top.run([settings], h_in, y_in, n_ant=limits[0], prior_stream=prior_in, kmax=limits[2])[0]

    # A failed LLR burst leaves its records unwritten
    llr_failed = set()
    for b in beat_errors(spec, "llr", llr_beats):
        for first, count in bursts(addrs[2], llr_beats):
            if first <= b < first + count:
                llr_failed |= set(range(first, first + count))
    for lo, hi in ranges(addrs[2], sorted(llr_failed)):
        job["errors"].append(("w", lo, hi))
    if llr_failed:
        job["status"] |= STATUS_LLR_ERR

    flags = 0
    for v, vector in enumerate(result.vectors):
        for name, bit in FLAG_BITS.items():
            if vector.flags[name]:
                flags |= 1 << bit
        if vector.flags["pilot"]:
            flags |= STATUS_PILOT
        job["records"].append((addrs[2] + RECORD * v, vector.tdata, int(v // 2 not in llr_failed)))
        job["agree"].append(vector.agree)
    job["status"] |= flags | (vectors << 32)
    job["counts"] = result.counts(kauto=True)
    job["result"] = result
    return job


def write_pilot_files(out_dir, jobs):
    """The list of every job that reads one, and PILOT_PHASE after every PILOT job that moves
    data, with the streams it updated and each estimate it made."""
    with open(os.path.join(out_dir, "pilots.txt"), "w") as f:
        for job in jobs:
            if job["list"][1]:
                f.write(f"{job['index']:x} {job['list'][0] % ADDR_LIMIT:010x} {job['list'][1]:08x}\n")
    with open(os.path.join(out_dir, "phases.txt"), "w") as f:
        for job in jobs:
            if job["phases"] is not None:
                touched = 0
                for _, k, _ in job["estimates"]:
                    touched |= 1 << k
                f.write(f"{job['index']} {touched:02x} " + " ".join(f"{v & 0xFFFF:04x}" for v in job["phases"]) + "\n")
    with open(os.path.join(out_dir, "estimates.txt"), "w") as f:
        for job in jobs:
            for symbol, k, theta in job["estimates"]:
                f.write(f"{job['index']} {symbol} {k} {theta:04x}\n")


def write_kauto_files(out_dir, jobs, kmax):
    """Per job that moves data its derived terms, cut and cumulative counts, and per tone its
    code and K, in the formats of gen_top."""
    with open(os.path.join(out_dir, "cuts.txt"), "w") as f:
        for job in jobs:
            res = job["result"]
            if res is not None:
                counts = " ".join(f"{c:03x}" for c in res.cumulative[1:])
                f.write(f"{job['index']} {int(res.settings.auto)} {res.l_n0:02x} {res.limit:03x} {res.cut:02x} "
                        f"{counts}\n")
    with open(os.path.join(out_dir, "codes.txt"), "w") as f:
        for job in jobs:
            res = job["result"]
            for t, tone in enumerate(res.tones if res is not None else []):
                flags = int(tone.zero_h) | (int(tone.rank_def) << 1)
                f.write(f"{job['index']} {t:03x} {tone.code:02x} {gen_top.tone_k(res, tone, kmax)} {flags}\n")


def generate(case, out_dir):
    check_keys(case)
    seed = gen_top.seed_of(case.get("seed", case.get("name", 1)))
    rng = np.random.default_rng(seed)
    junk = np.random.default_rng(seed ^ 0x5A17)
    limits = gen_top.BUILDS[case.get("build", "full")]
    ring = case.get("ring", {})
    layout = case.get("layout", {})
    ring_base = number(ring.get("base", "0x3c80000000"))
    slots = number(ring.get("slots", 16))
    start = number(ring.get("start", 0))
    if ring_base % BEAT or not 1 <= slots <= 4096 or not 0 <= start < slots:
        raise ValueError("ring base, slots or start out of range")
    if ring_base + BEAT * slots > ADDR_LIMIT:
        raise ValueError("ring runs past the address space")

    spread = number(layout.get("spread", 2))
    alloc = {
        "data": Allocator(number(layout.get("data", "0x5100000000")), junk, spread),
        "llr": Allocator(number(layout.get("llr", "0x7e00000000")), junk, spread),
    }
    idle = Allocator(number(layout.get("idle", "0x9900000000")), junk, 0)

    listed = expand_jobs(case, junk, limits, seed)
    specs = gen_top.repeated(listed)
    jobs = []
    state = pilot.State(limits[0])
    for n, spec in enumerate(specs):
        original = None
        if "repeat_of" in listed[n]:
            original = jobs[listed[n]["repeat_of"]]["drawn"]
            if original is None:
                raise ValueError(f"job {n} repeats job {listed[n]['repeat_of']}, which moves no data")
        jobs.append(job_of(spec, n, rng, junk, alloc, idle, limits, seed, original, state))

    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "ring.txt"), "w") as f:
        f.write(f"{ring_base:010x} {slots:x} {start:x}\n")
    with open(os.path.join(out_dir, "jobs.txt"), "w") as f:
        for job in jobs:
            desc = int.from_bytes(job["desc"], "little")
            f.write(f"{desc:0128x} {job['status']:016x} {job['kind']:02x} {len(job['records']):08x}"
                    f" {job['h'][0] % ADDR_LIMIT:010x} {job['h'][1]:08x}"
                    f" {job['y'][0] % ADDR_LIMIT:010x} {job['y'][1]:08x}"
                    f" {job['llr'] % ADDR_LIMIT:010x}\n")
    with open(os.path.join(out_dir, "priors.txt"), "w") as f:
        for job in jobs:
            f.write(f"{job['index']:x} {job['prior'][0] % ADDR_LIMIT:010x} {job['prior'][1]:08x}\n")
    with open(os.path.join(out_dir, "errors.txt"), "w") as f:
        for job in jobs:
            for channel, lo, hi in job["errors"]:
                f.write(f"{job['index']:x} {channel} {lo:010x} {hi:010x}\n")
    with open(os.path.join(out_dir, "mem.hex"), "w") as f:
        for job in jobs:
            for addr, data in job["memory"]:
                f.write(f"{addr:010x} {data:0128x}\n")
    with open(os.path.join(out_dir, "llr.hex"), "w") as f:
        for job in jobs:
            for addr, data, written in job["records"]:
                f.write(f"{job['index']:x} {addr:010x} {data:064x} {written:x}\n")
    # Record bytes of bits that no path has at 1, then at 0, for the agreement check of DR19
    with open(os.path.join(out_dir, "agree.txt"), "w") as f:
        for job in jobs:
            for zero, one in job["agree"]:
                f.write(f"{zero:08x} {one:08x}\n")
    write_pilot_files(out_dir, jobs)

    # The per-tone K files and counter columns only in a case with AUTO jobs, so other cases
    # keep their files
    kauto = any(job["auto"] for job in jobs)
    if kauto:
        write_kauto_files(out_dir, jobs, limits[2])
    with open(os.path.join(out_dir, "summary.txt"), "w") as f:
        names = ["vectors", "rank_def_tones", "zsat", "ped_sat", "llr_clip", "perr"] + (["k4", "k16"] if kauto else [])
        f.write("job legal kind tones symbols " + " ".join(names) + "\n")
        for job in jobs:
            counts = job["counts"] or {name: 0 for name in names}
            f.write(f"{job['index']} {int(job['legal'])} {job['kind']} {job['tones']} {job['symbols']} "
                    + " ".join(str(counts[name]) for name in names) + "\n")
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, help="case file (JSON)")
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args()
    with open(args.case) as f:
        case = json.load(f)
    jobs = generate(case, args.out)
    records = sum(len(job["records"]) for job in jobs)
    print(f"{args.case}: {len(jobs)} jobs, {records} LLR records written to {args.out}")


if __name__ == "__main__":
    main()
