"""QRD against its own input: A = Q R, Q^H unitary, pivot order and slices."""

import unittest

import numpy as np

from . import common

# Largest error of Q R against A, in LSBs of the 16-bit matrix
CORDIC_ERROR = 16


class Qrd(unittest.TestCase):
    def random_tones(self, count, seed):
        rng = np.random.default_rng(seed)
        for _ in range(count):
            nstreams = int(rng.integers(1, 5))
            qam = [int(q) for q in rng.integers(0, 4, 4)]
            n0reg = int(rng.choice([0, 1600, 16 * 10 ** 5, 16 * 10 ** 7, 2 ** 32 - 1]))
            h = common.rayleigh(rng, float(rng.choice([30, 3000, 20000])), (4, 4))
            yield nstreams, qam, n0reg, common.tone(h, qam, nstreams, n0reg)

    def test_reproduces_input(self):
        for nstreams, qam, n0reg, (_, scaled, res, _) in self.random_tones(120, 1):
            a = scaled[0] + 1j * scaled[1]
            r = res.R_re + 1j * res.R_im
            qh = (res.QH_re + 1j * res.QH_im) / 2 ** 14
            self.assertLessEqual(np.max(np.abs(qh.conj().T @ r - a)), CORDIC_ERROR)
            self.assertLess(res.peak, 2 ** 21)

    def test_unitary_without_noise(self):
        for nstreams, _, n0reg, (_, _, res, _) in self.random_tones(80, 2):
            if n0reg == 0:
                qh = (res.QH_re + 1j * res.QH_im) / 2 ** 14
                gram = qh[:nstreams] @ qh[:nstreams].conj().T
                self.assertLess(np.max(np.abs(gram - np.eye(nstreams))), 2e-3)

    def test_triangular_in_detection_order(self):
        for nstreams, _, _, (_, _, res, _) in self.random_tones(60, 3):
            perm = res.perm
            self.assertEqual(sorted(perm), [0, 1, 2, 3])
            self.assertEqual(sorted(perm[:nstreams]), list(range(nstreams)))
            for m in range(4):
                self.assertGreaterEqual(res.R_re[m][perm[m]], 0)
                self.assertEqual(res.R_im[m][perm[m]], 0)
                for j in range(m):
                    self.assertEqual((res.R_re[m][perm[j]], res.R_im[m][perm[j]]), (0, 0))

    def test_first_pivot_least_norm(self):
        for nstreams, _, _, (_, scaled, res, _) in self.random_tones(60, 4):
            a_re, a_im, x, _ = scaled
            norms = [int(np.sum(a_re[:, j].astype(object) ** 2 + a_im[:, j].astype(object) ** 2))
                     + int(x[j]) ** 2 for j in range(nstreams)]
            self.assertEqual(res.perm[0], min(range(nstreams), key=lambda j: (norms[j], j)))

    def test_directed_order(self):
        rng = np.random.default_rng(5)
        order = [2, 3, 0, 1]
        q, _ = np.linalg.qr(common.rayleigh(rng, 1.0, (4, 4)))
        h = np.zeros((4, 4), dtype=complex)
        for rank, column in enumerate(order):
            h[:, column] = q[:, rank] * 4096 * (0.6 + 0.4 * rank)
        _, _, res, _ = common.tone(h, [2] * 4, 4, 1600)
        self.assertEqual(res.perm, order)

    def test_slices(self):
        for nstreams, _, _, (_, _, res, _) in self.random_tones(40, 6):
            for p in range(1, 5):
                rmm, off_re, off_im = res.slices[p - 1]
                if p > nstreams:
                    self.assertEqual((rmm, off_re, off_im), (0, [0, 0, 0], [0, 0, 0]))
                    continue
                m = nstreams - p
                self.assertEqual(rmm, res.R_re[m][res.perm[m]])
                for k in range(1, 4):
                    want = (res.R_re[m][res.perm[m + k]], res.R_im[m][res.perm[m + k]]) if k < p else (0, 0)
                    self.assertEqual((off_re[k - 1], off_im[k - 1]), want)

    def test_rank_flag(self):
        rng = np.random.default_rng(7)
        h = common.rayleigh(rng, 3000, (4, 4))
        h[:, 1] = h[:, 0]
        self.assertTrue(common.tone(h, [2] * 4, 4, 0, rank_thresh=64)[2].rank_def)
        self.assertFalse(common.tone(common.rayleigh(rng, 3000, (4, 4)), [2] * 4, 4, 0, rank_thresh=64)[2].rank_def)

        # An absent stream never sets the flag
        self.assertFalse(common.tone(h, [2] * 4, 1, 0, rank_thresh=64)[2].rank_def)

    def test_orthogonal_fullscale(self):
        had = np.array([[1, 1, 1, 1], [1, -1, 1, -1], [1, 1, -1, -1], [1, -1, -1, 1]])
        for n0reg in (0, 2 ** 32 - 1):
            _, _, res, _ = common.tone(had * (1 + 1j) * 32767, [0] * 4, 4, n0reg)
            diag = [res.R_re[m][res.perm[m]] for m in range(4)]
            self.assertLess(max(diag), 32767)
            self.assertLess(res.peak, 2 ** 21)
