"""Exact soft-in soft-out reference against hand-worked and brute-force results."""

import itertools
import unittest

import numpy as np

from ankmodel import exact_siso
from ankmodel.consts import COL_SCALE

from . import common

C_QPSK = COL_SCALE[0] / 65536.0


def label_string(idx, q, std):
    text = format(idx ^ (idx >> 1), f"0{q}b")
    return text.translate(str.maketrans("01", "10")) if std else text


def brute_force(y, h, qam, nstreams, n0, std, prior):
    """L_D by loops over every candidate, with plain Python arithmetic."""
    best = {}
    per_stream = [list(itertools.product(range(2 << qam[j]), repeat=2)) for j in range(nstreams)]
    for choice in itertools.product(*per_stream):
        metric = 0.0
        symbols = []
        for j, (i_idx, q_idx) in enumerate(choice):
            levels = 2 << qam[j]
            scale = COL_SCALE[qam[j]] / 65536.0
            symbols.append(complex(2 * i_idx - levels + 1, 2 * q_idx - levels + 1) * scale)
            for d, level in enumerate((i_idx, q_idx)):
                for b, bit in enumerate(label_string(level, qam[j] + 1, std)):
                    a = prior[j][d][b]
                    if (a > 0 and bit == "1") or (a < 0 and bit == "0"):
                        metric += abs(a)
        for r in range(len(y)):
            e = complex(y[r]) - sum(complex(h[r][j]) * symbols[j] for j in range(nstreams))
            metric += (e.real * e.real + e.imag * e.imag) / n0
        for j, (i_idx, q_idx) in enumerate(choice):
            for d, level in enumerate((i_idx, q_idx)):
                for b, bit in enumerate(label_string(level, qam[j] + 1, std)):
                    key = (j, d, b, bit)
                    best[key] = min(best.get(key, float("inf")), metric)
    return [[[best[(j, d, b, "1")] - best[(j, d, b, "0")] for b in range(qam[j] + 1)] for d in (0, 1)]
            for j in range(nstreams)]


def zero_prior(qam, nstreams):
    return [[[0.0] * (qam[j] + 1) for _ in (0, 1)] for j in range(nstreams)]


def random_prior(rng, qam, nstreams, sigma=3.0):
    return [[list(rng.normal(0.0, sigma, qam[j] + 1)) for _ in (0, 1)] for j in range(nstreams)]


def draw(rng, qam, nrows, nstreams, n0):
    """Port-scaled Rayleigh channel and a received vector from random symbols."""
    h = np.round(common.rayleigh(rng, 2048.0, (nrows, nstreams)))
    x = np.zeros(nstreams, dtype=complex)
    for j in range(nstreams):
        levels = 2 << qam[j]
        s = 2 * rng.integers(0, levels, 2) - (levels - 1)
        x[j] = complex(*s) * COL_SCALE[qam[j]] / 65536.0
    y = np.round(h @ x + common.rayleigh(rng, np.sqrt(n0), nrows))
    return y, h


class TestExactSiso(unittest.TestCase):

    def assert_llrs(self, got, want, places=7):
        self.assertEqual(len(got), len(want))
        for got_stream, want_stream in zip(got, want):
            self.assertEqual(len(got_stream), 2)
            for got_dim, want_dim in zip(got_stream, want_stream):
                self.assertEqual(len(got_dim), len(want_dim))
                for a, b in zip(got_dim, want_dim):
                    self.assertAlmostEqual(a, b, places=places)

    def test_labels_of_16qam(self):
        # I levels -3, -1, +1, +3
        self.assertEqual(exact_siso.labels(1, 0).tolist(), [[0, 0], [0, 1], [1, 1], [1, 0]])
        self.assertEqual(exact_siso.labels(1, 1).tolist(), [[1, 1], [1, 0], [0, 0], [0, 1]])

    def test_qpsk_by_hand(self):
        # h c = 2c on a real channel. A dimension with received value v has the terms
        # (v - 2c)^2 / n0 at level +1 (label 1) and (v + 2c)^2 / n0 at -1 (label 0),
        # so their difference is -8 c v / n0: -8c for I at 0.5 and +4c for Q at -0.25.
        y, h, n0 = [0.5 - 0.25j], [[2.0]], 0.5
        terms = {(v, s): (v - 2 * C_QPSK * s) ** 2 / n0 for v in (0.5, -0.25) for s in (-1, 1)}
        want_i = terms[(0.5, 1)] - terms[(0.5, -1)]
        want_q = terms[(-0.25, 1)] - terms[(-0.25, -1)]
        self.assertAlmostEqual(want_i, -8 * C_QPSK, places=12)
        self.assertAlmostEqual(want_q, 4 * C_QPSK, places=12)

        plain = zero_prior([0], 1)
        self.assert_llrs(exact_siso.extrinsic(y, h, [0], 1, n0, 0, plain), [[[-8 * C_QPSK], [4 * C_QPSK]]], 12)
        self.assert_llrs(exact_siso.extrinsic(y, h, [0], 1, n0, 1, plain), [[[8 * C_QPSK], [-4 * C_QPSK]]], 12)

        # A prior of 1.5 for bit 0 on I costs 1.5 on the level +1 only
        prior = [[[1.5], [0.0]]]
        self.assert_llrs(exact_siso.posterior(y, h, [0], 1, n0, 0, prior), [[[1.5 - 8 * C_QPSK], [4 * C_QPSK]]], 12)
        self.assert_llrs(exact_siso.extrinsic(y, h, [0], 1, n0, 0, prior), [[[-8 * C_QPSK], [4 * C_QPSK]]], 12)

    def test_zero_prior_against_brute_force(self):
        rng = np.random.default_rng(11)
        for qam, nrows in (([0, 1], 2), ([1, 1], 2), ([2], 1), ([0, 0, 1], 3), ([1, 0], 3)):
            nstreams = len(qam)
            n0 = nstreams * 2048.0 ** 2 / 10 ** 1.5
            for _ in range(3):
                y, h = draw(rng, qam, nrows, nstreams, n0)
                prior = zero_prior(qam, nstreams)
                for std in (0, 1):
                    want = brute_force(y, h, qam, nstreams, n0, std, prior)
                    self.assert_llrs(exact_siso.extrinsic(y, h, qam, nstreams, n0, std, prior), want)
                    self.assert_llrs(exact_siso.posterior(y, h, qam, nstreams, n0, std, prior), want)

    def test_priors_against_brute_force(self):
        rng = np.random.default_rng(12)
        for qam in ([0, 1], [1, 1], [0, 2]):
            nstreams = len(qam)
            n0 = nstreams * 2048.0 ** 2 / 10 ** 1.2
            for _ in range(3):
                y, h = draw(rng, qam, 2, nstreams, n0)
                prior = random_prior(rng, qam, nstreams)
                for std in (0, 1):
                    l_d = brute_force(y, h, qam, nstreams, n0, std, prior)
                    l_e = [[[v - a for v, a in zip(dim, prior_dim)] for dim, prior_dim in zip(stream, prior_stream)]
                           for stream, prior_stream in zip(l_d, prior)]
                    self.assert_llrs(exact_siso.posterior(y, h, qam, nstreams, n0, std, prior), l_d)
                    self.assert_llrs(exact_siso.extrinsic(y, h, qam, nstreams, n0, std, prior), l_e)

    def test_strong_prior_decides_the_bit(self):
        rng = np.random.default_rng(13)
        qam, nstreams = [1, 1], 2
        n0 = nstreams * 2048.0 ** 2 / 10 ** 1.5
        checked = 0
        for _ in range(20):
            y, h = draw(rng, qam, 2, nstreams, n0)
            prior = random_prior(rng, qam, nstreams)
            for j, d, b in itertools.product(range(nstreams), (0, 1), range(2)):
                prior[j][d][b] = 0.0
                own = exact_siso.extrinsic(y, h, qam, nstreams, n0, 0, prior)[j][d][b]
                if abs(own) < 0.5:
                    continue

                # A prior well past the channel's evidence and against it
                prior[j][d][b] = -np.sign(own) * (abs(own) + 40.0)
                l_d = exact_siso.posterior(y, h, qam, nstreams, n0, 0, prior)[j][d][b]
                l_e = exact_siso.extrinsic(y, h, qam, nstreams, n0, 0, prior)[j][d][b]
                self.assertEqual(np.sign(l_d), np.sign(prior[j][d][b]))
                self.assertGreater(abs(l_d), 39.0)
                self.assertAlmostEqual(l_e, own, places=7)
                prior[j][d][b] = 0.0
                checked += 1
        self.assertGreater(checked, 40)

    def test_standards_have_opposite_signs(self):
        rng = np.random.default_rng(14)
        for qam in ([0, 1], [1, 1], [2, 0]):
            nstreams = len(qam)
            n0 = nstreams * 2048.0 ** 2 / 10 ** 1.5
            y, h = draw(rng, qam, 2, nstreams, n0)

            # The complement flips every label bit, so the same bit position flips sign
            plain = zero_prior(qam, nstreams)
            first = exact_siso.extrinsic(y, h, qam, nstreams, n0, 0, plain)
            second = exact_siso.extrinsic(y, h, qam, nstreams, n0, 1, plain)
            self.assert_llrs(second, [[[-v for v in dim] for dim in stream] for stream in first])
            nonzero = [v for stream in first for dim in stream for v in dim if abs(v) > 1e-6]
            self.assertTrue(nonzero)

            # A prior written for the complemented label carries the opposite sign
            prior = random_prior(rng, qam, nstreams)
            negated = [[[-v for v in dim] for dim in stream] for stream in prior]
            first = exact_siso.extrinsic(y, h, qam, nstreams, n0, 0, prior)
            second = exact_siso.extrinsic(y, h, qam, nstreams, n0, 1, negated)
            self.assert_llrs(second, [[[-v for v in dim] for dim in stream] for stream in first])

    def test_2x2_16qam_enumerates_256_candidates(self):
        idx = exact_siso.candidates([1, 1], 2)
        self.assertEqual(idx.shape, (256, 4))
        self.assertEqual(len({tuple(row) for row in idx.tolist()}), 256)
        for column in idx.T:
            self.assertEqual(np.bincount(column).tolist(), [64] * 4)

        # Noise-free y on a lattice point: every posterior sign gives the label sent
        rng = np.random.default_rng(15)
        h = np.round(common.rayleigh(rng, 2048.0, (2, 2)))
        sent = idx[137]
        x = (2 * sent[0::2] - 3 + 1j * (2 * sent[1::2] - 3)) * COL_SCALE[1] / 65536.0
        l_d = exact_siso.posterior(h @ x, h, [1, 1], 2, 1000.0, 0, zero_prior([1, 1], 2))
        for j, d in itertools.product(range(2), (0, 1)):
            label = exact_siso.labels(1, 0)[sent[2 * j + d]]
            self.assertEqual([0 if v > 0 else 1 for v in l_d[j][d]], label.tolist())

    def test_clip_and_port_width(self):
        rng = np.random.default_rng(16)
        qam, nstreams = [1, 0], 2
        n0 = nstreams * 2048.0 ** 2 / 10 ** 3.0
        y, h = draw(rng, qam, 2, nstreams, n0)
        prior = random_prior(rng, qam, nstreams)
        full = exact_siso.extrinsic(y, h, qam, nstreams, n0, 0, prior)
        self.assertGreater(max(abs(v) for stream in full for dim in stream for v in dim), 8.0)

        clipped = exact_siso.extrinsic(y, h, qam, nstreams, n0, 0, prior, clip=8.0)
        self.assert_llrs(clipped, [[[min(max(v, -8.0), 8.0) for v in dim] for dim in stream] for stream in full])

        # Zero columns and QAM codes past the stream count, as on the four-antenna ports
        wide = np.zeros((2, 4), dtype=complex)
        wide[:, :2] = h
        self.assert_llrs(exact_siso.extrinsic(y, wide, qam + [0, 0], nstreams, n0, 0, prior), full)


if __name__ == "__main__":
    unittest.main()
