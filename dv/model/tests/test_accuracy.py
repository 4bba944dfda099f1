"""Small run of the accuracy runner."""

import unittest

import accuracy


class AccuracySmoke(unittest.TestCase):
    def test_against_exhaustive_maxlog(self):
        stats = accuracy.run(48, 22.0, [1, 1, 1, 1], 2, 4, reference="exact", seed=5)
        self.assertEqual(stats["vectors"], 48)
        self.assertGreater(stats["confident"], 300)
        self.assertGreaterEqual(stats["agree"] / stats["confident"], 0.99)
        self.assertLessEqual(stats["model_errors"], stats["bits"] // 50)

    def test_64qam_k8(self):
        stats = accuracy.run(24, 30.0, [2, 2, 2, 2], 4, 8, seed=6)
        self.assertLessEqual(stats["float_errors"], stats["bits"] // 50)
        self.assertGreaterEqual(stats["agree"] / stats["confident"], 0.97)
