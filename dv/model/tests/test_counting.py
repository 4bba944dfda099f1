"""Branch and comparison counts of the paper's 2x2 16-QAM K=4 example."""

import unittest

import numpy as np

from ankmodel import kbest

from . import common


class PaperCounting(unittest.TestCase):
    def test_2x2_16qam_k4(self):
        rng = np.random.default_rng(28)
        qam = [1, 1, 0, 0]
        most = 0
        for _ in range(200):
            snr = rng.uniform(0, 30)
            n0 = 2 * 2048 ** 2 / 10 ** (snr / 10)
            h, scaled, res, _ = common.tone(common.rayleigh(rng, 2048, (4, 4)), qam, 2, int(16 * n0))
            _, y_re, y_im = common.transmit(rng, h, qam, 2, n0)
            z_re, z_im, _ = common.z_of(res, scaled[3], y_re, y_im)
            row_qam = [qam[p] for p in res.perm]
            branches, comparisons, _ = kbest.paper_count(z_re, z_im, res.slices, row_qam, 2, 4)
            self.assertEqual(branches, 28)
            self.assertLessEqual(comparisons, 29)
            most = max(most, comparisons)
        self.assertLessEqual(most, 21)
