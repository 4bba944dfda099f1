"""The eight-antenna build: ingest, QRD, detection, LLRs and the output beat at N_ANT = 8."""

import unittest

import numpy as np

from ankmodel import framing, ingest, kbest, llr, out, qrd, rotate, top
from ankmodel.consts import COL_SCALE, PED_MAX, pam_levels
from ankmodel.fixed import rnd, sat
from ankmodel.framing import Beat

from . import common
from .test_kbest import exact_stage
from .test_small import spec_pass

N_ANT = 8
ONE = 1 << 14

# Largest error of Q R against A, in LSBs of the 16-bit matrix
CORDIC_ERROR = 16

# 64-QAM Table 1 row 3 of the paper, sign(u) = sign(R)
ROW3_64QAM = [3, 5, 1, 7, -1, -3, -5, -7]


# The specification's pass table at eight antennas: pairs of the active row list per fold
FOLDS_8 = [[(0, 1), (2, 3), (4, 5), (6, 7)], [(0, 2), (4, 6)], [(0, 4)], [(0, 8)]]


def spec_qrd_8x8(a_re, a_im, x, nstreams):
    """The specification's QRD written out for N_ANT = 8: pass 1 and the four folds of the
    pass table per stage. Returns R and Q^H as 8x8 complex integer lists and the pivot order.
    """
    slot = [[0j] * 16 for _ in range(16)]
    for r in range(8):
        for c in range(8):
            slot[r][c] = complex(int(a_re[r][c]) << 4, int(a_im[r][c]) << 4)
        slot[r][8 + r] = complex(ONE << 4, 0)
    for j in range(8):
        slot[8 + j][j] = complex(int(x[j]) << 4, 0)
    norm = [int(x[j]) ** 2 + sum(int(a_re[r][j]) ** 2 + int(a_im[r][j]) ** 2 for r in range(8))
            for j in range(8)]
    r_out = [[0j] * 8 for _ in range(8)]
    qh_out = [[0j] * 8 for _ in range(8)]
    picked = []
    for i in range(8):
        free = [c for c in range(8) if c not in picked]
        active = [c for c in free if c < nstreams]
        p = min(active, key=lambda c: (norm[c], c)) if active else free[0]
        rows = list(range(i, 8)) + [8 + q for q in picked] + [8 + p]
        picked.append(p)
        others = [c for c in range(16) if c != p]

        # Pass 1: each of the nine rows alone
        for row in rows:
            v = slot[row]
            top_x, pairs = spec_pass(int(v[p].real), int(v[p].imag),
                                     [(int(v[c].real), int(v[c].imag)) for c in others])
            v[p] = complex(top_x, 0)
            for c, (a, b) in zip(others, pairs):
                v[c] = complex(a, b)

        # Passes 2 to 5 fold the list into its first row
        for level in FOLDS_8:
            for first, second in level:
                u, w = slot[rows[first]], slot[rows[second]]
                pairs = [(int(u[c].real), int(w[c].real)) for c in others]
                pairs += [(int(u[c].imag), int(w[c].imag)) for c in others]
                top_x, pairs = spec_pass(int(u[p].real), int(w[p].real), pairs)
                u[p] = complex(top_x, 0)
                w[p] = 0j
                for n, c in enumerate(others):
                    u[c] = complex(pairs[n][0], pairs[n + len(others)][0])
                    w[c] = complex(pairs[n][1], pairs[n + len(others)][1])

        for c in range(8):
            for out, v in ((r_out, slot[i][c]), (qh_out, slot[i][8 + c])):
                out[i][c] = complex(sat(rnd(int(v.real), 4), 16), sat(rnd(int(v.imag), 4), 16))
        for c in range(8):
            if c not in picked:
                norm[c] = max(0, norm[c] - int(r_out[i][c].real) ** 2 - int(r_out[i][c].imag) ** 2)
    return r_out, qh_out, picked


def hadamard(n):
    had = np.array([[1]])
    while len(had) < n:
        had = np.block([[had, had], [had, -had]])
    return had


def port_matrix(h, width=N_ANT):
    """A channel of any size placed in the top left of a width x width port matrix."""
    full = np.zeros((width, width), dtype=complex)
    full[:h.shape[0], :h.shape[1]] = h
    return common.port(full.real), common.port(full.imag)


def eight_tone(h, qam, nstreams, n0reg, rank_thresh=0):
    return common.tone(h, qam, nstreams, n0reg, rank_thresh, N_ANT)


def packet_beats(hs, ys, tones, width):
    """H and y beats of one packet in the port format of width antennas.

    hs holds one matrix per tone, ys the received vectors in port order (symbol, then tone).
    """
    h_stream = []
    for t, h in enumerate(hs):
        h_re, h_im = port_matrix(h, width)
        for word in framing.h_beats_of(h_re, h_im, width):
            h_stream.append(Beat(word, t, 0))
    h_stream[-1].tlast = 1
    y_stream = []
    for n, y in enumerate(ys):
        y_full = np.zeros(width, dtype=complex)
        y_full[:len(y)] = y
        word = framing.y_beat_of(common.port(y_full.real), common.port(y_full.imag))
        y_stream.append(Beat(word, framing.y_index(tones, n), 0))
    y_stream[-1].tlast = 1
    return h_stream, y_stream


def draw_packet(rng, settings, scale=2048.0, snr_db=40.0, rows=N_ANT):
    """Rayleigh tones and noisy received vectors of one packet, with the sent level indices."""
    ns = settings.nstreams
    n0 = ns * scale ** 2 / 10 ** (snr_db / 10)
    settings.n0reg = max(1, int(round(16 * n0)))
    hs = []
    for _ in range(settings.tones):
        h = common.rayleigh(rng, scale, (rows, rows))
        h[:, ns:] = 0
        h_re, h_im = common.port(h.real), common.port(h.imag)
        hs.append(h_re + 1j * h_im)
    ys = []
    sent = []
    for _ in range(settings.symbols):
        for t in range(settings.tones):
            idx, y_re, y_im = common.transmit(rng, hs[t], settings.qam, ns, n0)
            ys.append(y_re + 1j * y_im)
            sent.append(idx)
    return hs, ys, sent


def sign_errors(result, idx, qam, nstreams, std):
    """LLR signs unlike the sent label bits, and the bits checked."""
    wrong = 0
    checked = 0
    for j in range(nstreams):
        for dim, values in ((0, result.llr_i), (1, result.llr_q)):
            for b, bit in enumerate(llr.label_bits(int(idx[j][dim]), qam[j], std)):
                wrong += (values[j][b] <= 0) != bool(bit)
                checked += 1
    return wrong, checked


class EightIngest(unittest.TestCase):
    def test_octave_boundary(self):
        # One QPSK entry on either side of each power of two of its raw value. The exponent
        # steps down by one across the boundary and the largest component stays in
        # [2^11, 2^12], one octave below the four-antenna build's, which sees the same tone
        raw_per_lsb = COL_SCALE[0] * 4
        for b in range(18, 33):
            below = ((1 << b) - 1) // raw_per_lsb
            results = []
            for value in (below, below + 1):
                if not 0 < value <= 32767:
                    continue
                h = np.zeros((N_ANT, N_ANT), dtype=np.int64)
                h[7][7] = value
                h[0][0] = 1
                got = ingest.ingest_tone(h, h * 0, [0] * 8, 8, 0, N_ANT)
                self.assertEqual(got[3], 29 - (value * raw_per_lsb).bit_length() + 1)
                self.assertTrue(2 ** 11 <= got[0][7][7] <= 2 ** 12, (b, value, got[0][7][7]))

                four = np.zeros((4, 4), dtype=np.int64)
                four[3][3] = value
                four[0][0] = 1
                ref = ingest.ingest_tone(four, four * 0, [0] * 4, 4, 0, 4)
                self.assertEqual(ref[3], got[3] + 1)
                self.assertTrue(2 ** 12 <= ref[0][3][3] <= 2 ** 13)
                self.assertLessEqual(abs(ref[0][3][3] - 2 * got[0][7][7]), 1)
                results.append(got[3])
            if len(results) == 2:
                self.assertEqual(results[1], results[0] - 1, b)

    def test_exponent_range(self):
        rng = np.random.default_rng(811)
        for _ in range(60):
            nstreams = int(rng.integers(1, 9))
            qam = [int(q) for q in rng.integers(0, 4, 8)]
            h = common.rayleigh(rng, float(rng.choice([1, 50, 3000, 30000])), (8, 8))
            h_re, h_im = common.port(h.real), common.port(h.imag)
            sqrt_n0 = int(rng.integers(0, 65536))
            a_re, a_im, x, e_t = ingest.ingest_tone(h_re, h_im, qam, nstreams, sqrt_n0, N_ANT)
            top_value = max(np.max(np.abs(a_re)), np.max(np.abs(a_im)), np.max(x))
            if top_value == 0:
                continue
            self.assertTrue(2 ** 11 <= top_value <= 2 ** 12)
            self.assertTrue(-3 <= e_t <= 29)
            self.assertFalse(np.any(a_re[:, nstreams:]) or np.any(a_im[:, nstreams:]) or np.any(x[nstreams:]))
            for j in range(nstreams):
                want = h_re[:, j] * COL_SCALE[qam[j]] * 2.0 ** (e_t - 16)
                self.assertLessEqual(np.max(np.abs(a_re[:, j] - want)), 0.5)

        # Both ends of the exponent: a full-scale QPSK tone and an all-zero one
        full = np.full((8, 8), -32768, dtype=np.int64)
        self.assertEqual(ingest.ingest_tone(full, full, [0] * 8, 8, 65535, N_ANT)[3], -3)
        zero = np.zeros((8, 8), dtype=np.int64)
        a_re, a_im, x, e_t = ingest.ingest_tone(zero, zero, [2] * 8, 8, 0, N_ANT)
        self.assertEqual(e_t, 29)
        self.assertFalse(np.any(a_re) or np.any(a_im) or np.any(x))

    def test_every_row_is_read(self):
        rng = np.random.default_rng(812)
        h = common.rayleigh(rng, 3000, (8, 8))
        h_re, h_im = common.port(h.real), common.port(h.imag)
        base = ingest.ingest_tone(h_re, h_im, [2] * 8, 8, 100, N_ANT)
        for row in (4, 7):
            changed = h_re.copy()
            changed[row][6] += 1000
            self.assertNotEqual(ingest.ingest_tone(changed, h_im, [2] * 8, 8, 100, N_ANT)[0][row][6],
                                base[0][row][6])


class EightQrd(unittest.TestCase):
    def random_tones(self, count, seed):
        rng = np.random.default_rng(seed)
        for _ in range(count):
            nstreams = int(rng.integers(1, 9))
            qam = [int(q) for q in rng.integers(0, 4, 8)]
            n0reg = int(rng.choice([0, 1600, 16 * 10 ** 5, 16 * 10 ** 7, 2 ** 32 - 1]))
            h = common.rayleigh(rng, float(rng.choice([30, 3000, 20000])), (8, 8))
            yield nstreams, qam, n0reg, eight_tone(h, qam, nstreams, n0reg)

    def test_bit_exact_with_the_written_out_passes(self):
        for nstreams, _, _, (_, scaled, res, _) in self.random_tones(12, 806):
            r_out, qh_out, picked = spec_qrd_8x8(*scaled[:3], nstreams)
            self.assertEqual(res.perm, picked)
            for i in range(8):
                for c in range(8):
                    self.assertEqual(complex(res.R_re[i][c], res.R_im[i][c]), r_out[i][c])
                    self.assertEqual(complex(res.QH_re[i][c], res.QH_im[i][c]), qh_out[i][c])

    def test_fold_levels(self):
        self.assertEqual(qrd.fold_levels(8), [[(0, 1), (2, 3), (4, 5), (6, 7)], [(0, 2), (4, 6)],
                                              [(0, 4)], [(0, 8)]])
        self.assertEqual(qrd.fold_levels(4), [[(0, 1), (2, 3)], [(0, 2)], [(0, 4)]])
        self.assertEqual(qrd.fold_levels(2), [[(0, 1)], [(0, 2)]])

    def test_ranges_and_reproduction(self):
        for nstreams, qam, n0reg, (_, scaled, res, _) in self.random_tones(40, 801):
            self.assertFalse(res.overflow)
            self.assertFalse(res.saturated)
            self.assertLess(res.peak, 2 ** 21)
            self.assertLess(max(max(n) for n in res.norms), 2 ** 32)
            a = scaled[0] + 1j * scaled[1]
            r = res.R_re + 1j * res.R_im
            qh = (res.QH_re + 1j * res.QH_im) / 2 ** 14
            self.assertEqual(r.shape, (8, 8))
            self.assertLessEqual(np.max(np.abs(qh.conj().T @ r - a)), CORDIC_ERROR)

    def test_unitary_without_noise(self):
        for nstreams, _, n0reg, (_, _, res, _) in self.random_tones(30, 802):
            if n0reg == 0:
                qh = (res.QH_re + 1j * res.QH_im) / 2 ** 14
                gram = qh[:nstreams] @ qh[:nstreams].conj().T
                self.assertLess(np.max(np.abs(gram - np.eye(nstreams))), 2e-3)

    def test_triangular_order_and_slices(self):
        for nstreams, _, _, (_, scaled, res, _) in self.random_tones(30, 803):
            perm = res.perm
            self.assertEqual(sorted(perm), list(range(8)))
            self.assertEqual(sorted(perm[:nstreams]), list(range(nstreams)))
            for m in range(8):
                self.assertGreaterEqual(res.R_re[m][perm[m]], 0)
                self.assertEqual(res.R_im[m][perm[m]], 0)
                for j in range(m):
                    self.assertEqual((res.R_re[m][perm[j]], res.R_im[m][perm[j]]), (0, 0))

            # First pivot by least norm
            a_re, a_im, x, _ = scaled
            norms = [int(np.sum(a_re[:, j].astype(object) ** 2 + a_im[:, j].astype(object) ** 2))
                     + int(x[j]) ** 2 for j in range(nstreams)]
            self.assertEqual(perm[0], min(range(nstreams), key=lambda j: (norms[j], j)))

            # Slice p holds row N - p with the entries of the rows detected before it
            self.assertEqual(len(res.slices), 8)
            for p in range(1, 9):
                rmm, off_re, off_im = res.slices[p - 1]
                self.assertEqual((len(off_re), len(off_im)), (7, 7))
                if p > nstreams:
                    self.assertEqual((rmm, off_re, off_im), (0, [0] * 7, [0] * 7))
                    continue
                m = nstreams - p
                self.assertEqual(rmm, res.R_re[m][perm[m]])
                for k in range(1, 8):
                    want = (res.R_re[m][perm[m + k]], res.R_im[m][perm[m + k]]) if k < p else (0, 0)
                    self.assertEqual((off_re[k - 1], off_im[k - 1]), want)

    def test_directed_order(self):
        # Orthogonal columns whose norms rise along the order make the pivots follow it
        rng = np.random.default_rng(804)
        order = [5, 2, 7, 0, 3, 6, 1, 4]
        q, _ = np.linalg.qr(common.rayleigh(rng, 1.0, (8, 8)))
        h = np.zeros((8, 8), dtype=complex)
        for rank, column in enumerate(order):
            h[:, column] = q[:, rank] * 4096 * (0.6 + 0.15 * rank)
        _, _, res, _ = eight_tone(h, [2] * 8, 8, 1600)
        self.assertEqual(res.perm, order)

    def test_orthogonal_fullscale(self):
        # DR9 at eight antennas: every component at full scale, with and without the largest N0
        had = hadamard(8) * (1 + 1j)
        for n0reg in (0, 2 ** 32 - 1):
            for code in range(4):
                _, scaled, res, _ = eight_tone(had * 32767, [code] * 8, 8, n0reg)
                diag = [res.R_re[m][res.perm[m]] for m in range(8)]
                self.assertLess(max(diag), 2 ** 15 - 1)
                self.assertFalse(res.saturated or res.overflow)
                self.assertLess(res.peak, 2 ** 21)

        # The largest R_mm: 16 components and the extension entry all just below 2^12, so
        # R_00 is sqrt(17) times that (16-QAM, SQRT_N0 = 51810 = 4 x 12952.5)
        _, scaled, res, _ = eight_tone(had * 12952, [1] * 8, 8, 51810 ** 2)
        top_value = max(np.max(np.abs(scaled[0])), np.max(np.abs(scaled[1])), np.max(scaled[2]))
        self.assertGreater(top_value, 4090)
        self.assertTrue(16800 < res.R_re[0][res.perm[0]] < 2 ** 15 - 1)
        self.assertFalse(res.saturated or res.overflow)

        # A DFT channel
        dft = np.exp(-2j * np.pi * np.outer(range(8), range(8)) / 8) * 32767
        _, _, res, _ = eight_tone(dft, [3] * 8, 8, 0)
        self.assertFalse(res.saturated or res.overflow)

    def test_singular_channel(self):
        rng = np.random.default_rng(805)
        h = common.rayleigh(rng, 3000, (8, 8))
        h[:, 5] = h[:, 2]
        self.assertTrue(eight_tone(h, [2] * 8, 8, 0, rank_thresh=64)[2].rank_def)
        self.assertFalse(eight_tone(common.rayleigh(rng, 3000, (8, 8)), [2] * 8, 8, 0, rank_thresh=64)[2].rank_def)
        self.assertFalse(eight_tone(h, [2] * 8, 5, 0, rank_thresh=64)[2].rank_def)


class RankScale(unittest.TestCase):
    def test_same_flags_on_both_builds(self):
        # DR16: one four-stream channel on the 4x4 build and on the eight-antenna build, with
        # RANK_THRESH clear of every tone's weakest R_mm, gives the same flags and counts
        rng = np.random.default_rng(816)
        settings = top.Settings(nstreams=4, qam=[2] * 4, k=8, tones=12, symbols=2)
        hs, ys, _ = draw_packet(rng, settings, snr_db=25, rows=4)

        weakest = []
        for h in hs:
            res = common.tone(h, settings.qam, 4, settings.n0reg)[2]
            eight = eight_tone(port_matrix(h)[0] + 1j * port_matrix(h)[1], settings.qam + [0] * 4, 4,
                               settings.n0reg)[2]
            diag4 = [res.R_re[m][res.perm[m]] for m in range(4)]
            diag8 = [eight.R_re[m][eight.perm[m]] for m in range(4)]
            self.assertEqual(res.perm, eight.perm[:4])
            for a, b in zip(diag4, diag8):
                self.assertLessEqual(abs(a - 2 * b), CORDIC_ERROR)
            weakest.append(min(diag4))

        # A threshold in the widest gap between two tones' weakest diagonals
        ordered = sorted(weakest)
        gap, low, high = max((b - a, a, b) for a, b in zip(ordered, ordered[1:]))
        thresh = (low + high) // 2
        self.assertGreater(gap, thresh // 10)
        settings.rank_thresh = thresh

        four = top.run([settings], *packet_beats(hs, ys, settings.tones, 4))[0]
        eight = top.run([settings], *packet_beats(hs, ys, settings.tones, 8), n_ant=N_ANT)[0]
        flags = [t.rank_def for t in four.tones]
        self.assertEqual(flags, [t.rank_def for t in eight.tones])
        self.assertTrue(any(flags) and not all(flags))
        self.assertEqual(four.counts()["rank_def_tones"], eight.counts()["rank_def_tones"])
        self.assertEqual([v.flags["rank_def"] for v in four.vectors], [v.flags["rank_def"] for v in eight.vectors])

        # Without the factor the eight-antenna build would flag more tones
        halves = [min(t.qrd.R_re[m][t.qrd.perm[m]] for m in range(4)) for t in eight.tones]
        self.assertTrue(any(h < thresh <= 2 * h for h in halves))


class EightDetection(unittest.TestCase):
    def vectors(self, count, seed):
        rng = np.random.default_rng(seed)
        for _ in range(count):
            nstreams = int(rng.integers(1, 9))
            qam = [int(q) for q in rng.integers(0, 4, 8)]
            k = int(rng.choice([4, 8, 16]))
            snr = rng.uniform(0, 35)
            n0 = nstreams * 2048 ** 2 / 10 ** (snr / 10)
            h, scaled, res, _ = eight_tone(common.rayleigh(rng, 2048, (8, 8)), qam, nstreams, int(16 * n0))
            _, y_re, y_im = common.transmit(rng, h, qam, nstreams, n0)
            z_re, z_im, _ = common.z_of(res, scaled[3], y_re, y_im, N_ANT)
            row_qam = [qam[p] for p in res.perm]
            yield z_re, z_im, res, row_qam, nstreams, k

    def test_stages_exact(self):
        for z_re, z_im, res, row_qam, nstreams, k in self.vectors(25, 821):
            _, stages = kbest.detect(z_re, z_im, res.slices, res.perm, row_qam, nstreams, k, N_ANT)
            self.assertEqual(len(stages), 16)
            parents = [kbest.Path(ped=0)]
            for stage, paths in enumerate(stages, start=1):
                want = exact_stage(parents, stage, z_re, z_im, res.slices, row_qam, nstreams, k)
                self.assertEqual([(p.ped, p.parent, p.branch) for p in paths], want, (stage, nstreams, k))
                for p in paths:
                    self.assertEqual(len(p.hist), 16)
                    self.assertEqual(p.hist[stage:], [0] * (16 - stage))
                parents = paths

    def test_every_stream_count(self):
        # One packet per stream count with mixed constellations at high SNR: every LLR sign
        # gives the sent bit, and the beat keeps exactly the bytes of the active streams
        rng = np.random.default_rng(822)
        wrong = 0
        checked = 0
        for nstreams in range(1, 9):
            qam = [int(q) for q in rng.integers(0, 4, 8)]
            settings = top.Settings(nstreams=nstreams, qam=qam, k=(4, 8, 16)[nstreams % 3], std=nstreams % 2,
                                    tones=2, symbols=2)
            settings.check(N_ANT)
            hs, ys, sent = draw_packet(rng, settings, snr_db=45)
            result = top.run([settings], *packet_beats(hs, ys, settings.tones, 8), keep_debug=True, n_ant=N_ANT)[0]
            self.assertEqual(len(result.vectors), 4)
            keep = out.keep_of(qam, nstreams)
            for n, (v, idx) in enumerate(zip(result.vectors, sent)):
                errors, bits = sign_errors(v.llr, idx, qam, nstreams, settings.std)
                wrong += errors
                checked += bits
                self.assertEqual(v.tkeep, keep)
                self.assertEqual(v.tdata & ~sum(0xFF << (8 * b) for b in range(64) if keep >> b & 1), 0)
                self.assertEqual(v.tuser & 0x3FFFFF, ((n // 2) << 10) | (n % 2))
                self.assertEqual(v.tlast, int(n == 3))
                for j in range(nstreams, 8):
                    self.assertFalse(any(v.llr.llr_i[j]) or any(v.llr.llr_q[j]))
        self.assertGreater(checked, 400)
        self.assertLessEqual(wrong, checked // 200)

    def test_u_on_table_boundary(self):
        # Rows 7 to 1 hold lattice points, so the best path decides them exactly. Row 0's u then
        # lands on 3|R| in I and -5|R| in Q after the seven decided symbols are taken out, and
        # both boundaries take the region above
        R = 1000
        qam = [2] * 8
        levels = [(3, -5), (-7, 1), (5, 5), (-1, -3), (7, -7), (1, 3), (-5, 7), (0, 0)]
        off_re = [37, -120, 15, 260, -8, 90, -333]
        off_im = [-44, 70, 310, -6, 128, -99, 21]
        nstreams = 8
        slices = []
        z_re = [0] * 8
        z_im = [0] * 8
        for p in range(1, 9):
            m = nstreams - p
            if p < 8:
                slices.append((R, [0] * 7, [0] * 7))
                s_i, s_q = levels[p - 1]
                z_re[m], z_im[m] = R * s_i, R * s_q
            else:
                slices.append((R, off_re, off_im))
        u_re, u_im = 3 * R, -5 * R
        for k in range(1, 8):
            s_i, s_q = levels[8 - k - 1]
            u_re += off_re[k - 1] * s_i - off_im[k - 1] * s_q
            u_im += off_re[k - 1] * s_q + off_im[k - 1] * s_i
        z_re[0], z_im[0] = u_re, u_im

        final, stages = kbest.detect(z_re, z_im, slices, list(range(8)), qam, nstreams, 8, N_ANT)
        best = stages[13][0]
        self.assertEqual(best.ped, 0)
        self.assertEqual(kbest.row_u(best, z_re, z_im, slices, qam, nstreams, 8), (3 * R, -5 * R))
        self.assertEqual(kbest.region_of(3 * R, R, 8), 3)
        cands = kbest.stage_candidates(stages[13], 15, z_re, z_im, slices, qam, nstreams, 8)[0]
        self.assertEqual([c.level for c in cands], ROW3_64QAM[:6])
        cands = kbest.stage_candidates(stages[14], 16, z_re, z_im, slices, qam, nstreams, 8)[0]
        self.assertEqual([c.level for c in cands], [-s for s in (5, 7, 3, 1, -1, -3)])
        parents = stages[13]
        for stage in (15, 16):
            want = exact_stage(parents, stage, z_re, z_im, slices, qam, nstreams, 8)
            got = stages[stage - 1]
            self.assertEqual([(p.ped, p.parent, p.branch) for p in got], want)
            parents = got

        # The best final path sent the symbols of every row
        self.assertEqual(final[0].ped, 0)
        for pair in range(1, 8):
            self.assertEqual(kbest.symbol_of(final[0], pair, qam, 8 - pair), levels[pair - 1])
        self.assertEqual(kbest.symbol_of(final[0], 8, qam, 0), (3, -5))

    def test_z_and_ped_saturation(self):
        # A weak channel and full-scale y: the exponent is large, z saturates and the PEDs of
        # the far-off symbols saturate, both flagged on the beats
        rng = np.random.default_rng(823)
        settings = top.Settings(nstreams=8, qam=[3] * 8, k=16, tones=2, symbols=2, n0reg=0)
        hs = [common.port(common.rayleigh(rng, 4, (8, 8)).real) + 0j for _ in range(2)]
        ys = [np.full(8, 32767 - 32768j) for _ in range(4)]
        result = top.run([settings], *packet_beats(hs, ys, 2, 8), keep_debug=True, n_ant=N_ANT)[0]
        for v in result.vectors:
            self.assertTrue(v.flags["zsat"] and v.flags["ped_sat"])
            self.assertIn(2 ** 21 - 1, v.z[0])
            self.assertEqual(v.tuser >> 23 & 3, 3)
        counts = result.counts()
        self.assertEqual((counts["zsat"], counts["ped_sat"]), (4, 4))

        # The same search on a PED that saturates only at a late stage
        slices = [(100, [0] * 7, [0] * 7)] * 7 + [(100, [0] * 7, [0] * 7)]
        z = [2 ** 21 - 1] + [0] * 7
        final, stages = kbest.detect(z, z, slices, list(range(8)), [0] * 8, 8, 4, N_ANT)
        self.assertTrue(all(p.ped < PED_MAX for p in stages[13]))
        self.assertEqual([p.ped for p in final], [PED_MAX] * 4)

    def test_u_and_e_ranges(self):
        # u and e of any path must fit their 24 and 25 bits: |z| < 2^21, seven decided symbols
        # of up to 15 in each dimension and R of the worst tones (every column equal at full
        # scale, the extension entry as large as the largest component, and random tones)
        rng = np.random.default_rng(824)
        tones = []
        full = np.full((8, 8), 32767 + 32767j)
        tones.append(eight_tone(full, [3] * 8, 8, 0)[2])
        tones.append(eight_tone(full / 4, [3] * 8, 8, 32767 ** 2)[2])
        tones.append(eight_tone(hadamard(8) * (1 + 1j) * 32767, [3] * 8, 8, 0)[2])
        for _ in range(10):
            tones.append(eight_tone(common.rayleigh(rng, 20000, (8, 8)), [3] * 8, 8, 0)[2])
        worst_u = 0
        worst_e = 0
        for res in tones:
            for p in range(1, 9):
                rmm, off_re, off_im = res.slices[p - 1]
                u = 2 ** 21 + 15 * sum(abs(a) + abs(b) for a, b in zip(off_re, off_im))
                worst_u = max(worst_u, u)
                worst_e = max(worst_e, u + 15 * rmm)
        self.assertLess(worst_u, 2 ** 23)
        self.assertLess(worst_e, 2 ** 24)

        # The search itself on saturated y raises no range error
        for res in tones[:3]:
            for _ in range(3):
                y = rng.choice([-32768, 32767], 8) + 1j * rng.choice([-32768, 32767], 8)
                z_re, z_im, _ = rotate.rotate(res.QH_re, res.QH_im, y.real, y.imag, 12, N_ANT)
                kbest.detect(z_re, z_im, res.slices, res.perm, [3] * 8, 8, 16, N_ANT)

    def test_lowest_exponent(self):
        # Only the eight-antenna build reaches e_t = -3: a QPSK column at full scale. The
        # rotator then shifts by 17, X2 rounds by 32 and, with CFG_N0 = 1, the LLR scaling
        # shifts left by 10, one more shift each than the 4x4 build ever takes
        rng = np.random.default_rng(827)
        h = np.zeros((8, 8), dtype=complex)
        h[:, 0] = 32767
        for n0reg, want_sh in ((1, -10), (2 ** 32 - 1, 21)):
            settings = top.Settings(nstreams=1, qam=[0] * 8, k=4, tones=1, symbols=4, n0reg=n0reg, clip=100)
            sent = rng.integers(0, 2, (4, 2))
            ys = [np.full(8, 32767 * COL_SCALE[0] / 65536.0 * complex(2 * i - 1, 2 * q - 1)) for i, q in sent]
            result = top.run([settings], *packet_beats([h], ys, 1, 8), keep_debug=True, n_ant=N_ANT)[0]
            e_t = result.tones[0].e_t
            self.assertEqual(e_t, -3)
            self.assertEqual(11 + ingest.derive(n0reg)[2] + 2 * e_t, want_sh)
            self.assertEqual(llr.mmse_weights(n0reg, [0], 1, e_t)[0], (n0reg * 32768 + 2 ** 31) >> 32)
            for v, (i, q) in zip(result.vectors, sent):
                self.assertFalse(v.flags["zsat"])
                self.assertEqual((v.llr.llr_i[0][0] < 0, v.llr.llr_q[0][0] < 0), (bool(i), bool(q)))
                if n0reg == 1:
                    self.assertEqual(abs(v.llr.llr_i[0][0]), 100)

    def test_pass_through_stages(self):
        # Pairs past the stream count repeat the list, and their history slots stay zero
        for z_re, z_im, res, row_qam, nstreams, k in self.vectors(8, 826):
            final, stages = kbest.detect(z_re, z_im, res.slices, res.perm, row_qam, nstreams, k, N_ANT)
            self.assertEqual(final, stages[-1])
            last = [(p.ped, p.hist) for p in stages[2 * nstreams - 1]]
            for paths in stages[2 * nstreams:]:
                self.assertEqual([(p.ped, p.hist) for p in paths], last)
            self.assertTrue(all(p.hist[2 * nstreams:] == [0] * (16 - 2 * nstreams) for p in final))


class EightOutput(unittest.TestCase):
    def test_beat_layout(self):
        # Every stream count and both standards, against the byte places written out
        result = llr.LlrResult([[0] * 4 for _ in range(8)], [[0] * 4 for _ in range(8)])
        for j in range(8):
            result.llr_i[j] = [16 * j + n + 1 for n in range(4)]
            result.llr_q[j] = [-(16 * j + n + 1) for n in range(4)]
        qam = [3, 0, 1, 2, 3, 2, 1, 3]
        flags = dict(rank_def=True, zsat=False, ped_sat=False, llr_clip=False, perr=True)
        for nstreams in range(1, 9):
            for std in (0, 1):
                tdata, tkeep, tuser, tlast = out.beat(result, qam, nstreams, std, 1023, 4095, flags, False)
                want = [0] * 64
                for j in range(nstreams):
                    q = qam[j] + 1
                    for n in range(q):
                        i_byte, q_byte = (8 * j + n, 8 * j + q + n) if std == 0 else (8 * j + 2 * n, 8 * j + 2 * n + 1)
                        want[i_byte] = (16 * j + n + 1) & 0xFF
                        want[q_byte] = -(16 * j + n + 1) & 0xFF
                self.assertEqual([(tdata >> (8 * b)) & 0xFF for b in range(64)], want, (nstreams, std))
                keep = sum(((1 << (2 * (qam[j] + 1))) - 1) << (8 * j) for j in range(nstreams))
                self.assertEqual(tkeep, keep)
                self.assertEqual(tuser, 1023 | (4095 << 10) | (1 << 22) | (1 << 26))
                self.assertEqual(tlast, 0)
        self.assertEqual(tdata >> 504, (-(16 * 7 + 4) & 0xFF))
        self.assertEqual(tkeep >> 56, 0xFF)

        line = out.format_beat(tdata, tkeep, tuser, 1, N_ANT).split()
        self.assertEqual([len(f) for f in line], [128, 16, 8, 1])
        self.assertEqual([len(f) for f in out.format_beat(0, 0, 0, 0).split()], [64, 8, 8, 1])

    def test_registers(self):
        cfg = top.Settings(nstreams=8, qam=[0, 1, 2, 3, 3, 2, 1, 0], k=16, std=1, clip=60, n0reg=0x1234567,
                           tones=1024, symbols=4096, rank_thresh=0xBEEF)
        mode, qam, _, _, _ = cfg.registers()
        self.assertEqual(mode & 0xF, 8)
        self.assertEqual(qam, 0x01233210)
        self.assertEqual(top.Settings.from_registers(*cfg.registers(), n_ant=N_ANT), cfg)
        cfg.check(N_ANT)

        # A smaller build reads the stream count's bit 3 and streams 4 to 7 as zero
        small = top.Settings.from_registers(*cfg.registers())
        self.assertEqual((small.nstreams, small.qam), (0, [0, 1, 2, 3]))
        with self.assertRaises(ValueError):
            small.check()
        with self.assertRaises(ValueError):
            cfg.check()


class EightFraming(unittest.TestCase):
    def test_h_layout(self):
        rng = np.random.default_rng(831)
        h_re = rng.integers(-32768, 32768, (8, 8))
        h_im = rng.integers(-32768, 32768, (8, 8))
        words = framing.h_beats_of(h_re, h_im)
        self.assertEqual(len(words), 4)
        self.assertTrue(all(w < 1 << 512 for w in words))

        # Entry (5, 3) sits in beat 1 at bit 32 * (8 + 5)
        entry = (words[1] >> (32 * 13)) & 0xFFFFFFFF
        self.assertEqual(entry, (int(h_re[5][3]) & 0xFFFF) | ((int(h_im[5][3]) & 0xFFFF) << 16))
        got_re, got_im = framing.h_matrix(*words)
        self.assertTrue(np.array_equal(got_re, h_re) and np.array_equal(got_im, h_im))

        # The four-antenna format is unchanged
        four = framing.h_beats_of(h_re[:4, :4], h_im[:4, :4])
        self.assertEqual(len(four), 2)
        self.assertEqual((four[1] >> (32 * 6)) & 0xFFFF, int(h_re[2][3]) & 0xFFFF)

        y = rng.integers(-32768, 32768, 8) + 1j * rng.integers(-32768, 32768, 8)
        word = framing.y_beat_of(y.real.astype(int), y.imag.astype(int))
        self.assertLess(word, 1 << 256)
        y_re, y_im = framing.y_vector(word, 8)
        self.assertEqual(list(y_re) + list(y_im), [int(v) for v in y.real] + [int(v) for v in y.imag])

    def test_four_beats_per_tone(self):
        rng = np.random.default_rng(832)
        settings = top.Settings(nstreams=3, qam=[1] * 8, k=4, tones=3, symbols=1)
        hs, ys, _ = draw_packet(rng, settings)
        h_stream, y_stream = packet_beats(hs, ys, 3, 8)
        self.assertEqual([b.tuser for b in h_stream], [0] * 4 + [1] * 4 + [2] * 4)
        clean = top.run([settings], h_stream, y_stream, n_ant=N_ANT)[0]
        self.assertEqual((clean.h_errors, clean.y_errors), (0, 0))

        # Tone 1 of H ends early at its second beat: one error, and tones 1 and 2 are padded
        early = [Beat(b.tdata, b.tuser, int(n == 5)) for n, b in enumerate(h_stream[:6])]
        (framed,) = framing.frame(early, [12], [3], framing.h_index_of(N_ANT))
        self.assertEqual(framed.errors, 1)
        self.assertEqual(framed.data[6:], [0] * 6)

        # A wrong index on beat 6 is one error and changes nothing else
        wrong = [Beat(b.tdata, b.tuser ^ (n == 6), b.tlast) for n, b in enumerate(h_stream)]
        result = top.run([settings], wrong, y_stream, n_ant=N_ANT)[0]
        self.assertEqual(result.h_errors, 1)
        self.assertEqual([v.tdata for v in result.vectors], [v.tdata for v in clean.vectors])


class FloatingEight(unittest.TestCase):
    def test_float_model_8x8(self):
        from ankmodel import floating
        rng = np.random.default_rng(841)
        qam = [2] * 8
        for _ in range(5):
            h = common.rayleigh(rng, 2048, (8, 8))
            qh, r, perm = floating.sqrd(h, qam, 8, 0.0)
            self.assertEqual(qh.shape, (8, 8))
            self.assertLess(np.max(np.abs(np.tril(r, -1))), 1e-9)
            self.assertEqual(sorted(perm), list(range(8)))
            idx = rng.integers(0, 8, (8, 2))
            s = (2 * idx[:, 0] - 7) + 1j * (2 * idx[:, 1] - 7)
            y = h @ (s * floating.column_scale(qam))
            values, best = floating.detect(y, h, qam, 8, 1.0, 8, 0)
            self.assertTrue(np.allclose(best, s))
            for j in range(8):
                for dim in (0, 1):
                    bits = llr.label_bits(int(idx[j][dim]), 2, 0)
                    self.assertEqual([int(v <= 0) for v in values[j][dim]], bits)


if __name__ == "__main__":
    unittest.main()
