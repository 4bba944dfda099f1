"""Noise terms of a context and the per-tone scaling done by ingest."""

import math

import numpy as np

from .consts import COL_SCALE, N_ANT_FULL, ant_w, check_antennas, e_t_base, norm_top
from .fixed import rnd


def derive(n0reg):
    n0reg = int(n0reg)
    if n0reg == 0:
        return 0, 65535, -16, True

    sqrt_n0 = math.isqrt(n0reg)
    inv_exp = n0reg.bit_length() - 1 - 15
    if inv_exp >= 0:
        nm = n0reg >> inv_exp
    else:
        nm = n0reg << -inv_exp
    inv_mant = ((1 << 31) - 1) // nm
    return sqrt_n0, inv_mant, inv_exp, False


def ingest_tone(H_re, H_im, qam, nstreams, sqrt_n0, n_ant=N_ANT_FULL):
    """Scaled A, X and the tone exponent, as ANT_W x ANT_W matrices and ANT_W entries.

    Only the first n_ant rows of H are antennas of the build. Rows and columns from n_ant up
    come out zero.
    """
    check_antennas(nstreams, n_ant)
    width = ant_w(n_ant)
    a_re_raw = np.zeros((width, width), dtype=object)
    a_im_raw = np.zeros((width, width), dtype=object)
    x_raw = [0] * width

    # Column scaling to 2^18
    for j in range(nstreams):
        scale = COL_SCALE[qam[j]]
        x_raw[j] = int(sqrt_n0) * scale
        for r in range(n_ant):
            a_re_raw[r][j] = int(H_re[r][j]) * scale * 4
            a_im_raw[r][j] = int(H_im[r][j]) * scale * 4

    # Tone exponent
    mx = max(x_raw)
    for r in range(width):
        for j in range(width):
            mx = max(mx, abs(a_re_raw[r][j]), abs(a_im_raw[r][j]))
    b = mx.bit_length() - 1 if mx > 0 else 0
    sh = norm_top(n_ant) - b
    e_t = e_t_base(n_ant) - b

    A_re = np.zeros((width, width), dtype=np.int64)
    A_im = np.zeros((width, width), dtype=np.int64)
    for r in range(width):
        for j in range(width):
            A_re[r][j] = rnd(a_re_raw[r][j], -sh)
            A_im[r][j] = rnd(a_im_raw[r][j], -sh)
    X = np.array([rnd(v, -sh) for v in x_raw], dtype=np.int64)
    return A_re, A_im, X, e_t
