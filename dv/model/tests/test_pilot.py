"""Pilot phase tracking: codes, tap, angle CORDIC, loop, phasors and whole packets with drifting streams."""

import cmath
import math
import unittest

import numpy as np

from ankmodel import framing, llr, pilot, top
from ankmodel.consts import COL_SCALE, ant_w, pam_levels
from ankmodel.fixed import rnd, sat

from . import common

DEG = pilot.ANG_TURN / 360.0

# Settling with orders that change from tone to tone, in symbols past 2N
SETTLE_EXTRA = 4


def packet(settings, rng, offsets, pilot_tones, n_ant=4, snr_db=None, h_scale=2048.0, value_kind="qpsk",
           channel=None):
    """Beats of one packet whose streams turn by offsets(symbol)[k] radians, with the given tones
    of every symbol sent as pilots. channel, when given, is every tone's H. Returns the H and y
    beats and the level indices sent (None for a pilot)."""
    width = ant_w(n_ant)
    n = settings.nstreams
    hs = []
    h_stream = []
    for t in range(settings.tones):
        h = np.zeros((width, width), dtype=complex)
        h[:n_ant, :n] = common.rayleigh(rng, h_scale, (n_ant, n)) if channel is None else channel[:n_ant, :n]
        h = common.port(h.real) + 1j * common.port(h.imag)
        hs.append(h)
        words = framing.h_beats_of(h.real, h.imag, width)
        for b, word in enumerate(words):
            h_stream.append(framing.Beat(word, t, 0))
    h_stream[-1].tlast = 1

    amp = math.sqrt(0.5) if settings.pilot_amp else 1.0
    n0 = n * h_scale ** 2 / 10 ** (snr_db / 10) if snr_db is not None else 0.0
    y_stream = []
    sent = []
    for s in range(settings.symbols):
        turn = np.exp(1j * np.array(list(offsets(s)) + [0.0] * (width - n)))
        for t in range(settings.tones):
            x = np.zeros(width, dtype=complex)
            idx = [(0, 0)] * width
            codes = None
            if t in pilot_tones:
                codes = [0] * width
                for j in range(n):
                    if value_kind == "bpsk":
                        a, b = int(rng.choice((-1, 1))), 0
                    else:
                        a, b = (int(v) for v in rng.choice((-1, 1), 2))
                    codes[j] = pilot.encode_code(a, b)
                    x[j] = amp * (a + 1j * b)
            else:
                for j in range(n):
                    levels = pam_levels(settings.qam[j])
                    i_q = rng.integers(0, levels, 2)
                    idx[j] = (int(i_q[0]), int(i_q[1]))
                    lv = 2 * i_q - (levels - 1)
                    x[j] = (lv[0] + 1j * lv[1]) * COL_SCALE[settings.qam[j]] / 65536.0
            y = hs[t] @ (turn * x)
            if n0:
                y = y + common.rayleigh(rng, math.sqrt(n0), width)
            y[n_ant:] = 0
            y_re, y_im = common.port(y.real), common.port(y.imag)
            y_stream.append(framing.Beat(framing.y_beat_of(y_re, y_im), pilot.tuser_of(t, s, codes), 0))
            sent.append(None if codes is not None else idx)
    y_stream[-1].tlast = 1
    return h_stream, y_stream, sent


def decision_errors(result, sent, settings):
    """Hard decision errors of the data vectors of every symbol, from the LLR signs."""
    errors = [0] * settings.symbols
    for v, idx in zip(result.vectors, sent):
        if idx is None:
            continue
        for j in range(settings.nstreams):
            for dim, values in ((0, v.llr.llr_i[j]), (1, v.llr.llr_q[j])):
                bits = llr.label_bits(idx[j][dim], settings.qam[j], settings.std)
                errors[v.symbol] += sum(1 for b, bit in enumerate(bits) if (values[b] <= 0) != (bit == 1))
    return errors


def right_from(errors):
    """First symbol from which every later symbol has no decision error, or None."""
    first = len(errors)
    while first > 0 and errors[first - 1] == 0:
        first -= 1
    return first if first < len(errors) else None


def settings_of(qam=2, nstreams=4, tones=32, symbols=12, gain=0, amp=0, k=8, pilot_on=True, n0reg=16):
    return top.Settings(nstreams=nstreams, qam=[qam] * 4 if nstreams <= 4 else [qam] * 8, k=k, clip=127,
                        n0reg=n0reg, tones=tones, symbols=symbols, pilot=pilot_on, pilot_amp=amp,
                        pilot_gain=gain)


def run_case(settings, seed, offsets, pilot_tones, n_ant=4, **kwargs):
    rng = np.random.default_rng(seed)
    h_stream, y_stream, sent = packet(settings, rng, offsets, pilot_tones, n_ant, **kwargs)
    (result,) = top.run([settings], h_stream, y_stream, keep_debug=True, n_ant=n_ant)
    return result, sent


class Codes(unittest.TestCase):
    def test_code_table(self):
        self.assertEqual([pilot.decode_code(c) for c in range(16)],
                         [(a, b) for b in (0, 1, 0, -1) for a in (0, 1, 0, -1)])
        for a in (-1, 0, 1):
            for b in (-1, 0, 1):
                self.assertEqual(pilot.decode_code(pilot.encode_code(a, b)), (a, b))

    def test_tuser_fields(self):
        tuser = pilot.tuser_of(1023, 4095, [0x1, 0xF, 0x0, 0x4, 0x5, 0xC, 0x3, 0xD])
        self.assertEqual(tuser & pilot.INDEX_MASK, 1023 | (4095 << 10))
        self.assertEqual(tuser >> 22 & 1, 1)
        self.assertEqual(tuser >> 23 & 0x1FF, 0)
        self.assertEqual(tuser >> 32, 0xD3C540F1)
        self.assertEqual(pilot.codes_of(tuser, 4), [0x1, 0xF, 0x0, 0x4])
        self.assertIsNone(pilot.codes_of(pilot.tuser_of(5, 2), 4))
        self.assertEqual(pilot.values_of([0x1, 0xF, 0x5, 0x5], 2), [(1, 0), (-1, -1), (0, 0), (0, 0)])

    def test_pilot_constants(self):
        self.assertEqual(pilot.PQ, ((362, 810, 1659, 3338), (256, 572, 1173, 2360)))
        for amp, scale in ((0, 1.0), (1, math.sqrt(0.5))):
            for qam in range(4):
                levels = pam_levels(qam)
                energy = 2 * (levels * levels - 1) / 3
                self.assertLessEqual(abs(pilot.PQ[amp][qam] / 256 - scale * math.sqrt(energy)), 0.5 / 256)


class Tap(unittest.TestCase):
    """The tap against a direct complex computation on random tones."""

    def test_against_complex(self):
        rng = np.random.default_rng(24)
        for trial in range(300):
            n_ant = (2, 4, 8)[trial % 3]
            nstreams = int(rng.integers(1, n_ant + 1))
            qam = [int(q) for q in rng.integers(0, 4, ant_w(n_ant))]
            amp = int(rng.integers(0, 2))
            h = common.rayleigh(rng, 2048.0, (ant_w(n_ant), ant_w(n_ant)))
            h[n_ant:, :] = 0
            _, (_, _, _, e_t), res, _ = common.tone(h, qam, nstreams, 400, 0, n_ant)
            y = common.rayleigh(rng, 4000.0, ant_w(n_ant))
            y[n_ant:] = 0
            z_re, z_im, _ = common.z_of(res, e_t, common.port(y.real), common.port(y.imag), n_ant)
            phis = [int(v) for v in rng.integers(-32768, 32768, n_ant)]
            streams, pairs = pilot.entry_phasors(phis, n_ant)
            z_re, z_im, _ = pilot.rotate_z(z_re, z_im, res.perm, streams, n_ant)
            slices = pilot.rotate_slices(res.slices, res.perm, pairs, nstreams)
            codes = [int(c) for c in rng.integers(0, 16, ant_w(n_ant))]
            values = pilot.values_of(codes, nstreams)
            row_qam = [qam[p] for p in res.perm]
            terms = pilot.tap(z_re, z_im, slices, res.perm, row_qam, values, amp, nstreams)
            self.assertEqual(len(terms), nstreams)

            scale = math.sqrt(0.5) if amp else 1.0
            for p, k, t_re, t_im in terms:
                m = nstreams - p
                self.assertEqual(k, res.perm[m])
                u = complex(z_re[m], z_im[m])
                for j in range(1, p):
                    a, b = values[res.perm[m + j]]
                    energy = 2 * (pam_levels(row_qam[m + j]) ** 2 - 1) / 3
                    q = scale * math.sqrt(energy) * complex(a, b)
                    u -= complex(slices[p - 1][1][j - 1], slices[p - 1][2][j - 1]) * q
                a, b = values[k]
                want = u * complex(a, -b)
                # Rounding of w and of the constants, at most half an LSB each per entry
                bound = 2 * (0.5 + sum(abs(complex(slices[p - 1][1][j - 1], slices[p - 1][2][j - 1])) * 0.5 / 256
                                       for j in range(1, p)))
                self.assertLessEqual(abs(complex(t_re, t_im) - want), bound, (trial, p))

    def test_exact_with_identity_and_no_pilots_above(self):
        # Bottom row: u is z' itself, so t is exact
        values = [(1, -1), (0, 0), (-1, 0), (0, 1)]
        slices = [(900, [0, 0, 0], [0, 0, 0]), (800, [5, 0, 0], [7, 0, 0]), (700, [1, 2, 0], [3, 4, 0]),
                  (600, [9, 8, 7], [6, 5, 4])]
        perm = [3, 1, 0, 2]
        z_re, z_im = [100, -200, 300, -400], [11, 22, 33, 44]
        terms = pilot.tap(z_re, z_im, slices, perm, [0, 1, 2, 3], values, 0, 4)
        p, k, t_re, t_im = terms[0]
        self.assertEqual((p, k), (1, 2))
        self.assertEqual((t_re, t_im), (-400 * -1 + 44 * 0, 44 * -1 - -400 * 0))
        # Row 2 of stream 0 sees stream 2 above it: u = z - rnd(off (a + jb) PQ, 8)
        p, k, t_re, t_im = terms[1]
        self.assertEqual((p, k), (2, 0))
        w_re = -5 * 3338
        w_im = -7 * 3338
        u_re, u_im = 300 - rnd(w_re, 8), 33 - rnd(w_im, 8)
        self.assertEqual((t_re, t_im), (u_re * 1 + u_im * -1, u_im * 1 - u_re * -1))
        # A stream with value 0 adds nothing
        self.assertEqual(terms[2][1:], (1, 0, 0))


class Angle(unittest.TestCase):
    def test_against_numpy(self):
        rng = np.random.default_rng(5)
        worst = 0.0
        for _ in range(40000):
            bits = int(rng.integers(1, 35))
            c_re = int(rng.integers(-(1 << bits), 1 << bits))
            c_im = int(rng.integers(-(1 << bits), 1 << bits))
            if c_re == 0 and c_im == 0:
                continue
            delta = pilot.vector_angle(c_re, c_im)
            want = np.angle(complex(c_re, c_im)) * pilot.ANG_TURN / (2 * math.pi)
            err = (delta - want + pilot.ANG_TURN / 2) % pilot.ANG_TURN - pilot.ANG_TURN / 2
            worst = max(worst, abs(err))
        self.assertLessEqual(worst, pilot.ANGLE_ERR_LSB)

    def test_corners(self):
        self.assertIsNone(pilot.vector_angle(0, 0))
        corners = ((5, 0, 0), (-(1 << 34), 0, -32768), (0, 1, 16384), (0, -7, -16384), (1, 1, 8192),
                   (-1, -1, -24576), ((1 << 34) - 1, -((1 << 34) - 1), -8192), (-3, 3, 24576))
        for c_re, c_im, want in corners:
            self.assertLessEqual(abs(pilot.wrap(pilot.vector_angle(c_re, c_im) - want)), pilot.ANGLE_ERR_LSB)

    def test_atan_table(self):
        self.assertEqual(pilot.ATAN, (32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81, 41, 20, 10, 5, 3, 1))


class Loop(unittest.TestCase):
    def test_step_every_gain(self):
        for gain in range(4):
            for theta, phi in ((1000, 0), (-1000, 200), (32767, -32768), (-32768, 32767), (5, 3), (-5, -3)):
                want = pilot.wrap(phi + (pilot.wrap(theta - phi) >> gain))
                self.assertEqual(pilot.loop_step(theta, phi, gain), want)
        # The shift is a floor, so a small negative error still moves by one LSB
        self.assertEqual(pilot.loop_step(-1, 0, 3), -1)
        self.assertEqual(pilot.loop_step(7, 0, 3), 0)
        self.assertEqual(pilot.loop_step(8, 0, 3), 1)
        # The difference wraps: from +170 to -170 degrees is a step of +20
        self.assertEqual(pilot.loop_step(pilot.wrap(-170 * 182), 170 * 182, 0), pilot.wrap(-170 * 182))
        self.assertEqual(pilot.loop_step(pilot.wrap(-170 * 182), 170 * 182, 1), -32768)

    def test_constant_estimate_converges_at_every_gain(self):
        target = 5000
        for gain in range(4):
            loop = pilot.PhaseLoop(1, gain)
            for s in range(200):
                self.assertEqual(len(loop.phase(s)), 1)
                loop.update(s, [target])
            error = abs(target - loop.phase(201)[0])
            self.assertLess(error, 1 << gain, gain)
            # The error after symbol s + 2 shrinks by 2^-g per update of each chain
            loop = pilot.PhaseLoop(1, gain)
            loop.update(0, [target])
            self.assertEqual(loop.phase(2)[0], target >> gain)

    def test_lag_and_missing_estimates(self):
        loop = pilot.PhaseLoop(3, 0)
        self.assertEqual(loop.phase(0), [0, 0, 0])
        self.assertEqual(loop.phase(1), [0, 0, 0])
        loop.update(0, [100, None, -300])
        loop.update(1, [None, 50, None])
        self.assertEqual(loop.phase(2), [100, 0, -300])
        self.assertEqual(loop.phase(3), [100, 50, -300])

    def test_float_form(self):
        for gain in range(4):
            binary = pilot.PhaseLoop(2, gain)
            floating = pilot.PhaseLoop(2, gain, turn=None)
            rng = np.random.default_rng(gain)
            for s in range(20):
                est = [int(v) for v in rng.integers(-3000, 3000, 2)]
                binary.update(s, est)
                floating.update(s, [v * 2 * math.pi / pilot.ANG_TURN for v in est])
                for b, f in zip(binary.phase(s + 2), floating.phase(s + 2)):
                    self.assertLessEqual(abs(b - f * pilot.ANG_TURN / (2 * math.pi)), (1 << gain) + 1)
        with self.assertRaises(ValueError):
            pilot.PhaseLoop(1, 4)


class Phasors(unittest.TestCase):
    def test_angle_zero_is_one(self):
        self.assertEqual(pilot.phasor(0), (1 << 14, 0))
        self.assertEqual(pilot.phasor_angle(0), 0)
        self.assertEqual(pilot.phasor_angle(-8), 0)
        self.assertEqual(pilot.phasor_angle(7), 0)
        streams, pairs = pilot.entry_phasors([0] * 8, 8)
        self.assertEqual(len(streams) + len(pairs), 36)
        self.assertTrue(all(p == (1 << 14, 0) for p in streams + list(pairs.values())))

    def test_multiply_by_one_returns_operand(self):
        rng = np.random.default_rng(9)
        z_re = [int(v) for v in rng.integers(-(1 << 21), 1 << 21, 4)]
        z_im = [int(v) for v in rng.integers(-(1 << 21), 1 << 21, 4)]
        streams, pairs = pilot.entry_phasors([0] * 4, 4)
        self.assertEqual(pilot.rotate_z(z_re, z_im, [2, 0, 3, 1], streams, 4), (z_re, z_im, False))
        slices = [(int(rng.integers(0, 1 << 13)), [int(v) for v in rng.integers(-(1 << 15), 1 << 15, 3)],
                   [int(v) for v in rng.integers(-(1 << 15), 1 << 15, 3)]) for _ in range(4)]
        self.assertEqual(pilot.rotate_slices(slices, [2, 0, 3, 1], pairs, 4), slices)

    def test_table_error_and_symmetry(self):
        self.assertEqual(len(pilot.COS), 1025)
        self.assertEqual((pilot.COS[0], pilot.COS[1024]), (16384, 0))
        for psi in range(4096):
            re, im = pilot.phasor(psi)
            want = cmath.exp(2j * math.pi * psi / 4096) * (1 << 14)
            self.assertLessEqual(abs(re - want.real), 0.5)
            self.assertLessEqual(abs(im - want.imag), 0.5)
            self.assertEqual(pilot.phasor(-psi), (re, -im))
        worst = 0.0
        for phi in range(-32768, 32768, 7):
            re, im = pilot.phasor(pilot.phasor_angle(phi))
            worst = max(worst, abs(complex(re, im) - cmath.exp(2j * math.pi * phi / 65536) * (1 << 14)))
        self.assertLessEqual(worst, pilot.PHASOR_ERR_LSB)

    def test_pairs_and_conjugates(self):
        phis = [100, -20000, 32767, 4000]
        streams, pairs = pilot.entry_phasors(phis, 4)
        psi = [pilot.phasor_angle(p) for p in phis]
        for a in range(4):
            self.assertEqual(streams[a], (pilot.phasor(psi[a])[0], -pilot.phasor(psi[a])[1]))
            for b in range(4):
                if a != b:
                    self.assertEqual(pilot.pair_phasor(pairs, a, b), pilot.phasor(psi[b] - psi[a]))

    def test_rotation_saturates_and_flags(self):
        streams, _ = pilot.entry_phasors([8192, 0, 0, 0], 4)
        top_value = (1 << 21) - 1
        z_re, z_im, zsat = pilot.rotate_z([top_value, 0, 0, 0], [top_value, 0, 0, 0], [0, 1, 2, 3], streams, 4)
        self.assertTrue(zsat)
        self.assertEqual(z_re[0], top_value)
        want = rnd(top_value * streams[0][0] - top_value * streams[0][1], 14)
        self.assertEqual(z_re[0], sat(want, 22))


class Packets(unittest.TestCase):
    def test_pilot_without_marks_is_bit_exact(self):
        rng = np.random.default_rng(28)
        for n_ant, nstreams, qam, k in ((4, 4, 2, 8), (4, 3, 3, 16), (2, 2, 1, 4), (8, 8, 2, 8)):
            for gain, amp in ((0, 0), (3, 1)):
                clear = settings_of(qam, nstreams, tones=6, symbols=4, k=k, pilot_on=False, n0reg=2000)
                tracked = settings_of(qam, nstreams, tones=6, symbols=4, k=k, gain=gain, amp=amp, n0reg=2000)
                seed = int(rng.integers(1 << 30))
                h_stream, y_stream, _ = packet(clear, np.random.default_rng(seed), lambda s: [0.3] * nstreams,
                                               (), n_ant, snr_db=25)
                want = top.run([clear], h_stream, y_stream, n_ant=n_ant)[0]
                got = top.run([tracked], h_stream, y_stream, n_ant=n_ant)[0]
                self.assertEqual([(v.tdata, v.tkeep, v.tuser, v.tlast) for v in got.vectors],
                                 [(v.tdata, v.tkeep, v.tuser, v.tlast) for v in want.vectors])
                self.assertTrue(all(h["c"] == [(0, 0)] * n_ant for h in got.pilot))

    def test_marks_ignored_without_pilot(self):
        settings = settings_of(1, 4, tones=8, symbols=4, pilot_on=False, n0reg=500)
        rng = np.random.default_rng(3)
        h_stream, y_stream, _ = packet(settings, rng, lambda s: [0.2, -0.4, 0.1, 0.6], (0, 5), 4, snr_db=30)
        got = top.run([settings], h_stream, y_stream)[0]
        stripped = [framing.Beat(b.tdata, b.tuser & pilot.INDEX_MASK, b.tlast) for b in y_stream]
        want = top.run([settings], h_stream, stripped)[0]
        self.assertEqual([(v.tdata, v.tuser) for v in got.vectors], [(v.tdata, v.tuser) for v in want.vectors])
        self.assertIsNone(got.pilot)

    def test_pilot_flag_and_counts_across_packets(self):
        first = settings_of(1, 2, tones=4, symbols=3, n0reg=500)
        plain = settings_of(1, 2, tones=4, symbols=2, pilot_on=False, n0reg=500)
        second = settings_of(1, 2, tones=4, symbols=2, n0reg=500)
        streams = []
        for n, s in enumerate((first, plain, second)):
            streams.append(packet(s, np.random.default_rng(n), lambda sym: [0.5, -0.5], (1, 2), 4, snr_db=35))
        h_all = [b for h, _, _ in streams for b in h]
        y_all = [b for _, y, _ in streams for b in y]
        results = top.run([first, plain, second], h_all, y_all, keep_debug=True)
        self.assertEqual([h["count"] for h in results[0].pilot], [0, 1, 2])
        self.assertEqual([h["count"] for h in results[2].pilot], [3, 4])
        for result in (results[0], results[2]):
            for v in result.vectors:
                self.assertEqual(v.tuser >> 28 & 1, int(v.tone in (1, 2)))
                self.assertEqual(v.flags["pilot"], v.tone in (1, 2))
        self.assertFalse(any(v.tuser >> 28 for v in results[1].vectors))
        # Each packet starts again from phase 0
        self.assertEqual(results[2].pilot[0]["phase"], [0] * 4)
        self.assertEqual(results[2].pilot[1]["phase"], [0] * 4)
        self.assertNotEqual(results[0].pilot[2]["phase"][:2], [0, 0])
        self.assertEqual(results[2].phase_regs[:2],
                         [v & 0xFFFF for v in results[2].pilot[1]["estimate"][:2]])

    def test_padded_place_carries_no_mark(self):
        settings = settings_of(0, 2, tones=4, symbols=2, n0reg=500)
        h_stream, y_stream, _ = packet(settings, np.random.default_rng(7), lambda s: [0.1, 0.2], (0, 1, 2, 3), 4,
                                       snr_db=30)
        early = [framing.Beat(b.tdata, b.tuser, int(n == 5)) for n, b in enumerate(y_stream[:6])]
        (result,) = top.run([settings], h_stream, early)
        self.assertEqual([v.flags["pilot"] for v in result.vectors], [True] * 6 + [False] * 2)
        self.assertEqual([v.flags["perr"] for v in result.vectors], [False] * 6 + [True] * 2)
        wrong = list(y_stream)
        wrong[2] = framing.Beat(wrong[2].tdata, wrong[2].tuser ^ 1, 0)
        (result,) = top.run([settings], h_stream, wrong)
        self.assertTrue(result.vectors[2].flags["pilot"] and result.vectors[2].flags["perr"])


class Settling(unittest.TestCase):
    """Constant per-stream offsets on noiseless channels at g = 0, anywhere on the circle."""

    def test_one_update_per_row_with_a_fixed_order(self):
        # Every tone has the same H, so every tone detects its streams in one order
        rng = np.random.default_rng(24)
        channel = common.rayleigh(rng, 2048.0, (4, 4))
        offsets = [math.radians(d) for d in (40, -70, 100, -25)]
        settings = settings_of(2, 4, tones=16, symbols=12)
        result, sent = run_case(settings, 5, lambda s: offsets, range(0, 16, 2), channel=channel)
        perm = result.tones[0].qrd.perm
        for update in result.pilot:
            for m in range(4):
                rows_below = 3 - m
                if update["symbol"] < 2 * rows_below:
                    continue
                k = perm[m]
                error = math.remainder(update["estimate"][k] / DEG - math.degrees(offsets[k]), 360)
                self.assertLess(abs(error), 0.1, (update["symbol"], m))
        # The first estimate of the top row is off by the coupling of the rows below
        first = result.pilot[0]["estimate"][perm[0]] / DEG
        self.assertGreater(abs(math.remainder(first - 40, 360)), 5)
        errors = decision_errors(result, sent, settings)
        self.assertEqual(errors[8:], [0] * 4)

    def check_settling(self, n_ant, nstreams, qam, seeds, tones, symbols, pilot_every, k=8):
        for seed in seeds:
            rng = np.random.default_rng(seed)
            degrees = rng.uniform(-180, 180, nstreams)
            offsets = [math.radians(d) for d in degrees]
            settings = settings_of(qam, nstreams, tones=tones, symbols=symbols, k=k)
            result, sent = run_case(settings, seed, lambda s: offsets, range(0, tones, pilot_every), n_ant)
            errors = decision_errors(result, sent, settings)
            settled = 2 * nstreams + SETTLE_EXTRA
            self.assertEqual(errors[settled:], [0] * (symbols - settled), (qam, seed, degrees))
            for k_stream, theta in enumerate(degrees):
                self.assertLess(abs(math.remainder(result.phase_regs[k_stream] / DEG - theta, 360)), 0.2)

    def test_every_constellation(self):
        for qam in range(4):
            self.check_settling(4, 4, qam, (qam, 10 + qam), tones=24, symbols=14, pilot_every=3)

    def test_two_antennas_and_k16(self):
        self.check_settling(2, 2, 3, (7, 8), tones=16, symbols=10, pilot_every=4, k=16)

    def test_eight_antennas(self):
        self.check_settling(8, 8, 1, (3,), tones=8, symbols=22, pilot_every=2)


if __name__ == "__main__":
    unittest.main()
