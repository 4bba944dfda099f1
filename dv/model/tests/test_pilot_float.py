"""Drift generator and the floating-point pilot phase tracker."""

import io
import json
import os
import sys
import tempfile
import unittest
from unittest import mock

import numpy as np

import accuracy
import gen_top
from ankmodel import drift, floating, ingest
from ankmodel.consts import E_T_BASE

from . import common

N0_QUIET = accuracy.n0reg_of(40.0, 4) / 16
OFFSETS = np.deg2rad([20.0, -15.0, 30.0, -25.0])


def tracked(packet, gain, pilot=None):
    pilot = packet.pilot if pilot is None else pilot
    tones = np.flatnonzero(pilot.any(axis=0))
    decompositions = {t: floating.sqrd(packet.h[t], packet.qam, packet.nstreams, packet.n0) for t in tones}
    weights = {t: floating.tone_weight(packet.h[t], packet.qam, packet.nstreams, packet.n0) for t in tones}
    return floating.track(decompositions, packet.received(), pilot, packet.values, packet.qam, packet.nstreams,
                          gain, packet.amp, weights)


def error_deg(force, phase):
    return np.rad2deg(np.abs(floating.wrap(force - phase)))


class Generator(unittest.TestCase):
    def test_pilot_tones(self):
        self.assertEqual(list(drift.pilot_tones()), list(range(32, 1024, 64)))
        self.assertEqual(list(drift.pilot_tones(16, 16)), list(range(16)))
        self.assertEqual(len(drift.pilot_tones(8, 0)), 0)

    def test_scenario(self):
        packet = drift.scenario(11, N0_QUIET, tones=128)
        steps = packet.phase[1]
        self.assertEqual(packet.phase.shape, (drift.SYMBOLS, 4))
        self.assertTrue(np.all(np.abs(steps) <= drift.STEP_LIMIT))
        np.testing.assert_allclose(packet.phase, np.arange(drift.SYMBOLS)[:, None] * steps[None, :])
        self.assertEqual(packet.pilot.sum(), drift.SYMBOLS * drift.PILOTS)
        self.assertTrue(np.all(np.abs(packet.values[packet.pilot]) == 1))
        self.assertTrue(np.all(packet.values[~packet.pilot] == 0))
        np.testing.assert_array_equal(packet.x[packet.pilot], packet.values[packet.pilot])

    def test_turned_columns(self):
        rng = np.random.default_rng(3)
        steps = drift.random_steps(rng, 4, np.deg2rad(5.0))
        packet = drift.packet(rng, drift.ramp(steps, 6), N0_QUIET, tones=64, noise=False)
        y = packet.received()
        for s in range(6):
            # Least squares per tone undoes H, leaving each stream's symbol turned by s * step
            turned = np.array([np.linalg.lstsq(packet.h[t], y[s, t], rcond=None)[0] for t in range(64)])
            measured = np.angle(np.sum(turned * np.conj(packet.x[s]), axis=0))
            np.testing.assert_allclose(floating.wrap(measured - s * steps), 0, atol=np.deg2rad(0.02))
        still = packet.received(np.zeros((6, 4)))
        np.testing.assert_array_equal(y[0], still[0])
        self.assertGreater(np.abs(y[5] - still[5]).max(), 100)

    def test_directed_tracks(self):
        rng = np.random.default_rng(4)
        np.testing.assert_array_equal(drift.jump([0.1, -0.2], 5, 8)[:5], 0)
        np.testing.assert_array_equal(drift.jump([0.1, -0.2], 5, 8)[5:], [[0.1, -0.2]] * 3)
        np.testing.assert_array_equal(drift.constant([0.3], 4), [[0.3]] * 4)
        walk = drift.wander(rng, 0.01, 3, 10)
        self.assertEqual(walk.shape, (10, 3))
        np.testing.assert_array_equal(walk[0], 0)

    def test_fixed_order(self):
        rng = np.random.default_rng(5)
        packet = drift.packet(rng, drift.constant(OFFSETS, 2), N0_QUIET, tones=8, order=[2, 0, 3, 1])
        for h in packet.h:
            self.assertEqual(floating.sqrd(h, packet.qam, 4, N0_QUIET)[2], [2, 0, 3, 1])


class Rotation(unittest.TestCase):
    def test_rotation_is_the_decomposition_of_the_turned_channel(self):
        rng = np.random.default_rng(6)
        qam = [2, 1, 2, 0]
        for _ in range(10):
            h = common.rayleigh(rng, 2048.0, (4, 4))
            phase = rng.uniform(-np.pi, np.pi, 4)
            y = common.rayleigh(rng, 4096.0, 4)
            qh, r, perm = floating.sqrd(h, qam, 4, 500.0)
            qh_t, r_t, perm_t = floating.sqrd(h * np.exp(1j * phase), qam, 4, 500.0)
            self.assertEqual(perm, perm_t)
            z, r_rot = floating.rotate_tone(qh @ y, r, perm, phase)
            np.testing.assert_allclose(r_rot, r_t, atol=1e-9 * np.abs(r).max())
            np.testing.assert_allclose(z, qh_t @ y, atol=1e-9 * np.abs(z).max())

    def test_zero_phase_changes_nothing(self):
        rng = np.random.default_rng(7)
        h = common.rayleigh(rng, 2048.0, (4, 4))
        qh, r, perm = floating.sqrd(h, [2] * 4, 4, 300.0)
        z = qh @ common.rayleigh(rng, 4096.0, 4)
        z_rot, r_rot = floating.rotate_tone(z, r, perm, np.zeros(4))
        np.testing.assert_array_equal(z_rot, z)
        np.testing.assert_array_equal(r_rot, r)


class Weight(unittest.TestCase):
    def test_weight_is_the_tone_exponent(self):
        rng = np.random.default_rng(15)
        for snr in (25.0, 0.0):
            n0reg = accuracy.n0reg_of(snr, 4)
            sqrt_n0 = ingest.derive(n0reg)[0]
            for _ in range(200):
                h = common.rayleigh(rng, 2048.0 * rng.uniform(0.05, 4.0), (4, 4))
                h_re, h_im = common.port(h.real), common.port(h.imag)
                qam = list(rng.integers(0, 4, 4))
                e_t = ingest.ingest_tone(h_re, h_im, qam, 4, sqrt_n0)[3]

                # Ingest scales the columns to 2^18 before it picks the exponent
                weight = floating.tone_weight(h_re + 1j * h_im, qam, 4, n0reg / 16)
                self.assertEqual(e_t, E_T_BASE - 18 + np.log2(weight))


class Loop(unittest.TestCase):
    def single_stream(self, phase, gain):
        rng = np.random.default_rng(8)
        packet = drift.packet(rng, phase, N0_QUIET, nstreams=1, n_ant=1, tones=16, noise=False)
        return tracked(packet, gain)

    def test_gain_on_constant_offset(self):
        theta = np.deg2rad(40.0)
        for gain in range(4):
            force, estimate = self.single_stream(drift.constant([theta]), gain)
            np.testing.assert_array_equal(force[:2], 0)
            np.testing.assert_allclose(estimate[:, 0], theta, atol=np.deg2rad(0.05))

            # The error shrinks by (1 - 2^-g) at every update from symbol 1's on
            expected = theta * (1 - 2.0 ** -gain) ** (np.arange(1, 16) - 1)
            np.testing.assert_allclose(theta - force[1:, 0], expected, atol=np.deg2rad(0.05))

    def test_gain_on_ramp(self):
        omega = np.deg2rad(0.5)
        for gain in range(4):
            force, _ = self.single_stream(drift.ramp([omega], 64), gain)
            lag = np.arange(64) * omega - force[:, 0]

            # The steady lag is (2^g + 1) steps, two steps at g = 0
            np.testing.assert_allclose(lag[-4:], (2 ** gain + 1) * omega, rtol=0.01)
            if gain == 0:
                np.testing.assert_allclose(lag[2:], 2 * omega, atol=np.deg2rad(0.01))

    def test_two_symbol_lag(self):
        rng = np.random.default_rng(9)
        packet = drift.packet(rng, drift.constant(OFFSETS, 8), N0_QUIET, tones=32, pilots=8, noise=False)
        force, _ = tracked(packet, 0)

        # Pilots taken away from symbol 1 leave symbol 2's phases and move symbol 3's
        pilot = packet.pilot.copy()
        pilot[1] = False
        moved, estimate = tracked(packet, 0, pilot=pilot)
        np.testing.assert_array_equal(force[:3], moved[:3])
        np.testing.assert_array_equal(moved[3], moved[2])
        self.assertTrue(np.all(np.isnan(estimate[1])))
        self.assertTrue(np.all(np.abs(force[3] - moved[3]) > 0))

    def test_wrapping(self):
        # 170 degrees in force, 190 measured: the step goes forward through 180
        phase = np.deg2rad([170.0])
        after, estimate = floating.advance(phase, phase, np.exp(1j * np.deg2rad([20.0])), 1)
        self.assertAlmostEqual(np.rad2deg(estimate[0]), -170.0, places=9)
        self.assertAlmostEqual(np.rad2deg(floating.wrap(after - np.deg2rad(180.0))[0]), 0.0, places=9)
        after, _ = floating.advance(phase, phase, np.exp(1j * np.deg2rad([20.0])), 0)
        self.assertAlmostEqual(np.rad2deg(after[0]), -170.0, places=9)

    def test_settles_on_constant_offsets(self):
        # Four streams, noiseless: every phase within 0.2 degrees from symbol 10
        for order in (None, [0, 1, 2, 3]):
            rng = np.random.default_rng(10)
            packet = drift.packet(rng, drift.constant(OFFSETS), N0_QUIET, tones=16, order=order, noise=False)
            force, estimate = tracked(packet, 0)
            self.assertLess(error_deg(force[10:], OFFSETS).max(), 0.2)
            self.assertLess(error_deg(estimate[8:], OFFSETS).max(), 0.2)
            self.assertGreater(error_deg(force[2], OFFSETS).max(), 0.2)

    def test_zero_pilot_stream_keeps_phase(self):
        rng = np.random.default_rng(11)
        packet = drift.packet(rng, drift.constant(OFFSETS), N0_QUIET, tones=16, noise=False)
        packet.x[packet.pilot, 2] = 0
        packet.values[:, :, 2] = 0
        force, estimate = tracked(packet, 0)
        np.testing.assert_array_equal(force[:, 2], 0)
        self.assertTrue(np.all(np.isnan(estimate[:, 2])))
        others = [0, 1, 3]
        self.assertLess(error_deg(force[10:, others], OFFSETS[others]).max(), 0.2)

    def test_symbol_without_pilots_keeps_phase(self):
        rng = np.random.default_rng(12)
        packet = drift.packet(rng, drift.constant(OFFSETS, 6), N0_QUIET, tones=16, noise=False)
        pilot = packet.pilot.copy()
        pilot[2] = False
        force, _ = tracked(packet, 1, pilot=pilot)
        np.testing.assert_array_equal(force[4], force[3])


class Detection(unittest.TestCase):
    def test_tracked_decisions(self):
        rng = np.random.default_rng(13)
        packet = drift.packet(rng, drift.constant(OFFSETS, 10), N0_QUIET, tones=24, pilots=8, noise=False)
        y = packet.received()
        wrong = {}
        for gain in (None, 0):
            llrs, force, _ = floating.detect_packet(packet.h, y, packet.pilot, packet.values, packet.qam, 4,
                                                    packet.n0, 8, 0, gain)
            wrong[gain] = [sum(accuracy.errors(llrs[s][t], accuracy.tx_bits(packet.idx[s, t], packet.qam, 4, 0))[0]
                               for t in np.flatnonzero(packet.data()[s])) for s in range(10)]
        self.assertTrue(all(count > 0 for count in wrong[None]))
        self.assertEqual(wrong[0][8:], [0, 0])
        self.assertEqual(wrong[None][:2], wrong[0][:2])

    def test_no_tracking_is_the_plain_model(self):
        rng = np.random.default_rng(14)
        packet = drift.packet(rng, drift.ramp([0.01, -0.01, 0.0, 0.005], 2), 100.0, tones=4, pilots=2)
        y = packet.received()
        llrs, _, _ = floating.detect_packet(packet.h, y, packet.pilot, packet.values, packet.qam, 4, 100.0, 8, 0)
        for s in range(2):
            for t in range(4):
                plain, _ = floating.detect(y[s, t], packet.h[t], packet.qam, 4, 100.0, 8, 0)
                self.assertEqual(repr(llrs[s][t]), repr(plain))


class Runner(unittest.TestCase):
    def test_figures_count_data_vectors_only(self):
        stats = accuracy.pilot_figures([0], 25.64, 1, gains=(0,), tones=32)
        self.assertEqual(stats["data_vectors"], 16 * 16)
        self.assertEqual(stats["pilot_vectors"], 16 * 16)
        self.assertEqual(stats["bits"], 16 * 16 * 24)
        self.assertEqual(sorted(stats["tracked"]), ["0", "0 physical"])
        self.assertLess(stats["tracked"]["0"]["errors"], stats["untracked_errors"])

    def test_settling(self):
        result = accuracy.settling(30, True, 0, 1, tones=32)
        self.assertEqual(result["moved"][:2], [16, 16])
        self.assertIsNotNone(result["settled"])
        self.assertFalse(any(result["moved"][result["settled"]:]))
        self.assertGreater(result["moved"][result["settled"] - 1], 0)

    def test_rtl_run_needs_the_simulator(self):
        with mock.patch.object(sys, "argv", ["accuracy.py", "--pilot"]), mock.patch.dict("os.environ", {"SIM": ""}), \
                mock.patch("sys.stdout", new_callable=io.StringIO) as printed:
            self.assertEqual(accuracy.main(), 2)
        self.assertIn("SIM is not set", printed.getvalue())
        with mock.patch.object(sys, "argv", ["accuracy.py", "--pilot", "--model-only"]), \
                mock.patch("sys.stderr", new_callable=io.StringIO), self.assertRaises(SystemExit):
            accuracy.main()


class PilotFolder(unittest.TestCase):
    """Scoring of a folder of scenario packets as gen_top writes it, with the model's beats as seen."""

    def folder(self, folder, tracked):
        case = {"seed": "score_pilot", "accuracy": True, "packets": [
            {"streams": 4, "qam": "64qam", "k": 8, "tones": 16, "symbols": 4, "n0reg": accuracy.n0reg_of(25.64, 4),
             "pilot": tracked, "pilot_gain": 0, "scenario": {"seed": [7, n], "pilots": 2}} for n in range(2)]}
        with open(os.path.join(folder, "case.json"), "w") as f:
            json.dump(case, f)
        gen_top.generate(case, folder)
        with open(os.path.join(folder, "llr.hex")) as f:
            beats = [line.strip() for line in f]
        self.write(folder, beats)
        return beats

    def write(self, folder, beats):
        with open(os.path.join(folder, accuracy.DUMP), "w") as f:
            f.write("".join(line + "\n" for line in beats))

    def test_data_vectors_and_bit_exactness(self):
        for tracked in (True, False):
            with tempfile.TemporaryDirectory() as folder:
                beats = self.folder(folder, tracked)
                self.assertTrue(accuracy.is_pilot_folder(folder))
                stats = accuracy.score_pilot(folder)
                self.assertEqual((stats["packets"], stats["vectors"], stats["pilot_vectors"]), (2, 128, 16))
                self.assertEqual(stats["data_vectors"], 112)
                self.assertEqual(stats["bits"], 112 * 24)
                self.assertEqual(stats["rtl_errors"], stats["model_errors"])
                self.assertEqual(stats["tracked"], int(tracked))
                self.assertGreater(stats["confident"], 1000)
                for name in ("mismatches", "missing", "extra", "misplaced", "keep_errors", "flag_errors"):
                    self.assertEqual(stats[name], 0, (tracked, name))
                if not tracked:
                    self.assertEqual(stats["still_errors"], 0)

                # The pilot flag of a pilot beat, and a lost beat, are both caught
                pilots = [n for n, line in enumerate(beats) if (int(line.split()[2], 16) >> 28) & 1]
                self.assertEqual(len(pilots), 16 if tracked else 0)
                fields = beats[40].split()
                fields[2] = f"{int(fields[2], 16) ^ (1 << 28):08x}"
                self.write(folder, beats[:40] + [" ".join(fields)] + beats[41:-1])
                stats = accuracy.score_pilot(folder)
                self.assertEqual((stats["mismatches"], stats["flag_errors"], stats["missing"]), (1, 1, 1))

    def test_vectors_must_be_the_scenario(self):
        with tempfile.TemporaryDirectory() as folder:
            self.folder(folder, True)
            with open(os.path.join(folder, "case.json")) as f:
                case = json.load(f)
            case["packets"][1]["scenario"]["seed"] = [7, 5]
            with open(os.path.join(folder, "case.json"), "w") as f:
                json.dump(case, f)
            with self.assertRaises(ValueError):
                accuracy.score_pilot(folder)

    def test_verdict(self):
        def run(errors, float_errors, still=0):
            return dict(dict.fromkeys(accuracy.PILOT_COUNTS, 0), data_vectors=100, bits=2400, rtl_errors=errors,
                        float_errors=float_errors, still_errors=still, confident=1000, agree=1000)

        good = {"set": run(30, 29, 24), "clear": run(70, 70)}
        self.assertEqual(accuracy.pilot_verdict(good, 100)[1], [])
        for runs, wanted in (({"set": run(40, 29, 24), "clear": run(70, 70)}, 100),
                             ({"set": run(30, 29, 24), "clear": run(50, 50)}, 100),
                             ({"set": run(30, 29, 2), "clear": run(70, 70)}, 100),
                             (good, 101)):
            self.assertNotEqual(accuracy.pilot_verdict(runs, wanted)[1], [])
        self.assertNotEqual(accuracy.pilot_verdict(good, 100, sim_failures=1)[1], [])

if __name__ == "__main__":
    unittest.main()
