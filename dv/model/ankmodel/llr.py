"""Max-log LLRs over the final list, per stream in stream order."""

from dataclasses import dataclass, field

from .consts import (COL_SCALE_SQ, N_ANT_FULL, PED_MAX, PEDC_W, REG_X_FRAC, REG_X_W, STD_38211, ant_w,
                     bits_per_dim, level_of)
from .fixed import clamp, rnd, sat


def label(idx, qam, std):
    q = bits_per_dim(qam)
    gray = idx ^ (idx >> 1)
    if std == STD_38211:
        gray ^= (1 << q) - 1
    return gray


def label_bits(idx, qam, std):
    """Label of a level index as a list of q bits, bit 0 first (the MSB)."""
    q = bits_per_dim(qam)
    code = label(idx, qam, std)
    return [(code >> (q - 1 - b)) & 1 for b in range(q)]


def mmse_weights(n0reg, qam, nstreams, e_t):
    weights = []
    for j in range(nstreams):
        p = int(n0reg) * COL_SCALE_SQ[qam[j]]
        weights.append(min(rnd(p, 26 - 2 * e_t), (1 << REG_X_W) - 1))
    return weights


def stream_levels(path, perm, qam, nstreams):
    """(sI, sQ) level indices of every active stream, in stream order."""
    levels = [None] * nstreams
    for m in range(nstreams):
        pair = nstreams - m
        levels[perm[m]] = (path.hist[2 * pair - 2], path.hist[2 * pair - 1])
    return levels


def corrected_ped(path, weights, perm, qam, nstreams):
    total = 0
    for j, (idx_i, idx_q) in enumerate(stream_levels(path, perm, qam, nstreams)):
        s_i = level_of(idx_i, qam[j])
        s_q = level_of(idx_q, qam[j])
        total += (s_i * s_i + s_q * s_q) * weights[j]
    return sat(path.ped - rnd(total, REG_X_FRAC), PEDC_W)


@dataclass
class LlrResult:
    """LLRs [stream][bit] of ANT_W streams, 4 bits each."""
    llr_i: list = field(default_factory=lambda: [[0] * 4 for _ in range(N_ANT_FULL)])
    llr_q: list = field(default_factory=lambda: [[0] * 4 for _ in range(N_ANT_FULL)])
    llr_clip: bool = False
    ped_sat: bool = False
    pedc: list = field(default_factory=list)
    # (stream, dim, bit) of the bits that no path has at 1 (agree_zero) or at 0 (agree_one)
    agree_zero: list = field(default_factory=list)
    agree_one: list = field(default_factory=list)


def extrinsic(m0, m1, a, inv_mant, sh, n0_zero, clip):
    """L_E of one bit from its least PEDC at 0 and at 1 (None where no path has that value) and
    its prior a. With a = 0 this is the LLR of a packet without APRIORI."""
    if m1 is None:
        return clip
    if m0 is None:
        return -clip

    # L_D stays unclamped until the prior is taken off
    d = m1 - m0
    if n0_zero:
        if d:
            return clip if d > 0 else -clip
        posterior = 0
    else:
        posterior = rnd(d * inv_mant, sh)
    return clamp(posterior - a, -clip, clip)


def llr_vector(paths, perm, qam, nstreams, e_t, n0reg, inv_mant, inv_exp, n0_zero, clip, std, n_ant=None,
               priors=None):
    """n_ant is the build's, by default the one that the length of perm gives.

    priors is (prior_i, prior_q) in stream order, [stream][bit], for a vector of an APRIORI
    packet, and the result then holds extrinsic LLRs.
    """
    width = ant_w(n_ant if n_ant is not None else len(perm))
    if nstreams > width:
        raise ValueError(f"{nstreams} streams on {width} antennas")
    res = LlrResult([[0] * 4 for _ in range(width)], [[0] * 4 for _ in range(width)])
    weights = mmse_weights(n0reg, qam, nstreams, e_t)
    res.pedc = [corrected_ped(p, weights, perm, qam, nstreams) for p in paths]
    res.ped_sat = any(p.ped == PED_MAX for p in paths)
    levels = [stream_levels(p, perm, qam, nstreams) for p in paths]
    sh = 11 + inv_exp + 2 * e_t

    for j in range(nstreams):
        q = bits_per_dim(qam[j])
        for dim, out in ((0, res.llr_i), (1, res.llr_q)):
            best = [[None] * q, [None] * q]
            for pedc, lev in zip(res.pedc, levels):
                for b, bit in enumerate(label_bits(lev[j][dim], qam[j], std)):
                    if best[bit][b] is None or pedc < best[bit][b]:
                        best[bit][b] = pedc

            for b in range(q):
                a = priors[dim][j][b] if priors else 0
                value = extrinsic(best[0][b], best[1][b], a, inv_mant, sh, n0_zero, clip)
                out[j][b] = value
                if best[1][b] is None:
                    res.agree_zero.append((j, dim, b))
                elif best[0][b] is None:
                    res.agree_one.append((j, dim, b))
                if abs(value) == clip:
                    res.llr_clip = True
    return res
