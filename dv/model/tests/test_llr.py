"""LLR rules, stream mapping and the output beat."""

import unittest

import numpy as np

from ankmodel import kbest, llr, out
from ankmodel.consts import PED_MAX

from . import common


class LlrSigns(unittest.TestCase):
    def test_signs_follow_sent_bits(self):
        # At high SNR every LLR sign must give the sent label bit, in both standards
        rng = np.random.default_rng(38211)
        wrong = 0
        total = 0
        for trial in range(80):
            nstreams = 1 + trial % 4
            qam = [int(q) for q in rng.integers(0, 4, 4)]
            k = (4, 8, 16)[trial % 3]
            std = trial % 2
            n0 = nstreams * 2048 ** 2 / 10 ** 4.5
            h, scaled, res, derived = common.tone(common.rayleigh(rng, 2048, (4, 4)), qam, nstreams,
                                                  int(16 * n0))
            idx, y_re, y_im = common.transmit(rng, h, qam, nstreams, n0)
            z_re, z_im, _ = common.z_of(res, scaled[3], y_re, y_im)
            paths, _ = kbest.detect(z_re, z_im, res.slices, res.perm, [qam[p] for p in res.perm], nstreams, k)
            result = llr.llr_vector(paths, res.perm, qam, nstreams, scaled[3], int(16 * n0), *derived[1:], 127, std)
            for j in range(nstreams):
                for dim, values in ((0, result.llr_i), (1, result.llr_q)):
                    bits = llr.label_bits(int(idx[j][dim]), qam[j], std)
                    for b, bit in enumerate(bits):
                        total += 1
                        wrong += (values[j][b] <= 0) != bool(bit)
                    self.assertFalse(any(values[j][len(bits):]))
            for j in range(nstreams, 4):
                self.assertFalse(any(result.llr_i[j]) or any(result.llr_q[j]))
        self.assertGreater(total, 500)
        self.assertLessEqual(wrong, total // 200)


def one_path(ped, hist):
    return kbest.Path(ped=ped, hist=hist + [0] * (8 - len(hist)))


class LlrRules(unittest.TestCase):
    def test_missing_counter_hypothesis(self):
        # One 16-QAM stream, both paths share the I level, Q levels differ in the last bit
        paths = [one_path(100, [2, 1]), one_path(300, [2, 2])]
        res = llr.llr_vector(paths, [0, 1, 2, 3], [1, 0, 0, 0], 1, 0, 0, 65535, -16, False, 50, 0)
        # I level index 2 is 802.11 label 11, no path with a 0, so -CLIP
        self.assertEqual(res.llr_i[0][:2], [-50, -50])
        # Q index 1 is 01 and index 2 is 11: bit 0 differs, bit 1 is 1 in both
        self.assertEqual(res.llr_q[0][1], -50)
        self.assertTrue(res.llr_clip)

    def test_scaling(self):
        # The best path sends I bit 1 and the other path is 200 PED units worse. With N0 = 1
        # and e_t = 12 that is 200 * 2^14 * 2^-24 = 0.195, so -0.78 LSB, which rounds to -1
        inv_mant, inv_exp = 65535, -11
        paths = [one_path(0, [1, 1]), one_path(200, [0, 0])]
        res = llr.llr_vector(paths, [0, 1, 2, 3], [0, 0, 0, 0], 1, 12, 16, inv_mant, inv_exp, False, 127, 0)
        self.assertEqual((res.llr_i[0][0], res.llr_q[0][0]), (-1, -1))
        self.assertFalse(res.llr_clip)

    def test_zero_forcing(self):
        paths = [one_path(5, [1, 1]), one_path(5, [0, 1]), one_path(9, [1, 0])]
        res = llr.llr_vector(paths, [0, 1, 2, 3], [0, 0, 0, 0], 1, 0, 0, 65535, -16, True, 33, 0)
        self.assertEqual((res.llr_i[0][0], res.llr_q[0][0]), (0, -33))

    def test_ped_saturation_flag(self):
        paths = [one_path(7, [1, 1]), one_path(PED_MAX, [0, 0])]
        res = llr.llr_vector(paths, [0, 1, 2, 3], [0, 0, 0, 0], 1, 0, 16, 65535, -11, False, 127, 0)
        self.assertTrue(res.ped_sat)


class OutputBeat(unittest.TestCase):
    def test_byte_order(self):
        result = llr.LlrResult()
        result.llr_i[1] = [1, 2, 3, 0]
        result.llr_q[1] = [-1, -2, -3, 0]
        result.llr_i[0] = [5, 0, 0, 0]
        result.llr_q[0] = [6, 0, 0, 0]
        flags = dict(rank_def=False, zsat=True, ped_sat=False, llr_clip=True, perr=False)

        tdata, tkeep, tuser, tlast = out.beat(result, [0, 2, 0, 0], 2, 0, 5, 3, flags, True)
        self.assertEqual([(tdata >> (8 * n)) & 0xFF for n in range(16)],
                         [5, 6, 0, 0, 0, 0, 0, 0, 1, 2, 3, 0xFF, 0xFE, 0xFD, 0, 0])
        self.assertEqual(tkeep, 0b0011_1111_0000_0011)
        self.assertEqual(tuser, 5 | (3 << 10) | (1 << 23) | (1 << 25))
        self.assertEqual(tlast, 1)

        tdata, _, _, _ = out.beat(result, [0, 2, 0, 0], 2, 1, 5, 3, flags, False)
        self.assertEqual([(tdata >> (8 * n)) & 0xFF for n in range(8, 16)],
                         [1, 0xFF, 2, 0xFE, 3, 0xFD, 0, 0])
