"""K-best stages against an exhaustive expansion of the same parents."""

import unittest

import numpy as np

from ankmodel import kbest
from ankmodel.consts import BRANCHES, PED_MAX, pam_levels

from . import common


def exact_stage(parents, stage, z_re, z_im, slices, row_qam, nstreams, k):
    """The stage from first principles: exact argsort of |u - R s|, outer level first on a tie."""
    pair = (stage + 1) // 2
    cands = []
    if pair > nstreams:
        return [(p.ped, a, 0) for a, p in enumerate(parents)][:k]
    m = nstreams - pair
    L = pam_levels(row_qam[m])
    R = slices[pair - 1][0]
    for a, parent in enumerate(parents):
        if stage % 2:
            u, _ = kbest.row_u(parent, z_re, z_im, slices, row_qam, nstreams, pair)
        else:
            u = parent.u_pend
        levels = sorted(range(-(L - 1), L, 2), key=lambda s: (abs(u - R * s), -abs(s)))
        count = min(k, L) if stage == 1 else min(BRANCHES[k][a], L)
        for n, s in enumerate(levels[:count]):
            ped = min(parent.ped + ((u - R * s) ** 2 >> 14), PED_MAX)
            cands.append((ped, n, 0) if stage == 1 else (ped, a, n))
    return sorted(cands)[:k]


class KBest(unittest.TestCase):
    def vectors(self, count, seed):
        rng = np.random.default_rng(seed)
        for _ in range(count):
            nstreams = int(rng.integers(1, 5))
            qam = [int(q) for q in rng.integers(0, 4, 4)]
            k = int(rng.choice([4, 8, 16]))
            snr = rng.uniform(0, 35)
            n0 = nstreams * 2048 ** 2 / 10 ** (snr / 10)
            h, scaled, res, _ = common.tone(common.rayleigh(rng, 2048, (4, 4)), qam, nstreams, int(16 * n0))
            _, y_re, y_im = common.transmit(rng, h, qam, nstreams, n0)
            z_re, z_im, _ = common.z_of(res, scaled[3], y_re, y_im)
            row_qam = [qam[p] for p in res.perm]
            yield z_re, z_im, res, row_qam, nstreams, k

    def test_stages_exact(self):
        for z_re, z_im, res, row_qam, nstreams, k in self.vectors(150, 1):
            _, stages = kbest.detect(z_re, z_im, res.slices, res.perm, row_qam, nstreams, k)
            parents = [kbest.Path(ped=0)]
            for stage, paths in enumerate(stages, start=1):
                want = exact_stage(parents, stage, z_re, z_im, res.slices, row_qam, nstreams, k)
                got = [(p.ped, p.parent, p.branch) for p in paths]
                self.assertEqual(got, want, (stage, nstreams, k))
                parents = paths

    def test_histories(self):
        for z_re, z_im, res, row_qam, nstreams, k in self.vectors(60, 2):
            _, stages = kbest.detect(z_re, z_im, res.slices, res.perm, row_qam, nstreams, k)
            previous = [kbest.Path(ped=0)]
            for stage, paths in enumerate(stages, start=1):
                pair = (stage + 1) // 2
                for p in paths:
                    parent = previous[0] if stage == 1 else previous[p.parent]
                    self.assertEqual(p.hist[:stage - 1], parent.hist[:stage - 1])
                    if pair > nstreams:
                        self.assertEqual((p.hist[stage - 1], p.ped, p.branch), (0, parent.ped, 0))
                    else:
                        L = pam_levels(row_qam[nstreams - pair])
                        self.assertEqual(p.level, 2 * p.hist[stage - 1] - (L - 1))
                    if stage % 2 == 0 or pair > nstreams:
                        self.assertEqual(p.u_pend, 0)
                previous = paths

    def test_list_sizes(self):
        for z_re, z_im, res, row_qam, nstreams, k in self.vectors(60, 3):
            final, stages = kbest.detect(z_re, z_im, res.slices, res.perm, row_qam, nstreams, k)
            L = pam_levels(row_qam[nstreams - 1])
            self.assertEqual(len(stages[0]), min(k, L))
            self.assertLessEqual(len(final), k)
            self.assertEqual(final, stages[-1])

    def test_ped_saturation(self):
        slices = [(100, [0, 0, 0], [0, 0, 0])] + [(0, [0, 0, 0], [0, 0, 0])] * 3
        final, _ = kbest.detect([2 ** 21 - 1, 0, 0, 0], [2 ** 21 - 1, 0, 0, 0], slices, [0, 1, 2, 3],
                                [0, 0, 0, 0], 1, 4)
        self.assertEqual([p.ped for p in final], [PED_MAX] * 4)

    def test_ties_by_index(self):
        # u on the 1-3 boundary gives two branches of equal PED per parent
        slices = [(1 << 12, [0, 0, 0], [0, 0, 0]), (1 << 12, [0, 0, 0], [0, 0, 0])] + [(0, [0, 0, 0], [0, 0, 0])] * 2
        z = [0, 2 << 12, 0, 0]
        final, stages = kbest.detect(z, z, slices, [0, 1, 2, 3], [1, 1, 0, 0], 2, 8)
        root = [(p.ped, p.level, p.parent) for p in stages[0]]
        self.assertEqual(root, [(1024, 3, 0), (1024, 1, 1), (9216, -1, 2), (25600, -3, 3)])
        for paths in stages:
            keys = [(p.ped, p.parent, p.branch) for p in paths]
            self.assertEqual(keys, sorted(keys))
