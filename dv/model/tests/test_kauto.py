"""Per-tone K: lg4, the tone code, LIMIT, the cut, the selection and the AUTO packet."""

import math
import unittest
from pathlib import Path

import numpy as np

from ankmodel import ksel, top
from ankmodel.consts import K_AUTO

from .test_eight import draw_packet, packet_beats


def floor_lg4(x):
    """floor(4 log2 x) on exact integers: the largest n with 2^n <= x^4."""
    return (x ** 4).bit_length() - 1


def lg4_by_mantissa(x):
    """floor(4 log2 x) of x cut to its leading one and the next eight bits."""
    b = x.bit_length() - 1
    kept = (x >> (b - 8)) << (b - 8) if b >= 8 else x
    return floor_lg4(kept)


def auto_settings(tones=8, t16=64, t4=64, share16=16, **keys):
    return top.Settings(nstreams=keys.pop("nstreams", 4), qam=keys.pop("qam", [2, 2, 2, 2]), k=K_AUTO,
                        tones=tones, symbols=keys.pop("symbols", 1), t16=t16, t4=t4, share16=share16, **keys)


class Lg4(unittest.TestCase):
    def test_constants(self):
        for k, step in zip((1, 2, 3), ksel.LG4_STEPS):
            self.assertEqual(step, math.ceil(256 * 2 ** (k / 4)))
            self.assertGreaterEqual(step ** 4, 256 ** 4 * 2 ** k)
            self.assertLess((step - 1) ** 4, 256 ** 4 * 2 ** k)

    def test_ends(self):
        self.assertEqual(ksel.lg4(0), 0)
        self.assertEqual(ksel.lg4(1), 0)
        self.assertEqual(ksel.lg4(65535), 63)
        with self.assertRaises(ValueError):
            ksel.lg4(65536)

    def test_powers_of_two(self):
        for b in range(16):
            self.assertEqual(ksel.lg4(1 << b), 4 * b)
            if b:
                self.assertEqual(ksel.lg4((1 << b) - 1), 4 * b - 1 if b > 2 else floor_lg4((1 << b) - 1))

    def test_steps(self):
        # Each constant and one below at every octave where the mantissa can hold it
        for b in range(8, 16):
            for k, step in enumerate(ksel.LG4_STEPS, 1):
                x = step << (b - 8)
                self.assertEqual(ksel.lg4(x), 4 * b + k)
                self.assertEqual(ksel.lg4(x - 1), 4 * b + k - 1)
        # Below eight bits the mantissa is exact, so the steps fall where floor(4 log2 x) does
        for x in range(2, 256):
            self.assertEqual(ksel.lg4(x), floor_lg4(x))

    def test_every_value(self):
        for x in range(1, 65536):
            self.assertEqual(ksel.lg4(x), lg4_by_mantissa(x), x)
        # Exact wherever x has at most nine significant bits
        for x in range(1, 512):
            self.assertEqual(ksel.lg4(x), floor_lg4(x))


class Code(unittest.TestCase):
    def test_formula(self):
        self.assertEqual(ksel.code_of(1 << 12, 3, 20), 48 - 12 - 20 + 24)
        self.assertEqual(ksel.raw_code(1 << 12, 3, 20), 40)

    def test_clamp(self):
        # Raw values 0 and 63 are kept, -1 and 64 are clamped
        self.assertEqual(ksel.raw_code(1, 6, 0), 0)
        self.assertEqual(ksel.code_of(1, 6, 0), 0)
        self.assertEqual(ksel.code_of(1, 6, 1), 0)
        self.assertEqual(ksel.raw_code(1, 6, 1), -1)
        self.assertEqual(ksel.raw_code(1 << 10, 0, 0), 64)
        self.assertEqual(ksel.code_of(1 << 10, 0, 0), 63)
        self.assertEqual(ksel.raw_code(1 << 10, 0, 1), 63)
        self.assertEqual(ksel.code_of(1 << 10, 0, 1), 63)
        self.assertEqual(ksel.code_of(1 << 10, 0, 2), 62)
        # The extremes of the 9-bit intermediate
        self.assertEqual(ksel.raw_code(0, 30, 63), -159)
        self.assertEqual(ksel.code_of(0, 30, 63), 0)
        self.assertEqual(ksel.code_of(65535, -4, 0), 63)

    def test_overrides_in_order(self):
        self.assertEqual(ksel.code_of(0, 30, 0, zero_h=True), 63)
        self.assertEqual(ksel.code_of(1000, 3, 10, rank_def=True), 0)
        # A zero matrix keeps 63 with its rank flag set, as a padded tone of a
        # zero-forcing packet has it
        self.assertEqual(ksel.code_of(0, 30, 0, zero_h=True, rank_def=True), 63)

    def test_derive_share_above_limit(self):
        # A fixed-K context can carry SHARE16 above 64, which counts as 64
        self.assertEqual(ksel.derive(0, 1024, 127), (0, 1024))
        self.assertEqual(ksel.derive(0, 1024, 65), (0, 1024))

    def test_derive(self):
        # N0 = 0 gives SQRT_N0 = 0, and L_N0 = lg4(1) = 0
        self.assertEqual(ksel.derive(0, 8, 16), (0, 2))
        self.assertEqual(ksel.derive(1, 8, 16)[0], ksel.lg4(1))
        self.assertEqual(ksel.derive(65535, 8, 16)[0], 63)

    def test_limit_every_size(self):
        for tones in range(1, 1025):
            for share16 in range(0, 65):
                limit = ksel.derive(0, tones, share16)[1]
                self.assertEqual(limit, tones * share16 // 64)
                self.assertLessEqual(limit, tones)
                self.assertLess(limit, 1 << 11)
            self.assertEqual(ksel.derive(0, tones, 16)[1], tones // 4)
            self.assertEqual(ksel.derive(0, tones, 64)[1], tones)
            self.assertEqual(ksel.derive(0, tones, 0)[1], 0)


class Cut(unittest.TestCase):
    def test_cumulative(self):
        prefix = ksel.cumulative([0, 5, 5, 63])
        self.assertEqual(len(prefix), 65)
        self.assertEqual(prefix[0], 0)
        self.assertEqual(prefix[1], 1)
        self.assertEqual(prefix[5], 1)
        self.assertEqual(prefix[6], 3)
        self.assertEqual(prefix[63], 3)
        self.assertEqual(prefix[64], 4)

    def test_ties_at_the_cut(self):
        codes = [5, 5, 5, 7, 9]
        # Three tones tie at 5: with room for two, the whole code is left out
        self.assertEqual(ksel.cut_of(codes, 2, 64), 5)
        self.assertEqual(ksel.cut_of(codes, 0, 64), 5)
        self.assertEqual([ksel.select(c, 5, 64) for c in codes], [8] * 5)
        # With room for three they all go, and the cut rises to the next code
        self.assertEqual(ksel.cut_of(codes, 3, 64), 7)
        self.assertEqual([ksel.select(c, 7, 64) for c in codes], [16, 16, 16, 8, 8])
        self.assertEqual(ksel.cut_of(codes, 4, 64), 9)
        self.assertEqual(ksel.cut_of(codes, 5, 64), 64)

    def test_t16(self):
        codes = [3, 10, 20, 30]
        self.assertEqual(ksel.cut_of(codes, 4, 0), 0)
        self.assertEqual(ksel.cut_of(codes, 4, 64), 64)
        self.assertEqual(ksel.cut_of(codes, 4, 20), 20)
        self.assertEqual(ksel.cut_of(codes, 1, 20), 10)
        # T16 = 64 with every tone allowed puts code 63 at K=16 too
        self.assertEqual(ksel.select(63, ksel.cut_of([63, 63], 2, 64), 64), 16)

    def test_share16(self):
        codes = [12, 14, 14, 20, 33, 40, 41, 50]
        none = ksel.cut_of(codes, ksel.derive(0, 8, 0)[1], 64)
        self.assertEqual(none, 12)
        self.assertFalse(any(c < none for c in codes))
        every = ksel.cut_of(codes, ksel.derive(0, 8, 64)[1], 64)
        self.assertEqual(every, 64)
        self.assertTrue(all(c < every for c in codes))

    def test_one_tone(self):
        self.assertEqual(ksel.cut_of([30], ksel.derive(0, 1, 16)[1], 64), 30)
        self.assertEqual(ksel.select(30, 30, 64), 8)
        self.assertEqual(ksel.cut_of([30], ksel.derive(0, 1, 64)[1], 64), 64)
        self.assertEqual(ksel.cut_of([30], ksel.derive(0, 1, 64)[1], 31), 31)
        self.assertEqual(ksel.cut_of([30], ksel.derive(0, 1, 64)[1], 30), 30)

    def test_never_above_limit(self):
        rng = np.random.default_rng(31)
        for _ in range(2000):
            tones = int(rng.integers(1, 1025))
            codes = [int(c) for c in rng.integers(0, 64, tones)] if rng.random() < 0.5 else \
                [int(c) for c in np.clip(rng.normal(20, 4, tones), 0, 63)]
            share16 = int(rng.integers(0, 65))
            t16 = int(rng.integers(0, 65))
            limit = ksel.derive(0, tones, share16)[1]
            cut = ksel.cut_of(codes, limit, t16)
            below = sum(1 for c in codes if c < cut)
            self.assertLessEqual(below, limit)
            self.assertLessEqual(cut, t16)
            # The cut is the largest: one more would pass LIMIT or T16
            if cut < t16:
                self.assertGreater(sum(1 for c in codes if c <= cut), limit)


class Selection(unittest.TestCase):
    def test_boundaries(self):
        cut, t4 = 12, 30
        self.assertEqual(ksel.select(11, cut, t4), 16)
        self.assertEqual(ksel.select(12, cut, t4), 8)
        self.assertEqual(ksel.select(29, cut, t4), 8)
        self.assertEqual(ksel.select(30, cut, t4), 4)
        self.assertEqual(ksel.select(63, cut, t4), 4)
        # K=16 comes first when the cut lies above T4
        self.assertEqual(ksel.select(25, 40, 20), 16)
        self.assertEqual(ksel.select(40, 40, 20), 4)
        # T4 = 64 leaves no tone at K=4, T4 = 0 every tone not at K=16
        self.assertEqual(ksel.select(63, 0, 64), 8)
        self.assertEqual(ksel.select(0, 0, 0), 4)
        self.assertEqual(ksel.select(0, 1, 0), 16)

    def test_build_limit(self):
        for k in (4, 8, 16):
            self.assertEqual(ksel.limit_k(k, 16), k)
            self.assertEqual(ksel.limit_k(k, 4), 4)
        # As kmode_limit of the package: a build of K=8 at most runs K=16 at K=4
        self.assertEqual(ksel.limit_k(16, 8), 4)
        self.assertEqual(ksel.limit_k(8, 8), 8)
        self.assertEqual(ksel.select(0, 1, 64, kmax=4), 4)
        self.assertEqual(ksel.select(10, 1, 64, kmax=4), 4)

    def test_settings_word(self):
        self.assertEqual(ksel.word(64, 40, 16), 0x102840)
        self.assertEqual(ksel.fields(0xFF102840), (64, 40, 16))
        self.assertTrue(ksel.legal(64, 64, 64))
        self.assertFalse(ksel.legal(65, 0, 0))
        self.assertFalse(ksel.legal(0, 65, 0))
        self.assertFalse(ksel.legal(0, 0, 65))


def one_packet(settings, seed=3, snr_db=25.0, n_ant=4, kmax=16, rows=4, zero_tones=()):
    rng = np.random.default_rng(seed)
    hs, ys, *_ = draw_packet(rng, settings, snr_db=snr_db, rows=rows)
    for t in zero_tones:
        hs[t] = np.zeros_like(hs[t])
    return top.run([settings], *packet_beats(hs, ys, settings.tones, max(n_ant, 4)), n_ant=n_ant, kmax=kmax)[0]


class Packet(unittest.TestCase):
    def test_settings_registers(self):
        settings = auto_settings(t16=64, t4=40, share16=16)
        mode, qam, n0, size, rank = settings.registers()
        self.assertEqual((mode >> 4) & 3, 3)
        again = top.Settings.from_registers(mode, qam, n0, size, rank, ksel_word=settings.ksel())
        self.assertEqual(again, settings)
        self.assertEqual(top.Settings.from_registers(mode, qam, n0, size, rank).t4, ksel.T4_RESET)
        with self.assertRaises(ValueError):
            auto_settings(t4=65).check()
        auto_settings(t16=64, t4=64, share16=64, nstreams=2, qam=[1, 1, 0, 0]).check(2, 1, 4)
        # A fixed K ignores the settings
        top.Settings(k=8, t16=127, t4=127, share16=127).check()

    def test_codes_and_k(self):
        settings = auto_settings(tones=64, t16=64, t4=20, share16=16, symbols=2)
        res = one_packet(settings)
        l_n0, limit = ksel.derive(res.derived[0], 64, 16)
        self.assertEqual((res.l_n0, res.limit), (l_n0, limit))
        for tone in res.tones:
            self.assertEqual(tone.code, ksel.code_of(tone.r_min, tone.e_t, l_n0))
            self.assertEqual(tone.r_min, min(tone.qrd.diag[:4]))
        self.assertEqual(res.cut, ksel.cut_of(res.codes, limit, 64))
        self.assertEqual(res.cumulative, ksel.cumulative(res.codes))
        ks = [ksel.select(c, res.cut, 20) for c in res.codes]
        self.assertEqual([v.k for v in res.vectors], ks * 2)
        self.assertEqual(sum(1 for k in ks if k == 16), sum(1 for c in res.codes if c < res.cut))
        self.assertLessEqual(sum(1 for k in ks if k == 16), limit)
        self.assertEqual(set(ks), {4, 8, 16})
        for v in res.vectors:
            self.assertEqual((v.tuser >> 29) & 3, ksel.K_CODE_OF[v.k])
            self.assertEqual(v.tuser >> 31, 0)
        counts = res.counts(kauto=True)
        self.assertEqual(counts["k4"], 2 * ks.count(4))
        self.assertEqual(counts["k16"], 2 * ks.count(16))

    def test_fixed_k_unchanged(self):
        # T16 = 0 and T4 = 64 detect every tone at K=8 and differ only in the tuser K code (DR30)
        auto = one_packet(auto_settings(tones=16, t16=0, t4=64, symbols=2))
        fixed = one_packet(top.Settings(nstreams=4, qam=[2, 2, 2, 2], k=8, tones=16, symbols=2))
        self.assertEqual(auto.codes, fixed.codes)
        for a, f in zip(auto.vectors, fixed.vectors):
            self.assertEqual(a.k, 8)
            self.assertEqual((a.tdata, a.tkeep, a.tlast), (f.tdata, f.tkeep, f.tlast))
            self.assertEqual(a.tuser, f.tuser | (1 << 29))
            self.assertEqual(f.tuser >> 29, 0)
        self.assertEqual(fixed.counts(kauto=True)["k4"], 0)
        self.assertEqual(fixed.counts(kauto=True)["k16"], 0)

    def test_fixed_k_has_codes(self):
        fixed = one_packet(top.Settings(nstreams=4, qam=[2, 2, 2, 2], k=16, tones=16, t16=30, share16=32))
        self.assertEqual(fixed.cut, ksel.cut_of(fixed.codes, 8, 30))
        self.assertTrue(all(v.k == 16 for v in fixed.vectors))

    def test_t4_and_cut_edges(self):
        # Settings equal to codes of the packet: T4 at a code gives that code K=4, the cut K=8
        base = one_packet(auto_settings(tones=32, t16=64, t4=64))
        codes = sorted(set(base.codes))
        t4 = codes[len(codes) // 2]
        res = one_packet(auto_settings(tones=32, t16=codes[2], t4=t4, share16=64))
        self.assertEqual(res.cut, codes[2])
        for tone, v in zip(res.tones, res.vectors):
            want = 16 if tone.code < codes[2] else 4 if tone.code >= t4 else 8
            self.assertEqual(v.k, want)
        self.assertTrue(any(t.code == t4 for t in res.tones))
        self.assertTrue(any(t.code == res.cut for t in res.tones))

    def test_zero_forcing(self):
        # N0 = 0 still ranks the tones (DR32)
        settings = auto_settings(tones=32, t4=64)
        rng = np.random.default_rng(9)
        hs, ys, *_ = draw_packet(rng, settings, snr_db=25.0, rows=4)
        settings.n0reg = 0
        res = top.run([settings], *packet_beats(hs, ys, 32, 4))[0]
        self.assertEqual(res.l_n0, 0)
        self.assertGreater(len(set(res.codes)), 3)
        self.assertEqual(sum(1 for v in res.vectors if v.k == 16), sum(1 for c in res.codes if c < res.cut))
        self.assertGreater(res.cut, min(res.codes))

    def test_zero_and_rank_flagged_tones(self):
        settings = auto_settings(tones=16, t4=64, share16=16)
        res = one_packet(settings, zero_tones=(3, 7))
        self.assertEqual([t for t, tone in enumerate(res.tones) if tone.zero_h], [3, 7])
        self.assertEqual(res.codes[3], 63)
        self.assertEqual(res.codes[7], 63)
        self.assertNotEqual(res.vectors[3].k, 16)
        # A rank threshold above every R_mm flags every tone, the zero ones too.
        # The zero ones keep 63, the others get 0 and tie at the cut
        settings = auto_settings(tones=16, t4=64, share16=16, rank_thresh=65535)
        res = one_packet(settings, zero_tones=(3, 7))
        self.assertTrue(all(t.rank_def for t in res.tones))
        self.assertEqual(res.codes, [63 if t in (3, 7) else 0 for t in range(16)])
        self.assertEqual(res.cut, 0)
        self.assertTrue(all(v.k == 8 for v in res.vectors))
        # With room for every tone they all take K=16
        res = one_packet(auto_settings(tones=16, t4=64, share16=64, rank_thresh=65535), zero_tones=(3, 7))
        self.assertTrue(all(v.k == 16 for v in res.vectors))

    def test_early_h_tlast(self):
        # Tones padded after an early H tlast are zero and get code 63 (DR35)
        settings = auto_settings(tones=12, t4=64, share16=16)
        rng = np.random.default_rng(4)
        hs, ys, *_ = draw_packet(rng, settings, snr_db=25.0, rows=4)
        h_stream, y_stream = packet_beats(hs, ys, 12, 4)
        h_stream = h_stream[:2 * 5]
        h_stream[-1].tlast = 1
        res = top.run([settings], h_stream, y_stream)[0]
        self.assertEqual(res.h_errors, 1)
        self.assertEqual(res.codes[5:], [63] * 7)
        self.assertTrue(all(t.zero_h for t in res.tones[5:]))
        self.assertTrue(all(v.k != 16 for v in res.vectors[5:]))

    def test_small_build(self):
        settings = auto_settings(tones=16, nstreams=2, qam=[1, 1, 0, 0], t16=64, t4=64, share16=64)
        res = one_packet(settings, n_ant=2, kmax=4, rows=2)
        self.assertEqual(res.cut, 64)
        self.assertTrue(all(v.k == 4 for v in res.vectors))
        self.assertTrue(all((v.tuser >> 29) & 3 == 0 for v in res.vectors))
        self.assertEqual(res.counts(kauto=True)["k4"], 16)
        # The same packet of the full build takes K=16 on every tone
        full = one_packet(settings, n_ant=4, kmax=16, rows=2)
        self.assertTrue(all(v.k == 16 for v in full.vectors))

    def test_eight_antennas(self):
        # The same channel at four and eight antennas (DR31): R_min halves and e_t falls by one,
        # so the codes agree but for CORDIC rounding across a step of lg4, which moves a code by one
        settings = auto_settings(tones=64, t16=64, t4=18, share16=16)
        rng = np.random.default_rng(7)
        hs, ys, *_ = draw_packet(rng, settings, snr_db=25.0, rows=4)
        four = top.run([settings], *packet_beats(hs, ys, 64, 4))[0]
        eight = top.run([settings], *packet_beats(hs, ys, 64, 8), n_ant=8)[0]
        self.assertEqual([t.e_t - 1 for t in four.tones], [t.e_t for t in eight.tones])
        near = 0
        for a, b in zip(four.tones, eight.tones):
            self.assertLessEqual(abs(a.code - b.code), 1)
            mantissa = (a.r_min << 8) >> (a.r_min.bit_length() - 1)
            clear = all(abs(mantissa - step) > 4 for step in (256,) + ksel.LG4_STEPS + (512,))
            if clear:
                self.assertEqual(a.code, b.code)
            near += not clear
        self.assertLess(near, 16)

    def test_eight_antennas_same_k(self):
        # A channel whose codes agree on both builds gives every vector the same K
        settings = auto_settings(tones=64, t16=64, t4=18, share16=16)
        rng = np.random.default_rng(11)
        hs, ys, *_ = draw_packet(rng, settings, snr_db=25.0, rows=4)
        four = top.run([settings], *packet_beats(hs, ys, 64, 4))[0]
        eight = top.run([settings], *packet_beats(hs, ys, 64, 8), n_ant=8)[0]
        self.assertEqual(four.codes, eight.codes)
        self.assertEqual(four.cut, eight.cut)
        self.assertEqual([v.k for v in four.vectors], [v.k for v in eight.vectors])
        self.assertEqual(len(set(v.k for v in four.vectors)), 3)
        self.assertEqual([(v.tuser >> 29) & 3 for v in four.vectors], [(v.tuser >> 29) & 3 for v in eight.vectors])

    def test_two_packets(self):
        # Each packet has counts and a cut of its own
        first = auto_settings(tones=1, t16=64, t4=64, share16=64)
        second = auto_settings(tones=24, t16=64, t4=64, share16=16)
        rng = np.random.default_rng(12)
        hs1, ys1, *_ = draw_packet(rng, first, snr_db=25.0, rows=4)
        hs2, ys2, *_ = draw_packet(rng, second, snr_db=25.0, rows=4)
        h1, y1 = packet_beats(hs1, ys1, 1, 4)
        h2, y2 = packet_beats(hs2, ys2, 24, 4)
        a, b = top.run([first, second], h1 + h2, y1 + y2)
        self.assertEqual(a.cut, 64)
        self.assertEqual(a.vectors[0].k, 16)
        self.assertEqual(b.cumulative[64], 24)
        self.assertEqual(b.cut, ksel.cut_of(b.codes, 6, 64))
        self.assertEqual(sum(1 for v in b.vectors if v.k == 16), sum(1 for c in b.codes if c < b.cut))


if __name__ == "__main__":
    unittest.main()


class Generators(unittest.TestCase):
    CASE = {
        "seed": "kauto_unit",
        "packets": [
            {"streams": 4, "qam": "64qam", "k": 8, "tones": 6, "symbols": 2, "snr_db": 25},
            {"streams": 4, "qam": "64qam", "k": "auto", "tones": 16, "symbols": 2, "snr_db": 25,
             "t16": 64, "t4": 20, "share16": 16},
            {"streams": 2, "qam": "16qam", "k": 3, "tones": 1, "snr_db": 20, "t16": 0, "t4": 64, "share16": 64},
        ],
    }

    def test_case_files(self):
        import json
        import tempfile

        import gen_top
        with tempfile.TemporaryDirectory() as folder:
            results = gen_top.generate(json.loads(json.dumps(self.CASE)), folder)
            lines = {name: Path(folder, name).read_text().split("\n")[:-1]
                     for name in ("packets.txt", "codes.txt", "cuts.txt", "summary.txt", "llr.hex")}
        words = [line.split() for line in lines["packets.txt"]]
        self.assertEqual([len(w) for w in words], [6, 6, 6])
        self.assertEqual(int(words[1][5], 16), ksel.word(64, 20, 16))
        self.assertEqual((int(words[1][0], 16) >> 4) & 3, 3)
        self.assertEqual(int(words[0][5], 16), ksel.word(ksel.T16_RESET, ksel.T4_RESET, ksel.SHARE16_RESET))
        self.assertEqual(len(lines["codes.txt"]), 6 + 16 + 1)
        second = [line.split() for line in lines["codes.txt"] if line.startswith("1 ")]
        self.assertEqual([int(w[2], 16) for w in second], results[1].codes)
        self.assertEqual([int(w[3]) for w in second], [ksel.K_CODE_OF[v.k] for v in results[1].vectors[:16]])
        cuts = [line.split() for line in lines["cuts.txt"]]
        self.assertEqual([int(w[4], 16) for w in cuts], [r.cut for r in results])
        self.assertEqual([int(w[1]) for w in cuts], [0, 1, 1])
        self.assertEqual([int(v, 16) for v in cuts[1][5:]], results[1].cumulative[1:])
        header = lines["summary.txt"][0].split()
        self.assertEqual(header[-2:], ["k4", "k16"])
        row = lines["summary.txt"][2].split()
        self.assertEqual(int(row[-2]), sum(1 for v in results[1].vectors if v.k == 4))
        self.assertEqual(int(row[-1]), sum(1 for v in results[1].vectors if v.k == 16))
        tusers = [int(line.split()[2], 16) for line in lines["llr.hex"]]
        self.assertTrue(all(t >> 29 == 0 for t in tusers[:12]))
        self.assertEqual([(t >> 29) & 3 for t in tusers[12:44]],
                         [ksel.K_CODE_OF[v.k] for v in results[1].vectors])
        self.assertEqual((tusers[44] >> 29) & 3, 1)

    def test_expectations(self):
        import tempfile

        import gen_top
        case = {"seed": "kauto_expect", "packets": [{"k": "auto", "tones": 4, "expect": {"cut": 99}}]}
        with tempfile.TemporaryDirectory() as folder:
            with self.assertRaises(ValueError):
                gen_top.generate(case, folder)

    def test_illegal_auto_packet(self):
        import tempfile

        import gen_top
        case = {"seed": "kauto_illegal", "packets": [{"k": "auto", "tones": 4, "t4": 65}]}
        with tempfile.TemporaryDirectory() as folder:
            with self.assertRaises(ValueError):
                gen_top.generate(case, folder)

    def test_random_draw_kept(self):
        import random_case
        for seed in (1, 2, 5):
            plain = random_case.draw(seed, 600)
            auto = random_case.draw(seed, 600, auto_pct=50)
            self.assertEqual(len(plain["packets"]), len(auto["packets"]))
            changed = 0
            for a, b in zip(plain["packets"], auto["packets"]):
                rest = {key: value for key, value in b.items() if key not in ("k", "t16", "t4", "share16")}
                self.assertEqual({key: value for key, value in a.items() if key != "k"},
                                 {key: value for key, value in rest.items() if key != "k"})
                changed += b["k"] == "auto"
            self.assertGreater(changed, 0)
            for sa, sb in zip(plain["schedule"], auto["schedule"]):
                self.assertEqual({k: v for k, v in sa.items() if k != "commits"},
                                 {k: v for k, v in sb.items() if k != "commits"})
                for ca, cb in zip(sa["commits"], sb["commits"]):
                    self.assertEqual(ca[0], cb[0])
                    if len(cb) == 3:
                        self.assertEqual((cb[1] >> 4) & 3, 3)
                        self.assertFalse(ksel.legal(*ksel.fields(cb[2])))
                    else:
                        self.assertEqual(ca, cb)

    def test_job_descriptor(self):
        import tempfile

        import gen_topj
        case = {"seed": "kauto_jobs", "ring": {"slots": 4}, "jobs": [
            {"streams": 4, "k": "auto", "tones": 8, "t16": 40, "t4": 24, "share16": 32},
            {"streams": 4, "k": "auto", "tones": 8, "share16": 65},
            {"streams": 4, "k": 8, "tones": 8},
        ]}
        with tempfile.TemporaryDirectory() as folder:
            jobs = gen_topj.generate(case, folder)
            summary = Path(folder, "summary.txt").read_text().split("\n")
            cuts = Path(folder, "cuts.txt").read_text().split("\n")[:-1]
        desc = jobs[0]["desc"]
        qam = int.from_bytes(desc[28:32], "little")
        rank = int.from_bytes(desc[40:44], "little")
        self.assertEqual(((qam >> 16) & 0x7F, (qam >> 24) & 0x7F, (rank >> 16) & 0x7F), (40, 24, 32))
        self.assertTrue(jobs[0]["legal"])
        self.assertFalse(jobs[1]["legal"])
        self.assertEqual(int.from_bytes(jobs[2]["desc"][28:32], "little") >> 16, 0)
        self.assertEqual(summary[0].split()[-2:], ["k4", "k16"])
        self.assertEqual([line.split()[0] for line in cuts], ["0", "2"])
        self.assertEqual(jobs[0]["result"].cut, ksel.cut_of(jobs[0]["result"].codes, 4, 40))
