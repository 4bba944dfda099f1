"""MMSE term: corrected PEDs and LLRs follow ||y - H s||^2 alone."""

import unittest

import numpy as np

from ankmodel import kbest, llr
from ankmodel.consts import COL_SCALE

from . import common


class MmseTerm(unittest.TestCase):
    def test_columns_nearly_cancel(self):
        # Four 16-QAM streams whose columns sum to almost zero, so the extension rows
        # carry much of the metric and leaving them in would bias the LLRs
        rng = np.random.default_rng(2009)
        qam = [1] * 4
        c = np.array([COL_SCALE[q] / 65536.0 for q in qam])
        worst_corrected = 0.0
        worst_regularized = 0.0
        llr_errors = []
        for _ in range(30):
            h = common.rayleigh(rng, 2048, (4, 4))
            h[:, 3] = -(h[:, 0] + h[:, 1] + h[:, 2]) + common.rayleigh(rng, 60, 4)
            n0 = 4 * 2048 ** 2 / 10 ** 1.5
            n0reg = int(round(16 * n0))
            n0 = n0reg / 16
            h_port, scaled, res, derived = common.tone(h, qam, 4, n0reg)
            e_t = scaled[3]
            _, y_re, y_im = common.transmit(rng, h_port, qam, 4, n0)
            z_re, z_im, _ = common.z_of(res, e_t, y_re, y_im)
            paths, _ = kbest.detect(z_re, z_im, res.slices, res.perm, [qam[p] for p in res.perm], 4, 8)
            out = llr.llr_vector(paths, res.perm, qam, 4, e_t, n0reg, derived[1], derived[2], derived[3], 127, 0)

            # Exact metric of every listed path, in port units
            y = y_re + 1j * y_im
            exact = []
            levels = []
            for p in paths:
                lv = llr.stream_levels(p, res.perm, qam, 4)
                s = np.array([(2 * a - 3) + 1j * (2 * b - 3) for a, b in lv])
                exact.append(np.sum(np.abs(y - h_port @ (s * c)) ** 2))
                levels.append(lv)
            exact = np.array(exact) - exact[0]
            scale = 2.0 ** (14 - 2 * e_t)
            corrected = (np.array(out.pedc) - out.pedc[0]) * scale
            regularized = (np.array([p.ped for p in paths]) - paths[0].ped) * scale
            worst_corrected = max(worst_corrected, np.max(np.abs(corrected - exact)) / n0)
            worst_regularized = max(worst_regularized, np.max(np.abs(regularized - exact)) / n0)

            # Max-log over the same list from the exact metric, 2 fractional bits
            for j in range(4):
                for dim, values in ((0, out.llr_i), (1, out.llr_q)):
                    for b in range(2):
                        best = {0: None, 1: None}
                        for metric, lv in zip(exact, levels):
                            bit = llr.label_bits(lv[j][dim], 1, 0)[b]
                            if best[bit] is None or metric < best[bit]:
                                best[bit] = metric
                        if best[0] is not None and best[1] is not None:
                            want = (best[1] - best[0]) / n0 * 4
                            if abs(want) < 126:
                                llr_errors.append(values[j][b] - want)

        self.assertLess(worst_corrected, 0.25)
        self.assertGreater(worst_regularized, 1.0)
        self.assertGreater(len(llr_errors), 100)
        self.assertLess(np.max(np.abs(llr_errors)), 1.5)
