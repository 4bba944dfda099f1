"""Noise terms and tone scaling."""

import unittest

import numpy as np

from ankmodel import ingest

from . import common


class Ingest(unittest.TestCase):
    def test_derive(self):
        # N0 = 1: sqrt 1.00, 1/N0 = 65535 * 2^-16
        self.assertEqual(ingest.derive(16), (4, 65535, -11, False))
        self.assertEqual(ingest.derive(0), (0, 65535, -16, True))
        self.assertEqual(ingest.derive(1), (1, 65535, -15, False))
        self.assertEqual(ingest.derive(2 ** 32 - 1), (65535, 32768, 16, False))
        for n0reg in (3, 100, 12345, 2 ** 20 + 7, 3 * 10 ** 9):
            sqrt_n0, inv_mant, inv_exp, _ = ingest.derive(n0reg)
            self.assertTrue(sqrt_n0 ** 2 <= n0reg < (sqrt_n0 + 1) ** 2)
            self.assertAlmostEqual(inv_mant * 2.0 ** (-27 - inv_exp) * n0reg / 16, 1.0, delta=1e-4)

    def test_exponent(self):
        rng = np.random.default_rng(11)
        for _ in range(200):
            nstreams = int(rng.integers(1, 5))
            qam = [int(q) for q in rng.integers(0, 4, 4)]
            h = common.rayleigh(rng, float(rng.choice([1, 50, 3000, 30000])), (4, 4))
            h_re, h_im = common.port(h.real), common.port(h.imag)
            sqrt_n0 = int(rng.integers(0, 65536))
            a_re, a_im, x, e_t = ingest.ingest_tone(h_re, h_im, qam, nstreams, sqrt_n0)
            top = max(np.max(np.abs(a_re)), np.max(np.abs(a_im)), np.max(x))
            if top == 0:
                continue
            self.assertTrue(2 ** 12 <= top <= 2 ** 13)
            self.assertTrue(-4 <= e_t <= 30)
            self.assertFalse(np.any(a_re[:, nstreams:]) or np.any(a_im[:, nstreams:]) or np.any(x[nstreams:]))
            scale = 46341, 20724, 10112, 5026
            for j in range(nstreams):
                want = h_re[:, j] * scale[qam[j]] * 2.0 ** (e_t - 16)
                self.assertLessEqual(np.max(np.abs(a_re[:, j] - want)), 0.5)

    def test_zero_tone(self):
        zero = np.zeros((4, 4), dtype=np.int64)
        a_re, a_im, x, e_t = ingest.ingest_tone(zero, zero, [2] * 4, 4, 0)
        self.assertEqual(e_t, 30)
        self.assertFalse(np.any(a_re) or np.any(a_im) or np.any(x))
