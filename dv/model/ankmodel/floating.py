"""Floating-point model of the same detector, and the exact max-log reference without priors.

A priori LLRs enter in natural units: a label bit that disagrees with the sign of its prior
L_A costs |L_A| N0 in the metric ||y - H s||^2. The exact soft-in soft-out reference is kept
apart, in exact_siso.extrinsic (see siso below).
"""

import itertools

import numpy as np

from .consts import BRANCHES, COL_SCALE, bits_per_dim, pam_levels
from .kbest import branch_order
from .llr import label_bits

CLIP_FLOAT = 127 / 4


def column_scale(qam):
    return np.array([COL_SCALE[q] / 65536.0 for q in qam])


def sqrd(h, qam, nstreams, n0):
    """MMSE sorted QR of H diag(c). Returns Q^H (rows of the antennas of H), R in detection
    order and perm."""
    c = column_scale(qam)[:nstreams]
    hn = h[:, :nstreams] * c
    q = np.vstack([hn, np.sqrt(n0) * np.diag(c)]).astype(complex)
    r = np.zeros((nstreams, nstreams), dtype=complex)
    perm = list(range(nstreams))
    for i in range(nstreams):
        norms = [np.vdot(q[:, c], q[:, c]).real for c in range(i, nstreams)]
        pick = i + int(np.argmin(norms))
        q[:, [i, pick]] = q[:, [pick, i]]
        r[:, [i, pick]] = r[:, [pick, i]]
        perm[i], perm[pick] = perm[pick], perm[i]
        r[i, i] = np.sqrt(np.vdot(q[:, i], q[:, i]).real)
        q[:, i] = q[:, i] / r[i, i] if r[i, i] > 0 else 0
        for c in range(i + 1, nstreams):
            r[i, c] = np.vdot(q[:, i], q[:, c])
            q[:, c] -= r[i, c] * q[:, i]
    return q[:h.shape[0]].conj().T, r, perm


def kbest(z, r, row_qam, nstreams, k, full=False, penalties=None):
    """Real-valued K-best with the bit-true model's order tables, branch counts and tie rule.

    Returns paths as (ped, symbols by detection row). full=True expands every level.
    penalties[m][dim][idx] is the prior penalty of level index idx of row m, I (0) or Q (1).
    """
    paths = [(0.0, [0j] * nstreams, 0.0)]
    for m in range(nstreams - 1, -1, -1):
        L = pam_levels(row_qam[m])
        rmm = r[m, m].real
        for half in (0, 1):
            cands = []
            for a, (ped, symbols, pend) in enumerate(paths):
                if half == 0:
                    uc = z[m] - sum(r[m, c] * symbols[c] for c in range(m + 1, nstreams))
                    u, pend_next = uc.real, uc.imag
                else:
                    u, pend_next = pend, 0.0
                if full:
                    count = L
                elif m == nstreams - 1 and half == 0:
                    count = min(k, L)
                else:
                    count = min(BRANCHES[k][a], L) if k in BRANCHES else L
                for n, s in enumerate(branch_order(u, rmm, L)[:count]):
                    new = list(symbols)
                    new[m] = complex(s, 0) if half == 0 else complex(symbols[m].real, s)
                    extra = penalties[m][half][(s + L - 1) // 2] if penalties else 0.0
                    cands.append((ped + (u - rmm * s) ** 2 + extra, a, n, new, pend_next))
            cands.sort(key=lambda c: (c[0], c[1], c[2]))
            paths = [(c[0], c[3], c[4]) for c in cands[:k]]
    return paths


def maxlog(candidates, metrics, qam, nstreams, n0, std, clip=CLIP_FLOAT):
    """LLRs [stream][dim][bit] from candidate symbol vectors (stream order) and their metrics."""
    out = []
    for j in range(nstreams):
        L = pam_levels(qam[j])
        q = bits_per_dim(qam[j])
        per_dim = []
        for dim in (0, 1):
            best = np.full((2, q), np.inf)
            for s, metric in zip(candidates, metrics):
                level = s[j].real if dim == 0 else s[j].imag
                idx = int(round((level + L - 1) / 2))
                for b, bit in enumerate(label_bits(idx, qam[j], std)):
                    best[bit][b] = min(best[bit][b], metric)
            values = []
            for b in range(q):
                if np.isinf(best[1][b]):
                    values.append(clip)
                elif np.isinf(best[0][b]):
                    values.append(-clip)
                else:
                    values.append(float(np.clip((best[1][b] - best[0][b]) / n0, -clip, clip)))
            per_dim.append(values)
        out.append(per_dim)
    return out


def level_penalties(priors, qam, std, n0):
    """Penalty of every level index of one stream and dimension, from its priors in LLR units."""
    table = []
    for idx in range(pam_levels(qam)):
        bits = label_bits(idx, qam, std)
        table.append(n0 * sum(abs(a) for a, bit in zip(priors, bits) if (a > 0) == bool(bit) and a != 0))
    return table


def prior_penalty(symbols, tables, qam, nstreams):
    """Prior penalty of a candidate vector (stream order), from level_penalties of every stream
    and dimension."""
    total = 0.0
    for j in range(nstreams):
        L = pam_levels(qam[j])
        for dim, level in enumerate((symbols[j].real, symbols[j].imag)):
            total += tables[j][dim][int(round((level + L - 1) / 2))]
    return total


def metric(y, h, qam, nstreams, symbols):
    hn = h[:, :nstreams] * column_scale(qam)[:nstreams]
    return float(np.sum(np.abs(y - hn @ np.asarray(symbols)) ** 2))


def detect(y, h, qam, nstreams, n0, k, std, full=False):
    """Float K-best LLRs from ||y - H s||^2 over the final list."""
    qh, r, perm = sqrd(h, qam, nstreams, n0)
    z = qh[:nstreams] @ y
    row_qam = [qam[p] for p in perm]
    paths = kbest(z, r, row_qam, nstreams, k, full)
    candidates = []
    for _, symbols, _ in paths:
        s = [0j] * nstreams
        for m in range(nstreams):
            s[perm[m]] = symbols[m]
        candidates.append(s)
    metrics = [metric(y, h, qam, nstreams, s) for s in candidates]
    return maxlog(candidates, metrics, qam, nstreams, n0, std), candidates[0]


def extrinsic(posterior, priors, qam, nstreams, clip=CLIP_FLOAT):
    """L_E = L_D - L_A from unclamped posteriors, where a missing counter-hypothesis (an
    infinite L_D) gives +-clip with its own sign."""
    out = []
    for j in range(nstreams):
        per_dim = []
        for dim in (0, 1):
            values = []
            for b in range(bits_per_dim(qam[j])):
                value = posterior[j][dim][b]
                if np.isinf(value):
                    values.append(clip if value > 0 else -clip)
                else:
                    values.append(float(np.clip(value - priors[j][dim][b], -clip, clip)))
            per_dim.append(values)
        out.append(per_dim)
    return out


def siso(y, h, qam, nstreams, n0, k, std, priors, clip=CLIP_FLOAT, full=False, decomposition=None):
    """Float K-best extrinsic LLRs [stream][dim][bit], with priors [stream][dim][bit] in LLR units.

    The list is searched with prior-augmented metrics and the LLRs are taken over
    ||y - H s||^2 + N0 sum |L_A| of the final list. decomposition is sqrd's result for h, when
    the caller keeps it per tone. The exact reference without a list,
    exact_siso.extrinsic(y, h, qam, nstreams, n0, std, priors, clip), takes the same
    arguments but k and returns the same shape.
    """
    qh, r, perm = decomposition or sqrd(h, qam, nstreams, n0)
    z = qh[:nstreams] @ y
    row_qam = [qam[p] for p in perm]
    tables = [[level_penalties(priors[j][dim], qam[j], std, n0) for dim in (0, 1)] for j in range(nstreams)]
    paths = kbest(z, r, row_qam, nstreams, k, full, [tables[perm[m]] for m in range(nstreams)])
    candidates = []
    for _, symbols, _ in paths:
        s = [0j] * nstreams
        for m in range(nstreams):
            s[perm[m]] = symbols[m]
        candidates.append(s)
    metrics = [metric(y, h, qam, nstreams, s) + prior_penalty(s, tables, qam, nstreams) for s in candidates]
    posterior = maxlog(candidates, metrics, qam, nstreams, n0, std, clip=np.inf)
    return extrinsic(posterior, priors, qam, nstreams, clip)


def exact(y, h, qam, nstreams, n0, std):
    """Max-log LLRs over every candidate vector. Only for small M^N."""
    alphabets = []
    for j in range(nstreams):
        levels = np.arange(-(pam_levels(qam[j]) - 1), pam_levels(qam[j]), 2)
        alphabets.append([complex(a, b) for a in levels for b in levels])
    candidates = [list(s) for s in itertools.product(*alphabets)]
    hn = h[:, :nstreams] * column_scale(qam)[:nstreams]
    metrics = np.sum(np.abs(y[:, None] - hn @ np.array(candidates).T) ** 2, axis=0)
    return maxlog(candidates, metrics, qam, nstreams, n0, std)


# Pilot phase tracking

def wrap(angle):
    """Angle in [-pi, pi), as a binary angle wraps."""
    return (np.asarray(angle, dtype=float) + np.pi) % (2 * np.pi) - np.pi


def pilot_scale(qam, amp):
    """A sqrt(E) of every stream, the pilot amplitude in lattice units."""
    return np.array([amp * np.sqrt(2 * (pam_levels(q) ** 2 - 1) / 3) for q in qam])


def tone_weight(h, qam, nstreams, n0):
    """2^-b for the largest component of the tone's extended matrix in [2^b, 2^(b+1)).

    The detector sums each tone's taps in its own scale, which ingest sets from that
    component, so the tracker weights tones by it too.
    """
    c = column_scale(qam)[:nstreams]
    hn = h[:, :nstreams] * c
    largest = max(np.abs(hn.real).max(), np.abs(hn.imag).max(), np.sqrt(n0) * c.max())
    return 2.0 ** -np.floor(np.log2(largest)) if largest > 0 else 1.0


def rotate_tone(z, r, perm, phase):
    """z' and R' of a tone in detection order under the stream phases in force."""
    rows = np.asarray(phase, dtype=float)[list(perm)]
    return z * np.exp(-1j * rows), r * np.exp(1j * (rows[None, :] - rows[:, None]))


def correlation(z, r, perm, values, qam, nstreams, amp=1.0):
    """One pilot vector's u_m (a_m - j b_m), summed per stream, from the rotated z' and R'.

    values holds a + jb of every stream (0 where it sends nothing) in stream order.
    """
    values = np.asarray(values, dtype=complex)[:nstreams]
    q = (pilot_scale(qam[:nstreams], amp) * values)[list(perm)]
    c = np.zeros(nstreams, dtype=complex)
    for m in range(nstreams):
        u = z[m] - sum(r[m, j] * q[j] for j in range(m + 1, nstreams))
        c[perm[m]] += u * np.conj(values[perm[m]])
    return c


def advance(phase, following, c, gain):
    """(Phi(s+2), theta_hat(s)) from the phases in force for symbols s and s+1 and the
    correlations of symbol s. A stream with c = 0 keeps its phase and has no estimate (NaN)."""
    measured = np.asarray(c) != 0
    estimate = wrap(np.asarray(phase) + np.angle(c))
    after = wrap(np.asarray(following) + wrap(estimate - following) * 2.0 ** -gain)
    return np.where(measured, after, following), np.where(measured, estimate, np.nan)


def track(decompositions, y, pilot, values, qam, nstreams, gain, amp=1.0, weights=None):
    """Phases in force and estimates by [symbol][stream], from the pilot vectors alone.

    decompositions holds sqrd's result per tone, y the received vectors by [symbol][tone],
    pilot the pilot marks by [symbol][tone] and values a + jb by [symbol][tone][stream].
    weights holds a factor per tone on its taps (tone_weight), 1 where it is None.
    Symbols 0 and 1 use phase 0, and symbol s's correlations set the phases of symbol s+2.
    """
    symbols = len(y)
    force = np.zeros((symbols + 2, nstreams))
    estimate = np.full((symbols, nstreams), np.nan)
    for s in range(symbols):
        c = np.zeros(nstreams, dtype=complex)
        for t in np.flatnonzero(pilot[s]):
            qh, r, perm = decompositions[t]
            z, r_rot = rotate_tone(qh[:nstreams] @ y[s][t], r, perm, force[s])
            tap = correlation(z, r_rot, perm, values[s][t], qam, nstreams, amp)
            c += tap if weights is None else weights[t] * tap
        force[s + 2], estimate[s] = advance(force[s], force[s + 1], c, gain)
    return force[:symbols], estimate


def detect_tone(y, h, decomposition, qam, nstreams, n0, k, std, phase=None):
    """Float K-best LLRs and best candidate of one vector against a kept decomposition.

    With phase (radians by stream) z and R are rotated to the phases in force first, and the
    metric is taken against H with its columns turned by the same phases.
    """
    qh, r, perm = decomposition
    z = qh[:nstreams] @ y
    if phase is not None:
        z, r = rotate_tone(z, r, perm, phase)
        h = h[:, :nstreams] * np.exp(1j * np.asarray(phase, dtype=float))[None, :]
    paths = kbest(z, r, [qam[p] for p in perm], nstreams, k)
    candidates = []
    for _, row_symbols, _ in paths:
        s = [0j] * nstreams
        for m in range(nstreams):
            s[perm[m]] = row_symbols[m]
        candidates.append(s)
    metrics = [metric(y, h, qam, nstreams, s) for s in candidates]
    return maxlog(candidates, metrics, qam, nstreams, n0, std), candidates[0]


def detect_packet(h, y, pilot, values, qam, nstreams, n0, k, std, gain=None, amp=1.0, decompositions=None,
                  weighted=True):
    """Float LLRs of a packet by [symbol][tone], with the phases in force and the estimates.

    gain=None detects without tracking, every phase 0 and nothing rotated. Pilot vectors are
    detected like the others. weighted=False sums the taps in the physical scale instead of
    each tone's own.
    """
    if decompositions is None:
        decompositions = [sqrd(h_tone, qam, nstreams, n0) for h_tone in h]
    weights = [tone_weight(h_tone, qam, nstreams, n0) for h_tone in h] if weighted else None
    symbols, tones = len(y), len(h)
    if gain is None:
        force = np.zeros((symbols, nstreams))
        estimate = np.full((symbols, nstreams), np.nan)
    else:
        force, estimate = track(decompositions, y, pilot, values, qam, nstreams, gain, amp, weights)
    llrs = []
    for s in range(symbols):
        phase = None if gain is None else force[s]
        llrs.append([detect_tone(y[s][t], h[t], decompositions[t], qam, nstreams, n0, k, std, phase)[0]
                     for t in range(tones)])
    return llrs, force, estimate


def detect_auto(h, y, ks, qam, nstreams, n0, std, decompositions=None):
    """Float LLRs of an AUTO packet by [symbol][tone], each tone at its own K, ks[t], as the
    bit-true model chose it (ksel.select of the tone's code)."""
    if decompositions is None:
        decompositions = [sqrd(h_tone, qam, nstreams, n0) for h_tone in h]
    return [[detect_tone(y[s][t], h[t], decompositions[t], qam, nstreams, n0, ks[t], std)[0]
             for t in range(len(h))] for s in range(len(y))]
