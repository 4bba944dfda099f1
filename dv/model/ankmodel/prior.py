"""A priori LLRs: the prior beat's bytes, their penalties in PED units and the tables of a stage."""

from .consts import N_ANT_FULL, PED_MAX, STD_80211, ant_w, bits_per_dim, pam_levels
from .fixed import rnd, to_signed
from .llr import label_bits

PRIOR_BYTES = 8
PEN_BASE = 20


def byte_places(q, std):
    """Byte offsets inside a stream's 8 bytes of I bit n and Q bit n, for n < q."""
    if std == STD_80211:
        return [(n, q + n) for n in range(q)]
    return [(2 * n, 2 * n + 1) for n in range(q)]


def decode(tdata, qam, nstreams, std, width=N_ANT_FULL):
    """Priors of one beat in stream order as (prior_i, prior_q), [stream][bit] of 4 bytes each.

    Ignored bytes (streams from nstreams up, bits from q up) come out 0, as the rotator
    sets them.
    """
    prior_i = [[0] * 4 for _ in range(width)]
    prior_q = [[0] * 4 for _ in range(width)]
    for j in range(nstreams):
        q = bits_per_dim(qam[j])
        for n, (byte_i, byte_q) in enumerate(byte_places(q, std)):
            prior_i[j][n] = to_signed(tdata >> (8 * (PRIOR_BYTES * j + byte_i)), 8)
            prior_q[j][n] = to_signed(tdata >> (8 * (PRIOR_BYTES * j + byte_q)), 8)
    return prior_i, prior_q


def encode(prior_i, prior_q, qam, nstreams, std):
    """tdata of a beat holding the priors of the active streams and zeros elsewhere."""
    tdata = 0
    for j in range(nstreams):
        q = bits_per_dim(qam[j])
        for n, (byte_i, byte_q) in enumerate(byte_places(q, std)):
            tdata |= (int(prior_i[j][n]) & 0xFF) << (8 * (PRIOR_BYTES * j + byte_i))
            tdata |= (int(prior_q[j][n]) & 0xFF) << (8 * (PRIOR_BYTES * j + byte_q))
    return tdata


def kept_bytes(qam, nstreams, width=N_ANT_FULL):
    """Mask of the bytes of a beat that hold priors, the tkeep of the packet's LLR beats."""
    keep = 0
    for j in range(min(nstreams, width)):
        keep |= ((1 << (2 * bits_per_dim(qam[j]))) - 1) << (PRIOR_BYTES * j)
    return keep


def pen_mant(n0reg, apriori=True):
    """nm of the packet, 0 with N0_ZERO or without APRIORI."""
    n0reg = int(n0reg)
    if not apriori or n0reg == 0:
        return 0
    inv_exp = n0reg.bit_length() - 1 - 15
    return n0reg >> inv_exp if inv_exp >= 0 else n0reg << -inv_exp


def pen_shift(inv_exp, e_t):
    return PEN_BASE - int(inv_exp) - 2 * int(e_t)


def pen(a, nm, shift):
    """Penalty of a prior byte in PED units."""
    return min(rnd(abs(int(a)) * int(nm), shift), PED_MAX)


def disagrees(a, bit):
    return (a > 0 and bit == 1) or (a < 0 and bit == 0)


def penalty_table(priors, qam, std, nm, shift):
    """penalty(idx) for every PAM level index of one stage, from the row's priors of its dimension."""
    costs = [pen(a, nm, shift) for a in priors]
    table = []
    for idx in range(pam_levels(qam)):
        bits = label_bits(idx, qam, std)
        table.append(sum(cost for a, cost, bit in zip(priors, costs, bits) if disagrees(a, bit)))
    return table


def rows(prior_i, prior_q, perm, nstreams, width=N_ANT_FULL):
    """Priors of each stage pair's row: entry p-1 holds stream perm[N - p] as (I, Q), zero beyond N."""
    out = []
    for p in range(1, width + 1):
        if p <= nstreams:
            j = perm[nstreams - p]
            out.append((list(prior_i[j]), list(prior_q[j])))
        else:
            out.append(([0] * 4, [0] * 4))
    return out


def stage_tables(prior_i, prior_q, perm, row_qam, nstreams, std, nm, shift, n_ant=N_ANT_FULL):
    """Penalty table of every stage 1 to 2 n_ant, or None for a stage of a pair beyond N."""
    tables = []
    for stage in range(1, 2 * n_ant + 1):
        pair = (stage + 1) // 2
        if pair > nstreams:
            tables.append(None)
            continue
        m = nstreams - pair
        j = perm[m]
        q = bits_per_dim(row_qam[m])
        priors = (prior_i if stage % 2 else prior_q)[j][:q]
        tables.append(penalty_table(priors, row_qam[m], std, nm, shift))
    return tables


def vector_tables(tdata, qam, nstreams, std, perm, n0reg, inv_exp, e_t, n_ant=N_ANT_FULL):
    """Priors in stream order and the stage tables of one vector of an APRIORI packet."""
    prior_i, prior_q = decode(tdata, qam, nstreams, std, ant_w(n_ant))
    row_qam = [qam[p] for p in perm]
    tables = stage_tables(prior_i, prior_q, perm, row_qam, nstreams, std, pen_mant(n0reg),
                          pen_shift(inv_exp, e_t), n_ant)
    return (prior_i, prior_q), tables
