"""Random channels and symbols for the model tests."""

import numpy as np

from ankmodel import ingest, qrd, rotate
from ankmodel.consts import COL_SCALE, pam_levels


def port(values):
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


def rayleigh(rng, scale, shape):
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * scale / np.sqrt(2)


def tone(h, qam, nstreams, n0reg, rank_thresh=0, n_ant=4):
    """Ingest and QRD of one port-valued channel."""
    h = np.array(h, dtype=complex)
    h[:, nstreams:] = 0
    h_re, h_im = port(h.real), port(h.imag)
    derived = ingest.derive(n0reg)
    a_re, a_im, x, e_t = ingest.ingest_tone(h_re, h_im, qam, nstreams, derived[0], n_ant)
    result = qrd.qrd_tone(a_re, a_im, x, nstreams, rank_thresh, n_ant)
    return h_re + 1j * h_im, (a_re, a_im, x, e_t), result, derived


def transmit(rng, h_port, qam, nstreams, n0):
    """Random symbol indices (stream, I/Q) and the port value of y, for a square H."""
    width = len(h_port)
    idx = np.zeros((width, 2), dtype=int)
    x = np.zeros(width, dtype=complex)
    for j in range(nstreams):
        levels = pam_levels(qam[j])
        idx[j] = rng.integers(0, levels, 2)
        s = 2 * idx[j] - (levels - 1)
        x[j] = (s[0] + 1j * s[1]) * COL_SCALE[qam[j]] / 65536.0
    y = h_port @ x + rayleigh(rng, np.sqrt(n0), width)
    return idx, port(y.real), port(y.imag)


def z_of(res, e_t, y_re, y_im, n_ant=4):
    return rotate.rotate(res.QH_re, res.QH_im, y_re, y_im, e_t, n_ant)
