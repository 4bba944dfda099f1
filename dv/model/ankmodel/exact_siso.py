"""Exact max-log soft-in soft-out detector over every candidate vector, in double precision."""

import numpy as np

from .consts import COL_SCALE, STD_38211, bits_per_dim, pam_levels


def labels(qam, std):
    """Label bits [level index][bit] of one dimension, bit 0 the most significant."""
    q = bits_per_dim(qam)
    idx = np.arange(pam_levels(qam))
    gray = idx ^ (idx >> 1)
    bits = (gray[:, None] >> (q - 1 - np.arange(q))) & 1
    return bits ^ 1 if std == STD_38211 else bits


def candidates(qam, nstreams):
    """Level indices of every candidate vector, one row each: I then Q of streams 0 to nstreams - 1."""
    sizes = [pam_levels(qam[j]) for j in range(nstreams) for _ in (0, 1)]
    grid = np.indices(sizes).reshape(len(sizes), -1)
    return grid.T


def _llrs(y, h, qam, nstreams, n0, std, prior):
    """Posterior and prior LLRs per stream, each an array [dim][bit]."""
    if n0 <= 0:
        raise ValueError("the exact detector needs a positive N0")
    qam = [int(qam[j]) for j in range(nstreams)]
    y = np.asarray(y, dtype=complex)
    h = np.asarray(h, dtype=complex)[:, :nstreams]
    idx = candidates(qam, nstreams)

    # Symbols of every candidate
    levels = np.array([pam_levels(qam[j]) for j in range(nstreams) for _ in (0, 1)])
    pam = 2 * idx - (levels - 1)
    scale = np.array([COL_SCALE[qam[j]] / 65536.0 for j in range(nstreams)])
    x = (pam[:, 0::2] + 1j * pam[:, 1::2]) * scale

    # Channel term
    residual = y[:, None] - h @ x.T
    metric = np.sum(residual.real ** 2 + residual.imag ** 2, axis=0) / n0

    # Label bits of every candidate, and the priors they disagree with
    bits = []
    priors = []
    for j in range(nstreams):
        table = labels(qam[j], std)
        stream_prior = np.zeros((2, bits_per_dim(qam[j])))
        if prior is not None:
            stream_prior[:] = [[float(v) for v in prior[j][d]] for d in (0, 1)]
        stream_bits = np.stack([table[idx[:, 2 * j + d]] for d in (0, 1)], axis=1)
        disagree = np.where(stream_prior > 0, stream_bits == 1, stream_bits == 0)
        metric = metric + np.sum(np.abs(stream_prior) * disagree, axis=(1, 2))
        bits.append(stream_bits)
        priors.append(stream_prior)

    # Least metric per hypothesis
    result = []
    for stream_bits, stream_prior in zip(bits, priors):
        one = stream_bits == 1
        m1 = np.where(one, metric[:, None, None], np.inf).min(axis=0)
        m0 = np.where(one, np.inf, metric[:, None, None]).min(axis=0)
        result.append((m1 - m0, stream_prior))
    return result


def posterior(y, h, qam, nstreams, n0, std, prior):
    """Max-log posterior L_D [stream][dim][bit] in natural LLR units, positive for bit 0."""
    return [l_d.tolist() for l_d, _ in _llrs(y, h, qam, nstreams, n0, std, prior)]


def extrinsic(y, h, qam, nstreams, n0, std, prior, clip=None):
    """Extrinsic L_E = L_D - L_A [stream][dim][bit], clamped to [-clip, clip] when clip is given."""
    out = []
    for l_d, l_a in _llrs(y, h, qam, nstreams, n0, std, prior):
        l_e = l_d - l_a
        if clip is not None:
            l_e = np.clip(l_e, -clip, clip)
        out.append(l_e.tolist())
    return out
