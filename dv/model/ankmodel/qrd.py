"""MMSE-extended sorted QR decomposition on the CORDIC arithmetic of the QRD."""

import numpy as np

from .consts import (CORDIC_KINV, N_ANT_FULL, QONE_LOG2, QRD_GUARD, QRD_ITER, QRD_W, ant_w,
                     check_antennas, rank_scale)
from .fixed import rnd, sat


class QrdResult:
    """What the store receives for one tone, with ANT_W rows, slices and perm entries.

    Rows, columns, slices and perm entries from n_ant up are zero. peak is the largest
    working value, overflow is set when it leaves QRD_W bits and saturated when an entry of R
    or Q^H was clipped to 16 bits. The specification's ranges allow neither.
    """

    def __init__(self, width=N_ANT_FULL):
        self.R_re = np.zeros((width, width), dtype=np.int64)
        self.R_im = np.zeros((width, width), dtype=np.int64)
        self.QH_re = np.zeros((width, width), dtype=np.int64)
        self.QH_im = np.zeros((width, width), dtype=np.int64)
        self.perm = []
        self.diag = []
        self.rank_def = False
        self.slices = []
        self.norms = []
        self.peak = 0
        self.overflow = False
        self.saturated = False


def _pass(x, y, fa, fb):
    if x < 0:
        x, y = -x, -y
        fa = [-a for a in fa]
        fb = [-b for b in fb]

    for k in range(QRD_ITER):
        if y >= 0:
            x, y = x + (y >> k), y - (x >> k)
            fa, fb = [a + (b >> k) for a, b in zip(fa, fb)], [b - (a >> k) for a, b in zip(fa, fb)]
        else:
            x, y = x - (y >> k), y + (x >> k)
            fa, fb = [a - (b >> k) for a, b in zip(fa, fb)], [b + (a >> k) for a, b in zip(fa, fb)]

    x = rnd(x * CORDIC_KINV, 16)
    fa = [rnd(a * CORDIC_KINV, 16) for a in fa]
    fb = [rnd(b * CORDIC_KINV, 16) for b in fb]
    return x, fa, fb


def _vector_row(re, im, row, pivot):
    cols = [c for c in range(len(re[row])) if c != pivot]
    x, fa, fb = _pass(re[row][pivot], im[row][pivot],
                      [re[row][c] for c in cols], [im[row][c] for c in cols])
    re[row][pivot] = x
    im[row][pivot] = 0
    for c, a, b in zip(cols, fa, fb):
        re[row][c] = a
        im[row][c] = b


def _fold_rows(re, im, top, bottom, pivot):
    cols = [c for c in range(len(re[top])) if c != pivot]
    fa = [re[top][c] for c in cols] + [im[top][c] for c in cols]
    fb = [re[bottom][c] for c in cols] + [im[bottom][c] for c in cols]
    x, fa, fb = _pass(re[top][pivot], re[bottom][pivot], fa, fb)
    re[top][pivot] = x
    re[bottom][pivot] = 0
    for n, c in enumerate(cols):
        re[top][c] = fa[n]
        re[bottom][c] = fb[n]
        im[top][c] = fa[n + len(cols)]
        im[bottom][c] = fb[n + len(cols)]


def fold_levels(n_ant):
    """Pairs (a, b) of the active row list folded at each level, one level per pass."""
    levels = []
    span = 1
    while span < n_ant + 1:
        levels.append([(a, a + span) for a in range(0, n_ant + 1, 2 * span) if a + span <= n_ant])
        span *= 2
    return levels


def _peak(re, im):
    return max(max(abs(v) for row in re for v in row), max(abs(v) for row in im for v in row))


def qrd_tone(A_re, A_im, X, nstreams, rank_thresh, n_ant=N_ANT_FULL):
    """Sorted QRD of [A; diag(X)] on the first n_ant rows and columns of A and entries of X."""
    check_antennas(nstreams, n_ant)
    width = ant_w(n_ant)
    res = QrdResult(width)
    one = (1 << QONE_LOG2) << QRD_GUARD
    size = 2 * n_ant

    # Working slots
    re = [[0] * size for _ in range(size)]
    im = [[0] * size for _ in range(size)]
    for r in range(n_ant):
        for c in range(n_ant):
            re[r][c] = int(A_re[r][c]) << QRD_GUARD
            im[r][c] = int(A_im[r][c]) << QRD_GUARD
        re[r][n_ant + r] = one
    for j in range(n_ant):
        re[n_ant + j][j] = int(X[j]) << QRD_GUARD

    # Initial norms
    norm = []
    for j in range(n_ant):
        n = int(X[j]) ** 2
        for r in range(n_ant):
            n += int(A_re[r][j]) ** 2 + int(A_im[r][j]) ** 2
        norm.append(n)

    picked = []
    for i in range(n_ant):
        # Pivot pick
        free = [c for c in range(n_ant) if c not in picked]
        active = [c for c in free if c < nstreams]
        if active:
            pivot = min(active, key=lambda c: (norm[c], c))
        else:
            pivot = free[0]
        res.norms.append(list(norm))
        rows = list(range(i, n_ant)) + [n_ant + p for p in picked] + [n_ant + pivot]
        picked.append(pivot)

        # Each row alone, then the fold tree into rows[0]
        for row in rows:
            _vector_row(re, im, row, pivot)
        res.peak = max(res.peak, _peak(re, im))
        for level in fold_levels(n_ant):
            for a, b in level:
                _fold_rows(re, im, rows[a], rows[b], pivot)
            res.peak = max(res.peak, _peak(re, im))

        # Row i of R and Q^H
        for c in range(n_ant):
            for out, value in ((res.R_re, re[i][c]), (res.R_im, im[i][c]),
                               (res.QH_re, re[i][n_ant + c]), (res.QH_im, im[i][n_ant + c])):
                wide = rnd(value, QRD_GUARD)
                out[i][c] = sat(wide, 16)
                res.saturated = res.saturated or out[i][c] != wide

        # Norm downdate
        for c in range(n_ant):
            if c not in picked:
                norm[c] = max(0, norm[c] - int(res.R_re[i][c]) ** 2 - int(res.R_im[i][c]) ** 2)

    res.perm = picked + [0] * (width - n_ant)
    res.overflow = res.peak >= (1 << (QRD_W - 1))

    # Rank flag in the scale of the four-antenna build
    diag = [int(res.R_re[m][picked[m]]) for m in range(n_ant)]
    res.diag = diag
    res.rank_def = any(rank_scale(n_ant) * diag[m] < rank_thresh for m in range(nstreams))

    # R slices in detection order
    for p in range(1, width + 1):
        off_re = [0] * (width - 1)
        off_im = [0] * (width - 1)
        rmm = 0
        if p <= nstreams:
            m = nstreams - p
            rmm = diag[m]
            for k in range(1, p):
                off_re[k - 1] = int(res.R_re[m][picked[m + k]])
                off_im[k - 1] = int(res.R_im[m][picked[m + k]])
        res.slices.append((rmm, off_re, off_im))
    return res
