"""Small runs of the accuracy runner and its scoring of a simulated folder."""

import os
import tempfile
import unittest

import numpy as np

import accuracy
from ankmodel import framing, out, top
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

    def test_unknown_build(self):
        with tempfile.TemporaryDirectory() as folder:
            self.write_folder(folder, 4, 3)
            with open(os.path.join(folder, "build.txt"), "w") as f:
                f.write("2 1 4\n")
            with self.assertRaises(ValueError):
                accuracy.score(folder)
