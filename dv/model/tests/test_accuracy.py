"""Small runs of the accuracy runner and its scoring of a simulated folder."""

import os
import sys
import tempfile
import types
import unittest
from unittest import mock

import numpy as np

import accuracy
import ankmodel
import gen_top
from ankmodel import floating, framing, out, top
from ankmodel.consts import ant_w

from . import common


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

    def test_8x8_64qam_k8(self):
        stats = accuracy.run(16, 30.0, [2] * 8, 8, 8, seed=7, n_ant=8)
        self.assertEqual(stats["bits"], 16 * 8 * 6)
        self.assertLessEqual(stats["float_errors"], stats["bits"] // 50)
        self.assertLessEqual(stats["model_errors"], stats["bits"] // 50)
        self.assertGreaterEqual(stats["agree"] / stats["confident"], 0.97)


class Scoring(unittest.TestCase):
    """A folder written as the generator and the testbench write it, from the model alone."""

    def write_folder(self, folder, n_ant, seed):
        rng = np.random.default_rng(seed)
        width = ant_w(n_ant)
        settings = top.Settings(nstreams=n_ant, qam=[2] * width, k=8, tones=2, symbols=2,
                                n0reg=accuracy.n0reg_of(28.0, n_ant))
        n0 = settings.n0reg / 16
        hs = []
        h_stream = []
        for t in range(2):
            h = common.rayleigh(rng, accuracy.H_SCALE, (width, width))
            h[n_ant:, :] = 0
            h_re, h_im = common.port(h.real), common.port(h.imag)
            hs.append(h_re + 1j * h_im)
            h_stream += [framing.Beat(word, t, 0) for word in framing.h_beats_of(h_re, h_im, width)]
        h_stream[-1].tlast = 1
        y_stream = []
        sent = []
        for n in range(4):
            idx, y_re, y_im = common.transmit(rng, hs[n % 2], settings.qam, n_ant, n0)
            y_stream.append(framing.Beat(framing.y_beat_of(y_re, y_im), framing.y_index(2, n), int(n == 3)))
            sent.append(" ".join(str(int(v)) for v in idx.flatten()))
        result = top.run([settings], h_stream, y_stream, n_ant=n_ant)[0]

        def write(name, lines):
            with open(os.path.join(folder, name), "w") as f:
                f.write("".join(line + "\n" for line in lines))

        write("build.txt", [f"{n_ant} 3 16"])
        write("packets.txt", [" ".join(f"{v:08x}" for v in settings.registers())])
        write("h.hex", [f"{b.tdata:0{16 * width}x} {b.tuser:03x} {b.tlast:x}" for b in h_stream])
        write("y.hex", [f"{b.tdata:0{8 * width}x} {b.tuser:06x} {b.tlast:x}" for b in y_stream])
        write("sent.txt", sent)
        beats = [out.format_beat(v.tdata, v.tkeep, v.tuser, v.tlast, n_ant) for v in result.vectors]
        write("llr.hex", beats)
        return beats

    def test_both_targets(self):
        for n_ant in (4, 8):
            with tempfile.TemporaryDirectory() as folder:
                beats = self.write_folder(folder, n_ant, 40 + n_ant)
                with open(os.path.join(folder, accuracy.DUMP), "w") as f:
                    f.write("".join(line + "\n" for line in beats))
                stats = accuracy.score(folder)
                self.assertEqual(stats["vectors"], 4)
                self.assertEqual(stats["bits"], 4 * n_ant * 6)
                self.assertEqual(stats["rtl_errors"], stats["model_errors"])
                for name in ("mismatches", "missing", "extra", "misplaced", "keep_errors"):
                    self.assertEqual(stats[name], 0, (n_ant, name))

                # A changed byte of the last stream and a lost beat are both caught
                fields = beats[0].split()
                tdata = int(fields[0], 16) ^ (0x80 << (8 * (8 * (n_ant - 1))))
                changed = [f"{tdata:0{len(fields[0])}x} " + " ".join(fields[1:])] + beats[1:3]
                with open(os.path.join(folder, accuracy.DUMP), "w") as f:
                    f.write("".join(line + "\n" for line in changed))
                stats = accuracy.score(folder)
                self.assertEqual((stats["mismatches"], stats["missing"]), (1, 1))

    def test_apriori_folder(self):
        # A folder of the APRIORI target as gen_top writes it, with the model's beats as seen
        case = {"seed": "score_apriori", "accuracy": True, "packets": [
            {"streams": 4, "qam": "64qam", "k": 8, "tones": 2, "symbols": 2, "n0reg": accuracy.n0reg_of(24.0, 4),
             "apriori": True, "prior": accuracy.PRIOR_SPEC},
            {"streams": 4, "qam": "64qam", "k": 8, "tones": 2, "symbols": 1, "n0reg": accuracy.n0reg_of(24.0, 4)},
        ]}
        with tempfile.TemporaryDirectory() as folder:
            gen_top.generate(case, folder)
            with open(os.path.join(folder, "llr.hex")) as f:
                beats = [line.strip() for line in f]
            with open(os.path.join(folder, accuracy.DUMP), "w") as f:
                f.write("".join(line + "\n" for line in beats))
            stats = accuracy.score(folder)
            self.assertEqual((stats["vectors"], stats["apriori_vectors"]), (6, 4))
            self.assertEqual(stats["rtl_errors"], stats["model_errors"])
            self.assertGreater(stats["confident"], 100)
            for name in ("mismatches", "missing", "extra", "misplaced", "keep_errors"):
                self.assertEqual(stats[name], 0, name)

            # A beat without its extr flag is unlike the model
            fields = beats[1].split()
            fields[2] = f"{int(fields[2], 16) ^ (1 << 27):08x}"
            with open(os.path.join(folder, accuracy.DUMP), "w") as f:
                f.write("".join(line + "\n" for line in [beats[0], " ".join(fields)] + beats[2:]))
            self.assertEqual(accuracy.score(folder)["mismatches"], 1)

    def test_kauto_folder(self):
        # A folder of the per-tone K target, with the model's beats as seen: each AUTO vector is
        # scored against the float K-best at its own K, and the gain and cost counts are taken
        n0reg = accuracy.n0reg_of(25.64, 4)
        case = {"seed": "score_kauto", "accuracy": True, "packets": [
            {"streams": 4, "qam": "64qam", "k": "auto", "tones": 64, "symbols": 2, "n0reg": n0reg,
             "t16": 64, "t4": 20, "share16": 16},
        ]}
        with tempfile.TemporaryDirectory() as folder:
            results = gen_top.generate(case, folder)
            with open(os.path.join(folder, "llr.hex")) as f:
                beats = [line.strip() for line in f]
            with open(os.path.join(folder, accuracy.DUMP), "w") as f:
                f.write("".join(line + "\n" for line in beats))
            stats = accuracy.score(folder)
        ks = [v.k for v in results[0].vectors]
        self.assertEqual(set(ks), {4, 8, 16})
        self.assertEqual(stats["vectors"], 128)
        self.assertEqual(stats["rtl_errors"], stats["model_errors"])
        for name in ("mismatches", "missing", "extra", "misplaced", "keep_errors"):
            self.assertEqual(stats[name], 0, name)
        self.assertEqual(stats["kauto_tones"], 64)
        self.assertEqual(stats["kauto_bits"], 128 * 24)
        self.assertEqual(stats["kauto_k16"], ks[:64].count(16))
        self.assertEqual(stats["kauto_k4"], ks[:64].count(4))
        self.assertEqual(stats["kauto_t4_64_k16"], stats["kauto_k16"])
        # The study's evaluation at the packet's settings gives the errors of the model's own beats
        self.assertEqual(stats["kauto_reset"], stats["model_errors"])
        lines, _ = accuracy.kauto_verdict(stats)
        self.assertEqual(len(lines), 4)

    def test_kauto_model_packet(self):
        counts = accuracy.kauto_packet([1, 2, 3], 25.64, (64, 20, 16), 32, 2)
        self.assertEqual(counts["vectors"], 64)
        self.assertEqual(counts["kauto_tones"], 32)
        self.assertEqual(counts["rtl_errors"], counts["kauto_reset"])
        self.assertGreater(counts["confident"], 1000)
        self.assertGreaterEqual(counts["agree"], counts["confident"] - 5)

    def test_exact_siso_hook(self):
        # The reported figures reach the reference through ankmodel.exact_siso.extrinsic; here a
        # stand-in list detector of K=16 takes its place, so K=16 agrees exactly
        def stand_in(y, h, qam, nstreams, n0, std, priors, clip):
            return floating.siso(y, h, qam, nstreams, n0, 16, std, priors, clip)

        module = types.ModuleType("ankmodel.exact_siso")
        module.extrinsic = stand_in
        with mock.patch.dict(sys.modules, {"ankmodel.exact_siso": module}), \
                mock.patch.object(ankmodel, "exact_siso", module, create=True):
            stats = accuracy.siso_figures(16, 16.0, seed=3)
        self.assertEqual(stats["vectors"], 16)
        self.assertEqual(stats["bits"], 16 * 8)
        exact = stats["per_k"][16]
        self.assertEqual(exact["agree"], exact["confident"])
        self.assertEqual(exact["errors"], stats["exact_errors"])
        self.assertGreater(exact["confident"], 0)

    def test_exact_siso_missing(self):
        with mock.patch.dict(sys.modules, {"ankmodel.exact_siso": None}), \
                mock.patch.object(ankmodel, "exact_siso", None, create=True):
            self.assertIsNone(accuracy.exact_siso())
            with self.assertRaises(ValueError):
                accuracy.siso_figures(1, 16.0)

    def test_unknown_build(self):
        with tempfile.TemporaryDirectory() as folder:
            self.write_folder(folder, 4, 3)
            with open(os.path.join(folder, "build.txt"), "w") as f:
                f.write("2 1 4\n")
            with self.assertRaises(ValueError):
                accuracy.score(folder)
