#!/usr/bin/env python3
"""Vectors and expected LLRs for the LLR unit testbench.

Priors enter the expected values by the extrinsic rule of the specification,
computed here from its text while the bit-true model has no priors."""

import argparse
import os
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from ankmodel import kbest as model_kbest  # noqa: E402
from ankmodel import llr as model_llr  # noqa: E402

PED_MAX = (1 << 20) - 1
REG_X_MAX = (1 << 28) - 1
PEDC_BITS = 24
COL_SCALE_SQ = [32768, 6554, 1560, 386]
K_OF_MODE = {0: 4, 1: 8, 2: 16}

# Antennas of the bench, which sizes every stream list of the vector file
N_ANT = 4

# IEEE 802.11 OFDM PHY modulation mapping, bits b0.. of one dimension per level
LABELS_80211 = {
    0: {-1: "0", 1: "1"},
    1: {-3: "00", -1: "01", 1: "11", 3: "10"},
    2: {-7: "000", -5: "001", -3: "011", -1: "010",
        1: "110", 3: "111", 5: "101", 7: "100"},
    3: {-15: "0000", -13: "0001", -11: "0011", -9: "0010",
        -7: "0110", -5: "0111", -3: "0101", -1: "0100",
        1: "1100", 3: "1101", 5: "1111", 7: "1110",
        9: "1010", 11: "1011", 13: "1001", 15: "1000"},
}


# 3GPP TS 38.211 section 5.1, real part of d(i) from the bits of one dimension
def level_38211(qam, c):
    def s(x):
        return 1 - 2 * x
    if qam == 0:
        return s(c[0])
    if qam == 1:
        return s(c[0]) * (2 - s(c[1]))
    if qam == 2:
        return s(c[0]) * (4 - s(c[1]) * (2 - s(c[2])))
    return s(c[0]) * (8 - s(c[1]) * (4 - s(c[2]) * (2 - s(c[3]))))


def table_38211(qam):
    q = qam + 1
    table = {}
    for code in range(1 << q):
        bits = [(code >> (q - 1 - i)) & 1 for i in range(q)]
        table[level_38211(qam, bits)] = "".join(str(b) for b in bits)
    return table


LABELS_38211 = {qam: table_38211(qam) for qam in range(4)}


def rnd(v, n):
    if n > 0:
        return (v + (1 << (n - 1))) >> n
    return v << (-n)


def sat(v, w):
    lo = -(1 << (w - 1))
    hi = (1 << (w - 1)) - 1
    return max(lo, min(hi, v))


def derive(n0reg):
    if n0reg == 0:
        return 65535, -16, 1, 0
    lz = n0reg.bit_length() - 1
    inv_exp = lz - 15
    nm = n0reg >> inv_exp if inv_exp >= 0 else n0reg << (-inv_exp)
    root = 0
    for bit in range(15, -1, -1):
        trial = root | (1 << bit)
        if trial * trial <= n0reg:
            root = trial
    return (2**31 - 1) // nm, inv_exp, 0, root


def levels(qam):
    return 2 << qam


def expected(ctx, vec):
    """Expected LLRs and flags of one vector, extrinsic when it has priors."""
    n = vec["nstreams"]
    prior = vec["prior"]
    perm = vec["perm"]
    e_t = vec["e_t"]
    inv_mant, inv_exp, n0_zero, _ = derive(ctx["n0"])
    x2 = {}
    for j in range(n):
        p = ctx["n0"] * COL_SCALE_SQ[ctx["qam"][j]]
        x2[j] = min(rnd(p, 26 - 2 * e_t), REG_X_MAX)

    # stream j: row m with perm[m] = j, pair p = n - m, I at stage 2p-1, Q at 2p
    row_of = {perm[m]: m for m in range(n)}
    paths = []
    for path in vec["paths"]:
        if not path["valid"]:
            continue
        sym = {}
        for j in range(n):
            p = n - row_of[j]
            big_l = levels(ctx["qam"][j])
            sym[j] = tuple(2 * path["hist"][2 * p - 2 + d] - (big_l - 1) for d in range(2))
        t = sum((sym[j][0] ** 2 + sym[j][1] ** 2) * x2[j] for j in range(n))
        paths.append((sat(path["ped"] - rnd(t, 8), PEDC_BITS), sym))

    table = LABELS_38211 if ctx["std"] else LABELS_80211
    clip = ctx["clip"]
    llr = [[[0] * 4 for _ in range(2)] for _ in range(N_ANT)]
    any_clip = False
    for j in range(n):
        qam = ctx["qam"][j]
        for d in range(2):
            for b in range(qam + 1):
                m = {0: None, 1: None}
                for pedc, sym in paths:
                    bit = int(table[qam][sym[j][d]][b])
                    if m[bit] is None or pedc < m[bit]:
                        m[bit] = pedc
                if m[1] is None:
                    value = clip
                elif m[0] is None:
                    value = -clip
                else:
                    # L_E = clamp(L_D - a) with L_D unclamped, infinite for N0_ZERO
                    diff = m[1] - m[0]
                    if n0_zero and diff != 0:
                        value = clip if diff > 0 else -clip
                    else:
                        posterior = 0 if n0_zero else rnd(diff * inv_mant, 11 + inv_exp + 2 * e_t)
                        value = max(-clip, min(clip, posterior - prior[j][d][b]))
                llr[j][d][b] = value
                any_clip = any_clip or abs(value) == clip
    ped_sat = any(p["valid"] and p["ped"] == PED_MAX for p in vec["paths"])
    flags = [vec["perr"], int(any_clip), int(ped_sat), vec["zsat"], vec["rank"], vec["apriori"]]
    return llr, flags


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.ctx = {0: None, 1: None}
        self.bank = 1
        self.count = 0
        self.stats = {"llr": 0, "clipped": 0, "zero": 0, "prior": 0}

    def packet(self, nstreams, qam, n0, std, clip, kmode=1):
        assert len(qam) == N_ANT, "one constellation per antenna"
        self.bank ^= 1
        ctx = {"nstreams": nstreams, "qam": list(qam), "n0": n0, "std": std,
               "clip": clip, "kmode": kmode}
        self.ctx[self.bank] = ctx
        inv_mant, inv_exp, n0_zero, root = derive(n0)
        self.lines.append("C %d %d %s %d %d %d %d %d %d %d %d" % (
            self.bank, nstreams, " ".join(str(x) for x in qam), kmode, n0, std, clip,
            inv_mant, inv_exp, n0_zero, root))
        return ctx

    def vector(self, paths, perm, e_t, kmode, last=0, tone=None, flags=(0, 0, 0), prior=None):
        """A vector with priors [stream][dim][bit] is one of an APRIORI packet.
        Its bytes outside the packet's streams and bits reach the unit as given."""
        ctx = self.ctx[self.bank]
        apriori = int(prior is not None)
        if prior is None:
            prior = [[[0] * 4 for _ in range(2)] for _ in range(N_ANT)]
        k = K_OF_MODE[kmode]
        assert len(paths) <= k and all(0 <= p["ped"] <= PED_MAX for p in paths)
        lanes = 16 if k == 16 else 8
        full = list(paths) + [{"valid": 0, "ped": self.rng.randrange(1 << 20),
                               "hist": [self.rng.randrange(16) for _ in range(2 * N_ANT)]}
                              for _ in range(lanes - len(paths))]
        vec = {"nstreams": ctx["nstreams"], "perm": perm, "e_t": e_t, "paths": full,
               "perr": flags[0], "zsat": flags[1], "rank": flags[2],
               "prior": prior, "apriori": apriori}
        llr, out_flags = expected(ctx, vec)
        tone = self.count % 1024 if tone is None else tone
        self.lines.append("V %d %d %d %d %d %s %d %d %d %d %d %d" % (
            tone, self.count % 4096, last, ctx["nstreams"], kmode,
            " ".join(str(x) for x in perm), e_t, flags[2], flags[1], flags[0], lanes, apriori))
        for p in full:
            hist = sum(h << (4 * s) for s, h in enumerate(p["hist"]))
            self.lines.append("P %d %d %0*x %d" % (p["valid"], p["ped"], 2 * N_ANT, hist,
                                                   self.rng.randrange(1 << 24)))
        self.lines.append("A %s" % " ".join(
            str(prior[j][d][b]) for j in range(N_ANT) for d in range(2) for b in range(4)))
        flat = [llr[j][d][b] for j in range(N_ANT) for d in range(2) for b in range(4)]
        self.lines.append("E %s %s" % (" ".join(str(v) for v in flat),
                                       " ".join(str(f) for f in out_flags)))
        for j in range(ctx["nstreams"]):
            for d in range(2):
                for b in range(ctx["qam"][j] + 1):
                    self.stats["llr"] += 1
                    v = llr[j][d][b]
                    self.stats["clipped"] += abs(v) == ctx["clip"]
                    self.stats["zero"] += v == 0
                    self.stats["prior"] += apriori
        self.count += 1
        return llr

    def gap(self, cycles):
        self.lines.append("G %d" % cycles)

    def reset(self, cycles):
        self.lines.append("R %d" % cycles)


def random_perm(rng, n):
    active = list(range(n))
    rng.shuffle(active)
    return active + list(range(n, N_ANT))


def random_path(rng, ctx, perm, ped):
    n = ctx["nstreams"]
    hist = [0] * (2 * N_ANT)
    for m in range(n):
        p = n - m
        big_l = levels(ctx["qam"][perm[m]])
        hist[2 * p - 2] = rng.randrange(big_l)
        hist[2 * p - 1] = rng.randrange(big_l)
    return {"valid": 1, "ped": ped, "hist": hist}


def pick_scale(rng):
    """e_t and N0 with one LLR step of a few to a few thousand PED units."""
    e_t = rng.randrange(6, 17)
    unit = 1 << rng.randrange(0, 12)
    n0 = max(1, (unit << 20) >> (2 * e_t))
    n0 = max(1, n0 + rng.randrange(-n0 // 4, n0 // 4 + 1))
    return e_t, n0, unit


def random_list(rng, ctx, perm, k, unit, valid=None):
    valid = k if valid is None else valid
    peds = sorted(min(PED_MAX, rng.randrange(0, 160 * unit + 1)) for _ in range(valid))
    return [random_path(rng, ctx, perm, ped) for ped in peds]


def case_labels(w, rng):
    for std in (0, 1):
        for qam in range(4):
            e_t, n0, unit = pick_scale(rng)
            ctx = w.packet(4, [qam] * 4, n0, std, rng.randrange(60, 128))
            for i in range(24):
                perm = random_perm(rng, 4)
                w.vector(random_list(rng, ctx, perm, 8, unit), perm, e_t, 1, last=int(i == 23))


def case_mixed(w, rng, count):
    for _ in range(count):
        n = rng.randrange(1, 5)
        qam = [rng.randrange(4) for _ in range(4)]
        e_t, n0, unit = pick_scale(rng)
        ctx = w.packet(n, qam, n0, rng.randrange(2), rng.randrange(1, 128))
        for i in range(12):
            kmode = rng.randrange(3)
            k = K_OF_MODE[kmode]
            perm = random_perm(rng, n)
            valid = k if rng.random() < 0.8 else rng.randrange(1, k + 1)
            flags = (rng.randrange(2), rng.randrange(2), rng.randrange(2))
            w.vector(random_list(rng, ctx, perm, k, unit, valid), perm, e_t, kmode,
                     last=int(i == 11), flags=flags)
        if rng.random() < 0.3:
            w.gap(rng.randrange(1, 12))


def case_missing(w, rng):
    for qam in range(4):
        e_t, n0, unit = pick_scale(rng)
        ctx = w.packet(4, [qam, 3 - qam, qam, 1], n0, qam % 2, 100)
        for i in range(10):
            perm = random_perm(rng, 4)
            if i < 3:
                paths = random_list(rng, ctx, perm, 8, unit, valid=i)
            else:
                # every path shares its levels on all but one stage
                base = random_path(rng, ctx, perm, 0)
                paths = []
                for ped in sorted(rng.randrange(0, 160 * unit) for _ in range(8)):
                    path = {"valid": 1, "ped": ped, "hist": list(base["hist"])}
                    stage = i % 8
                    row = 4 - (stage // 2 + 1)
                    path["hist"][stage] = rng.randrange(levels(ctx["qam"][perm[row]]))
                    paths.append(path)
            w.vector(paths, perm, e_t, 1, last=int(i == 9))


def case_saturation(w, rng):
    # LLR clip at both ends: tiny N0 and wide metric gaps
    ctx = w.packet(4, [0, 1, 2, 3], 1, 0, 127)
    for i in range(8):
        perm = random_perm(rng, 4)
        w.vector(random_list(rng, ctx, perm, 8, 1 << 12), perm, 6, 1, last=int(i == 7))
    ctx = w.packet(4, [3, 3, 3, 3], 3, 1, 1)
    for i in range(8):
        perm = random_perm(rng, 4)
        w.vector(random_list(rng, ctx, perm, 8, 64), perm, 10, 1, last=int(i == 7))
    # huge N0 and tone exponent: X2 and PEDC saturate, PEDs at their maximum
    ctx = w.packet(4, [3, 2, 3, 2], 0xFFFFFFFF, 0, 90)
    for i in range(8):
        perm = random_perm(rng, 4)
        paths = random_list(rng, ctx, perm, 8, 1 << 13)
        for p in paths[4 + i % 4:]:
            p["ped"] = PED_MAX
        w.vector(paths, perm, 30 - i % 3, 1, last=int(i == 7))
    # X2 on both sides of its limit, with paths whose metric survives it
    for n0 in (2, 3, 5):
        ctx = w.packet(1, [1, 0, 0, 0], n0, 0, 127)
        for i in range(6):
            paths = []
            for ped in sorted(rng.randrange(0, PED_MAX) for _ in range(8)):
                level_i = rng.choice([0, 3]) if rng.random() < 0.5 else rng.choice([1, 2])
                level_q = rng.choice([1, 2]) if level_i in (1, 2) else rng.randrange(4)
                paths.append({"valid": 1, "ped": ped, "hist": [level_i, level_q] + [0] * 6})
            w.vector(paths, [0, 1, 2, 3], 20, 1, last=int(i == 5))
    # exponent extremes at both ends
    for n0, e_t in ((1, -4), (0xFFFFFFFF, -4), (1, 30), (0x8000, 30), (0x12345, 0)):
        ctx = w.packet(3, [1, 2, 3, 0], n0, rng.randrange(2), 77)
        for i in range(6):
            perm = random_perm(rng, 3)
            w.vector(random_list(rng, ctx, perm, 8, 1 << rng.randrange(20)), perm, e_t, 1,
                     last=int(i == 5))


def case_n0_zero(w, rng):
    for std in (0, 1):
        ctx = w.packet(4, [2, 1, 3, 0], 0, std, 50)
        for i in range(12):
            perm = random_perm(rng, 4)
            kmode = rng.randrange(3) if i > 5 else 1
            paths = random_list(rng, ctx, perm, K_OF_MODE[kmode], 4)
            if i % 3 == 0:
                for p in paths[1:3]:
                    p["ped"] = paths[0]["ped"]
            w.vector(paths, perm, rng.randrange(-4, 31), kmode, last=int(i == 11))


def case_permuted(w, rng):
    # distinct constellations per stream expose any mapping error
    e_t, n0, unit = pick_scale(rng)
    for std in (0, 1):
        ctx = w.packet(4, [0, 1, 2, 3], n0, std, 127)
        for i in range(8):
            perm = [2, 3, 0, 1] if i < 4 else random_perm(rng, 4)
            w.vector(random_list(rng, ctx, perm, 8, unit), perm, e_t, 1, last=int(i == 7))
    ctx = w.packet(3, [3, 0, 1, 2], n0, 0, 127)
    for i in range(4):
        w.vector(random_list(rng, ctx, [1, 2, 0, 3], 8, unit), [1, 2, 0, 3], e_t, 1,
                 last=int(i == 3))


def case_review(w, rng):
    """Four 16-QAM streams whose columns nearly cancel; the two leading
    hypotheses differ only by I levels all +3 (A) or all +1 (B). The metric
    favours A by a small margin, while the regularization term makes A's PED
    the larger one. The LLR must follow the metric."""
    e_t = 10
    n0 = 8000
    unit = (n0 << (2 * e_t)) >> 20
    ctx = w.packet(4, [1, 1, 1, 1], n0, 0, 127)
    x2 = min(rnd(n0 * COL_SCALE_SQ[1], 26 - 2 * e_t), REG_X_MAX)
    perm = [0, 1, 2, 3]

    def mmse(hist):
        return sum(((2 * hist[2 * p - 2] - 3) ** 2 + (2 * hist[2 * p - 1] - 3) ** 2) * x2
                   for p in range(1, 5))

    for i in range(6):
        q_idx = [rng.randrange(4) for _ in range(4)]
        hist_a = [0] * 8
        hist_b = [0] * 8
        for p in range(1, 5):
            hist_a[2 * p - 2] = 3
            hist_b[2 * p - 2] = 2
            hist_a[2 * p - 1] = q_idx[p - 1]
            hist_b[2 * p - 1] = q_idx[p - 1]
        base = 5000 + 100 * i
        margin = (i + 1) * 2 * unit
        ped_a = base + rnd(mmse(hist_a), 8)
        ped_b = base + margin + rnd(mmse(hist_b), 8)
        assert ped_a > ped_b, "regularization must dominate the raw PEDs"
        paths = [{"valid": 1, "ped": ped_b, "hist": hist_b},
                 {"valid": 1, "ped": ped_a, "hist": hist_a}]
        # every other hypothesis has a metric above both
        for _ in range(6):
            other = random_path(rng, ctx, perm, 0)
            other["ped"] = base + margin + rng.randrange(1, 4 * unit) + rnd(mmse(other["hist"]), 8)
            paths.append(other)
        paths.sort(key=lambda path: path["ped"])
        w.vector(paths, perm, e_t, 1, last=int(i == 5))
        # the I LSB of every stream separates A (label 10) from B (label 11)
        llr_line = w.lines[-1].split()[1:33]
        for j in range(4):
            assert int(llr_line[j * 8 + 1]) > 0, "review case: LLR must follow the metric"


def case_k16(w, rng):
    for std in (0, 1):
        e_t, n0, unit = pick_scale(rng)
        ctx = w.packet(4, [2, 3, 1, 2], n0, std, 120, kmode=2)
        for i in range(16):
            perm = random_perm(rng, 4)
            paths = random_list(rng, ctx, perm, 16, unit)
            if i % 2:
                # the best hypotheses of some bits only in the second half
                paths = paths[8:] + paths[:8]
            w.vector(paths, perm, e_t, 2, last=int(i == 15))
    # modes back to back at full rate
    e_t, n0, unit = pick_scale(rng)
    ctx = w.packet(4, [1, 3, 0, 2], n0, 1, 110)
    for i, kmode in enumerate([1, 2, 0, 2, 2, 1, 0, 0, 2, 1, 2, 0]):
        perm = random_perm(rng, 4)
        k = K_OF_MODE[kmode]
        w.vector(random_list(rng, ctx, perm, k, unit), perm, e_t, kmode, last=int(i == 11))


def case_reset(w, rng):
    e_t, n0, unit = pick_scale(rng)
    ctx = w.packet(4, [3, 2, 1, 0], n0, 0, 100)
    for i in range(12):
        perm = random_perm(rng, 4)
        if i == 6:
            w.reset(3)
        kmode = rng.randrange(3)
        w.vector(random_list(rng, ctx, perm, K_OF_MODE[kmode], unit), perm, e_t, kmode,
                 last=int(i == 11))


def case8_labels(w, rng):
    for std in (0, 1):
        for qam in range(4):
            e_t, n0, unit = pick_scale(rng)
            ctx = w.packet(8, [qam] * 8, n0, std, rng.randrange(60, 128))
            for i in range(8):
                perm = random_perm(rng, 8)
                w.vector(random_list(rng, ctx, perm, 8, unit), perm, e_t, 1, last=int(i == 7))


def case8_permuted(w, rng):
    # distinct constellations per stream expose any mapping error
    e_t, n0, unit = pick_scale(rng)
    for n, qam in ((8, [0, 1, 2, 3, 3, 2, 1, 0]), (7, [3, 0, 2, 1, 0, 3, 1, 0]),
                   (5, [1, 3, 0, 2, 3, 0, 0, 0])):
        for std in (0, 1):
            ctx = w.packet(n, qam, n0, std, 127)
            for i in range(8):
                perm = list(range(n - 1, -1, -1)) + list(range(n, 8)) if i < 2 \
                    else random_perm(rng, n)
                w.vector(random_list(rng, ctx, perm, 8, unit), perm, e_t, 1, last=int(i == 7))


def case8_missing(w, rng):
    # every path shares its levels on all but one stage, for each of the 16 stages
    for qam in range(4):
        e_t, n0, unit = pick_scale(rng)
        ctx = w.packet(8, [qam, 3 - qam, qam, 1, 2, 3 - qam, 0, qam], n0, qam % 2, 100)
        for i in range(16):
            perm = random_perm(rng, 8)
            base = random_path(rng, ctx, perm, 0)
            paths = []
            for ped in sorted(rng.randrange(0, 160 * unit) for _ in range(8)):
                path = {"valid": 1, "ped": ped, "hist": list(base["hist"])}
                row = 8 - (i // 2 + 1)
                path["hist"][i] = rng.randrange(levels(ctx["qam"][perm[row]]))
                paths.append(path)
            w.vector(paths, perm, e_t, 1, last=int(i == 15))


def case8_mmse(w, rng):
    """Eight 256-QAM streams whose MMSE term T reaches past 2^39 on some paths,
    the range that needs a third carry bit over four streams. e_t = 13 makes
    X2 = N0 * COL_SCALE_SQ exactly. Such an N0 scales every metric difference
    to below one LLR step, so these vectors check the saturated metrics and
    the flags rather than the carry itself."""
    for target in (1400, 1800, 2056, 2400, 3000, 3600):
        n0 = -(-(1 << 39) // (target * COL_SCALE_SQ[3]))
        ctx = w.packet(8, [3] * 8, n0, rng.randrange(2), 127)
        for i in range(8):
            perm = random_perm(rng, 8)
            paths = []
            for ped in sorted(rng.randrange(0, PED_MAX) for _ in range(8)):
                hist = [rng.choice([0, 1, 2, 13, 14, 15]) for _ in range(16)]
                paths.append({"valid": 1, "ped": ped, "hist": hist})
            w.vector(paths, perm, 13, 1, last=int(i == 7))
    # Paths whose sum of |s|^2 puts T just past 2^39, beside paths with other labels
    for target in (2056, 2064, 2072):
        n0 = -(-(1 << 39) // (target * COL_SCALE_SQ[3]))
        ctx = w.packet(8, [3] * 8, n0, rng.randrange(2), 127)
        for i in range(6):
            perm = random_perm(rng, 8)
            paths = []
            for n, ped in enumerate(sorted(rng.randrange(0, 1 << 16) for _ in range(8))):
                hist = exact_square_sum(rng, target) if n % 3 == i % 3 else \
                    [rng.randrange(16) for _ in range(16)]
                paths.append({"valid": 1, "ped": ped, "hist": hist})
            w.vector(paths, perm, 13, 1, last=int(i == 5))
    # X2 and PEDC saturated, PEDs at their maximum
    ctx = w.packet(8, [3, 2, 3, 2, 1, 0, 3, 3], 0xFFFFFFFF, 0, 90)
    for i in range(8):
        perm = random_perm(rng, 8)
        paths = random_list(rng, ctx, perm, 8, 1 << 13)
        for p in paths[4 + i % 4:]:
            p["ped"] = PED_MAX
        w.vector(paths, perm, 29 - i % 3, 1, last=int(i == 7))
    # exponent extremes at eight antennas
    for n0, e_t in ((1, -3), (0xFFFFFFFF, -3), (1, 29), (0x8000, 29)):
        ctx = w.packet(6, [1, 2, 3, 0, 3, 1, 2, 0], n0, rng.randrange(2), 77)
        for i in range(4):
            perm = random_perm(rng, 6)
            w.vector(random_list(rng, ctx, perm, 8, 1 << rng.randrange(20)), perm, e_t, 1,
                     last=int(i == 3))


def exact_square_sum(rng, target):
    """256-QAM levels of eight streams whose sI^2 + sQ^2 add up to target."""
    pairs = [(i, q) for i in range(16) for q in range(16)]
    while True:
        hist = [rng.randrange(16) for _ in range(14)]
        partial = sum((2 * h - 15) ** 2 for h in hist)
        last = [p for p in pairs if (2 * p[0] - 15) ** 2 + (2 * p[1] - 15) ** 2 == target - partial]
        if last:
            return hist + list(rng.choice(last))


def model_check(w, vec_paths, perm, e_t):
    """The last vector's LLRs and clip flag against the bit-true model."""
    ctx = w.ctx[w.bank]
    n = ctx["nstreams"]
    inv_mant, inv_exp, n0_zero, _ = derive(ctx["n0"])
    paths = [model_kbest.Path(ped=p["ped"], hist=list(p["hist"])) for p in vec_paths if p["valid"]]
    res = model_llr.llr_vector(paths, perm, ctx["qam"], n, e_t, ctx["n0"], inv_mant, inv_exp,
                               n0_zero, ctx["clip"], ctx["std"], n_ant=N_ANT)
    words = w.lines[-1].split()
    flat = [int(v) for v in words[1:1 + 8 * N_ANT]]
    for j in range(n):
        for d, per_bit in enumerate((res.llr_i, res.llr_q)):
            for b in range(ctx["qam"][j] + 1):
                assert flat[(j * 2 + d) * 4 + b] == per_bit[j][b], "LLR differs from the model"
    assert int(words[2 + 8 * N_ANT]) == int(res.llr_clip), "clip flag differs from the model"


def case8_lowest_exponent(w, rng):
    """e_t = -3, which only eight antennas reach. With N0 = 1 (INV_EXP = -15) the
    scaling shift is -10, two below the four-antenna bound, and metric gaps of 0
    and 1 tell a clipped LLR from zero. Then N0 on both sides of the rounding
    points of X2 = rnd(P, 32), with paths near a tie after the MMSE term, so
    that one step of X2 moves LLRs. Every vector is also checked against the
    bit-true model."""
    # Scaling shift -10 and its neighbours, the released -8 among them
    for n0, e_t, n, qam in ((1, -3, 1, [0] * 8), (1, -3, 8, [0] * 8),
                            (1, -3, 8, [0, 1, 2, 3, 3, 2, 1, 0]), (2, -3, 6, [1, 0, 3, 2, 0, 1, 0, 0]),
                            (3, -3, 8, [3] * 8), (1, -2, 8, [2, 0, 1, 3, 0, 0, 2, 1])):
        for clip in (1, 100, 127):
            ctx = w.packet(n, qam, n0, rng.randrange(2), clip)
            for i in range(6):
                kmode = i % 3
                k = K_OF_MODE[kmode]
                perm = random_perm(rng, n)
                base = rng.randrange(0, PED_MAX - (1 << 12))
                paths = [random_path(rng, ctx, perm, base + rng.choice([0, 0, 1, 2, 1 << 12]))
                         for _ in range(k - i // 3)]
                paths.sort(key=lambda path: path["ped"])
                w.vector(paths, perm, e_t, kmode, last=int(i == 5))
                model_check(w, paths, perm, e_t)
    # X2 rounded by 32: P = N0 x COL_SCALE_SQ at k 2^32 + 2^31 and just below
    for n0 in (1 << 30, (1 << 30) - 1, 1 << 28, (1 << 28) - 1, 3 << 30, (3 << 30) - 1, 0xFFFFFFFF):
        qam = [1, 2, 3, 1, 2, 3, 3, 1]
        ctx = w.packet(8, qam, n0, rng.randrange(2), 127)
        x2 = [min(rnd(n0 * COL_SCALE_SQ[q], 32), REG_X_MAX) for q in qam]
        for i in range(8):
            perm = random_perm(rng, 8)
            base = 1 << 14
            paths = []
            for _ in range(8):
                path = random_path(rng, ctx, perm, 0)
                t = 0
                for m in range(8):
                    p = 8 - m
                    big_l = levels(qam[perm[m]])
                    s_i = 2 * path["hist"][2 * p - 2] - (big_l - 1)
                    s_q = 2 * path["hist"][2 * p - 1] - (big_l - 1)
                    t += (s_i * s_i + s_q * s_q) * x2[perm[m]]
                path["ped"] = base + rnd(t, 8) + rng.randrange(0, 1000)
                paths.append(path)
            paths.sort(key=lambda path: path["ped"])
            w.vector(paths, perm, -3, 1, last=int(i == 7))
            model_check(w, paths, perm, -3)


def case8_mixed(w, rng, count):
    for packet in range(count):
        n = 1 + packet % 8
        qam = [rng.randrange(4) for _ in range(8)]
        e_t, n0, unit = pick_scale(rng)
        if packet % 7 == 3:
            n0 = 0
        ctx = w.packet(n, qam, n0, rng.randrange(2), rng.randrange(1, 128))
        for i in range(8):
            kmode = rng.randrange(3)
            k = K_OF_MODE[kmode]
            perm = random_perm(rng, n)
            valid = k if rng.random() < 0.8 else rng.randrange(1, k + 1)
            flags = (rng.randrange(2), rng.randrange(2), rng.randrange(2))
            if packet == count // 2 and i == 4:
                w.reset(3)
            w.vector(random_list(rng, ctx, perm, k, unit, valid), perm, e_t, kmode,
                     last=int(i == 7), flags=flags)
        if rng.random() < 0.3:
            w.gap(rng.randrange(1, 12))


def used_bit(ctx, j, b):
    return j < ctx["nstreams"] and b <= ctx["qam"][j]


def random_prior(rng, ctx, low=-128, high=127, junk=True):
    """Priors of the packet's bits, and random bytes elsewhere when junk is set."""
    prior = [[[0] * 4 for _ in range(2)] for _ in range(N_ANT)]
    for j in range(N_ANT):
        for d in range(2):
            for b in range(4):
                if used_bit(ctx, j, b):
                    prior[j][d][b] = rng.randint(low, high)
                elif junk:
                    prior[j][d][b] = rng.randint(-128, 127)
    return prior


def strong_prior(rng, ctx):
    """Priors at or near full scale of either sign, -128 among them."""
    prior = random_prior(rng, ctx, junk=True)
    for j in range(ctx["nstreams"]):
        for d in range(2):
            for b in range(ctx["qam"][j] + 1):
                prior[j][d][b] = rng.choice([-128, -127, -100, -64, 64, 96, 100, 127])
    return prior


def case_prior_zero(w, rng):
    """Each vector twice, without APRIORI and with zero priors: the same LLRs."""
    for packet in range(8):
        n = 1 + packet % N_ANT
        qam = [rng.randrange(4) for _ in range(N_ANT)]
        e_t, n0, unit = pick_scale(rng)
        if packet == 5:
            n0 = 0
        clip = (1, 16, 31, 63, 100, 127, 7, 64)[packet]
        ctx = w.packet(n, qam, n0, packet % 2, clip)
        for i in range(6):
            kmode = i % 3
            k = K_OF_MODE[kmode]
            perm = random_perm(rng, n)
            paths = random_list(rng, ctx, perm, k, unit, rng.choice([k, k, 1, k // 2]))
            plain = w.vector(paths, perm, e_t, kmode)
            zero = [[[0] * 4 for _ in range(2)] for _ in range(N_ANT)]
            extrinsic = w.vector(paths, perm, e_t, kmode, last=int(i == 5), prior=zero)
            assert plain == extrinsic, "zero priors must give the LLRs of no priors"


def case_prior_random(w, rng, count):
    for packet in range(count):
        n = rng.randrange(1, N_ANT + 1)
        qam = [rng.randrange(4) for _ in range(N_ANT)]
        e_t, n0, unit = pick_scale(rng)
        clip = rng.choice([1, 2, 8, 16, 31, 40, 64, 100, 126, 127, rng.randrange(1, 128)])
        ctx = w.packet(n, qam, n0, rng.randrange(2), clip)
        for i in range(8):
            kmode = rng.randrange(3)
            k = K_OF_MODE[kmode]
            perm = random_perm(rng, n)
            valid = k if rng.random() < 0.8 else rng.randrange(1, k + 1)
            flags = (rng.randrange(2), rng.randrange(2), rng.randrange(2))
            prior = random_prior(rng, ctx) if i % 4 else None
            w.vector(random_list(rng, ctx, perm, k, unit, valid), perm, e_t, kmode,
                     last=int(i == 7), flags=flags, prior=prior)
        if rng.random() < 0.3:
            w.gap(rng.randrange(1, 12))


def case_prior_missing(w, rng):
    """Strong priors where every path agrees on a bit: the bit gets the clip
    level with the sign of the hypothesis present, whatever its prior."""
    for case in range(8):
        qam = [(case + j) % 4 for j in range(N_ANT)]
        e_t, n0, unit = pick_scale(rng)
        clip = (16, 31, 64, 127)[case % 4]
        ctx = w.packet(N_ANT, qam, n0, case % 2, clip, kmode=case % 3)
        for i in range(2 * N_ANT + 2):
            kmode = (case + i) % 3
            k = K_OF_MODE[kmode]
            perm = random_perm(rng, N_ANT)
            if i == 0:
                paths = []
            elif i == 1:
                paths = random_list(rng, ctx, perm, k, unit, valid=1)
            else:
                # every path shares its levels on all but one stage
                stage = i - 2
                base = random_path(rng, ctx, perm, 0)
                paths = []
                for ped in sorted(rng.randrange(0, 160 * unit) for _ in range(k)):
                    path = {"valid": 1, "ped": ped, "hist": list(base["hist"])}
                    row = N_ANT - (stage // 2 + 1)
                    path["hist"][stage] = rng.randrange(levels(ctx["qam"][perm[row]]))
                    paths.append(path)
            w.vector(paths, perm, e_t, kmode, last=int(i == 2 * N_ANT + 1),
                     prior=strong_prior(rng, ctx))


def case_prior_n0_zero(w, rng):
    """N0_ZERO: a nonzero D clips by its sign, a tie gives clamp(-a)."""
    for std in (0, 1):
        for clip in (5, 64, 127):
            ctx = w.packet(N_ANT, [rng.randrange(4) for _ in range(N_ANT)], 0, std, clip)
            for i in range(6):
                perm = random_perm(rng, N_ANT)
                kmode = i % 3
                paths = random_list(rng, ctx, perm, K_OF_MODE[kmode], 1)
                for p in paths[1:]:
                    if rng.random() < 0.5:
                        p["ped"] = paths[0]["ped"]
                paths.sort(key=lambda path: path["ped"])
                prior = strong_prior(rng, ctx) if i % 2 else random_prior(rng, ctx)
                w.vector(paths, perm, rng.randrange(-4, 31), kmode, last=int(i == 5), prior=prior)


def case_prior_bounds(w, rng):
    """One QPSK bit with a set posterior L_D, around the clip levels and past
    +-256, where the unit saturates L_D before it subtracts the prior."""
    e_t = 10
    n0 = (4 << 20) >> (2 * e_t)
    inv_mant, inv_exp, _, _ = derive(n0)
    sh = 11 + inv_exp + 2 * e_t
    posterior_of = {}
    for diff in range(-2400, 2401):
        posterior_of.setdefault(rnd(diff * inv_mant, sh), diff)
    targets = list(range(-270, -240)) + list(range(240, 271)) + list(range(-60, 61, 7))
    for clip in (127, 100, 31):
        ctx = w.packet(N_ANT, [0] * N_ANT, n0, 0, clip)
        perm = list(range(N_ANT))
        for a in (127, -128, 100, -100, 0):
            chosen = [t for t in targets if t in posterior_of]
            chosen += [t for t in (clip + a - 1, clip + a, clip + a + 1, -clip + a - 1, -clip + a,
                                   -clip + a + 1) if t in posterior_of]
            for n, target in enumerate(chosen):
                diff = posterior_of[target]
                # stream 0 sits on row 0, pair N_ANT, whose I level is history slot 2 N_ANT - 2
                zero = random_path(rng, ctx, perm, 5000)
                one = {"valid": 1, "ped": 5000 + diff, "hist": list(zero["hist"])}
                zero["hist"][2 * N_ANT - 2] = 0
                one["hist"][2 * N_ANT - 2] = 1
                paths = sorted([zero, one], key=lambda path: path["ped"])
                prior = random_prior(rng, ctx)
                prior[0][0][0] = a
                llr = w.vector(paths, perm, e_t, 1, last=int(n == len(chosen) - 1), prior=prior)
                assert llr[0][0][0] == max(-clip, min(clip, target - a))


def main(argv=None):
    global N_ANT
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--n-ant", type=int, choices=(4, 8), default=4)
    args = parser.parse_args(argv)
    N_ANT = args.n_ant

    for qam in range(4):
        for level, bits in LABELS_80211[qam].items():
            flipped = "".join("1" if c == "0" else "0" for c in bits)
            assert LABELS_38211[qam][level] == flipped, "typed label tables disagree"

    rng = random.Random(args.seed)
    w = Writer(rng)
    if N_ANT == 4:
        case_labels(w, rng)
        case_permuted(w, rng)
        case_missing(w, rng)
        case_saturation(w, rng)
        case_n0_zero(w, rng)
        case_review(w, rng)
        case_k16(w, rng)
        case_reset(w, rng)
        case_mixed(w, rng, 30)
        case_prior_zero(w, rng)
        case_prior_random(w, rng, 30)
        case_prior_missing(w, rng)
        case_prior_n0_zero(w, rng)
        case_prior_bounds(w, rng)
    else:
        case8_labels(w, rng)
        case8_permuted(w, rng)
        case8_missing(w, rng)
        case8_mmse(w, rng)
        case8_mixed(w, rng, 48)
        case8_lowest_exponent(w, rng)
        case_prior_zero(w, rng)
        case_prior_random(w, rng, 16)
        case_prior_missing(w, rng)
        case_prior_n0_zero(w, rng)
    w.lines.append("X")

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "llr_vectors.txt"), "w") as f:
        f.write("\n".join(w.lines) + "\n")
    s = w.stats
    print("%d vectors, %d LLRs, %d clipped, %d zero, %d extrinsic" % (
        w.count, s["llr"], s["clipped"], s["zero"], s["prior"]))


if __name__ == "__main__":
    main()
