"""The two-antenna build: QRD on the 4x2 extended matrix, rotation, detection and the output."""

import os
import tempfile
import unittest

import numpy as np

import gen_top
from ankmodel import framing, ingest, kbest, llr, qrd, rotate, top
from ankmodel.consts import COL_SCALE, pam_levels
from ankmodel.fixed import rnd, sat

from . import common

N_ANT = 2
ONE = 1 << 14

# Largest error of Q R against A, in LSBs of the 16-bit matrix
CORDIC_ERROR = 16


def port_shape(h):
    """A 2x2 channel placed in the four-antenna port matrix."""
    full = np.zeros((4, 4), dtype=complex)
    full[:N_ANT, :N_ANT] = h
    return common.port(full.real), common.port(full.imag)


def small_tone(h, qam, nstreams, n0reg, rank_thresh=0):
    h_re, h_im = port_shape(h)
    h_re[:, nstreams:] = 0
    h_im[:, nstreams:] = 0
    derived = ingest.derive(n0reg)
    scaled = ingest.ingest_tone(h_re, h_im, qam, nstreams, derived[0], N_ANT)
    res = qrd.qrd_tone(*scaled[:3], nstreams, rank_thresh, N_ANT)
    return h_re + 1j * h_im, scaled, res, derived


def detect_tone(scaled, res, qam, nstreams, y_re, y_im, k=4, std=0, n0reg=0, derived=None):
    derived = derived or ingest.derive(n0reg)
    z_re, z_im, _ = rotate.rotate(res.QH_re, res.QH_im, y_re, y_im, scaled[3], N_ANT)
    row_qam = [qam[p] for p in res.perm]
    paths, _ = kbest.detect(z_re, z_im, res.slices, res.perm, row_qam, nstreams, k, N_ANT)
    return llr.llr_vector(paths, res.perm, qam, nstreams, scaled[3], n0reg, *derived[1:], 127, std)


def sent_bits_agree(test, result, idx, qam, nstreams, std):
    for j in range(nstreams):
        for dim, values in ((0, result.llr_i), (1, result.llr_q)):
            for b, bit in enumerate(llr.label_bits(int(idx[j][dim]), qam[j], std)):
                test.assertNotEqual(values[j][b], 0)
                test.assertEqual(values[j][b] < 0, bool(bit), (j, dim, b))


def spec_pass(x, y, followers):
    """One CORDIC pass as the specification writes it, on (x, y) and a list of (a, b) pairs."""
    if x < 0:
        x, y = -x, -y
        followers = [(-a, -b) for a, b in followers]
    for k in range(12):
        if y >= 0:
            x, y = x + (y >> k), y - (x >> k)
            followers = [(a + (b >> k), b - (a >> k)) for a, b in followers]
        else:
            x, y = x - (y >> k), y + (x >> k)
            followers = [(a - (b >> k), b + (a >> k)) for a, b in followers]
    return rnd(x * 39797, 16), [(rnd(a * 39797, 16), rnd(b * 39797, 16)) for a, b in followers]


def spec_qrd_2x2(a_re, a_im, x, nstreams):
    """The specification's QRD written out for N_ANT = 2: three passes per stage.

    Returns R and Q^H as 2x2 complex integer lists and the pivot order.
    """
    slot = [[0j] * 4 for _ in range(4)]
    for r in range(2):
        for c in range(2):
            slot[r][c] = complex(int(a_re[r][c]) << 4, int(a_im[r][c]) << 4)
        slot[r][2 + r] = complex(ONE << 4, 0)
    for j in range(2):
        slot[2 + j][j] = complex(int(x[j]) << 4, 0)
    norm = [int(x[j]) ** 2 + sum(int(a_re[r][j]) ** 2 + int(a_im[r][j]) ** 2 for r in range(2))
            for j in range(2)]
    r_out = [[0j] * 2 for _ in range(2)]
    qh_out = [[0j] * 2 for _ in range(2)]
    picked = []
    for i in range(2):
        free = [c for c in range(2) if c not in picked]
        active = [c for c in free if c < nstreams]
        p = min(active, key=lambda c: (norm[c], c)) if active else free[0]
        rows = list(range(i, 2)) + [2 + q for q in picked] + [2 + p]
        picked.append(p)
        others = [c for c in range(4) if c != p]

        # Pass 1: each row of L alone
        for row in rows:
            v = slot[row]
            top_x, pairs = spec_pass(int(v[p].real), int(v[p].imag),
                                     [(int(v[c].real), int(v[c].imag)) for c in others])
            v[p] = complex(top_x, 0)
            for c, (a, b) in zip(others, pairs):
                v[c] = complex(a, b)

        # Pass 2 folds (L0, L1) and pass 3 (L0, L2)
        for first, second in ((0, 1), (0, 2)):
            u, w = slot[rows[first]], slot[rows[second]]
            pairs = [(int(u[c].real), int(w[c].real)) for c in others]
            pairs += [(int(u[c].imag), int(w[c].imag)) for c in others]
            top_x, pairs = spec_pass(int(u[p].real), int(w[p].real), pairs)
            u[p] = complex(top_x, 0)
            w[p] = 0j
            for n, c in enumerate(others):
                u[c] = complex(pairs[n][0], pairs[n + 3][0])
                w[c] = complex(pairs[n][1], pairs[n + 3][1])

        for c in range(2):
            v = slot[i][c]
            r_out[i][c] = complex(sat(rnd(int(v.real), 4), 16), sat(rnd(int(v.imag), 4), 16))
            v = slot[i][2 + c]
            qh_out[i][c] = complex(sat(rnd(int(v.real), 4), 16), sat(rnd(int(v.imag), 4), 16))
        for c in range(2):
            if c not in picked:
                norm[c] = max(0, norm[c] - int(r_out[i][c].real) ** 2 - int(r_out[i][c].imag) ** 2)
    return r_out, qh_out, picked


class SmallQrd(unittest.TestCase):
    def random_tones(self, count, seed):
        rng = np.random.default_rng(seed)
        for _ in range(count):
            nstreams = int(rng.integers(1, 3))
            qam = [int(q) for q in rng.integers(0, 2, 4)]
            n0reg = int(rng.choice([0, 1600, 16 * 10 ** 5, 16 * 10 ** 7, 2 ** 32 - 1]))
            h = common.rayleigh(rng, float(rng.choice([30, 3000, 20000])), (2, 2))
            yield nstreams, qam, n0reg, small_tone(h, qam, nstreams, n0reg)

    def test_fold_levels_of_the_pass_table(self):
        self.assertEqual(qrd.fold_levels(2), [[(0, 1)], [(0, 2)]])
        self.assertEqual(qrd.fold_levels(4), [[(0, 1), (2, 3)], [(0, 2)], [(0, 4)]])

    def test_bit_exact_with_the_written_out_passes(self):
        for nstreams, _, _, (_, scaled, res, _) in self.random_tones(150, 21):
            r_out, qh_out, picked = spec_qrd_2x2(*scaled[:3], nstreams)
            self.assertEqual(res.perm, picked + [0, 0])
            for i in range(2):
                for c in range(2):
                    self.assertEqual(complex(res.R_re[i][c], res.R_im[i][c]), r_out[i][c])
                    self.assertEqual(complex(res.QH_re[i][c], res.QH_im[i][c]), qh_out[i][c])

    def test_reproduces_input(self):
        for nstreams, _, n0reg, (_, scaled, res, _) in self.random_tones(120, 22):
            a = (scaled[0] + 1j * scaled[1])[:2, :2]
            r = (res.R_re + 1j * res.R_im)[:2, :2]
            qh = (res.QH_re + 1j * res.QH_im)[:2, :2] / ONE
            self.assertLessEqual(np.max(np.abs(qh.conj().T @ r - a)), CORDIC_ERROR)
            self.assertLess(res.peak, 2 ** 21)
            if n0reg == 0:
                gram = qh[:nstreams] @ qh[:nstreams].conj().T
                self.assertLess(np.max(np.abs(gram - np.eye(nstreams))), 2e-3)

    def test_unused_fields_are_zero(self):
        for nstreams, _, _, (_, scaled, res, _) in self.random_tones(40, 23):
            for values in (res.R_re, res.R_im, res.QH_re, res.QH_im):
                self.assertFalse(np.any(values[2:, :]) or np.any(values[:, 2:]))
            self.assertEqual(res.perm[2:], [0, 0])
            self.assertEqual(sorted(res.perm[:2]), [0, 1])
            for p, (rmm, off_re, off_im) in enumerate(res.slices, start=1):
                self.assertFalse(any(off_re[max(p - 1, 0):]) or any(off_im[max(p - 1, 0):]))
                if p > nstreams:
                    self.assertEqual((rmm, off_re, off_im), (0, [0, 0, 0], [0, 0, 0]))

    def test_diagonal_channel(self):
        # diag(3000, 1000) at 16-QAM: mx = 3000 * 20724 * 4 gives b = 27, e_t = 3, and the
        # matrix is rnd(H * 20724 * 4, 15), so A = diag(7589, 2530)
        h = np.diag([3000.0, 1000.0])
        _, scaled, res, _ = small_tone(h, [1, 1, 0, 0], 2, 0, rank_thresh=3000)
        self.assertEqual(scaled[3], 3)
        self.assertEqual((scaled[0][0][0], scaled[0][1][1]), (7589, 2530))

        # The weaker column goes first, and R keeps the diagonal within CORDIC error
        self.assertEqual(res.perm[:2], [1, 0])
        self.assertLessEqual(abs(res.R_re[0][1] - 2530), 2)
        self.assertLessEqual(abs(res.R_re[1][0] - 7589), 4)
        self.assertLessEqual(max(abs(res.R_re[0][0]), abs(res.R_im[0][0])), 2)
        self.assertLessEqual(abs(res.QH_re[0][1] - ONE), 4)
        self.assertLessEqual(abs(res.QH_re[1][0] - ONE), 4)

        # Slice 1 holds row 1, slice 2 row 0 with the entry of the row below
        self.assertEqual(res.slices[0], (res.R_re[1][0], [0, 0, 0], [0, 0, 0]))
        self.assertEqual(res.slices[1], (res.R_re[0][1], [res.R_re[0][0], 0, 0], [res.R_im[0][0], 0, 0]))

        # Row 0 of R is near 2530, below the threshold of 3000
        self.assertTrue(res.rank_def)
        self.assertFalse(small_tone(h, [1, 1, 0, 0], 2, 0, rank_thresh=2500)[2].rank_def)

    def test_singular_channel(self):
        rng = np.random.default_rng(24)
        h = common.rayleigh(rng, 3000, (2, 2))
        h[:, 1] = h[:, 0]
        self.assertTrue(small_tone(h, [1, 1, 0, 0], 2, 0, rank_thresh=64)[2].rank_def)
        self.assertFalse(small_tone(h, [1, 1, 0, 0], 1, 0, rank_thresh=64)[2].rank_def)

    def test_spare_rows_not_read(self):
        rng = np.random.default_rng(25)
        for nstreams in (1, 2):
            h = common.rayleigh(rng, 3000, (4, 4))
            h_re, h_im = common.port(h.real), common.port(h.imag)
            clean_re, clean_im = h_re.copy(), h_im.copy()
            clean_re[2:, :] = 0
            clean_im[2:, :] = 0
            got = ingest.ingest_tone(h_re, h_im, [1] * 4, nstreams, 300, N_ANT)
            want = ingest.ingest_tone(clean_re, clean_im, [1] * 4, nstreams, 300, N_ANT)
            for a, b in zip(got, want):
                self.assertTrue(np.array_equal(a, b))
            self.assertFalse(np.any(got[0][:, 2:]) or np.any(got[2][2:]))


class SmallRotate(unittest.TestCase):
    def test_identity(self):
        # Q^H = 2^14 I and e_t = 3 take z to y * 8, and nothing of rows 2 and 3 is read
        qh_re = np.full((4, 4), 999, dtype=np.int64)
        qh_re[:2, :2] = [[ONE, 0], [0, ONE]]
        qh_im = np.full((4, 4), -999, dtype=np.int64)
        qh_im[:2, :2] = 0
        z_re, z_im, zsat = rotate.rotate(qh_re, qh_im, [100, -50, 7, 7], [3, 0, 7, 7], 3, N_ANT)
        self.assertEqual((z_re, z_im, zsat), ([800, -400, 0, 0], [24, 0, 0, 0], False))

    def test_swap(self):
        # A swap with a rotation by j: z0 = j y1 and z1 = y0, at e_t = 0
        qh_re = np.zeros((4, 4), dtype=np.int64)
        qh_im = np.zeros((4, 4), dtype=np.int64)
        qh_im[0][1] = ONE
        qh_re[1][0] = ONE
        z_re, z_im, _ = rotate.rotate(qh_re, qh_im, [10, 20, 0, 0], [-5, 6, 0, 0], 0, N_ANT)
        self.assertEqual((z_re[:2], z_im[:2]), ([-6, 10], [20, -5]))

    def test_saturation(self):
        qh_re = np.zeros((4, 4), dtype=np.int64)
        qh_re[0][0] = qh_re[0][1] = 2 ** 15 - 1
        z_re, _, zsat = rotate.rotate(qh_re, qh_re * 0, [2 ** 15 - 1] * 4, [0] * 4, 30, N_ANT)
        self.assertTrue(zsat)
        self.assertEqual(z_re[0], 2 ** 21 - 1)


class SmallDetection(unittest.TestCase):
    def test_swap_channel_undoes_the_order(self):
        # The weaker column after scaling is detected on row 0 (column 1 unless stream 1 is
        # QPSK and stream 0 is 16-QAM), and the LLRs still come out in stream order
        rng = np.random.default_rng(26)
        h = np.array([[0, 1500 + 900j], [2500 - 400j, 0]])
        for qam, order in (([1, 1, 0, 0], [1, 0]), ([0, 1, 0, 0], [1, 0]), ([1, 0, 0, 0], [0, 1])):
            _, scaled, res, derived = small_tone(h, qam, 2, 0)
            self.assertEqual(res.perm[:2], order)
            for std in (0, 1):
                for _ in range(20):
                    idx, y_re, y_im = self.noiseless(rng, h, qam, 2)
                    result = detect_tone(scaled, res, qam, 2, y_re, y_im, std=std, derived=derived)
                    sent_bits_agree(self, result, idx, qam, 2, std)

    def test_diagonal_channel_one_and_two_streams(self):
        rng = np.random.default_rng(27)
        h = np.diag([3000.0, 1000.0])
        for nstreams in (1, 2):
            qam = [1, 1, 0, 0]
            _, scaled, res, derived = small_tone(h, qam, nstreams, 0)
            for _ in range(20):
                idx, y_re, y_im = self.noiseless(rng, h, qam, nstreams)
                result = detect_tone(scaled, res, qam, nstreams, y_re, y_im, derived=derived)
                sent_bits_agree(self, result, idx, qam, nstreams, 0)
                for j in range(nstreams, 4):
                    self.assertFalse(any(result.llr_i[j]) or any(result.llr_q[j]))

    def test_identity_with_noise_slices_each_antenna(self):
        # With H = 2000 I the decisions are those of each antenna alone, except next to a
        # decision boundary, where the CORDIC error of R may tip them
        rng = np.random.default_rng(28)
        gain = 2000.0
        qam = [1, 1, 0, 0]
        n0 = 2 * gain ** 2 / 10 ** 1.8
        h = np.diag([gain, gain])
        _, scaled, res, derived = small_tone(h, qam, 2, int(16 * n0))
        unit = gain * COL_SCALE[1] / 65536.0
        checked = 0
        for _ in range(300):
            _, y_re, y_im = common.transmit(rng, port_shape(h)[0] + 1j * port_shape(h)[1], qam, 2, n0)
            y_re[2:] = 0
            y_im[2:] = 0
            result = detect_tone(scaled, res, qam, 2, y_re, y_im, n0reg=int(16 * n0), derived=derived)
            for j in range(2):
                for dim, value in ((0, y_re[j]), (1, y_im[j])):
                    level = value / unit
                    nearest = int(np.clip(2 * np.floor(level / 2) + 1, -3, 3))
                    edge = min(abs(level - e) for e in (-2, 0, 2))
                    if edge < 0.05:
                        continue
                    want = llr.label_bits((nearest + 3) // 2, 1, 0)
                    values = result.llr_i if dim == 0 else result.llr_q
                    self.assertEqual([int(v < 0) for v in values[j][:2]], want)
                    checked += 1
        self.assertGreater(checked, 1000)

    def test_pass_through_stages_change_nothing(self):
        # The two-antenna search ends after four stages with the list that the four-antenna
        # search carries through its last four
        rng = np.random.default_rng(29)
        for _ in range(40):
            nstreams = int(rng.integers(1, 3))
            qam = [int(q) for q in rng.integers(0, 2, 4)]
            n0 = nstreams * 2048 ** 2 / 10 ** 1.5
            h = common.rayleigh(rng, 2048, (2, 2))
            hp, scaled, res, _ = small_tone(h, qam, nstreams, int(16 * n0))
            _, y_re, y_im = common.transmit(rng, hp, qam, nstreams, n0)
            z_re, z_im, _ = rotate.rotate(res.QH_re, res.QH_im, y_re, y_im, scaled[3], N_ANT)
            row_qam = [qam[p] for p in res.perm]
            small, stages = kbest.detect(z_re, z_im, res.slices, res.perm, row_qam, nstreams, 4, N_ANT)
            full, _ = kbest.detect(z_re, z_im, res.slices, res.perm, row_qam, nstreams, 4)
            self.assertEqual(len(stages), 4)
            self.assertEqual([(p.ped, p.hist) for p in small], [(p.ped, p.hist) for p in full])
            self.assertTrue(all(p.hist[4:] == [0] * 4 for p in small))

    def test_paper_counting_on_two_antennas(self):
        rng = np.random.default_rng(30)
        qam = [1, 1, 0, 0]
        most = 0
        for _ in range(200):
            n0 = 2 * 2048 ** 2 / 10 ** (rng.uniform(0, 30) / 10)
            hp, scaled, res, _ = small_tone(common.rayleigh(rng, 2048, (2, 2)), qam, 2, int(16 * n0))
            _, y_re, y_im = common.transmit(rng, hp, qam, 2, n0)
            z_re, z_im, _ = rotate.rotate(res.QH_re, res.QH_im, y_re, y_im, scaled[3], N_ANT)
            branches, comparisons, _ = kbest.paper_count(z_re, z_im, res.slices,
                                                         [qam[p] for p in res.perm], 2, 4)
            self.assertEqual(branches, 28)
            most = max(most, comparisons)
        self.assertLessEqual(most, 21)

    @staticmethod
    def noiseless(rng, h, qam, nstreams):
        idx = np.zeros((4, 2), dtype=int)
        x = np.zeros(2, dtype=complex)
        for j in range(nstreams):
            levels = pam_levels(qam[j])
            idx[j] = rng.integers(0, levels, 2)
            s = 2 * idx[j] - (levels - 1)
            x[j] = (s[0] + 1j * s[1]) * COL_SCALE[qam[j]] / 65536.0
        y = np.zeros(4, dtype=complex)
        y[:2] = np.asarray(h)[:, :nstreams] @ x[:nstreams]
        return idx, common.port(y.real), common.port(y.imag)


class SmallTop(unittest.TestCase):
    CASE = {
        "name": "small_model",
        "seed": 2,
        "packets": [
            {"streams": 2, "qam": "16qam", "k": 4, "tones": 4, "symbols": 2, "snr_db": 25},
            {"streams": 1, "qam": "qpsk", "k": 4, "std": "38.211", "tones": 3, "symbols": 1},
            {"streams": 2, "qam": ["qpsk", "16qam"], "k": 4, "tones": 2, "symbols": 2, "spare_rows": True},
        ],
    }

    def generate(self, build):
        case = dict(self.CASE, build=build)
        with tempfile.TemporaryDirectory() as folder:
            gen_top.generate(case, folder)
            with open(os.path.join(folder, "llr.hex")) as f:
                return [tuple(int(v, 16) for v in line.split()) for line in f]

    def test_build_by_name_or_value(self):
        named = self.generate("small")
        self.assertEqual(named, self.generate({"n_ant": 2, "qam_max": 1, "kmax": 4}))
        self.assertEqual(len(named), 8 + 3 + 4)

        # Streams 2 and 3 and the bytes past 16-QAM are never kept
        for tdata, tkeep, _, _ in named:
            self.assertEqual(tkeep & ~0x0F0F, 0)
            self.assertEqual(tdata >> 128, 0)

    def test_small_limits(self):
        with tempfile.TemporaryDirectory() as folder, self.assertRaises(ValueError):
            gen_top.generate(dict(self.CASE, build="small",
                                  packets=[dict(self.CASE["packets"][0], qam="64qam")]), folder)
        with self.assertRaises(ValueError):
            gen_top.build_of({"build": {"n_ant": 2}})

    def test_spare_rows_are_not_read(self):
        # Noise in H rows 2 and 3 and on y antennas 2 and 3 changes no output bit
        spec = dict(self.CASE["packets"][0], spare_rows=True)
        settings, h, y, _, _ = gen_top.build_packet(spec, np.random.default_rng(5), gen_top.BUILDS["small"])
        h_rows = sum(0xFFFFFFFF << (32 * slot) for slot in (0, 1, 4, 5))
        y_rows = (1 << 64) - 1
        self.assertTrue(all(b.tdata & ~h_rows for b in h) and all(b.tdata & ~y_rows for b in y))
        clean_h = [framing.Beat(b.tdata & h_rows, b.tuser, b.tlast) for b in h]
        clean_y = [framing.Beat(b.tdata & y_rows, b.tuser, b.tlast) for b in y]
        got = top.run([settings], h, y, n_ant=N_ANT)[0].vectors
        want = top.run([settings], clean_h, clean_y, n_ant=N_ANT)[0].vectors
        self.assertEqual([(v.tdata, v.tkeep, v.tuser) for v in got],
                         [(v.tdata, v.tkeep, v.tuser) for v in want])
