"""A priori input: penalties, label tables, the per-path sort, extrinsic LLRs and the prior stream."""

import os
import tempfile
import unittest

import numpy as np

import accuracy
import gen_top
import gen_topj
from ankmodel import floating, framing, ingest, kbest, llr, prior, top
from ankmodel.consts import BRANCHES, PED_MAX, bits_per_dim, index_of, pam_levels
from ankmodel.fixed import rnd

from . import common
from .test_labels import IEEE_80211, ts_38211_level


def level_bits(qam, std):
    """Label bits of every level index from the standards' own tables, bit 0 first."""
    if std == 0:
        return {index_of(level, qam): [int(c) for c in code] for code, level in IEEE_80211[qam].items()}
    q = bits_per_dim(qam)
    table = {}
    for code in range(1 << q):
        bits = [(code >> (q - 1 - b)) & 1 for b in range(q)]
        table[index_of(ts_38211_level(bits), qam)] = bits
    return table


class PenaltyConversion(unittest.TestCase):
    def test_mantissa_and_shift(self):
        for n0reg in (1, 7, 0x8000, 0xFFFF, 0x10000, 123456789, 0xFFFFFFFF):
            nm = prior.pen_mant(n0reg)
            _, _, inv_exp, _ = ingest.derive(n0reg)
            self.assertTrue(1 << 15 <= nm < 1 << 16, n0reg)
            self.assertEqual(nm, n0reg >> inv_exp if inv_exp >= 0 else n0reg << -inv_exp)
        self.assertEqual(prior.pen_mant(0), 0)
        self.assertEqual(prior.pen_mant(5000, apriori=False), 0)
        self.assertEqual(prior.pen_shift(16, 30), 20 - 16 - 60)
        self.assertEqual(prior.pen_shift(-15, -3), 41)
        self.assertEqual(prior.pen_shift(-16, -2), 40)

    def test_rounding(self):
        # 1 x 2^15 at a shift of 16 is exactly one half, which rounds up
        self.assertEqual(prior.pen(1, 1 << 15, 16), 1)
        self.assertEqual(prior.pen(-1, 1 << 15, 16), 1)
        self.assertEqual(prior.pen(1, (1 << 15) - 1 + (1 << 15), 17), 0)
        self.assertEqual(prior.pen(3, 0xC000, 16), rnd(3 * 0xC000, 16))
        self.assertEqual(prior.pen(3, 0xC000, 16), 2)
        self.assertEqual(prior.pen(0, 0xFFFF, -56), 0)

    def test_left_shift_and_saturation(self):
        self.assertEqual(prior.pen(5, 0x8001, 0), 5 * 0x8001)
        self.assertEqual(prior.pen(2, 0x8000, -3), 2 * 0x8000 * 8)
        self.assertEqual(prior.pen(127, 0xFFFF, -5), PED_MAX)
        self.assertEqual(prior.pen(-128, 0xFFFF, -56), PED_MAX)
        self.assertEqual(prior.pen(1, 0xFFFF, 41), 0)

    def test_minus_128(self):
        # -128 is legal and has the magnitude 128
        self.assertEqual(prior.pen(-128, 0x9000, 10), rnd(128 * 0x9000, 10))
        self.assertGreater(prior.pen(-128, 0x9000, 10), prior.pen(127, 0x9000, 10))

    def test_n0_zero(self):
        nm = prior.pen_mant(0)
        for a in (-128, -1, 1, 127):
            for shift in (-56, 0, 41):
                self.assertEqual(prior.pen(a, nm, shift), 0)

    def test_inverse_of_llr_scaling(self):
        # A PEDC difference of pen(a) comes back as an LLR of |a| to within one LSB
        rng = np.random.default_rng(9)
        for _ in range(2000):
            n0reg = int(rng.integers(1, 1 << 32))
            e_t = int(rng.integers(-3, 31))
            _, inv_mant, inv_exp, _ = ingest.derive(n0reg)
            shift = prior.pen_shift(inv_exp, e_t)
            a = int(rng.integers(-128, 128))
            penalty = prior.pen(a, prior.pen_mant(n0reg), shift)
            if penalty == PED_MAX or penalty < 64:
                continue
            self.assertLessEqual(abs(rnd(penalty * inv_mant, 11 + inv_exp + 2 * e_t) - abs(a)), 1,
                                 (n0reg, e_t, a))


class LabelTables(unittest.TestCase):
    def test_every_constellation_and_standard(self):
        rng = np.random.default_rng(11)
        for qam in range(4):
            q = bits_per_dim(qam)
            for std in (0, 1):
                labels = level_bits(qam, std)
                for _ in range(40):
                    priors = [int(v) for v in rng.integers(-128, 128, q)]
                    priors[int(rng.integers(0, q))] = int(rng.choice([0, -128, 127]))
                    nm, shift = int(rng.integers(1 << 15, 1 << 16)), int(rng.integers(-4, 30))
                    want = []
                    for idx in range(pam_levels(qam)):
                        cost = 0
                        for a, bit in zip(priors, labels[idx]):
                            if (a > 0 and bit == 1) or (a < 0 and bit == 0):
                                cost += prior.pen(a, nm, shift)
                        want.append(cost)
                    self.assertEqual(prior.penalty_table(priors, qam, std, nm, shift), want, (qam, std))

    def test_byte_places(self):
        # 802.11 keeps I bits then Q bits, 38.211 interleaves them
        tdata = sum((16 * j + n) << (8 * (8 * j + n)) for j in range(4) for n in range(8))
        prior_i, prior_q = prior.decode(tdata, [3, 1, 0, 2], 3, 0)
        self.assertEqual(prior_i[0], [0, 1, 2, 3])
        self.assertEqual(prior_q[0], [4, 5, 6, 7])
        self.assertEqual((prior_i[1], prior_q[1]), ([16, 17, 0, 0], [18, 19, 0, 0]))
        self.assertEqual((prior_i[2], prior_q[2]), ([32, 0, 0, 0], [33, 0, 0, 0]))
        self.assertEqual((prior_i[3], prior_q[3]), ([0] * 4, [0] * 4))
        prior_i, prior_q = prior.decode(tdata, [3, 1, 0, 2], 3, 1)
        self.assertEqual((prior_i[0], prior_q[0]), ([0, 2, 4, 6], [1, 3, 5, 7]))
        self.assertEqual((prior_i[1], prior_q[1]), ([16, 18, 0, 0], [17, 19, 0, 0]))

        # Signed bytes, and encode keeps only the active bytes
        prior_i, prior_q = prior.decode(0x80FF, [0] * 4, 1, 0)
        self.assertEqual((prior_i[0][0], prior_q[0][0]), (-1, -128))
        for std in (0, 1):
            qam = [3, 2, 1, 0]
            full = int.from_bytes(np.random.default_rng(std).bytes(32), "little")
            prior_i, prior_q = prior.decode(full, qam, 4, std)
            self.assertEqual(prior.encode(prior_i, prior_q, qam, 4, std), full & self.byte_mask(qam))

    @staticmethod
    def byte_mask(qam):
        keep = prior.kept_bytes(qam, 4)
        return sum(0xFF << (8 * b) for b in range(32) if keep >> b & 1)

    def test_stage_tables(self):
        # Stage 2p-1 takes the I priors of stream perm[N - p], stage 2p its Q priors
        prior_i = [[10 * j + 1, -(10 * j + 2), 0, 0] for j in range(4)]
        prior_q = [[-(10 * j + 3), 10 * j + 4, 0, 0] for j in range(4)]
        perm = [2, 0, 1, 3]
        qam = [1, 1, 1, 1]
        tables = prior.stage_tables(prior_i, prior_q, perm, qam, 3, 0, 0x8000, 0, n_ant=4)
        for p, stream in ((1, 1), (2, 0), (3, 2)):
            self.assertEqual(tables[2 * p - 2], prior.penalty_table(prior_i[stream][:2], 1, 0, 0x8000, 0))
            self.assertEqual(tables[2 * p - 1], prior.penalty_table(prior_q[stream][:2], 1, 0, 0x8000, 0))
        self.assertEqual(tables[6:], [None, None])
        rows = prior.rows(prior_i, prior_q, perm, 3)
        self.assertEqual([r[0][0] for r in rows], [11, 1, 21, 0])


def exact_stage(parents, stage, z_re, z_im, slices, row_qam, nstreams, k, table):
    """A stage from first principles: each path's first b branches in distance order, with the
    stage's penalties, and the K smallest by (PED, path rank, branch rank)."""
    pair = (stage + 1) // 2
    if pair > nstreams:
        return [(p.ped, a, 0) for a, p in enumerate(parents)][:k]
    m = nstreams - pair
    L = pam_levels(row_qam[m])
    R = slices[pair - 1][0]
    cands = []
    for a, parent in enumerate(parents):
        u = kbest.row_u(parent, z_re, z_im, slices, row_qam, nstreams, pair)[0] if stage % 2 else parent.u_pend
        levels = sorted(range(-(L - 1), L, 2), key=lambda s: (abs(u - R * s), -abs(s)))
        count = min(k, L) if stage == 1 else min(BRANCHES[k][a], L)
        for n, s in enumerate(levels[:count]):
            ped = min(parent.ped + ((u - R * s) ** 2 >> 14) + table[index_of(s, row_qam[m])], PED_MAX)
            cands.append((ped, n, 0) if stage == 1 else (ped, a, n))
    return sorted(cands)[:k]


def vector(rng, nstreams, qam, snr_db, n_ant=4):
    n0 = nstreams * 2048 ** 2 / 10 ** (snr_db / 10)
    n0reg = int(16 * n0)
    h, scaled, res, derived = common.tone(common.rayleigh(rng, 2048, (4, 4)), qam, nstreams, n0reg)
    idx, y_re, y_im = common.transmit(rng, h, qam, nstreams, n0)
    z_re, z_im, _ = common.z_of(res, scaled[3], y_re, y_im)
    return idx, z_re, z_im, scaled[3], res, derived, n0reg


class SortNetwork(unittest.TestCase):
    def test_stages_with_penalties(self):
        rng = np.random.default_rng(17)
        for trial in range(60):
            nstreams = 1 + trial % 4
            qam = [int(q) for q in rng.integers(0, 4, 4)]
            k = (4, 8, 16)[trial % 3]
            std = trial % 2
            _, z_re, z_im, e_t, res, derived, n0reg = vector(rng, nstreams, qam, float(rng.uniform(5, 30)))
            tdata = int.from_bytes(rng.bytes(32), "little")
            _, tables = prior.vector_tables(tdata, qam, nstreams, std, res.perm, n0reg, derived[2], e_t)
            row_qam = [qam[p] for p in res.perm]
            _, stages = kbest.detect(z_re, z_im, res.slices, res.perm, row_qam, nstreams, k, penalties=tables)
            parents = [kbest.Path(ped=0)]
            for stage, paths in enumerate(stages, start=1):
                want = exact_stage(parents, stage, z_re, z_im, res.slices, row_qam, nstreams, k,
                                   tables[stage - 1] or [0] * 16)
                self.assertEqual([(p.ped, p.parent, p.branch) for p in paths], want, (trial, stage))
                parents = paths

    def test_network_order(self):
        # Branches in distance order with penalties come out by (PED, rank); equal PEDs keep rank
        c = [kbest.Candidate(ped, 0, n, 0, 0, 0) for n, ped in enumerate([40, 10, 40, 5, 10, 7])]
        self.assertEqual([x.branch for x in kbest.sort_network(c)], [3, 5, 1, 4, 0, 2])

    def test_no_penalty_keeps_order(self):
        rng = np.random.default_rng(4)
        for _ in range(40):
            nstreams = 4
            qam = [int(q) for q in rng.integers(0, 4, 4)]
            _, z_re, z_im, _, res, _, _ = vector(rng, nstreams, qam, 12.0)
            row_qam = [qam[p] for p in res.perm]
            _, stages = kbest.detect(z_re, z_im, res.slices, res.perm, row_qam, nstreams, 16)
            for stage in range(2, 9):
                lists = kbest.stage_candidates(stages[stage - 2], stage, z_re, z_im, res.slices, row_qam,
                                               nstreams, 16)
                for branches in lists:
                    self.assertEqual(kbest.sort_network(branches), branches)


def packet_streams(rng, settings, n_ant=4):
    """H and y beats of one random packet, and the level indices sent."""
    width = max(n_ant, 4)
    n0 = settings.n0reg / 16
    hs = []
    h_stream = []
    for t in range(settings.tones):
        h = common.rayleigh(rng, 2048, (width, width))
        h[:, settings.nstreams:] = 0
        h_re, h_im = common.port(h.real), common.port(h.imag)
        hs.append(h_re + 1j * h_im)
        h_stream += [framing.Beat(w, t, 0) for w in framing.h_beats_of(h_re, h_im, width)]
    h_stream[-1].tlast = 1
    y_stream = []
    sent = []
    count = settings.tones * settings.symbols
    for n in range(count):
        idx, y_re, y_im = common.transmit(rng, hs[n % settings.tones], settings.qam, settings.nstreams, n0)
        y_stream.append(framing.Beat(framing.y_beat_of(y_re, y_im), framing.y_index(settings.tones, n),
                                     int(n == count - 1)))
        sent.append(idx)
    return h_stream, y_stream, sent


def prior_stream(settings, values):
    """Prior beats of a packet from per-vector (prior_i, prior_q)."""
    count = settings.tones * settings.symbols
    return [framing.Beat(prior.encode(*values[n], settings.qam, settings.nstreams, settings.std),
                         framing.y_index(settings.tones, n), int(n == count - 1)) for n in range(count)]


def strong(settings, sent, magnitude):
    """Priors of magnitude on every bit, with the sign of the bit sent."""
    values = []
    for idx in sent:
        prior_i = [[0] * 4 for _ in range(4)]
        prior_q = [[0] * 4 for _ in range(4)]
        for j in range(settings.nstreams):
            for dim, out in ((0, prior_i), (1, prior_q)):
                for b, bit in enumerate(llr.label_bits(int(idx[j][dim]), settings.qam[j], settings.std)):
                    out[j][b] = magnitude if bit == 0 else -magnitude
        values.append((prior_i, prior_q))
    return values


class Extrinsic(unittest.TestCase):
    def test_rule(self):
        # No path with the bit at 1 gives +CLIP whatever the prior, none at 0 gives -CLIP
        self.assertEqual(llr.extrinsic(5, None, 90, 40000, 3, False, 64), 64)
        self.assertEqual(llr.extrinsic(None, 5, -90, 40000, 3, False, 64), -64)
        self.assertEqual(llr.extrinsic(100, 300, 20, 40000, 16, False, 127), rnd(200 * 40000, 16) - 20)
        self.assertEqual(llr.extrinsic(100, 300, 127, 40000, 16, False, 127), 122 - 127)
        # L_D is not clamped before the prior is taken off
        self.assertEqual(llr.extrinsic(0, 1 << 20, 100, 1 << 16, 12, False, 127), 127)
        self.assertEqual(llr.extrinsic(0, 200, 100, 1 << 16, 16, False, 127), 100)
        self.assertEqual(llr.extrinsic(0, 80, 100, 1 << 16, 16, False, 60), -20)
        self.assertEqual(llr.extrinsic(0, 0x2000, -128, 1 << 16, 12, False, 127), 127)
        # Zero forcing: only a difference of zero leaves the prior's own term
        self.assertEqual(llr.extrinsic(7, 9, 30, 65535, -8, True, 50), 50)
        self.assertEqual(llr.extrinsic(9, 7, 30, 65535, -8, True, 50), -50)
        self.assertEqual(llr.extrinsic(7, 7, 30, 65535, -8, True, 50), -30)
        self.assertEqual(llr.extrinsic(7, 7, -128, 65535, -8, True, 50), 50)

    def test_no_path(self):
        res = llr.llr_vector([], [0, 1, 2, 3], [1, 1, 0, 0], 2, 0, 16, 65535, -11, False, 40, 0,
                             priors=([[-100] * 4] * 4, [[-100] * 4] * 4))
        self.assertEqual(res.llr_i[0][:2] + res.llr_q[1][:2], [40] * 4)

    def test_dr19_strong_correct_priors(self):
        # Bits every path agrees on get +-CLIP with the hypothesis' sign. CLIP - L_A would
        # give 64 - 96 = -32 at a clip level of 16.
        rng = np.random.default_rng(19)
        settings = top.Settings(nstreams=4, qam=[1] * 4, k=8, clip=64, tones=4, symbols=2, apriori=True,
                                n0reg=int(16 * 4 * 2048 ** 2 / 10 ** 1.6))
        h_stream, y_stream, sent = packet_streams(rng, settings)
        (result,) = top.run([settings], h_stream, y_stream, keep_debug=True,
                            prior_stream=prior_stream(settings, strong(settings, sent, 96)))
        agreed = 0
        for vector, idx in zip(result.vectors, sent):
            tone = result.tones[vector.tone].qrd
            levels = [llr.stream_levels(p, tone.perm, settings.qam, 4) for p in vector.paths]
            for j in range(4):
                for dim, values in ((0, vector.llr.llr_i), (1, vector.llr.llr_q)):
                    sent_bits = llr.label_bits(int(idx[j][dim]), 1, 0)
                    for b in range(2):
                        seen = {llr.label_bits(lev[j][dim], 1, 0)[b] for lev in levels}
                        if len(seen) == 1:
                            agreed += 1
                            bit = seen.pop()
                            self.assertEqual(values[j][b], 64 if bit == 0 else -64)
                            self.assertEqual(bit, sent_bits[b])
        self.assertGreater(agreed, 50)
        self.assertTrue(all(v.flags["extr"] and v.tuser >> 27 & 1 for v in result.vectors))

    def test_dr20_zero_priors(self):
        # Zero priors give exactly the LLRs without APRIORI, here at clip levels below 127
        rng = np.random.default_rng(20)
        for trial in range(12):
            nstreams = 1 + trial % 4
            qam = [int(q) for q in rng.integers(0, 4, 4)]
            plain = top.Settings(nstreams=nstreams, qam=qam, k=(4, 8, 16)[trial % 3], std=trial % 2,
                                 clip=int(rng.integers(8, 100)), tones=3, symbols=2,
                                 n0reg=0 if trial == 5 else int(16 * nstreams * 2048 ** 2 / 10 ** rng.uniform(0.5, 3)))
            with_priors = top.Settings(**{**plain.__dict__, "apriori": True})
            h_stream, y_stream, _ = packet_streams(rng, plain)
            zero = [framing.Beat(0, framing.y_index(3, n), int(n == 5)) for n in range(6)]
            first, second = top.run([plain, with_priors], h_stream * 2, y_stream * 2, prior_stream=zero)
            self.assertEqual([v.tdata for v in first.vectors], [v.tdata for v in second.vectors])
            self.assertEqual([v.tuser | 1 << 27 for v in first.vectors], [v.tuser for v in second.vectors])
            self.assertEqual([v.tkeep for v in first.vectors], [v.tkeep for v in second.vectors])

    def test_strong_wrong_priors_flip(self):
        # Strong wrong priors pull the list to their hypothesis. The posterior follows the prior
        # and the extrinsic points back at the bits sent.
        rng = np.random.default_rng(23)
        settings = top.Settings(nstreams=2, qam=[1, 1, 0, 0], k=8, clip=127, tones=2, symbols=4, apriori=True,
                                n0reg=int(16 * 2 * 2048 ** 2 / 10 ** 2.5))
        h_stream, y_stream, sent = packet_streams(rng, settings)
        (result,) = top.run([settings], h_stream, y_stream, keep_debug=True,
                            prior_stream=prior_stream(settings, strong(settings, sent, -24)))
        right = total = 0
        for vector, idx in zip(result.vectors, sent):
            for j in range(2):
                for dim, values in ((0, vector.llr.llr_i), (1, vector.llr.llr_q)):
                    for b, bit in enumerate(llr.label_bits(int(idx[j][dim]), 1, 0)):
                        total += 1
                        right += (values[j][b] > 0) == (bit == 0)
        self.assertGreater(right, 0.9 * total)


class PriorFraming(unittest.TestCase):
    def settings(self, apriori, tones=3, symbols=2):
        return top.Settings(nstreams=2, qam=[1, 2, 0, 0], k=4, n0reg=30000, tones=tones, symbols=symbols,
                            apriori=apriori)

    def beats(self, settings, base):
        count = settings.tones * settings.symbols
        return [framing.Beat(base + n, framing.y_index(settings.tones, n), int(n == count - 1))
                for n in range(count)]

    def test_skips_packets_without_apriori(self):
        packets = [self.settings(True), self.settings(False), self.settings(True, 2, 1)]
        stream = self.beats(packets[0], 100) + self.beats(packets[2], 200)
        first, second, third = framing.frame_prior(stream, packets)
        self.assertEqual(first.data, [100, 101, 102, 103, 104, 105])
        self.assertIsNone(second)
        self.assertEqual((third.data, third.errors), ([200, 201], 0))

    def test_faults_on_the_prior_stream(self):
        packets = [self.settings(True), self.settings(False), self.settings(True, 2, 1)]

        # An early tlast pads with zeros, a surplus beat is dropped, neither shifts the next packet
        stream = self.beats(packets[0], 100)[:4] + self.beats(packets[2], 200)
        stream[3].tlast = 1
        first, _, third = framing.frame_prior(stream, packets)
        self.assertEqual((first.data, first.perr), ([100, 101, 102, 103, 0, 0], [False] * 4 + [True] * 2))
        self.assertEqual((first.errors, third.data, third.errors), (1, [200, 201], 0))

        stream = self.beats(packets[0], 100) + self.beats(packets[2], 200)
        stream[5].tlast = 0
        stream.insert(6, framing.Beat(999, framing.y_index(3, 6), 1))
        stream[1].tuser ^= 1
        first, _, third = framing.frame_prior(stream, packets)
        self.assertEqual((first.errors, first.discarded, first.perr[1]), (2, 1, True))
        self.assertEqual((third.data, third.errors), ([200, 201], 0))

    def test_padded_priors_are_zero_and_flagged(self):
        rng = np.random.default_rng(31)
        settings = self.settings(True)
        h_stream, y_stream, _ = packet_streams(rng, settings)
        values = [int.from_bytes(rng.bytes(32), "little") for _ in range(6)]
        early = [framing.Beat(values[n], framing.y_index(3, n), int(n == 2)) for n in range(3)]
        zeros = [framing.Beat(values[n] if n < 3 else 0, framing.y_index(3, n), int(n == 5)) for n in range(6)]
        (got,) = top.run([settings], h_stream, y_stream, prior_stream=early)
        (want,) = top.run([settings], h_stream, y_stream, prior_stream=zeros)
        self.assertEqual([v.tdata for v in got.vectors], [v.tdata for v in want.vectors])
        self.assertEqual([v.flags["perr"] for v in got.vectors], [False] * 3 + [True] * 3)
        self.assertEqual((got.prior_errors, got.y_errors), (1, 0))

        # A y fault leaves the priors where they were
        y_early = [framing.Beat(b.tdata, b.tuser, int(n == 3)) for n, b in enumerate(y_stream[:4])]
        (got,) = top.run([settings], h_stream, y_early, prior_stream=zeros)
        self.assertEqual([v.tdata for v in got.vectors][:4], [v.tdata for v in want.vectors][:4])
        self.assertEqual((got.prior_errors, got.y_errors), (0, 1))

    def test_missing_prior_beats(self):
        settings = self.settings(True)
        rng = np.random.default_rng(2)
        h_stream, y_stream, _ = packet_streams(rng, settings)
        with self.assertRaises(ValueError):
            top.run([settings], h_stream, y_stream, prior_stream=[])

    def test_ignored_bytes(self):
        # Absent streams and bits past q never reach the metrics or the extrinsic
        rng = np.random.default_rng(5)
        settings = self.settings(True)
        h_stream, y_stream, _ = packet_streams(rng, settings)
        clean = []
        filled = []
        for n in range(6):
            value = int.from_bytes(rng.bytes(32), "little")
            keep = prior.kept_bytes(settings.qam, settings.nstreams)
            mask = sum(0xFF << (8 * b) for b in range(32) if keep >> b & 1)
            clean.append(framing.Beat(value & mask, framing.y_index(3, n), int(n == 5)))
            filled.append(framing.Beat(value, framing.y_index(3, n), int(n == 5)))
        (got,) = top.run([settings], h_stream, y_stream, prior_stream=filled)
        (want,) = top.run([settings], h_stream, y_stream, prior_stream=clean)
        self.assertEqual([v.tdata for v in got.vectors], [v.tdata for v in want.vectors])


class FloatModel(unittest.TestCase):
    def test_zero_priors(self):
        rng = np.random.default_rng(41)
        for _ in range(20):
            nstreams = int(rng.integers(1, 5))
            qam = [int(q) for q in rng.integers(0, 4, 4)]
            n0 = nstreams * 2048 ** 2 / 10 ** rng.uniform(1, 3)
            h = common.rayleigh(rng, 2048, (4, 4))
            h = common.port(h.real) + 1j * common.port(h.imag)
            _, y_re, y_im = common.transmit(rng, h, qam, nstreams, n0)
            y = y_re + 1j * y_im
            zeros = [[[0.0] * bits_per_dim(qam[j]) for _ in range(2)] for j in range(nstreams)]
            want, _ = floating.detect(y, h, qam, nstreams, n0, 8, 0)
            got = floating.siso(y, h, qam, nstreams, n0, 8, 0, zeros)
            self.assertEqual(got, want)

    def test_strong_correct_priors(self):
        # A bit that every path of the list agrees on gets +-CLIP_FLOAT by the bit sent, and
        # any other bit L_D - L_A
        rng = np.random.default_rng(43)
        qam = [1, 1, 1, 1]
        n0 = 4 * 2048 ** 2 / 10 ** 1.6
        clipped = 0
        for _ in range(6):
            h = common.rayleigh(rng, 2048, (4, 4))
            h = common.port(h.real) + 1j * common.port(h.imag)
            idx, y_re, y_im = common.transmit(rng, h, qam, 4, n0)
            bits = accuracy.tx_bits(idx, qam, 4, 0)
            priors = [[[24.0 * (1 - 2 * bit) for bit in dim] for dim in stream] for stream in bits]
            got = floating.siso(y_re + 1j * y_im, h, qam, 4, n0, 8, 0, priors)
            for j in range(4):
                for dim in (0, 1):
                    for b, bit in enumerate(bits[j][dim]):
                        if abs(got[j][dim][b]) == floating.CLIP_FLOAT:
                            clipped += 1
                            self.assertEqual(got[j][dim][b] > 0, bit == 0)
        self.assertGreater(clipped, 40)

    def test_against_bit_true(self):
        for qam, seed in ((1, 3), (2, 4)):
            stats = accuracy.run(60, 18.0 + 6 * qam, [qam] * 4, 4, 8, seed=seed, apriori=True)
            self.assertGreaterEqual(stats["agree"] / stats["confident"], 0.99)
            self.assertLessEqual(abs(stats["model_errors"] - stats["float_errors"]), 2 + stats["float_errors"] // 5)
            self.assertLessEqual(stats["float_errors"], stats["float_plain_errors"])


class Generator(unittest.TestCase):
    def test_prior_kinds(self):
        rng = np.random.default_rng(1)
        bits = [[[0, 1, 1], [1, 0, 0]]]
        self.assertEqual(gen_top.prior_values(rng, {"kind": "zero"}, bits), [[[0, 0, 0], [0, 0, 0]]])
        self.assertEqual(gen_top.prior_values(rng, {"kind": "strong_correct"}, bits),
                         [[[96, -96, -96], [-96, 96, 96]]])
        self.assertEqual(gen_top.prior_values(rng, {"kind": "strong_wrong", "magnitude": 40}, bits),
                         [[[-128, 127, 127], [127, -128, -128]]])
        draws = gen_top.prior_values(rng, {"kind": "gauss", "sigma": 2.0}, [[[0] * 20000, [1] * 20000]])[0]
        self.assertAlmostEqual(np.mean(draws[0]) / 4, 2.0, delta=0.05)
        self.assertAlmostEqual(np.mean(draws[1]) / 4, -2.0, delta=0.05)
        self.assertAlmostEqual(np.std(draws[0]) / 4, 2.0, delta=0.05)
        self.assertEqual(list(gen_top.quantize([0.125, -0.125, 31.9, -40.0])), [1, 0, 127, -128])



def read(folder, name):
    with open(os.path.join(folder, name)) as f:
        return [line.split() for line in f]


class Cases(unittest.TestCase):
    CASE = {
        "seed": "apriori_unit",
        "packets": [
            {"streams": 3, "qam": ["16qam", "64qam", "qpsk"], "k": 8, "tones": 3, "symbols": 2, "snr_db": 16,
             "clip": 50},
            {"repeat_of": 0, "apriori": True, "prior": {"kind": "zero", "fill_unused": True}},
            {"repeat_of": 0, "apriori": True, "prior": {"kind": "gauss", "sigma": 2.0}},
            {"repeat_of": 0, "apriori": True, "prior": {"kind": "gauss", "sigma": 2.0, "fill_unused": True}},
            {"streams": 2, "qam": "256qam", "k": 16, "std": "38.211", "tones": 2, "symbols": 3},
            {"streams": 2, "qam": "16qam", "k": 4, "tones": 2, "symbols": 2, "apriori": True,
             "prior": {"kind": "strong_wrong"},
             "faults": [{"stream": "prior", "kind": "early_tlast", "beat": 1},
                        {"stream": "y", "kind": "wrong_index", "beat": 0}]},
            {"streams": 1, "qam": "qpsk", "k": 4, "tones": 2, "symbols": 1, "apriori": True,
             "prior": {"kind": "random"}, "faults": [{"stream": "prior", "kind": "surplus"}]},
        ],
    }

    @classmethod
    def setUpClass(cls):
        cls.folder = tempfile.TemporaryDirectory()
        cls.results = gen_top.generate(cls.CASE, cls.folder.name)
        cls.files = {name: read(cls.folder.name, name)
                     for name in ("packets.txt", "y.hex", "h.hex", "prior.hex", "llr.hex", "summary.txt",
                                  "errors.txt")}

    @classmethod
    def tearDownClass(cls):
        cls.folder.cleanup()

    def test_formats(self):
        for fields in self.files["prior.hex"]:
            self.assertEqual([len(f) for f in fields], [64, 6, 1])
        # 6 + 6 + 6 beats of the repeats, 2 up to the early tlast and 3 with the surplus
        self.assertEqual(len(self.files["prior.hex"]), 23)
        modes = [int(line[0], 16) for line in self.files["packets.txt"]]
        self.assertEqual([m >> 9 & 1 for m in modes], [0, 1, 1, 1, 0, 1, 1])
        self.assertEqual(modes[1], modes[0] | 1 << 9)
        tlasts = [int(line[2]) for line in self.files["prior.hex"]]
        self.assertEqual([n for n, t in enumerate(tlasts) if t], [5, 11, 17, 19, 22])

    def test_repeats(self):
        y = self.files["y.hex"]
        h = self.files["h.hex"]
        for n in (1, 2, 3):
            self.assertEqual(y[6 * n:6 * n + 6], y[:6])
            self.assertEqual(h[6 * n:6 * n + 6], h[:6])

        # Zero priors give the LLRs without APRIORI, with the extr flag; the ignored bytes
        # change nothing
        llrs = self.files["llr.hex"]
        for plain, zero in zip(llrs[:6], llrs[6:12]):
            self.assertEqual(plain[:2], zero[:2])
            self.assertEqual(int(plain[2], 16) | 1 << 27, int(zero[2], 16))
        self.assertNotEqual([line[0] for line in llrs[6:12]], [line[0] for line in llrs[12:18]])
        priors = self.files["prior.hex"]
        self.assertTrue(any(int(line[0], 16) for line in priors[:6]))

        # The same packet without the filled bytes draws the same priors and gives the same LLRs
        case = {**self.CASE, "packets": list(self.CASE["packets"])}
        case["packets"][3] = {**case["packets"][3], "prior": {"kind": "gauss", "sigma": 2.0}}
        with tempfile.TemporaryDirectory() as folder:
            gen_top.generate(case, folder)
            clean_priors = read(folder, "prior.hex")
            self.assertEqual(read(folder, "llr.hex"), llrs)
        keep = prior.kept_bytes([1, 2, 0, 0], 3)
        mask = sum(0xFF << (8 * b) for b in range(32) if keep >> b & 1)
        for clean, filled in zip(clean_priors[12:18], priors[12:18]):
            self.assertEqual(int(filled[0], 16) & mask, int(clean[0], 16))
            self.assertNotEqual(filled[0], clean[0])

    def test_counts_and_errors(self):
        rows = self.files["summary.txt"]
        table = [dict(zip(rows[0], map(int, row))) for row in rows[1:]]
        self.assertEqual([r["prior_beats"] for r in table], [0, 6, 6, 6, 0, 2, 3])
        self.assertEqual([r["prior_proto_err"] for r in table], [0, 0, 0, 0, 0, 1, 1])
        self.assertEqual([r["extr"] for r in table], [0, 6, 6, 6, 0, 4, 2])
        self.assertEqual([r["perr"] for r in table], [0, 0, 0, 0, 0, 3, 0])
        self.assertEqual([r["y_proto_err"] for r in table], [0, 0, 0, 0, 0, 1, 0])
        self.assertEqual(self.files["errors.txt"], [["y", "30"], ["prior", "19"], ["prior", "21"]])

    def test_refused(self):
        bad = [
            {"packets": [{"tones": 1, "prior": {"kind": "gauss"}}]},
            {"packets": [{"tones": 1, "faults": [{"stream": "prior", "kind": "surplus"}]}]},
            {"packets": [{"tones": 1, "apriori": True, "prior": {"kind": "loud"}}]},
            {"packets": [{"tones": 1}, {"repeat_of": 0, "tones": 2}]},
            {"packets": [{"tones": 1, "repeat_of": 1}, {"tones": 1}]},
            {"packets": [{"tones": 1, "faults": [{"stream": "z", "kind": "surplus"}]}]},
        ]
        for case in bad:
            with tempfile.TemporaryDirectory() as folder, self.assertRaises(ValueError):
                gen_top.generate(case, folder)

    def test_no_priors_no_columns(self):
        with tempfile.TemporaryDirectory() as folder:
            gen_top.generate({"seed": 3, "packets": [{"tones": 1, "streams": 2}]}, folder)
            self.assertEqual(read(folder, "summary.txt")[0][:4], ["packet", "h_beats", "y_beats", "tones"])
            self.assertEqual(read(folder, "prior.hex"), [])


class Jobs(unittest.TestCase):
    CASE = {
        "seed": "apriori_jobs",
        "ring": {"slots": 8},
        "jobs": [
            {"streams": 2, "qam": "16qam", "k": 4, "tones": 3, "symbols": 3, "snr_db": 14},
            {"repeat_of": 0, "apriori": True, "prior": {"kind": "gauss", "fill_unused": True}},
            {"repeat_of": 0, "apriori": True, "prior": {"kind": "zero"}},
            {"repeat_of": 0, "apriori": True, "prior": {"kind": "strong_correct"},
             "errors": [{"on": "prior", "beat": 1, "count": 2}]},
            {"streams": 2, "tones": 2, "apriori": True, "descriptor": {"prior_addr": "misaligned"}},
            {"streams": 2, "tones": 2, "descriptor": {"prior_addr": "high"}},
        ],
    }

    @classmethod
    def setUpClass(cls):
        cls.folder = tempfile.TemporaryDirectory()
        cls.jobs = gen_topj.generate(cls.CASE, cls.folder.name)
        cls.lines = {name: read(cls.folder.name, name) for name in ("jobs.txt", "mem.hex", "llr.hex", "priors.txt",
                                                                     "errors.txt")}

    @classmethod
    def tearDownClass(cls):
        cls.folder.cleanup()

    def test_status(self):
        status = [int(line[1], 16) for line in self.lines["jobs.txt"]]
        self.assertEqual([s >> 13 & 1 for s in status], [0, 1, 1, 1, 0, 0])
        self.assertEqual([s >> 6 & 1 for s in status], [0, 0, 0, 1, 0, 0])
        self.assertEqual(status[4] & 0xFF, 0x03)
        self.assertEqual(status[5] & 0xFF, 0x01)
        self.assertEqual(status[5] >> 32, 2)

    def test_descriptors_and_buffers(self):
        mem = {int(a, 16): int(d, 16) for a, d in self.lines["mem.hex"]}
        priors = {int(j, 16): (int(a, 16), int(b, 16)) for j, a, b in self.lines["priors.txt"]}
        self.assertEqual([priors[n][1] for n in range(6)], [0, 5, 5, 5, 0, 0])
        for n in (1, 2, 3):
            desc = self.jobs[n]["desc"]
            self.assertEqual(int.from_bytes(desc[56:64], "little"), priors[n][0])
            self.assertEqual(int.from_bytes(desc[24:28], "little") >> 9 & 1, 1)
        self.assertEqual(int.from_bytes(self.jobs[4]["desc"][56:64], "little") % 64, 32)
        self.assertGreaterEqual(int.from_bytes(self.jobs[5]["desc"][56:64], "little"), 1 << 40)

        # Job 2's zero priors give job 0's records; job 3's failed beats read as zero priors
        records = {}
        for job, addr, data, _ in self.lines["llr.hex"]:
            records.setdefault(int(job, 16), []).append(int(data, 16))
        self.assertEqual(records[2], records[0])
        self.assertNotEqual(records[1], records[0])
        self.assertEqual([e[1] for e in self.lines["errors.txt"]], ["r"])
        self.assertEqual(int(self.lines["errors.txt"][0][2], 16), priors[3][0] + 64)
        self.assertEqual(int(self.lines["errors.txt"][0][3], 16), priors[3][0] + 3 * 64)

        # The same H, y and prior records sent as build S beats give the records of job 3
        job = self.jobs[3]
        settings = top.Settings.from_registers(*[int.from_bytes(job["desc"][o:o + 4], "little")
                                                 for o in (24, 28, 32, 36, 40)])
        h_addr, tones = job["h"]
        h = []
        for t in range(tones):
            beat = mem[h_addr + 64 * t]
            h += [framing.Beat(beat & ((1 << 256) - 1), t, 0), framing.Beat(beat >> 256, t, int(t == tones - 1))]
        y = [framing.Beat((mem[job["y"][0] + 64 * (v // 4)] >> (128 * (v % 4))) & ((1 << 128) - 1),
                          framing.y_index(tones, v), int(v == 8)) for v in range(9)]
        p = []
        for v in range(9):
            beat = 0 if v // 2 in (1, 2) else mem[priors[3][0] + 64 * (v // 2)]
            p.append(framing.Beat((beat >> (256 * (v % 2))) & ((1 << 256) - 1), framing.y_index(tones, v),
                                  int(v == 8)))
        (result,) = top.run([settings], h, y, prior_stream=p)
        self.assertEqual([v.tdata for v in result.vectors], records[3])

    def test_prior_addr_checked_only_with_apriori(self):
        mode = 2 | (127 << 16)
        addrs = [0x1000, 0x2000, 0x3000, 0x4020]
        self.assertFalse(gen_topj.illegal([mode, 0x11, 0, 0, 0], addrs, (4, 3, 16)))
        self.assertTrue(gen_topj.illegal([mode | 1 << 9, 0x11, 0, 0, 0], addrs, (4, 3, 16)))
        self.assertFalse(gen_topj.illegal([mode | 1 << 9, 0x11, 0, 0, 0], addrs[:3] + [0x4000], (4, 3, 16)))

    def test_random_jobs_with_priors(self):
        rules = {"jobs": 12, "illegal_pct": 20, "error_pct": 30}
        self.assertFalse(any(j.get("apriori") for j in gen_topj.random_jobs(rules, np.random.default_rng(8),
                                                                            (4, 3, 16))))
        drawn = gen_topj.random_jobs({**rules, "apriori_pct": 100}, np.random.default_rng(8), (4, 3, 16))
        self.assertTrue(all(j.get("apriori") for j in drawn))


if __name__ == "__main__":
    unittest.main()
