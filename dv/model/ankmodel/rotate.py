"""z = Q^H y in the scale of R."""

from .consts import N_ANT_FULL, QONE_LOG2, Z_W, ant_w
from .fixed import rnd, sat


def rotate(QH_re, QH_im, y_re, y_im, e_t, n_ant=N_ANT_FULL):
    """z of the first n_ant rows from the first n_ant antennas, with zeros up to ANT_W."""
    z_re = []
    z_im = []
    zsat = False
    for i in range(n_ant):
        acc_re = 0
        acc_im = 0
        for r in range(n_ant):
            q_re = int(QH_re[i][r])
            q_im = int(QH_im[i][r])
            acc_re += q_re * int(y_re[r]) - q_im * int(y_im[r])
            acc_im += q_re * int(y_im[r]) + q_im * int(y_re[r])
        for acc, out in ((acc_re, z_re), (acc_im, z_im)):
            v = rnd(acc, QONE_LOG2 - e_t)
            s = sat(v, Z_W)
            zsat = zsat or s != v
            out.append(s)
    z_re += [0] * (ant_w(n_ant) - n_ant)
    z_im += [0] * (ant_w(n_ant) - n_ant)
    return z_re, z_im, zsat
